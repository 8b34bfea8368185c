// Transmit steering and control block injector

`include "olv_lpm_defs.vh"

// The held transmit flit is steered onto the active lanes one slot at a time,
// with a phase counter picking the chunks, so every lane word is combinational
// from s_tx_data and a few flops and the PHY registers it. Between flits the
// injector grants one control source per slot and replaces the low 40 bits of
// each lane with its block, filling in the slot counter, the lane number of
// TRAIN and FTS, and the CRC. Lanes outside the active set carry TRAIN while
// they are woken for an upshift, and IDLE otherwise.

module olv_lpm_tx #(
    parameter LANE_W = 320,
    parameter HAS_X2 = 1
) (
    input wire clk,
    input wire rst_n,

    // link layer
    input  wire                             s_tx_valid,
    output wire                             s_tx_ready,
    input  wire [`OLV_NUM_LANES*LANE_W-1:0] s_tx_data,

    // PHY
    output wire [`OLV_NUM_LANES*LANE_W-1:0] phy_tx_data,
    output wire [       `OLV_NUM_LANES-1:0] phy_tx_ctrl,
    output wire [       `OLV_NUM_LANES-1:0] phy_tx_eidle,
    input  wire [     2*`OLV_NUM_LANES-1:0] phy_tx_pstate,

    // transmit control
    input wire                      cfg_enable,
    input wire                      tx_flit_en,
    input wire                      tx_ctrl_en,
    input wire [`OLV_NUM_LANES-1:0] tx_lane_on,
    input wire [`OLV_NUM_LANES-1:0] tx_train_lanes,
    input wire                      tx_width_load,
    input wire [               1:0] tx_width_value,

    // injector requests
    input  wire [           `OLV_NUM_SRC-1:0] src_req,
    input  wire [`OLV_NUM_SRC*`OLV_MSG_W-1:0] src_msg,
    output wire [           `OLV_NUM_SRC-1:0] src_grant,

    // status
    output wire [1:0] tx_width,
    output wire       tx_flit_busy,
    output wire       tx_req_pending
);

  localparam NUM_LANES = `OLV_NUM_LANES;
  localparam NUM_SRC = `OLV_NUM_SRC;
  localparam MSG_W = `OLV_MSG_W;
  localparam BLK_W = `OLV_BLK_W;

  genvar lane;
  genvar source;

  // free-running slot counter
  reg [2:0] slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_reg <= 3'd0;
    end else begin
      slot_reg <= slot_reg + 3'd1;
    end
  end

  // steering state
  reg  [          1:0] width_reg;
  reg  [          1:0] width_next;
  reg  [          1:0] phase_reg;
  reg  [          1:0] phase_next;
  reg                  low_upper_reg;
  reg                  high_upper_reg;
  reg                  pair_shift_reg;
  reg                  load_pending_reg;
  reg  [          1:0] load_value_reg;

  wire                 width_is_x8 = (width_reg == `OLV_WIDTH_X8);
  wire                 width_is_x2 = (HAS_X2 != 0) && (width_reg == `OLV_WIDTH_X2);
  wire [          1:0] last_phase = width_is_x2 ? 2'd3 : 2'd1;
  wire                 flit_busy = (phase_reg != 2'd0);
  wire                 last_chunk = flit_busy && (phase_reg == last_phase);

  // active and usable lanes
  reg  [NUM_LANES-1:0] active_lanes;
  wire [NUM_LANES-1:0] lane_up;
  wire [NUM_LANES-1:0] lane_usable;

  always @(*) begin
    case (width_reg)
      `OLV_WIDTH_X8: active_lanes = 8'hFF;
      `OLV_WIDTH_X4: active_lanes = 8'h0F;
      `OLV_WIDTH_X2: active_lanes = 8'h03;
      default:       active_lanes = 8'h00;
    endcase
  end

  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane_up
      assign lane_usable[lane] = tx_lane_on[lane] && (phy_tx_pstate[2*lane+:2] == `OLV_PS_P0);
      assign lane_up[lane] = rst_n && lane_usable[lane];
    end
  endgenerate

  wire active_up = ~|(active_lanes & ~lane_usable);

  // source priority
  wire [NUM_SRC-1:0] src_enable;
  wire [NUM_SRC-1:0] src_eligible;
  wire [NUM_SRC-1:0] eligible_above;
  wire [NUM_SRC-1:0] grant;

  generate
    for (source = 0; source < NUM_SRC; source = source + 1) begin : g_priority
      if (source == `OLV_SRC_PREQ) begin : g_power
        assign src_enable[source] = 1'b1;
      end else begin : g_gated
        assign src_enable[source] = tx_ctrl_en;
      end
      assign src_eligible[source] = src_req[source] && src_enable[source];
      if (source == 0) begin : g_first
        assign eligible_above[source] = 1'b0;
      end else begin : g_next
        assign eligible_above[source] = eligible_above[source-1] || src_eligible[source-1];
      end
      assign grant[source] = src_eligible[source] && !eligible_above[source] && !flit_busy;
    end
  endgenerate

  wire grant_any = |grant;
  wire marker_grant = grant[`OLV_SRC_MARKER];

  assign src_grant = grant;
  assign tx_req_pending = src_req[`OLV_SRC_MARKER] || src_req[`OLV_SRC_WRESP] ||
      src_req[`OLV_SRC_PRESP] || src_req[`OLV_SRC_WREQ];

  // granted message
  reg     [MSG_W-1:0] grant_msg;
  integer             grant_index;

  always @(*) begin
    grant_msg = {MSG_W{1'b0}};
    for (grant_index = 0; grant_index < NUM_SRC; grant_index = grant_index + 1) begin
      grant_msg = grant_msg | ({MSG_W{grant[grant_index]}} & src_msg[grant_index*MSG_W+:MSG_W]);
    end
  end


  // flit sequencing
  // A flit in progress goes on whatever tx_flit_en says, but only while
  // ENABLE is set and every active lane is on and in P0. Otherwise it is
  // abandoned and sent again from chunk 0. ENABLE comes straight from its
  // register because the power controller's outputs lag it by a cycle.
  wire lanes_ready = cfg_enable && active_up;
  wire start_ok = !flit_busy && tx_flit_en && !grant_any && (width_reg != `OLV_WIDTH_NONE);
  wire flit_step = lanes_ready && flit_busy;
  wire flit_start = lanes_ready && start_ok && s_tx_valid;
  wire data_slot = flit_step || flit_start;

  // Reset is synchronous, so its first cycle still sees the old state here.
  // Ready and the lanes are gated with rst_n so that nothing is accepted.
  // The lane check comes last, because phy_tx_pstate arrives late.
  wire ready_early = rst_n && cfg_enable && (flit_busy ? last_chunk : (start_ok && width_is_x8));

  assign s_tx_ready   = active_up && ready_early;
  assign tx_flit_busy = flit_busy;

  always @(*) begin
    if (flit_step && !last_chunk) begin
      phase_next = phase_reg + 2'd1;
    end else if (flit_start && !width_is_x8) begin
      phase_next = 2'd1;
    end else begin
      phase_next = 2'd0;
    end
  end

  // Lanes 0 and 1 pick chunks 4 and 5 themselves and take chunks 2, 3, 6 and 7
  // from the selects of lanes 2 and 3, so x2 costs one more 2:1 stage.
  wire       low_upper_next = width_is_x2 ? (phase_next == 2'd2) : (phase_next == 2'd1);
  wire       high_upper_next = width_is_x2 ? (phase_next == 2'd3) : (phase_next == 2'd1);
  wire       pair_shift_next = width_is_x2 && phase_next[0];

  // width, loads wait for the flit boundary
  wire       boundary_next = (phase_next == 2'd0);
  wire       load_request = tx_width_load || load_pending_reg;
  wire [1:0] load_value = tx_width_load ? tx_width_value : load_value_reg;

  always @(*) begin
    width_next = width_reg;
    if (load_request && boundary_next) begin
      width_next = load_value;
    end else if (marker_grant) begin
      width_next = grant_msg[`OLV_F_WIDTH];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      width_reg        <= `OLV_WIDTH_X8;
      phase_reg        <= 2'd0;
      low_upper_reg    <= 1'b0;
      high_upper_reg   <= 1'b0;
      pair_shift_reg   <= 1'b0;
      load_pending_reg <= 1'b0;
      load_value_reg   <= `OLV_WIDTH_X8;
    end else begin
      width_reg        <= width_next;
      phase_reg        <= phase_next;
      low_upper_reg    <= low_upper_next;
      high_upper_reg   <= high_upper_next;
      pair_shift_reg   <= pair_shift_next;
      load_pending_reg <= load_request && !boundary_next;
      if (tx_width_load) begin
        load_value_reg <= tx_width_value;
      end
    end
  end

  assign tx_width = width_reg;

  // TRAIN and FTS carry the lane number
  wire       grant_numbered = (grant_msg[`OLV_F_TYPE] == `OLV_BT_TRAIN) ||
      (grant_msg[`OLV_F_TYPE] == `OLV_BT_FTS);
  wire [2:0] grant_lane_field = grant_numbered ? 3'd0 : grant_msg[`OLV_F_LANE];
  wire [MSG_W-1:0] grant_base = {
    grant_msg[MSG_W-1:14], grant_lane_field, slot_reg, grant_msg[`OLV_F_TYPE]
  };

  // block messages at lane 0
  wire [MSG_W-1:0] idle_base = {{(MSG_W - 11) {1'b0}}, slot_reg, `OLV_BT_IDLE};
  wire [MSG_W-1:0] train_base = {{(MSG_W - 11) {1'b0}}, slot_reg, `OLV_BT_TRAIN};
  wire [7:0] grant_crc;
  wire [7:0] idle_crc;
  wire [7:0] train_crc;
  wire [7:0] zero_crc;

  olv_lpm_crc8 u_grant_crc (
      .msg(grant_base),
      .crc(grant_crc)
  );

  olv_lpm_crc8 u_idle_crc (
      .msg(idle_base),
      .crc(idle_crc)
  );

  olv_lpm_crc8 u_train_crc (
      .msg(train_base),
      .crc(train_crc)
  );

  olv_lpm_crc8 u_zero_crc (
      .msg({MSG_W{1'b0}}),
      .crc(zero_crc)
  );

  // steering and injection per lane
  wire [2*LANE_W-1:0] high_steer;

  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      wire [LANE_W-1:0] steer;
      wire [ BLK_W-1:0] block;
      localparam [2:0] LANE_ID = lane;
      wire [MSG_W-1:0] lane_number = {{(MSG_W - 14) {1'b0}}, LANE_ID, 11'd0};
      wire [7:0] lane_crc_raw;
      wire [7:0] lane_crc_term;
      wire use_grant;
      wire use_train;

      // chunk select
      if (lane < 2) begin : g_low
        wire [LANE_W-1:0] own = low_upper_reg ? s_tx_data[(lane+4)*LANE_W+:LANE_W] :
            s_tx_data[lane*LANE_W+:LANE_W];
        assign steer = pair_shift_reg ? high_steer[lane*LANE_W+:LANE_W] : own;
      end else if (lane < 4) begin : g_high
        assign steer = high_upper_reg ? s_tx_data[(lane+4)*LANE_W+:LANE_W] :
            s_tx_data[lane*LANE_W+:LANE_W];
        assign high_steer[(lane-2)*LANE_W+:LANE_W] = steer;
      end else begin : g_direct
        assign steer = s_tx_data[lane*LANE_W+:LANE_W];
      end

      // The CRC is affine in the message, so the lane number adds a constant
      // term to the CRC of the lane 0 block.
      olv_lpm_crc8 u_lane_crc (
          .msg(lane_number),
          .crc(lane_crc_raw)
      );

      assign lane_crc_term = lane_crc_raw ^ zero_crc;

      assign use_grant = grant_any && (active_lanes[lane] || (marker_grant && tx_train_lanes[lane]));
      assign use_train = tx_train_lanes[lane] && !active_lanes[lane];

      assign block = use_grant ?
          (grant_numbered ?
              {grant_crc ^ lane_crc_term, grant_base | lane_number} :
              {grant_crc, grant_base}) :
          (use_train ? {train_crc ^ lane_crc_term, train_base | lane_number} :
              {idle_crc, idle_base});

      assign phy_tx_ctrl[lane] = !(data_slot && active_lanes[lane]);
      assign phy_tx_eidle[lane] = !lane_up[lane];
      assign phy_tx_data[lane*LANE_W+:BLK_W] = phy_tx_ctrl[lane] ? block : steer[BLK_W-1:0];
      if (LANE_W > BLK_W) begin : g_upper
        assign phy_tx_data[lane*LANE_W+BLK_W+:LANE_W-BLK_W] = steer[LANE_W-1:BLK_W];
      end
    end
  endgenerate

endmodule
