// Formal harness of the replay buffer at REPLAY_DEPTH 8 and an 8-bit payload

`include "olv_rpl_defs.vh"

module rpl_replay #(
    parameter REPLAY_DEPTH = 8
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire [  `OLV_RPL_TIMER_W-1:0] cfg_replay_timeout,
    input wire [  `OLV_RPL_RETRY_W-1:0] cfg_retry_limit,
    input wire                          running,
    input wire                          flush,
    input wire                          ll_link_up,
    input wire                          rx_hdr_ok,
    input wire [    `OLV_RPL_SEQ_W-1:0] rx_ack,
    input wire                          rx_nak_valid,
    input wire [    `OLV_RPL_SEQ_W-1:0] rx_nak_seq,
    input wire [`OLV_RPL_NAK_LEN_W-1:0] rx_nak_len,
    input wire                          tx_data_load,
    input wire [     `OLV_RPL_VC_W-1:0] tx_data_vc,
    input wire [   `OLV_RPL_SLOT_W-1:0] tx_data_slot,
    input wire [`OLV_RPL_PAYLOAD_W-1:0] tx_data_payload,
    input wire                          rp_take
);

  localparam SEQ_W = `OLV_RPL_SEQ_W;
  localparam VC_W = `OLV_RPL_VC_W;
  localparam SLOT_W = `OLV_RPL_SLOT_W;
  localparam PAYLOAD_W = `OLV_RPL_PAYLOAD_W;
  localparam ENTRY_W = PAYLOAD_W + VC_W + SLOT_W;

  wire [    SEQ_W-1:0] next_seq;
  wire                 window_open;
  wire                 replay_busy;
  wire                 replay_empty;
  wire                 rp_valid;
  wire [    SEQ_W-1:0] rp_seq;
  wire [     VC_W-1:0] rp_vc;
  wire [   SLOT_W-1:0] rp_slot;
  wire [PAYLOAD_W-1:0] rp_payload;
  wire                 ll_retrain_req;
  wire                 retrain_blocked;
  wire                 ev_replay;
  wire                 ev_replay_timer;
  wire                 ev_retrain;
  wire                 ev_ack_err;

  olv_rpl_replay #(
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_replay_timeout(cfg_replay_timeout),
      .cfg_retry_limit   (cfg_retry_limit),
      .running           (running),
      .flush             (flush),
      .ll_link_up        (ll_link_up),
      .rx_hdr_ok         (rx_hdr_ok),
      .rx_ack            (rx_ack),
      .rx_nak_valid      (rx_nak_valid),
      .rx_nak_seq        (rx_nak_seq),
      .rx_nak_len        (rx_nak_len),
      .tx_data_load      (tx_data_load),
      .tx_data_vc        (tx_data_vc),
      .tx_data_slot      (tx_data_slot),
      .tx_data_payload   (tx_data_payload),
      .rp_take           (rp_take),
      .next_seq          (next_seq),
      .window_open       (window_open),
      .replay_busy       (replay_busy),
      .replay_empty      (replay_empty),
      .rp_valid          (rp_valid),
      .rp_seq            (rp_seq),
      .rp_vc             (rp_vc),
      .rp_slot           (rp_slot),
      .rp_payload        (rp_payload),
      .ll_retrain_req    (ll_retrain_req),
      .retrain_blocked   (retrain_blocked),
      .ev_replay         (ev_replay),
      .ev_replay_timer   (ev_replay_timer),
      .ev_retrain        (ev_retrain),
      .ev_ack_err        (ev_ack_err)
  );

  // reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // The transmitter takes a new DATA flit only when the window is open and
  // no replay is pending, and takes the replay flit only when presented.
  // The peer's acknowledgement and NAK fields are free.
  always @(*) begin
    if (tx_data_load) assume (rst_n && window_open && !replay_busy);
    if (rp_take) assume (rp_valid);
  end

  // offsets from the oldest unacknowledged flit
  wire [SEQ_W-1:0] used = next_seq - dut.oldest_reg;
  wire [SEQ_W-1:0] ptr_offset = dut.ptr_reg - dut.oldest_reg;
  wire [SEQ_W-1:0] end_offset = dut.end_reg - dut.oldest_reg;

  // one tracked sequence number, chosen by the solver at the start, and the
  // entry last written for it
  reg [SEQ_W-1:0] track_seq;
  reg track_known = 1'b0;
  reg [ENTRY_W-1:0] track_entry;
  wire track_write = tx_data_load && next_seq == track_seq;

  always @(posedge clk) begin
    track_seq <= track_seq;
    if (track_write) begin
      track_known <= 1'b1;
      track_entry <= {tx_data_slot, tx_data_vc, tx_data_payload};
    end
  end

  // lemmas on the RAM contents, for the induction
  localparam ADDR_W = $clog2(REPLAY_DEPTH);
  wire [ENTRY_W-1:0] track_stored = dut.u_ram.memory[track_seq[ADDR_W-1:0]];
  wire [ENTRY_W-1:0] presented_stored = dut.u_ram.memory[rp_seq[ADDR_W-1:0]];
  wire [SEQ_W-1:0] track_offset = track_seq - dut.oldest_reg;

  always @(*) begin
    if (started && rst_n) begin
      if (track_offset < used) assert (track_known && track_stored == track_entry);
      if (rp_valid) assert (dut.u_ram.rd_data_reg == presented_stored);
      if (rp_valid && rp_seq == track_seq) assert (track_known && track_stored == track_entry);
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      // window
      assert (dut.count_reg == used);
      assert (used <= REPLAY_DEPTH);
      assert (window_open == (used < REPLAY_DEPTH));
      assert (replay_empty == (used == 0));

      // run pointer, run end and next number in offset order
      if (dut.run_reg) assert (ptr_offset < end_offset && end_offset <= used);

      // one-port RAM
      assert (!(tx_data_load && dut.read_en));
      assert (replay_busy == (dut.run_reg || rp_valid));

      // the presented flit is the entry written for its number
      if (rp_valid && rp_seq == track_seq) begin
        assert (track_known && {rp_slot, rp_vc, rp_payload} == track_entry);
      end
    end
  end

  // reachability
  always @(*) begin
    if (started && rst_n) begin
      cover (rp_valid && rp_seq == track_seq && rp_take && !window_open);
      cover (dut.nak_take && dut.run_live);
      cover (ev_replay_timer && used == 3);
      cover (dut.read_acked);
      cover (rp_take && rp_seq == 10'd9);
      cover (ll_retrain_req);
    end
  end

endmodule
