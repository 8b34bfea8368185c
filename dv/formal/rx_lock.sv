// Formal harnesses of the receive lane and slot decode: lane words are used
// only from locked lanes out of electrical idle

`include "olv_lpm_defs.vh"

// slot decode
module rx_lock_decode (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire [                          2:0] link_state,
    input wire                                 rx_check_en,
    input wire [`OLV_NUM_LANES*`OLV_BLK_W-1:0] slot_block,
    input wire [           `OLV_NUM_LANES-1:0] slot_ctrl,
    input wire [           `OLV_NUM_LANES-1:0] slot_crc_ok,
    input wire [           `OLV_NUM_LANES-1:0] slot_lock,
    input wire [           `OLV_NUM_LANES-1:0] slot_eidle,
    input wire [                          1:0] rx_width,
    input wire [                          2:0] rx_count,
    input wire [                          2:0] alignment,
    input wire                                 slot_empty,
    input wire                                 exit_empty,
    input wire [           `OLV_NUM_LANES-1:0] exit_unlocked,
    input wire                                 exit_wait,
    input wire                                 exit_done,
    input wire                                 follow_start,
    input wire                                 rx_peer_idle,
    input wire                                 train_apply,
    input wire                                 flit_partial,
    input wire                                 rx_arm,
    input wire [                          1:0] rx_arm_width,
    input wire [                          1:0] rx_arm_tag,
    input wire                                 rx_disarm
);

  localparam NUM_LANES = `OLV_NUM_LANES;

  wire                  data_slot;
  wire                  lost_slot;
  wire                  flush;
  wire [           1:0] count_width;
  wire                  marker_hit;
  wire [           1:0] armed_width;
  wire                  rx_armed;
  wire                  rx_marker_seen;
  wire                  rx_msg_valid;
  wire [`OLV_MSG_W-1:0] rx_msg;
  wire                  rx_data_slot;
  wire                  rx_ctrl_reject;
  wire                  rx_peer_train;
  wire                  rx_fault;

  olv_lpm_rx_decode dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .link_state    (link_state),
      .rx_check_en   (rx_check_en),
      .slot_block    (slot_block),
      .slot_ctrl     (slot_ctrl),
      .slot_crc_ok   (slot_crc_ok),
      .slot_lock     (slot_lock),
      .slot_eidle    (slot_eidle),
      .rx_width      (rx_width),
      .rx_count      (rx_count),
      .alignment     (alignment),
      .slot_empty    (slot_empty),
      .exit_empty    (exit_empty),
      .exit_unlocked (exit_unlocked),
      .exit_wait     (exit_wait),
      .exit_done     (exit_done),
      .follow_start  (follow_start),
      .rx_peer_idle  (rx_peer_idle),
      .train_apply   (train_apply),
      .flit_partial  (flit_partial),
      .rx_arm        (rx_arm),
      .rx_arm_width  (rx_arm_width),
      .rx_arm_tag    (rx_arm_tag),
      .rx_disarm     (rx_disarm),
      .data_slot     (data_slot),
      .lost_slot     (lost_slot),
      .flush         (flush),
      .count_width   (count_width),
      .marker_hit    (marker_hit),
      .armed_width   (armed_width),
      .rx_armed      (rx_armed),
      .rx_marker_seen(rx_marker_seen),
      .rx_msg_valid  (rx_msg_valid),
      .rx_msg        (rx_msg),
      .rx_data_slot  (rx_data_slot),
      .rx_ctrl_reject(rx_ctrl_reject),
      .rx_peer_train (rx_peer_train),
      .rx_fault      (rx_fault)
  );

  // reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  reg [NUM_LANES-1:0] active;
  always @(*) begin
    case (rx_width)
      `OLV_WIDTH_X8: active = 8'hFF;
      `OLV_WIDTH_X4: active = 8'h0F;
      `OLV_WIDTH_X2: active = 8'h03;
      default:       active = 8'h00;
    endcase
  end

  // usable lanes of the last control slot, whose messages the vote takes a
  // cycle later
  reg [NUM_LANES-1:0] vote_lanes = 8'h00;
  always @(posedge clk) if (dut.ctrl_slot) vote_lanes <= slot_lock & ~slot_eidle & active;

  always @(*) begin
    if (started && rst_n) begin
      // a data slot, which the assembly writes, needs every active lane
      // locked and out of electrical idle
      if (data_slot)
        assert (active != 8'h00 && (slot_lock & active) == active &&
          (slot_eidle & active) == 8'h00);

      // the vote counts only lanes that were usable in their control slot
      if (dut.vote_valid) assert ((dut.vote_crc_ok & ~vote_lanes) == 8'h00);
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      cover (data_slot && rx_width == `OLV_WIDTH_X2);
      cover (rx_msg_valid);
    end
  end

endmodule

// one receive lane
module rx_lock_lane #(
    parameter LANE_W = 40
) (
    input wire              clk,
    input wire              rst_n,
    input wire [LANE_W-1:0] phy_data,
    input wire              phy_ctrl,
    input wire              phy_lock,
    input wire              phy_eidle,
    input wire [       1:0] delay
);

  wire [LANE_W-1:0] slot_data_n;
  wire              slot_ctrl;
  wire              slot_crc_ok;
  wire              slot_lock;
  wire              slot_eidle;
  wire              train_seen;
  wire              fts_seen;
  wire              fts_now;
  wire [       2:0] offset_now;
  wire [       1:0] train_found;
  wire              train_epoch;
  wire [       2:0] offset;
  wire              offset_valid;
  reg  [       2:0] rx_count;

  olv_lpm_rx_lane #(
      .LANE_W    (LANE_W),
      .LANE_INDEX(0)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .phy_data    (phy_data),
      .phy_ctrl    (phy_ctrl),
      .phy_lock    (phy_lock),
      .phy_eidle   (phy_eidle),
      .rx_count    (rx_count),
      .delay       (delay),
      .slot_data_n (slot_data_n),
      .slot_ctrl   (slot_ctrl),
      .slot_crc_ok (slot_crc_ok),
      .slot_lock   (slot_lock),
      .slot_eidle  (slot_eidle),
      .train_seen  (train_seen),
      .fts_seen    (fts_seen),
      .fts_now     (fts_now),
      .offset_now  (offset_now),
      .train_found (train_found),
      .train_epoch (train_epoch),
      .offset      (offset),
      .offset_valid(offset_valid)
  );

  // The entry buffers run on gated clocks, so the proof models the clock
  // as an input that toggles on every solver step. Flops take their inputs
  // from the step with the clock low, so the properties are checked there.
  formal_clock u_clock (.clk(clk));
  wire sample = !clk;

  // reset in the first cycle
  reg  started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started && sample) assume (!rst_n);

  // Deskew control: the receive counter steps once per cycle, and never
  // resets alone (it is reset with the port).
  always @(posedge clk) begin
    if (!rst_n) rx_count <= 3'd0;
    else rx_count <= rx_count + 3'd1;
  end

  // the last two PHY words with their status, since reset
  reg [LANE_W-1:0] data_1, data_2;
  reg ctrl_1, ctrl_2;
  reg lock_1 = 1'b0, lock_2 = 1'b0;
  reg eidle_1 = 1'b0, eidle_2 = 1'b0;
  reg age_1 = 1'b0, age_2 = 1'b0;

  always @(posedge clk) begin
    data_1  <= phy_data;
    data_2  <= data_1;
    ctrl_1  <= phy_ctrl;
    ctrl_2  <= ctrl_1;
    lock_1  <= rst_n ? phy_lock : 1'b0;
    lock_2  <= rst_n ? lock_1 : 1'b0;
    eidle_1 <= rst_n ? phy_eidle : 1'b0;
    eidle_2 <= rst_n ? eidle_1 : 1'b0;
    age_1   <= rst_n;
    age_2   <= rst_n && age_1;
  end

  wire [LANE_W-1:0] word = ~slot_data_n;

  always @(*) begin
    if (started && rst_n && sample) begin
      // the slot word, its block type, lock and idle are those of one PHY
      // cycle, picked by the delay
      if (delay == 2'd1 && age_1)
        assert (word == data_1 && slot_ctrl == ctrl_1 &&
          slot_lock == lock_1 && slot_eidle == eidle_1);
      if (delay == 2'd2 && age_2)
        assert (word == data_2 && slot_ctrl == ctrl_2 &&
          slot_lock == lock_2 && slot_eidle == eidle_2);
      if (delay == 2'd0 || delay == 2'd3)
        assert (word == phy_data && slot_ctrl == phy_ctrl &&
          slot_lock == phy_lock && slot_eidle == phy_eidle);
    end
  end

  always @(*) begin
    if (started && rst_n && sample) begin
      cover (delay == 2'd2 && age_2 && slot_lock && !lock_1);
    end
  end

endmodule

// Ports of formal_clock, whose body is read from formal_clock.v, because the
// global clock it uses is only known to that reader.
module formal_clock (
    input wire clk
);
endmodule
