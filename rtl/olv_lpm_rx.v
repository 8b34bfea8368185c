// Receive path

`include "olv_lpm_defs.vh"

// Eight lanes deskew the PHY words into one aligned slot per cycle. The slot
// decoder checks the slot and votes on control blocks, the deskew control keeps
// the alignment and the receive width, and the flit assembly writes data slots
// into the output flit register. After a receive fault every lane counts the
// flits it still receives on its own, and the lane that has seen the most
// gives the drop reports.
module olv_lpm_rx #(
    parameter LANE_W = 320,
    parameter HAS_X2 = 1
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire [`OLV_NUM_LANES*LANE_W-1:0] phy_rx_data,
    input  wire [       `OLV_NUM_LANES-1:0] phy_rx_ctrl,
    input  wire [       `OLV_NUM_LANES-1:0] phy_rx_lock,
    input  wire [       `OLV_NUM_LANES-1:0] phy_rx_eidle,
    input  wire [     2*`OLV_NUM_LANES-1:0] phy_rx_pstate,
    output reg  [       `OLV_NUM_LANES-1:0] rx_lane_lock,
    output wire                             m_rx_valid,
    input  wire                             m_rx_ready,
    output wire [`OLV_NUM_LANES*LANE_W-1:0] m_rx_data,
    input  wire [                      2:0] link_state,
    input  wire                             rx_check_en,
    input  wire                             rx_peer_idle,
    input  wire                             dsk_train_req,
    input  wire [                      1:0] dsk_train_width,
    input  wire                             dsk_up_req,
    input  wire [                      1:0] dsk_up_width,
    output wire                             dsk_done,
    output wire                             dsk_fit,
    input  wire                             rx_arm,
    input  wire [                      1:0] rx_arm_width,
    input  wire [                      1:0] rx_arm_tag,
    input  wire                             rx_disarm,
    output wire                             rx_armed,
    output wire                             rx_marker_seen,
    output wire [                      1:0] rx_width,
    output wire                             rx_msg_valid,
    output wire [           `OLV_MSG_W-1:0] rx_msg,
    output wire                             rx_data_slot,
    output wire                             rx_ctrl_reject,
    output reg  [       `OLV_NUM_LANES-1:0] rx_lane_train,
    output reg  [                      1:0] rx_train_found,
    output reg                              rx_train_epoch,
    output wire                             rx_peer_train,
    output wire                             rx_exit_done,
    output wire                             rx_fault,
    output wire                             rx_drop
);

  localparam NUM_LANES = `OLV_NUM_LANES;
  localparam BLK_W = `OLV_BLK_W;

  // aligned slot
  wire [NUM_LANES*LANE_W-1:0] slot_data_n;
  wire [ NUM_LANES*BLK_W-1:0] slot_block;
  wire [       NUM_LANES-1:0] slot_ctrl;
  wire [       NUM_LANES-1:0] slot_crc_ok;
  wire [       NUM_LANES-1:0] slot_lock;
  wire [       NUM_LANES-1:0] slot_eidle;

  // lane measurements
  wire [       NUM_LANES-1:0] lane_train_seen;
  wire [       NUM_LANES-1:0] lane_fts_seen;
  wire [       NUM_LANES-1:0] lane_fts_now;
  wire [     3*NUM_LANES-1:0] lane_offset_now;
  wire [     2*NUM_LANES-1:0] lane_train_found;
  wire [       NUM_LANES-1:0] lane_train_epoch;
  wire [     3*NUM_LANES-1:0] lane_offset;
  wire [       NUM_LANES-1:0] lane_offset_valid;

  // deskew control
  wire [                 2:0] rx_count;
  wire [                 2:0] alignment;
  wire [     2*NUM_LANES-1:0] lane_delay;
  wire                        slot_empty;
  wire                        exit_empty;
  wire [       NUM_LANES-1:0] exit_unlocked;
  wire                        train_apply;
  wire                        exit_wait;
  wire                        follow_start;

  // slot decode
  wire                        data_slot;
  wire                        lost_slot;
  wire                        flush;
  wire [                 1:0] count_width;
  wire                        marker_hit;
  wire [                 1:0] armed_width;
  wire                        flit_partial;

  // A lane counts as locked only while its PHY also reports it in P0, for
  // the lanes here and for the control units.
  always @(*) begin : lane_lock
    integer index;
    for (index = 0; index < NUM_LANES; index = index + 1) begin
      rx_lane_lock[index] = phy_rx_lock[index] & (phy_rx_pstate[2*index+:2] == `OLV_PS_P0);
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin : g_lane
      olv_lpm_rx_lane #(
          .LANE_W    (LANE_W),
          .LANE_INDEX(lane)
      ) u_lane (
          .clk         (clk),
          .rst_n       (rst_n),
          .phy_data    (phy_rx_data[LANE_W*lane+:LANE_W]),
          .phy_ctrl    (phy_rx_ctrl[lane]),
          .phy_lock    (rx_lane_lock[lane]),
          .phy_eidle   (phy_rx_eidle[lane]),
          .rx_count    (rx_count),
          .delay       (lane_delay[2*lane+:2]),
          .slot_data_n (slot_data_n[LANE_W*lane+:LANE_W]),
          .slot_ctrl   (slot_ctrl[lane]),
          .slot_crc_ok (slot_crc_ok[lane]),
          .slot_lock   (slot_lock[lane]),
          .slot_eidle  (slot_eidle[lane]),
          .train_seen  (lane_train_seen[lane]),
          .fts_seen    (lane_fts_seen[lane]),
          .fts_now     (lane_fts_now[lane]),
          .offset_now  (lane_offset_now[3*lane+:3]),
          .train_found (lane_train_found[2*lane+:2]),
          .train_epoch (lane_train_epoch[lane]),
          .offset      (lane_offset[3*lane+:3]),
          .offset_valid(lane_offset_valid[lane])
      );

      assign slot_block[BLK_W*lane+:BLK_W] = ~slot_data_n[LANE_W*lane+:BLK_W];
    end
  endgenerate

  // raw TRAIN report, lowest lane gives the found width and epoch
  always @(*) begin : train_report
    integer index;
    rx_lane_train  = lane_train_seen;
    rx_train_found = `OLV_WIDTH_NONE;
    rx_train_epoch = 1'b0;
    for (index = NUM_LANES - 1; index >= 0; index = index - 1) begin
      if (lane_train_seen[index]) begin
        rx_train_found = lane_train_found[2*index+:2];
        rx_train_epoch = lane_train_epoch[index];
      end
    end
  end

  olv_lpm_rx_deskew #(
      .HAS_X2(HAS_X2)
  ) u_deskew (
      .clk              (clk),
      .rst_n            (rst_n),
      .link_state       (link_state),
      .lane_offset      (lane_offset),
      .lane_offset_valid(lane_offset_valid),
      .lane_lock        (rx_lane_lock),
      .lane_fts_now     (lane_fts_now),
      .lane_offset_now  (lane_offset_now),
      .lane_fts_seen    (lane_fts_seen),
      .dsk_train_req    (dsk_train_req),
      .dsk_train_width  (dsk_train_width),
      .dsk_up_req       (dsk_up_req),
      .dsk_up_width     (dsk_up_width),
      .rx_peer_idle     (rx_peer_idle),
      .marker_hit       (marker_hit),
      .marker_width     (armed_width),
      .rx_count         (rx_count),
      .alignment        (alignment),
      .lane_delay       (lane_delay),
      .rx_width         (rx_width),
      .slot_empty       (slot_empty),
      .exit_empty       (exit_empty),
      .exit_unlocked    (exit_unlocked),
      .train_apply      (train_apply),
      .exit_wait        (exit_wait),
      .follow_start     (follow_start),
      .dsk_done         (dsk_done),
      .dsk_fit          (dsk_fit),
      .rx_exit_done     (rx_exit_done)
  );

  olv_lpm_rx_decode u_decode (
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
      .exit_done     (rx_exit_done),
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

  olv_lpm_rx_flit #(
      .LANE_W(LANE_W),
      .HAS_X2(HAS_X2)
  ) u_flit (
      .clk         (clk),
      .rst_n       (rst_n),
      .link_state  (link_state),
      .slot_data_n (slot_data_n),
      .rx_width    (rx_width),
      .count_width (count_width),
      .data_slot   (data_slot),
      .lost_slot   (lost_slot),
      .flush       (flush),
      .flit_partial(flit_partial),
      .m_rx_valid  (m_rx_valid),
      .m_rx_ready  (m_rx_ready),
      .m_rx_data   (m_rx_data),
      .rx_drop     (rx_drop)
  );

endmodule
