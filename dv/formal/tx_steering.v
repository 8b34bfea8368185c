// Formal harness of the transmit steering and injector

`include "olv_lpm_defs.vh"

module tx_steering #(
    parameter LANE_W = 40
) (
    input wire                               clk,
    input wire                               rst_n,
    input wire                               s_tx_valid,
    input wire [  `OLV_NUM_LANES*LANE_W-1:0] s_tx_data,
    input wire [     2*`OLV_NUM_LANES-1:0]   phy_tx_pstate,
    input wire                               cfg_enable,
    input wire                               tx_flit_en,
    input wire                               tx_ctrl_en,
    input wire [       `OLV_NUM_LANES-1:0]   tx_lane_on,
    input wire [       `OLV_NUM_LANES-1:0]   tx_train_lanes,
    input wire                               tx_width_load,
    input wire [                      1:0]   tx_width_value,
    input wire [         `OLV_NUM_SRC-1:0]   src_req,
    input wire [`OLV_NUM_SRC*`OLV_MSG_W-1:0] src_msg
);

  localparam NUM_LANES = `OLV_NUM_LANES;

  wire                        s_tx_ready;
  wire [NUM_LANES*LANE_W-1:0] phy_tx_data;
  wire [       NUM_LANES-1:0] phy_tx_ctrl;
  wire [       NUM_LANES-1:0] phy_tx_eidle;
  wire [    `OLV_NUM_SRC-1:0] src_grant;
  wire [                 1:0] tx_width;
  wire                        tx_flit_busy;
  wire                        tx_req_pending;

  olv_lpm_tx #(
      .LANE_W(LANE_W),
      .HAS_X2(1)
  ) dut (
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
      .tx_req_pending(tx_req_pending)
  );

  // reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // active lanes and slots per flit of the current width
  reg [NUM_LANES-1:0] active;
  reg [          3:0] lanes;
  always @(*) begin
    case (tx_width)
      `OLV_WIDTH_X8: begin active = 8'hFF; lanes = 4'd8; end
      `OLV_WIDTH_X4: begin active = 8'h0F; lanes = 4'd4; end
      `OLV_WIDTH_X2: begin active = 8'h03; lanes = 4'd2; end
      default:       begin active = 8'h00; lanes = 4'd0; end
    endcase
  end

  wire [2:0] last_slot = (lanes == 4'd8) ? 3'd0 : (lanes == 4'd4) ? 3'd1 : 3'd3;
  wire       data_slot = rst_n && (active != 8'h00) && !phy_tx_ctrl[0];
  wire       accepted = s_tx_valid && s_tx_ready;

  // Link layer: valid/ready, data held until taken.
  reg        last_waiting = 1'b0;
  reg [NUM_LANES*LANE_W-1:0] last_data;
  always @(posedge clk) begin
    last_waiting <= rst_n && s_tx_valid && !s_tx_ready;
    last_data    <= s_tx_data;
  end
  always @(*) if (last_waiting) assume (s_tx_valid && s_tx_data == last_data);

  // Power controller and PHY are free: ENABLE, tx_flit_en and every lane's
  // on and P0 may change in any cycle, also in the middle of a flit.
  reg [NUM_LANES-1:0] lane_p0;
  integer lane_index;
  always @(*) begin
    for (lane_index = 0; lane_index < NUM_LANES; lane_index = lane_index + 1) begin
      lane_p0[lane_index] = (phy_tx_pstate[2*lane_index+:2] == `OLV_PS_P0);
    end
  end
  wire lanes_up = ((tx_lane_on & lane_p0) & active) == active;

  // slots of the flit in progress sent so far, counted here; a slot
  // without data ends the count, so an abandoned flit starts from 0
  reg [2:0] slot_count = 3'd0;
  reg [1:0] flit_width;
  reg       abandoned = 1'b0;
  always @(posedge clk) begin
    if (!rst_n || accepted || !data_slot) begin
      slot_count <= 3'd0;
    end else begin
      slot_count <= slot_count + 3'd1;
      if (slot_count == 3'd0) flit_width <= tx_width;
    end
    if (!rst_n || accepted) begin
      abandoned <= 1'b0;
    end else if (slot_count != 3'd0 && !data_slot) begin
      abandoned <= 1'b1;
    end
  end

  // checks
  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      wire [5:0] chunk_product = slot_count * lanes + lane;
      wire [2:0] chunk_index = chunk_product[2:0];
      wire [LANE_W-1:0] word = phy_tx_data[lane*LANE_W+:LANE_W];
      reg  [LANE_W-1:0] chunk;
      integer chunk_pick;
      always @(*) begin
        chunk = {LANE_W{1'b0}};
        for (chunk_pick = 0; chunk_pick < NUM_LANES; chunk_pick = chunk_pick + 1) begin
          if (chunk_index == chunk_pick) chunk = s_tx_data[chunk_pick*LANE_W+:LANE_W];
        end
      end

      always @(*) begin
        if (started && rst_n) begin
          // a lane out of electrical idle is on and reports P0
          if (!phy_tx_eidle[lane]) assert (tx_lane_on[lane] && lane_p0[lane]);
          // data only on active lanes, as the chunk of this slot
          if (!phy_tx_ctrl[lane]) assert (active[lane] && data_slot);
          if (data_slot && active[lane]) begin
            assert (!phy_tx_ctrl[lane] && !phy_tx_eidle[lane]);
            assert (word == chunk);
          end
        end
      end
    end
  endgenerate

  always @(*) begin
    if (started && rst_n) begin
      // grants one-hot, requested, and never inside a flit or in a data slot
      assert ((src_grant & (src_grant - 1'b1)) == 0);
      assert ((src_grant & ~src_req) == 0);
      if (src_grant != 0) assert (slot_count == 3'd0 && !data_slot);

      // A data slot needs a presented flit. A started flit has no gaps while
      // ENABLE is set and its lanes are up, whatever tx_flit_en does.
      if (data_slot) assert (s_tx_valid && cfg_enable);
      if (slot_count != 3'd0 && cfg_enable && lanes_up) assert (data_slot && tx_width == flit_width);
      assert (slot_count <= last_slot);

      // ready exactly with the last chunk of the flit, and only once every
      // earlier chunk went out on lanes in P0
      if (accepted) assert (data_slot && slot_count == last_slot);
      if (data_slot && slot_count == last_slot) assert (s_tx_ready);
      if (s_tx_ready) assert (cfg_enable && lanes_up && slot_count == last_slot);
      if (s_tx_ready && !s_tx_valid) assert (slot_count == 3'd0);
    end
  end

  // reachability
  always @(*) begin
    if (started && rst_n) begin
      cover (accepted && tx_width == `OLV_WIDTH_X2);
      cover (accepted && tx_width == `OLV_WIDTH_X4 && tx_flit_busy);
      cover (src_grant[`OLV_SRC_MARKER] && s_tx_valid);
      cover (accepted && abandoned && tx_width == `OLV_WIDTH_X2);
    end
  end

endmodule
