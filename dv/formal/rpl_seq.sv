// Formal harness of the sequence tracker at its full 256-number window, bounded from reset

`include "olv_rpl_defs.vh"

module rpl_seq (
    input wire                        clk,
    input wire                        rst_n,
    input wire [`OLV_RPL_TIMER_W-1:0] cfg_nak_timeout,
    input wire                        flush,
    input wire                        ll_link_up,
    input wire [  `OLV_RPL_SEQ_W-1:0] rx_seq,
    input wire                        rx_write,
    input wire                        rx_ack_flit,
    input wire                        rx_bad,
    input wire                        tx_nak_sent
);

  localparam SEQ_W = `OLV_RPL_SEQ_W;
  localparam LEN_W = `OLV_RPL_NAK_LEN_W;
  localparam WINDOW = `OLV_RPL_WINDOW;
  localparam STEP = 8;

  wire             seq_new;
  wire             seq_dup;
  wire [SEQ_W-1:0] seq_ack;
  wire             nak_valid;
  wire [SEQ_W-1:0] nak_seq;
  wire [LEN_W-1:0] nak_len;
  wire             ev_nak_timeout;

  olv_rpl_seq dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_nak_timeout(cfg_nak_timeout),
      .flush          (flush),
      .ll_link_up     (ll_link_up),
      .rx_seq         (rx_seq),
      .seq_new        (seq_new),
      .seq_dup        (seq_dup),
      .rx_write       (rx_write),
      .rx_ack_flit    (rx_ack_flit),
      .rx_bad         (rx_bad),
      .tx_nak_sent    (tx_nak_sent),
      .seq_ack        (seq_ack),
      .nak_valid      (nak_valid),
      .nak_seq        (nak_seq),
      .nak_len        (nak_len),
      .ev_nak_timeout (ev_nak_timeout)
  );

  // reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // The receive check writes only a new number, raises at most one of the
  // write, ACK-flit and bad strobes, and the transmitter sends a NAK only
  // while one is pending. Numbers and the timer are free.
  always @(*) begin
    if (rx_write) assume (seq_new);
    assume (rx_write + rx_ack_flit + rx_bad <= 1);
    if (tx_nak_sent) assume (nak_valid);
  end

  // distances from a
  wire [SEQ_W-1:0] unseen_dist = dut.unseen_reg - seq_ack;
  wire [SEQ_W-1:0] start_dist = nak_seq - seq_ack;
  wire [SEQ_W-1:0] end_dist = nak_seq + {{(SEQ_W - LEN_W) {1'b0}}, nak_len} + 1'b1 - seq_ack;

  // the bits of the 8 numbers from a, and a in the cycle before
  reg [STEP-1:0] ahead;
  integer index;
  always @(*) begin
    for (index = 0; index < STEP; index = index + 1) begin
      ahead[index] = dut.bitmap_reg[seq_ack[7:0]+index[7:0]];
    end
  end

  reg             last_live = 1'b0;
  reg [SEQ_W-1:0] last_ack;
  reg [ STEP-1:0] last_ahead;
  always @(posedge clk) begin
    last_live  <= rst_n && !flush;
    last_ack   <= seq_ack;
    last_ahead <= ahead;
  end
  wire [SEQ_W-1:0] ack_step = seq_ack - last_ack;

  // one tracked number, chosen by the solver at the start, and whether it
  // has been written since a last passed it
  reg [SEQ_W-1:0] track_seq;
  reg track_seen = 1'b0;
  wire [SEQ_W-1:0] track_dist = track_seq - last_ack;
  wire track_passed = last_live && track_dist < ack_step;
  wire [SEQ_W-1:0] track_ahead = track_seq - seq_ack;

  always @(posedge clk) begin
    track_seq <= track_seq;
    if (!rst_n || flush) track_seen <= 1'b0;
    else if (rx_write && rx_seq == track_seq) track_seen <= 1'b1;
    else if (track_passed) track_seen <= 1'b0;
  end

  // The tracked number's bit stands for any bit: it is never set outside [a, n).
  wire [7:0] track_index = track_seq[7:0];
  wire [7:0] track_bit_dist = track_index - seq_ack[7:0];
  wire stray = dut.bitmap_reg[track_index] && {2'b00, track_bit_dist} >= unseen_dist;

  always @(*) begin
    if (started && rst_n) begin
      // a moves by at most 8, and only over set bits and written numbers
      if (last_live) begin
        assert (ack_step <= STEP);
        assert ((last_ahead & ((1 << ack_step) - 1)) == ((1 << ack_step) - 1));
      end
      if (track_passed) assert (track_seen);

      // window, bits and the pending NAK range inside [a, n]
      assert (unseen_dist <= WINDOW);
      assert (!stray);
      if (nak_valid) begin
        assert (start_dist <= unseen_dist && end_dist <= unseen_dist + 1'b1);
        assert (end_dist > start_dist && end_dist <= WINDOW);
      end

      // a write is new, and a number is never both new and duplicate
      assert (!(seq_new && seq_dup));

      // the tracked number's bit is set exactly while it is written and ahead of a
      assert ((track_seen && !track_passed) == (dut.bitmap_reg[track_index] && track_ahead < WINDOW));
    end
  end

  // reachability
  always @(*) begin
    if (started && rst_n) begin
      cover (track_passed && ack_step == STEP);
      cover (nak_valid && end_dist == unseen_dist + 1'b1 && start_dist == 0 && unseen_dist > 2);
      cover (ev_nak_timeout && nak_valid);
      cover (nak_valid && rx_write && !tx_nak_sent && rx_seq - seq_ack > unseen_dist);
    end
  end

endmodule
