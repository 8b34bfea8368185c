// Receive lane: deskew buffer, delay select and training block capture

`include "olv_lpm_defs.vh"

// Each lane keeps its last two PHY words in a 2-entry shift buffer and hands
// the word picked by its delay (0 takes the PHY word directly) to the aligned
// slot. The CRC check, lock and idle status travel through the buffer with the
// word. A valid TRAIN or FTS arriving on the lane is flagged one cycle later
// together with the lane's slot offset, the receive counter minus the
// block's slot field.
module olv_lpm_rx_lane #(
    parameter LANE_W     = 320,
    parameter LANE_INDEX = 0
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [LANE_W-1:0] phy_data,
    input  wire              phy_ctrl,
    input  wire              phy_lock,
    input  wire              phy_eidle,
    input  wire [       2:0] rx_count,
    input  wire [       1:0] delay,
    output reg  [LANE_W-1:0] slot_data,
    output reg               slot_ctrl,
    output reg               slot_crc_ok,
    output reg               slot_lock,
    output reg               slot_eidle,
    output reg               train_seen,
    output reg               fts_seen,
    output reg  [       1:0] train_found,
    output reg  [       2:0] offset,
    output reg               offset_valid
);

  localparam MSG_W = `OLV_MSG_W;

  // raw block check
  wire [       7:0] raw_crc;
  wire              raw_crc_ok;
  wire              raw_lane_ok;
  wire              raw_train;
  wire              raw_fts;

  // buffer entries
  reg  [LANE_W-1:0] entry1_data;
  reg               entry1_ctrl;
  reg               entry1_crc_ok;
  reg  [LANE_W-1:0] entry2_data_n;
  reg               entry2_ctrl_n;
  reg               entry2_crc_ok_n;
  reg               entry1_lock;
  reg               entry1_eidle;
  reg               entry2_lock;
  reg               entry2_eidle;

  olv_lpm_crc8 u_crc (
      .msg(phy_data[MSG_W-1:0]),
      .crc(raw_crc)
  );

  assign raw_crc_ok = (raw_crc == phy_data[`OLV_F_CRC]);
  assign raw_lane_ok = (phy_data[`OLV_F_LANE] == LANE_INDEX[2:0]);
  assign raw_train   = phy_lock & phy_ctrl & raw_crc_ok & raw_lane_ok &
      (phy_data[`OLV_F_TYPE] == `OLV_BT_TRAIN);
  assign raw_fts     = phy_lock & phy_ctrl & raw_crc_ok & raw_lane_ok &
      (phy_data[`OLV_F_TYPE] == `OLV_BT_FTS);

  // Data entries, not reset. The second entry is kept inverted: the
  // library's flops only have an inverted output, and this way it takes the
  // first entry's output directly and gives the true word to the select,
  // which saves an inverter per bit.
  always @(posedge clk) begin
    entry1_data     <= phy_data;
    entry1_ctrl     <= phy_ctrl;
    entry1_crc_ok   <= raw_crc_ok;
    entry2_data_n   <= ~entry1_data;
    entry2_ctrl_n   <= ~entry1_ctrl;
    entry2_crc_ok_n <= ~entry1_crc_ok;
  end

  // lane status entries
  always @(posedge clk) begin
    if (!rst_n) begin
      entry1_lock  <= 1'b0;
      entry1_eidle <= 1'b0;
      entry2_lock  <= 1'b0;
      entry2_eidle <= 1'b0;
    end else begin
      entry1_lock  <= phy_lock;
      entry1_eidle <= phy_eidle;
      entry2_lock  <= entry1_lock;
      entry2_eidle <= entry1_eidle;
    end
  end

  // delay select
  always @(*) begin
    case (delay)
      2'd1: begin
        slot_data   = entry1_data;
        slot_ctrl   = entry1_ctrl;
        slot_crc_ok = entry1_crc_ok;
        slot_lock   = entry1_lock;
        slot_eidle  = entry1_eidle;
      end
      2'd2: begin
        slot_data   = ~entry2_data_n;
        slot_ctrl   = ~entry2_ctrl_n;
        slot_crc_ok = ~entry2_crc_ok_n;
        slot_lock   = entry2_lock;
        slot_eidle  = entry2_eidle;
      end
      default: begin
        slot_data   = phy_data;
        slot_ctrl   = phy_ctrl;
        slot_crc_ok = raw_crc_ok;
        slot_lock   = phy_lock;
        slot_eidle  = phy_eidle;
      end
    endcase
  end

  // offset capture
  always @(posedge clk) begin
    if (!rst_n) begin
      train_seen   <= 1'b0;
      fts_seen     <= 1'b0;
      train_found  <= `OLV_WIDTH_NONE;
      offset       <= 3'd0;
      offset_valid <= 1'b0;
    end else begin
      train_seen <= raw_train;
      fts_seen   <= raw_fts;
      if (raw_train) begin
        train_found <= phy_data[`OLV_F_TRAIN_FOUND];
      end
      if (raw_train | raw_fts) begin
        offset       <= rx_count - phy_data[`OLV_F_SLOT];
        offset_valid <= 1'b1;
      end else if (!phy_lock) begin
        offset_valid <= 1'b0;
      end
    end
  end

endmodule
