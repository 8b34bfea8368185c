// Assertions on the transmit steering and control block injector

`include "olv_lpm_defs.vh"

module olv_lpm_tx_checker #(
    parameter LANE_W = 320,
    parameter HAS_X2 = 1
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               s_tx_valid,
    input logic                               s_tx_ready,
    input logic [  `OLV_NUM_LANES*LANE_W-1:0] s_tx_data,
    input logic [  `OLV_NUM_LANES*LANE_W-1:0] phy_tx_data,
    input logic [         `OLV_NUM_LANES-1:0] phy_tx_ctrl,
    input logic [         `OLV_NUM_LANES-1:0] phy_tx_eidle,
    input logic [       2*`OLV_NUM_LANES-1:0] phy_tx_pstate,
    input logic                               cfg_enable,
    input logic                               tx_flit_en,
    input logic                               tx_ctrl_en,
    input logic [         `OLV_NUM_LANES-1:0] tx_lane_on,
    input logic [         `OLV_NUM_LANES-1:0] tx_train_lanes,
    input logic                               tx_width_load,
    input logic [                        1:0] tx_width_value,
    input logic [           `OLV_NUM_SRC-1:0] src_req,
    input logic [`OLV_NUM_SRC*`OLV_MSG_W-1:0] src_msg,
    input logic [           `OLV_NUM_SRC-1:0] src_grant,
    input logic [                        1:0] tx_width,
    input logic                               tx_flit_busy,
    input logic                               tx_req_pending,
    input logic [                        2:0] slot_reg
);

  localparam int NUM_LANES = `OLV_NUM_LANES;
  localparam int NUM_SRC = `OLV_NUM_SRC;
  localparam int MSG_W = `OLV_MSG_W;

  function automatic logic [7:0] crc_of(input logic [MSG_W-1:0] msg);
    logic [7:0] crc;
    logic       feedback;
    crc = `OLV_CRC_INIT;
    for (int bit_index = MSG_W - 1; bit_index >= 0; bit_index--) begin
      feedback = crc[7] ^ msg[bit_index];
      crc = {crc[6:0], 1'b0} ^ (feedback ? `OLV_CRC_POLY : 8'h00);
    end
    return crc;
  endfunction

  function automatic int lanes_of(input logic [1:0] width);
    case (width)
      `OLV_WIDTH_X8: return 8;
      `OLV_WIDTH_X4: return 4;
      `OLV_WIDTH_X2: return 2;
      default: return 0;
    endcase
  endfunction

  // decoded state
  logic [NUM_LANES-1:0] active;
  logic [NUM_LANES-1:0] lane_p0;
  logic [    MSG_W-1:0] granted_msg;
  logic                 grant_any;
  logic                 data_on_lane0;
  logic                 lanes_up;
  int                   active_count;

  always_comb begin
    active_count = lanes_of(tx_width);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      active[lane]  = (lane < active_count);
      lane_p0[lane] = (phy_tx_pstate[2*lane+:2] == `OLV_PS_P0);
    end
    granted_msg = '0;
    for (int source = 0; source < NUM_SRC; source++) begin
      if (src_grant[source]) begin
        granted_msg = src_msg[source*MSG_W+:MSG_W];
      end
    end
    grant_any = |src_grant;
    data_on_lane0 = !phy_tx_ctrl[0];
    lanes_up = ((lane_p0 & tx_lane_on) | ~active) == '1;
  end

  // last-cycle copies
  logic       last_valid;
  logic [2:0] last_slot;
  logic [1:0] last_width;
  logic       last_marker_grant;
  logic [1:0] last_marker_width;

  always_ff @(posedge clk) begin
    last_valid        <= rst_n;
    last_slot         <= slot_reg;
    last_width        <= tx_width;
    last_marker_grant <= src_grant[`OLV_SRC_MARKER];
    last_marker_width <= src_msg[`OLV_SRC_MARKER*MSG_W+11+:2];
  end

  // flit progress, counted here independently of the design
  int         chunk_slot;
  logic       load_seen;
  logic [1:0] load_value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunk_slot <= 0;
      load_seen  <= 1'b0;
    end else begin
      if (s_tx_valid && s_tx_ready) begin
        chunk_slot <= 0;
      end else if (data_on_lane0 && (active_count != 0)) begin
        chunk_slot <= chunk_slot + 1;
      end else begin
        chunk_slot <= 0;
      end
      // a load is applied by the first cycle without a flit in progress
      if (tx_width_load) begin
        load_seen  <= 1'b1;
        load_value <= tx_width_value;
      end else if (!tx_flit_busy) begin
        load_seen <= 1'b0;
      end
    end
  end

  // link-layer handshake
  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tx_valid && !s_tx_ready |=> s_tx_valid && $stable(
      s_tx_data
  ));

  a_ready_not_ctrl :
  assert property (@(posedge clk) disable iff (!rst_n) s_tx_ready |-> !grant_any);

  a_ready_takes_data :
  assert property (@(posedge clk) disable iff (!rst_n) s_tx_ready && s_tx_valid |-> data_on_lane0);

  a_ready_single_slot_x8 :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tx_ready && !tx_flit_busy |-> tx_width == `OLV_WIDTH_X8);

  a_ready_last_chunk :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tx_ready && s_tx_valid && active_count != 0 |->
      chunk_slot == (NUM_LANES / active_count) - 1);

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_tx_ready);

  a_ready_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_enable |-> !s_tx_ready);

  a_eidle_in_reset :
  assert property (@(posedge clk) !rst_n |-> phy_tx_eidle == '1);

  // flit boundaries
  a_flit_continues :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_flit_busy && cfg_enable && lanes_up |-> data_on_lane0);

  a_flit_abandoned :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_flit_busy && !(cfg_enable && lanes_up) |-> !data_on_lane0 && !s_tx_ready ##1 !tx_flit_busy);

  a_flit_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_on_lane0 && !(s_tx_valid && s_tx_ready) |=> tx_flit_busy);

  a_flit_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_on_lane0 && !tx_flit_busy |-> cfg_enable && tx_flit_en && s_tx_valid && lanes_up);

  a_grant_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) grant_any |-> !tx_flit_busy);

  a_ctrl_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_flit_busy && cfg_enable && lanes_up |-> (phy_tx_ctrl & active) == '0);

  a_data_lanes_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phy_tx_ctrl & active) == '0 || (phy_tx_ctrl & active) == active);

  if (HAS_X2 == 0) begin : g_no_x2
    a_x2_built :
    assert property (@(posedge clk) disable iff (!rst_n) tx_width != `OLV_WIDTH_X2);
  end
  // injector grants
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(src_grant));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (src_grant & ~src_req) == '0);

  a_grant_ctrl_en :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_any && !src_grant[`OLV_SRC_PREQ] |-> tx_ctrl_en);

  a_grant_priority :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_any |-> ((src_grant - 1'b1) & src_req &
      (tx_ctrl_en ? {NUM_SRC{1'b1}} : (1 << `OLV_SRC_PREQ))) == '0);

  a_grant_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tx_flit_busy && (src_req & (tx_ctrl_en ? {NUM_SRC{1'b1}} : (1 << `OLV_SRC_PREQ))) != '0
      |-> grant_any);

  a_req_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_req_pending == (src_req[`OLV_SRC_MARKER] || src_req[`OLV_SRC_WRESP] ||
      src_req[`OLV_SRC_PRESP] || src_req[`OLV_SRC_WREQ]));

  // slot counter
  a_slot_counts :
  assert property (@(posedge clk) disable iff (!rst_n) last_valid |-> slot_reg == last_slot + 3'd1);

  a_slot_reset :
  assert property (@(posedge clk) !last_valid && rst_n |-> slot_reg == 3'd0);

  // width changes
  a_width_change_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_valid && tx_width != last_width |-> last_marker_grant || load_seen);

  a_load_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_seen && !tx_flit_busy |-> tx_width == load_value);
  a_marker_width :
  assert property (@(posedge clk) disable iff (!rst_n)
      src_grant[`OLV_SRC_MARKER] && !tx_width_load && !load_seen |=> tx_width == last_marker_width);

  a_width_not_in_flit :
  assert property (@(posedge clk) disable iff (!rst_n) tx_flit_busy |-> $stable(tx_width));

  // lanes
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic [LANE_W-1:0] word;
    logic [MSG_W-1:0] message;
    logic [MSG_W-1:0] expected;
    logic [LANE_W-1:0] chunk;
    logic numbered;
    logic sends;

    always_comb begin
      word = phy_tx_data[lane*LANE_W+:LANE_W];
      message = word[MSG_W-1:0];
      sends = !phy_tx_eidle[lane];
      numbered = 1'b0;
      if (grant_any && (active[lane] || (src_grant[`OLV_SRC_MARKER] && tx_train_lanes[lane]))) begin
        expected = granted_msg;
        numbered = (granted_msg[`OLV_F_TYPE] == `OLV_BT_TRAIN) ||
            (granted_msg[`OLV_F_TYPE] == `OLV_BT_FTS);
      end else if (tx_train_lanes[lane] && !active[lane]) begin
        expected = '0;
        expected[`OLV_F_TYPE] = `OLV_BT_TRAIN;
        numbered = 1'b1;
      end else begin
        expected = '0;
        expected[`OLV_F_TYPE] = `OLV_BT_IDLE;
      end
      expected[`OLV_F_SLOT] = slot_reg;
      if (numbered) begin
        expected[`OLV_F_LANE] = 3'(lane);
      end
      chunk = '0;
      if (lane < active_count) begin
        chunk = s_tx_data[(lane+active_count*chunk_slot)*LANE_W+:LANE_W];
      end
    end

    a_word_needs_p0 :
    assert property (@(posedge clk) disable iff (!rst_n)
        sends |-> tx_lane_on[lane] && lane_p0[lane]);

    a_eidle_when_down :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_lane_on[lane] && lane_p0[lane] |-> sends);

    a_inactive_ctrl :
    assert property (@(posedge clk) disable iff (!rst_n) !active[lane] |-> phy_tx_ctrl[lane]);

    a_block_crc :
    assert property (@(posedge clk) disable iff (!rst_n)
        sends && phy_tx_ctrl[lane] |-> word[`OLV_F_CRC] == crc_of(
        message
    ));

    a_block_message :
    assert property (@(posedge clk) disable iff (!rst_n)
        sends && phy_tx_ctrl[lane] |-> message == expected);

    a_chunk :
    assert property (@(posedge clk) disable iff (!rst_n)
        sends && !phy_tx_ctrl[lane] |-> word == chunk);
  end

endmodule

bind olv_lpm_tx olv_lpm_tx_checker #(
    .LANE_W(LANE_W),
    .HAS_X2(HAS_X2)
) u_tx_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_tx_valid    (s_tx_valid),
    .s_tx_ready    (s_tx_ready),
    .s_tx_data     (s_tx_data),
    .phy_tx_data   (phy_tx_data),
    .phy_tx_ctrl   (phy_tx_ctrl),
    .phy_tx_eidle  (phy_tx_eidle),
    .phy_tx_pstate (phy_tx_pstate),
    .cfg_enable    (cfg_enable),
    .tx_flit_en    (tx_flit_en),
    .tx_ctrl_en    (tx_ctrl_en),
    .tx_lane_on    (tx_lane_on),
    .tx_train_lanes(tx_train_lanes),
    .tx_width_load (tx_width_load),
    .tx_width_value(tx_width_value),
    .src_req       (src_req),
    .src_msg       (src_msg),
    .src_grant     (src_grant),
    .tx_width      (tx_width),
    .tx_flit_busy  (tx_flit_busy),
    .tx_req_pending(tx_req_pending),
    .slot_reg      (slot_reg)
);

// Transmit flit flow against a slot count kept here: every accepted flit
// leaves once as its chunks in order, with no control slot inside it. A flit
// that stops short is abandoned and counted again from its first slot. The
// formal proof tx_steering states the same properties.
module olv_lpm_tx_flow_checker #(
    parameter LANE_W = 320
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             s_tx_valid,
    input logic                             s_tx_ready,
    input logic [`OLV_NUM_LANES*LANE_W-1:0] s_tx_data,
    input logic [`OLV_NUM_LANES*LANE_W-1:0] phy_tx_data,
    input logic [       `OLV_NUM_LANES-1:0] phy_tx_ctrl,
    input logic [       `OLV_NUM_LANES-1:0] phy_tx_eidle,
    input logic [     2*`OLV_NUM_LANES-1:0] phy_tx_pstate,
    input logic                             cfg_enable,
    input logic [       `OLV_NUM_LANES-1:0] tx_lane_on,
    input logic [         `OLV_NUM_SRC-1:0] src_grant,
    input logic [                      1:0] tx_width,
    input logic                             tx_flit_busy
);

  localparam int NUM_LANES = `OLV_NUM_LANES;

  logic [NUM_LANES-1:0] active;
  logic [NUM_LANES-1:0] lane_p0;
  int                   lanes;
  logic [          2:0] last_slot;
  logic                 data_slot;
  logic                 lanes_up;
  logic                 accepted;

  always_comb begin
    case (tx_width)
      `OLV_WIDTH_X8: lanes = 8;
      `OLV_WIDTH_X4: lanes = 4;
      `OLV_WIDTH_X2: lanes = 2;
      default:       lanes = 0;
    endcase
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      active[lane]  = (lane < lanes);
      lane_p0[lane] = (phy_tx_pstate[2*lane+:2] == `OLV_PS_P0);
    end
    last_slot = (lanes == 8) ? 3'd0 : (lanes == 4) ? 3'd1 : 3'd3;
    data_slot = (lanes != 0) && !phy_tx_ctrl[0];
    lanes_up  = (tx_lane_on & lane_p0 & ~phy_tx_eidle & active) == active;
    accepted  = s_tx_valid && s_tx_ready;
  end

  // slots of the flit in progress sent on lanes in P0
  logic [2:0] slot_count;
  logic [1:0] flit_width;

  always_ff @(posedge clk) begin
    if (!rst_n || accepted || !(data_slot && lanes_up)) begin
      slot_count <= 3'd0;
    end else begin
      slot_count <= slot_count + 3'd1;
      if (slot_count == 3'd0) begin
        flit_width <= tx_width;
      end
    end
  end

  // what the power controller and the PHY promise during a flit
  a_flit_lanes_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_flit_busy |-> ((tx_lane_on & lane_p0 & active) == active));

  // a data slot carries a presented flit, and a flit has no gaps
  a_data_presented :
  assert property (@(posedge clk) disable iff (!rst_n) data_slot |-> s_tx_valid);

  a_flit_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_count != 3'd0 && cfg_enable && lanes_up |-> data_slot && tx_width == flit_width);

  a_slot_in_flit :
  assert property (@(posedge clk) disable iff (!rst_n) slot_count <= last_slot);

  // ready exactly with the last chunk
  a_ready_with_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      accepted |-> data_slot && slot_count == last_slot);

  a_last_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_slot && slot_count == last_slot |-> s_tx_ready);

  // ready only once every earlier chunk went out on lanes in P0
  a_ready_after_chunks :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tx_ready |-> cfg_enable && lanes_up && slot_count == last_slot);

  // no control block inside a flit
  a_no_grant_in_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      src_grant != '0 |-> slot_count == 3'd0 && !data_slot);

  // chunks in order on the active lanes, nothing on a lane out of P0
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic [LANE_W-1:0] chunk;

    always_comb begin
      chunk = '0;
      if (lane < lanes) begin
        chunk = s_tx_data[((int'(slot_count) * lanes + lane) % NUM_LANES)*LANE_W+:LANE_W];
      end
    end

    a_chunk_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        data_slot && active[lane] |->
        !phy_tx_ctrl[lane] && !phy_tx_eidle[lane] && phy_tx_data[lane*LANE_W+:LANE_W] == chunk);

    a_data_on_active :
    assert property (@(posedge clk) disable iff (!rst_n)
        !phy_tx_ctrl[lane] |-> active[lane] && data_slot);

    a_word_in_p0 :
    assert property (@(posedge clk) disable iff (!rst_n)
        !phy_tx_eidle[lane] |-> tx_lane_on[lane] && lane_p0[lane]);
  end

  c_x2_flit :
  cover property (@(posedge clk) disable iff (!rst_n) accepted && lanes == 2);

endmodule

bind olv_lpm_tx olv_lpm_tx_flow_checker #(
    .LANE_W(LANE_W)
) u_tx_flow_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_tx_valid   (s_tx_valid),
    .s_tx_ready   (s_tx_ready),
    .s_tx_data    (s_tx_data),
    .phy_tx_data  (phy_tx_data),
    .phy_tx_ctrl  (phy_tx_ctrl),
    .phy_tx_eidle (phy_tx_eidle),
    .phy_tx_pstate(phy_tx_pstate),
    .cfg_enable   (cfg_enable),
    .tx_lane_on   (tx_lane_on),
    .src_grant    (src_grant),
    .tx_width     (tx_width),
    .tx_flit_busy (tx_flit_busy)
);
