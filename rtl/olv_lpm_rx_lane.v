// Receive lane: deskew buffer, delay select and training block capture

`include "olv_lpm_defs.vh"

// Each lane keeps its last two PHY words in a 2-entry buffer and hands the
// word picked by its delay (0 takes the PHY word directly) to the aligned
// slot, inverted. The entries are written in turn, so both take the PHY word
// without a mux. The CRC check, lock and idle status travel with the word. A
// valid TRAIN or FTS on a locked lane is flagged one cycle later together with
// the lane's slot offset, the receive counter minus the block's slot field. An
// FTS and its offset also leave at once, for the L0s exit.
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
    output wire [LANE_W-1:0] slot_data_n,
    output reg               slot_ctrl,
    output reg               slot_crc_ok,
    output reg               slot_lock,
    output reg               slot_eidle,
    output reg               train_seen,
    output reg               fts_seen,
    output wire              fts_now,
    output wire [       2:0] offset_now,
    output reg  [       1:0] train_found,
    output reg               train_epoch,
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

  // delay select
  wire              take_phy;
  wire              take_entry1;
  wire              take_entry2;
  wire              newer_a;
  wire              take_a;
  wire              take_b;

  // buffer entries
  wire              entry_a_clk;
  wire              entry_b_clk;
  reg  [LANE_W-1:0] entry_a_data;
  reg               entry_a_ctrl;
  reg               entry_a_crc_ok;
  reg  [LANE_W-1:0] entry_b_data;
  reg               entry_b_ctrl;
  reg               entry_b_crc_ok;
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

  assign raw_train = phy_lock & phy_ctrl & raw_crc_ok & raw_lane_ok &
      (phy_data[`OLV_F_TYPE] == `OLV_BT_TRAIN);
  assign raw_fts = phy_lock & phy_ctrl & raw_crc_ok & raw_lane_ok &
      (phy_data[`OLV_F_TYPE] == `OLV_BT_FTS);

  assign fts_now = raw_fts;
  assign offset_now = rx_count - phy_data[`OLV_F_SLOT];

  // Data entries, not reset. Entry A is written at the end of a cycle with an
  // even receive count and entry B at the end of an odd one. A shift buffer
  // would need the first entry's flop output in both polarities, which costs
  // an inverter per bit with flops that only have an inverted output.
  olv_lpm_clock_gate u_gate_a (
      .clk      (clk),
      .enable   (~rx_count[0]),
      .gated_clk(entry_a_clk)
  );

  olv_lpm_clock_gate u_gate_b (
      .clk      (clk),
      .enable   (rx_count[0]),
      .gated_clk(entry_b_clk)
  );

  always @(posedge entry_a_clk) begin
    entry_a_data   <= phy_data;
    entry_a_ctrl   <= phy_ctrl;
    entry_a_crc_ok <= raw_crc_ok;
  end

  always @(posedge entry_b_clk) begin
    entry_b_data   <= phy_data;
    entry_b_ctrl   <= phy_ctrl;
    entry_b_crc_ok <= raw_crc_ok;
  end

  // one-hot delay, entry A holds the previous word when the count is odd
  assign take_phy = (delay != 2'd1) && (delay != 2'd2);
  assign take_entry1 = (delay == 2'd1);
  assign take_entry2 = (delay == 2'd2);
  assign newer_a = rx_count[0];
  assign take_a = (take_entry1 & newer_a) | (take_entry2 & ~newer_a);
  assign take_b = (take_entry1 & ~newer_a) | (take_entry2 & newer_a);

  // The slot word leaves as its complement, which the flit register stores,
  // so only the PHY word needs an inverter ahead of the select.
  assign slot_data_n = ~(({LANE_W{take_phy}} & phy_data) | ({LANE_W{take_a}} & entry_a_data) |
      ({LANE_W{take_b}} & entry_b_data));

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

  // status select
  always @(*) begin
    slot_ctrl   = (take_phy & phy_ctrl) | (take_a & entry_a_ctrl) | (take_b & entry_b_ctrl);
    slot_crc_ok = (take_phy & raw_crc_ok) | (take_a & entry_a_crc_ok) | (take_b & entry_b_crc_ok);
    case (delay)
      2'd1: begin
        slot_lock  = entry1_lock;
        slot_eidle = entry1_eidle;
      end
      2'd2: begin
        slot_lock  = entry2_lock;
        slot_eidle = entry2_eidle;
      end
      default: begin
        slot_lock  = phy_lock;
        slot_eidle = phy_eidle;
      end
    endcase
  end

  // offset capture
  always @(posedge clk) begin
    if (!rst_n) begin
      train_seen   <= 1'b0;
      fts_seen     <= 1'b0;
      train_found  <= `OLV_WIDTH_NONE;
      train_epoch  <= 1'b0;
      offset       <= 3'd0;
      offset_valid <= 1'b0;
    end else begin
      train_seen <= raw_train;
      fts_seen   <= raw_fts;
      if (raw_train) begin
        train_found <= phy_data[`OLV_F_TRAIN_FOUND];
        train_epoch <= phy_data[`OLV_F_TRAIN_EPOCH];
      end
      if (raw_train | raw_fts) begin
        offset       <= offset_now;
        offset_valid <= 1'b1;
      end else if (!phy_lock) begin
        offset_valid <= 1'b0;
      end
    end
  end

endmodule
