// Assertions on the Olivares-RPL replay buffer and scheduler

`include "olv_rpl_defs.vh"

module olv_rpl_replay_checker #(
    parameter REPLAY_DEPTH = 128
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          flush,
    input logic                          rx_hdr_ok,
    input logic                          tx_data_load,
    input logic [     `OLV_RPL_VC_W-1:0] tx_data_vc,
    input logic [   `OLV_RPL_SLOT_W-1:0] tx_data_slot,
    input logic [`OLV_RPL_PAYLOAD_W-1:0] tx_data_payload,
    input logic                          rp_take,
    input logic [    `OLV_RPL_SEQ_W-1:0] next_seq,
    input logic                          window_open,
    input logic                          replay_busy,
    input logic                          replay_empty,
    input logic                          rp_valid,
    input logic [    `OLV_RPL_SEQ_W-1:0] rp_seq,
    input logic [     `OLV_RPL_VC_W-1:0] rp_vc,
    input logic [   `OLV_RPL_SLOT_W-1:0] rp_slot,
    input logic [`OLV_RPL_PAYLOAD_W-1:0] rp_payload,
    input logic                          ll_retrain_req,
    input logic                          retrain_blocked,
    input logic                          ev_replay,
    input logic                          ev_replay_timer,
    input logic                          ev_ack_err,
    input logic                          read_en,
    input logic                          run_reg,
    input logic                          run_live,
    input logic                          nak_take,
    input logic                          read_acked,
    input logic [    `OLV_RPL_SEQ_W-1:0] oldest_reg,
    input logic [    `OLV_RPL_SEQ_W-1:0] count_reg,
    input logic [    `OLV_RPL_SEQ_W-1:0] ptr_reg,
    input logic [    `OLV_RPL_SEQ_W-1:0] end_reg
);

  localparam int SEQ_W = `OLV_RPL_SEQ_W;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [SEQ_W-1:0] used;
  logic [SEQ_W-1:0] ptr_offset;
  logic [SEQ_W-1:0] end_offset;

  assign used = next_seq - oldest_reg;
  assign ptr_offset = ptr_reg - oldest_reg;
  assign end_offset = end_reg - oldest_reg;

  // Requested since the acknowledgement last advanced, kept here apart from
  // the design's own flag.
  logic requested;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || oldest_reg != $past(oldest_reg)) begin
      requested <= ll_retrain_req;
    end else if (ll_retrain_req) begin
      requested <= 1'b1;
    end
  end

  // Entries written, by sequence number modulo REPLAY_DEPTH, with the
  // number each was written for.
  localparam int ADDR_W = $clog2(REPLAY_DEPTH);
  localparam int ENTRY_W = `OLV_RPL_PAYLOAD_W + `OLV_RPL_VC_W + `OLV_RPL_SLOT_W;

  logic [ENTRY_W-1:0] written[REPLAY_DEPTH];
  logic [SEQ_W-1:0] written_seq[REPLAY_DEPTH];
  // The RAM is not reset, so the flags start clear from the declaration.
  /* verilator lint_off PROCASSINIT */
  logic [REPLAY_DEPTH-1:0] written_any = '0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (tx_data_load) begin
      written[next_seq[ADDR_W-1:0]] <= {tx_data_slot, tx_data_vc, tx_data_payload};
      written_seq[next_seq[ADDR_W-1:0]] <= next_seq;
      written_any[next_seq[ADDR_W-1:0]] <= 1'b1;
    end
  end

  // the replay flit presented is the entry stored for its number
  a_rp_entry :
  assert property (rp_valid |-> written_any[rp_seq[ADDR_W-1:0]] &&
      written_seq[rp_seq[ADDR_W-1:0]] == rp_seq &&
      {rp_slot, rp_vc, rp_payload} == written[rp_seq[ADDR_W-1:0]]);

  // one-port RAM
  a_ram_one_port :
  assert property (!(tx_data_load && read_en));

  a_write_not_busy :
  assert property (tx_data_load |-> !replay_busy);

  a_read_busy :
  assert property (read_en |-> replay_busy);

  // window
  a_count :
  assert property (count_reg == used);

  a_count_max :
  assert property (used <= REPLAY_DEPTH);

  a_window_open :
  assert property (window_open == (used < REPLAY_DEPTH));

  a_window_write :
  assert property (tx_data_load |-> window_open);

  a_empty :
  assert property (replay_empty == (used == 0));

  // the run stays inside [oldest, next]
  a_run_inside :
  assert property (run_reg |-> ptr_offset < end_offset && end_offset <= used);

  a_run_busy :
  assert property (run_reg |-> replay_busy);

  // presented flit
  a_rp_hold :
  assert property (rp_valid && !rp_take && !flush |=> rp_valid && $stable(
      rp_seq
  ) && $stable(
      rp_vc
  ) && $stable(
      rp_slot
  ) && $stable(
      rp_payload
  ));

  a_rp_busy :
  assert property (rp_valid |-> replay_busy);

  a_take_presented :
  assert property (rp_take |-> rp_valid);

  // timer and events
  a_timer_idle :
  assert property (ev_replay_timer |-> !replay_busy && !replay_empty && ev_replay);

  a_ack_err :
  assert property (ev_ack_err |-> rx_hdr_ok);

  a_flush_clears :
  assert property (flush |=> replay_empty && !replay_busy && next_seq == 0 && !retrain_blocked);

  // retraining
  a_retrain_pulse :
  assert property (ll_retrain_req |=> !ll_retrain_req);

  a_retrain_once :
  assert property (ll_retrain_req |-> !requested);

  a_retrain_blocked :
  assert property (ll_retrain_req |-> retrain_blocked);

  c_merge :
  cover property (nak_take && run_live);

  c_timer :
  cover property (ev_replay_timer);

  c_retrain :
  cover property (ll_retrain_req);

  c_skip_acked :
  cover property (read_acked);

  c_window_full :
  cover property (!window_open);

endmodule

bind olv_rpl_replay olv_rpl_replay_checker #(
    .REPLAY_DEPTH(REPLAY_DEPTH)
) u_replay_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .flush          (flush),
    .rx_hdr_ok      (rx_hdr_ok),
    .tx_data_load   (tx_data_load),
    .tx_data_vc     (tx_data_vc),
    .tx_data_slot   (tx_data_slot),
    .tx_data_payload(tx_data_payload),
    .rp_take        (rp_take),
    .next_seq       (next_seq),
    .window_open    (window_open),
    .replay_busy    (replay_busy),
    .replay_empty   (replay_empty),
    .rp_valid       (rp_valid),
    .rp_seq         (rp_seq),
    .rp_vc          (rp_vc),
    .rp_slot        (rp_slot),
    .rp_payload     (rp_payload),
    .ll_retrain_req (ll_retrain_req),
    .retrain_blocked(retrain_blocked),
    .ev_replay      (ev_replay),
    .ev_replay_timer(ev_replay_timer),
    .ev_ack_err     (ev_ack_err),
    .read_en        (read_en),
    .run_reg        (run_reg),
    .run_live       (run_live),
    .nak_take       (nak_take),
    .read_acked     (read_acked),
    .oldest_reg     (oldest_reg),
    .count_reg      (count_reg),
    .ptr_reg        (ptr_reg),
    .end_reg        (end_reg)
);
