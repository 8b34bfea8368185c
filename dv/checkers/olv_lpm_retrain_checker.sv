// Assertions on the retraining state machine

`include "olv_lpm_defs.vh"

module olv_lpm_retrain_checker #(
    parameter HAS_L0S = 1,
    parameter HAS_X2  = 1
) (
    input logic clk,
    input logic rst_n,

    input logic [15:0] cfg_lock_timeout,
    input logic [15:0] cfg_cfg_timeout,
    input logic [ 3:0] cfg_cfg_count,

    input logic [2:0] link_state,
    input logic       train_start,
    input logic       train_busy,
    input logic       train_done,
    input logic       train_fail,
    input logic       peer_l0s_cap,
    input logic       peer_x2_cap,

    input logic [`OLV_NUM_LANES-1:0] rx_lane_train,

    input logic                  rx_msg_valid,
    input logic [`OLV_MSG_W-1:0] rx_msg,
    input logic                  rx_data_slot,

    input logic       dsk_train_req,
    input logic [1:0] dsk_train_width,
    input logic       dsk_done,
    input logic       dsk_fit,

    input logic                  train_req,
    input logic [`OLV_MSG_W-1:0] train_msg,
    input logic                  train_grant,

    input logic       tx_width_load,
    input logic [1:0] tx_width_value
);

  // The initial value is deliberate: a run from a random start state must
  // not see a reset that never happened.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire  off = !rst_n || !reset_seen;

  wire  unused_msg_bits = ^{rx_msg[`OLV_MSG_W-1:19], rx_msg[16], rx_msg[`OLV_F_SLOT]};

  // our own epoch, 0 after reset and toggled at every entry
  logic epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch <= 1'b0;
    end else if (train_start) begin
      epoch <= !epoch;
    end
  end

  // only a CFG that echoes the current epoch counts
  wire rx_cfg_any = rx_msg_valid && rx_msg[`OLV_F_TYPE] == `OLV_BT_CFG;
  wire rx_cfg = rx_cfg_any && rx_msg[`OLV_F_CFG_ECHO] == epoch;
  wire rx_cfg_bad = rx_cfg && (rx_msg[`OLV_F_WIDTH] == `OLV_WIDTH_NONE ||
                               (HAS_X2 == 0 && rx_msg[`OLV_F_WIDTH] == `OLV_WIDTH_X2));
  wire sent_cfg = train_req && train_grant && train_msg[`OLV_F_TYPE] == `OLV_BT_CFG;
  wire sent_train = train_req && train_grant && train_msg[`OLV_F_TYPE] == `OLV_BT_TRAIN;
  wire disabled = link_state == `OLV_LINK_DISABLED;
  wire sent_acked_cfg = sent_cfg && train_msg[`OLV_F_CFG_ACK];

  // what has happened since the entry, kept here from the ports alone
  logic peer_cfg_seen;
  logic ack_seen;
  logic [1:0] peer_width;
  logic peer_l0s;
  logic peer_x2;
  logic [4:0] acked_sent;
  logic found;
  logic idle_ack_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || train_start) begin
      peer_cfg_seen <= 1'b0;
      ack_seen <= 1'b0;
      acked_sent <= 0;
      found <= 1'b0;
      idle_ack_seen <= 1'b0;
    end else begin
      if (train_busy && found && rx_cfg && !rx_cfg_bad) begin
        peer_cfg_seen <= 1'b1;
        peer_width <= rx_msg[`OLV_F_WIDTH];
        peer_l0s <= rx_msg[`OLV_F_CFG_CAP_L0S];
        peer_x2 <= rx_msg[`OLV_F_CFG_CAP_X2];
      end
      if (train_busy && found && rx_cfg && rx_msg[`OLV_F_CFG_ACK]) begin
        ack_seen <= 1'b1;
      end
      if (train_busy && peer_cfg_seen &&
          (rx_data_slot || (rx_msg_valid && rx_msg[`OLV_F_TYPE] == `OLV_BT_IDLE))) begin
        idle_ack_seen <= 1'b1;
      end
      if (sent_acked_cfg && acked_sent != 5'd31) begin
        acked_sent <= acked_sent + 1;
      end
      if (train_busy && dsk_done && dsk_fit) begin
        found <= 1'b1;
      end
    end
  end

  // busy from start to done or fail
  busy_after_start :
  assert property (@(posedge clk) disable iff (off) train_start |=> train_busy);

  busy_rises_on_start :
  assert property (@(posedge clk) disable iff (off) $rose(train_busy) |-> $past(train_start));

  busy_falls_with_result :
  assert property (@(posedge clk) disable iff (off) $fell(
      train_busy
  ) && !$past(
      train_start
  ) && !$past(
      disabled
  ) |-> train_done || train_fail);

  // clearing ENABLE stops the unit in the next cycle, without a result
  stop_on_disable :
  assert property (@(posedge clk) disable iff (off)
      disabled && !train_start |=> !train_busy && !train_done && !train_fail);

  // epochs in the outgoing blocks
  train_epoch_sent :
  assert property (@(posedge clk) disable iff (off) sent_train && !$past(
      train_start
  ) |-> train_msg[`OLV_F_TRAIN_EPOCH] == epoch);

  cfg_epoch_sent :
  assert property (@(posedge clk) disable iff (off)
      sent_cfg |-> train_msg[`OLV_F_CFG_EPOCH] == epoch);

  results_exclusive :
  assert property (@(posedge clk) disable iff (off) !(train_done && train_fail));

  result_ends_busy :
  assert property (@(posedge clk) disable iff (off)
      train_done || train_fail |-> !train_busy && $past(
      train_busy
  ));

  // transmit width loads
  x8_at_start :
  assert property (@(posedge clk) disable iff (off)
      train_start |=> tx_width_load && tx_width_value == `OLV_WIDTH_X8);

  load_with_done :
  assert property (@(posedge clk) disable iff (off)
      train_done |-> tx_width_load && tx_width_value == peer_width);

  load_only_then :
  assert property (@(posedge clk) disable iff (off) tx_width_load |-> train_done || $past(
      train_start
  ));

  // configuration exit
  done_after_found :
  assert property (@(posedge clk) disable iff (off) train_done |-> found);

  done_after_peer_cfg :
  assert property (@(posedge clk) disable iff (off) train_done |-> peer_cfg_seen);

  done_after_acked_cfgs :
  assert property (@(posedge clk) disable iff (off)
      train_done |-> acked_sent >= {1'b0, cfg_cfg_count} && acked_sent != 0);

  done_after_peer_ack :
  assert property (@(posedge clk) disable iff (off) train_done |-> ack_seen || idle_ack_seen);

  ack_after_peer_cfg :
  assert property (@(posedge clk) disable iff (off)
      sent_cfg && train_msg[`OLV_F_CFG_ACK] |-> peer_cfg_seen);

  ack_from_first_cfg_after_peer :
  assert property (@(posedge clk) disable iff (off)
      sent_cfg && peer_cfg_seen |-> train_msg[`OLV_F_CFG_ACK]);

  bad_cfg_fails :
  assert property (@(posedge clk) disable iff (off)
      train_busy && found && rx_cfg_bad && !train_start && !disabled |=> train_fail);

  caps_from_cfg :
  assert property (@(posedge clk) disable iff (off)
      train_done |-> peer_l0s_cap == peer_l0s && peer_x2_cap == peer_x2);

  // outgoing blocks
  request_while_busy :
  assert property (@(posedge clk) disable iff (off) train_req == ((train_busy && !$past(
      train_start
  )) || train_fail));

  msg_held :
  assert property (@(posedge clk) disable iff (off)
      train_req && !train_grant ##1 train_req |-> $stable(
      train_msg
  ));

  msg_types :
  assert property (@(posedge clk) disable iff (off)
      train_req |-> train_msg[`OLV_F_TYPE] inside {`OLV_BT_TRAIN, `OLV_BT_CFG});

  train_status_after_found :
  assert property (@(posedge clk) disable iff (off)
      train_req && train_msg[`OLV_F_TYPE] == `OLV_BT_TRAIN &&
      train_msg[`OLV_F_TRAIN_FOUND] != `OLV_WIDTH_NONE |-> found);

  cfg_fields :
  assert property (@(posedge clk) disable iff (off)
      train_req && train_msg[`OLV_F_TYPE] == `OLV_BT_CFG |->
      train_msg[`OLV_F_CFG_CAP_L0S] == (HAS_L0S != 0) &&
      train_msg[`OLV_F_CFG_CAP_X2] == (HAS_X2 != 0) &&
      train_msg[`OLV_F_WIDTH] != `OLV_WIDTH_NONE && found);

  // deskew requests
  dsk_only_busy :
  assert property (@(posedge clk) disable iff (off) dsk_train_req |-> train_busy);

  dsk_widths :
  assert property (@(posedge clk) disable iff (off)
      dsk_train_req |-> dsk_train_width == `OLV_WIDTH_X8 || dsk_train_width == `OLV_WIDTH_X4 ||
      (HAS_X2 != 0 && dsk_train_width == `OLV_WIDTH_X2));

  // Training bound of the interface specification (Timeouts, Bounds), from
  // the cycle the link state becomes TRAINING (train_start) to the cycle it
  // becomes L0 or LINK_DOWN, which is the cycle after the result pulse.
  localparam int SEARCH_TRIES = (HAS_X2 != 0) ? 3 : 2;
  localparam int TRAIN_SLACK = 16;
  logic [31:0] entry_cycles;
  logic [31:0] train_bound;

  always_ff @(posedge clk) begin
    if (!rst_n || train_start) begin
      entry_cycles <= 1;
    end else if (train_busy) begin
      entry_cycles <= entry_cycles + 1;
    end
    if (train_start) begin
      train_bound <= (SEARCH_TRIES + 3) * 32'(cfg_lock_timeout) + 32'(cfg_cfg_timeout) +
                     TRAIN_SLACK;
    end
  end

  training_bounded :
  assert property (@(posedge clk) disable iff (off)
      train_busy || train_done || train_fail |-> entry_cycles + 1 <= train_bound);

  // coverage
  c_done :
  cover property (@(posedge clk) disable iff (off) train_done);
  c_fail :
  cover property (@(posedge clk) disable iff (off) train_fail);
  c_x4 :
  cover property (@(posedge clk) disable iff (off)
      dsk_train_req && dsk_train_width == `OLV_WIDTH_X4);
  c_x2 :
  cover property (@(posedge clk) disable iff (off)
      dsk_train_req && dsk_train_width == `OLV_WIDTH_X2);
  c_misfit :
  cover property (@(posedge clk) disable iff (off) train_busy && dsk_done && !dsk_fit);
  c_idle_ack :
  cover property (@(posedge clk) disable iff (off) train_done && !ack_seen);

endmodule

bind olv_lpm_retrain olv_lpm_retrain_checker #(
    .HAS_L0S(HAS_L0S),
    .HAS_X2 (HAS_X2)
) u_retrain_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_lock_timeout(cfg_lock_timeout),
    .cfg_cfg_timeout (cfg_cfg_timeout),
    .cfg_cfg_count   (cfg_cfg_count),
    .link_state      (link_state),
    .train_start     (train_start),
    .train_busy      (train_busy),
    .train_done      (train_done),
    .train_fail      (train_fail),
    .peer_l0s_cap    (peer_l0s_cap),
    .peer_x2_cap     (peer_x2_cap),
    .rx_lane_train   (rx_lane_train),
    .rx_msg_valid    (rx_msg_valid),
    .rx_msg          (rx_msg),
    .rx_data_slot    (rx_data_slot),
    .dsk_train_req   (dsk_train_req),
    .dsk_train_width (dsk_train_width),
    .dsk_done        (dsk_done),
    .dsk_fit         (dsk_fit),
    .train_req       (train_req),
    .train_msg       (train_msg),
    .train_grant     (train_grant),
    .tx_width_load   (tx_width_load),
    .tx_width_value  (tx_width_value)
);
