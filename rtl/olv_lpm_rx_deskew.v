// Receive deskew control: alignment, lane delays and receive width

`include "olv_lpm_defs.vh"

// The alignment is one 3-bit register and every lane's delay is the alignment
// minus the lane's measured offset. Training aligns lanes 0 to w-1 afresh on
// the latest offset among them. An upshift request and an L0s exit only move
// the alignment later, by the smallest step of 0 to 2 that fits every lane.
// The slots repeated by an upshift move, and those of an exit that still show
// the FTS run, are marked empty.
module olv_lpm_rx_deskew #(
    parameter HAS_X2 = 1
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [                 2:0] link_state,
    input  wire [3*`OLV_NUM_LANES-1:0] lane_offset,
    input  wire [  `OLV_NUM_LANES-1:0] lane_offset_valid,
    input  wire [  `OLV_NUM_LANES-1:0] lane_lock,
    input  wire [  `OLV_NUM_LANES-1:0] lane_fts_now,
    input  wire [3*`OLV_NUM_LANES-1:0] lane_offset_now,
    input  wire [  `OLV_NUM_LANES-1:0] lane_fts_seen,
    input  wire                        dsk_train_req,
    input  wire [                 1:0] dsk_train_width,
    input  wire                        dsk_up_req,
    input  wire [                 1:0] dsk_up_width,
    input  wire                        rx_peer_idle,
    input  wire                        marker_hit,
    input  wire [                 1:0] marker_width,
    output reg  [                 2:0] rx_count,
    output reg  [                 2:0] alignment,
    output reg  [2*`OLV_NUM_LANES-1:0] lane_delay,
    output reg  [                 1:0] rx_width,
    output wire                        slot_empty,
    output reg                         exit_empty,
    output reg  [  `OLV_NUM_LANES-1:0] exit_unlocked,
    output wire                        train_apply,
    output reg                         exit_wait,
    output wire                        follow_start,
    output reg                         dsk_done,
    output reg                         dsk_fit,
    output reg                         rx_exit_done
);

  localparam NUM_LANES = `OLV_NUM_LANES;

  // lanes of a width
  function [NUM_LANES-1:0] width_mask;
    input [1:0] width;
    begin
      case (width)
        `OLV_WIDTH_X8: width_mask = 8'hFF;
        `OLV_WIDTH_X4: width_mask = 8'h0F;
        `OLV_WIDTH_X2: width_mask = (HAS_X2 != 0) ? 8'h03 : 8'h00;
        default:       width_mask = 8'h00;
      endcase
    end
  endfunction

  // every masked lane fits behind this alignment
  function lanes_fit;
    input [2:0] align;
    input [3*NUM_LANES-1:0] offsets;
    input [NUM_LANES-1:0] mask;
    integer lane;
    reg [2:0] lane_delay_value;
    begin
      lanes_fit = 1'b1;
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
        lane_delay_value = align - offsets[3*lane+:3];
        if (mask[lane] && (lane_delay_value > 3'd2)) begin
          lanes_fit = 1'b0;
        end
      end
    end
  endfunction

  // lane delays for an alignment, unfit lanes parked at 0
  function [2*NUM_LANES-1:0] delays_for;
    input [2:0] align;
    input [3*NUM_LANES-1:0] offsets;
    integer lane;
    reg [2:0] lane_delay_value;
    begin
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
        lane_delay_value = align - offsets[3*lane+:3];
        delays_for[2*lane+:2] = (lane_delay_value > 3'd2) ? 2'd0 : lane_delay_value[1:0];
      end
    end
  endfunction

  wire                   disabled;
  wire [  NUM_LANES-1:0] active_mask;

  // training alignment
  wire [  NUM_LANES-1:0] train_mask;
  reg  [  NUM_LANES-1:0] train_candidate;
  reg  [            2:0] train_align;
  wire                   train_fit;

  // upshift alignment
  wire [  NUM_LANES-1:0] up_mask;
  wire                   up_fit0;
  wire                   up_fit1;
  wire                   up_fit2;
  wire                   up_fit;
  wire [            2:0] up_align;
  reg  [            2:0] pending_align;
  reg                    pending_valid;

  // L0s exit alignment
  reg                    peer_idle_delayed;
  reg  [  NUM_LANES-1:0] lane_fresh;
  wire [  NUM_LANES-1:0] lane_ready;
  wire                   exit_start;
  wire                   exit_begin;
  wire                   exit_allowed;
  reg  [3*NUM_LANES-1:0] exit_lane_fit;
  reg  [6*NUM_LANES-1:0] exit_lane_delay;
  wire                   exit_fit0;
  wire                   exit_fit1;
  wire                   exit_fit2;
  wire                   exit_fit;
  wire [            1:0] exit_step;
  wire [            2:0] exit_align;
  wire [2*NUM_LANES-1:0] exit_delays;
  reg  [  NUM_LANES-1:0] exit_skip1;
  reg  [  NUM_LANES-1:0] exit_skip2;
  wire [            1:0] exit_skip;
  wire                   exit_apply;

  // marker alignment
  wire [            2:0] marker_align;
  wire [            1:0] marker_step;

  reg  [            1:0] empty_count;
  reg  [  NUM_LANES-1:0] exit_unlocked_next;

  assign disabled    = (link_state == `OLV_LINK_DISABLED);
  assign active_mask = width_mask(rx_width);

  // training fit on the latest offset
  assign train_mask  = width_mask(dsk_train_width);

  always @(*) begin : train_candidates
    integer candidate;
    for (candidate = 0; candidate < NUM_LANES; candidate = candidate + 1) begin
      train_candidate[candidate] = train_mask[candidate] &
          ((lane_offset_valid & train_mask) == train_mask) &
          lanes_fit(lane_offset[3*candidate+:3], lane_offset, train_mask);
    end
  end

  // candidates that fit share one offset, so an OR of the masked offsets picks it
  always @(*) begin : train_pick
    integer candidate;
    train_align = 3'd0;
    for (candidate = 0; candidate < NUM_LANES; candidate = candidate + 1) begin
      train_align = train_align | ({3{train_candidate[candidate]}} & lane_offset[3*candidate+:3]);
    end
  end

  assign train_fit = |train_candidate;
  assign train_apply = dsk_train_req & train_fit & ~disabled;

  // upshift fit, later only
  assign up_mask = width_mask(dsk_up_width);
  assign up_fit0 = lanes_fit(alignment, lane_offset, up_mask);
  assign up_fit1 = lanes_fit(alignment + 3'd1, lane_offset, up_mask);
  assign up_fit2 = lanes_fit(alignment + 3'd2, lane_offset, up_mask);
  assign up_fit      = ((lane_offset_valid & up_mask) == up_mask) & (up_mask != 8'h00) &
      (up_fit0 | up_fit1 | up_fit2);
  assign up_align = up_fit0 ? alignment : (up_fit1 ? alignment + 3'd1 : alignment + 3'd2);

  // L0s exit. A lane is ready from its first FTS while locked, and the exit
  // applies in the cycle the last active lane gets ready, so that the new
  // alignment is in place for the slot after the last FTS even at delay 0.
  assign exit_start = rx_peer_idle & ~peer_idle_delayed;
  assign follow_start = exit_start;
  assign exit_begin = exit_start & (rx_width != `OLV_WIDTH_NONE);
  assign lane_ready = (lane_fresh | lane_fts_now) & lane_lock;
  assign exit_allowed = exit_wait & rx_peer_idle & exit_fit & ~train_apply & ~disabled;

  // Fit and delay of every lane at each step. A ready lane keeps its offset
  // while it stays locked, so the held one is used. Any other lane can only
  // get ready with the FTS arriving now, and takes that word's offset. The
  // FTS check, which follows the CRC, then only decides whether the exit
  // applies and how many slots it skips, which keeps the path from the PHY
  // word short. Lanes that do not fit are parked at delay 0.
  always @(*) begin : exit_lanes
    integer       step;
    integer       lane;
    integer       index;
    reg     [2:0] offset_value;
    reg     [2:0] delay_value;
    for (step = 0; step < 3; step = step + 1) begin
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
        index = NUM_LANES * step + lane;
        offset_value = (lane_fresh[lane] | ~active_mask[lane]) ? lane_offset[3*lane+:3] :
            lane_offset_now[3*lane+:3];
        delay_value = alignment + step[2:0] - offset_value;
        exit_lane_fit[index] = (delay_value <= 3'd2);
        exit_lane_delay[2*index+:2] = (delay_value <= 3'd2) ? delay_value[1:0] : 2'd0;
      end
    end
  end

  assign exit_fit0 = ((exit_lane_fit[0+:NUM_LANES] & active_mask) == active_mask);
  assign exit_fit1 = ((exit_lane_fit[NUM_LANES+:NUM_LANES] & active_mask) == active_mask);
  assign exit_fit2 = ((exit_lane_fit[2*NUM_LANES+:NUM_LANES] & active_mask) == active_mask);
  assign exit_fit = exit_fit0 | exit_fit1 | exit_fit2;
  assign exit_step = exit_fit0 ? 2'd0 : (exit_fit1 ? 2'd1 : 2'd2);
  assign exit_align = alignment + {1'b0, exit_step};
  assign exit_apply = exit_allowed & ((lane_ready & active_mask) == active_mask);
  assign exit_delays = exit_fit0 ? exit_lane_delay[0+:2*NUM_LANES] :
      (exit_fit1 ? exit_lane_delay[2*NUM_LANES+:2*NUM_LANES] :
       exit_lane_delay[4*NUM_LANES+:2*NUM_LANES]);

  // Empty slots after the exit. A lane shows the FTS it delivers now after its
  // new delay, and one it delivered in the previous cycle a slot earlier, and
  // every slot up to those is skipped. Only the first slot can hold a word
  // from before a lane locked, from a lane at delay 2 whose first ready FTS
  // arrives now. The decode checks every other lane of the skipped slots.
  always @(*) begin : exit_skips
    integer lane;
    reg [1:0] delay;
    reg fts_arriving;
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      delay = exit_delays[2*lane+:2];
      fts_arriving = lane_fts_now[lane] | ~lane_fresh[lane];
      exit_skip2[lane] = active_mask[lane] & fts_arriving & (delay == 2'd2);
      exit_skip1[lane] = active_mask[lane] & ((fts_arriving & (delay != 2'd0)) |
          (lane_fts_seen[lane] & (delay == 2'd2)));
    end
  end

  assign exit_skip = (exit_skip2 != 8'h00) ? 2'd2 : ((exit_skip1 != 8'h00) ? 2'd1 : 2'd0);

  always @(*) begin : exit_unlocked_lanes
    integer lane;
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      exit_unlocked_next[lane] = active_mask[lane] & ~lane_fresh[lane] &
          (exit_delays[2*lane+:2] == 2'd2);
    end
  end

  // marker takes the pending alignment
  assign marker_align = pending_valid ? pending_align : alignment;
  assign marker_step  = marker_align[1:0] - alignment[1:0];

  assign slot_empty   = (empty_count != 2'd0);

  // receive counter
  always @(posedge clk) begin
    if (!rst_n) begin
      rx_count <= 3'd0;
    end else begin
      rx_count <= rx_count + 3'd1;
    end
  end

  // alignment, delays, width
  always @(posedge clk) begin
    if (!rst_n) begin
      alignment   <= 3'd0;
      lane_delay  <= {2 * NUM_LANES{1'b0}};
      rx_width    <= `OLV_WIDTH_NONE;
      empty_count <= 2'd0;
    end else if (disabled) begin
      rx_width    <= `OLV_WIDTH_NONE;
      empty_count <= 2'd0;
    end else if (train_apply) begin
      alignment   <= train_align;
      lane_delay  <= delays_for(train_align, lane_offset);
      rx_width    <= dsk_train_width;
      empty_count <= 2'd2;
    end else if (marker_hit) begin
      alignment   <= marker_align;
      lane_delay  <= delays_for(marker_align, lane_offset);
      rx_width    <= marker_width;
      empty_count <= marker_step;
    end else if (exit_apply) begin
      alignment   <= exit_align;
      lane_delay  <= exit_delays;
      empty_count <= exit_skip;
    end else begin
      // While the exit is pending every lane shows its words two cycles
      // late. An exit that completes does so at most a cycle after the first
      // data word arrives, so a data word reaches the slot, and the loss
      // count, only once the exit can no longer deliver it.
      if (exit_begin) begin
        lane_delay <= {NUM_LANES{2'd2}};
      end
      if (empty_count != 2'd0) begin
        empty_count <= empty_count - 2'd1;
      end
    end
  end

  // skipped slots of an exit
  always @(posedge clk) begin
    if (!rst_n) begin
      exit_empty    <= 1'b0;
      exit_unlocked <= {NUM_LANES{1'b0}};
    end else begin
      exit_unlocked <= {NUM_LANES{exit_apply & ~marker_hit}} & exit_unlocked_next;
      if (disabled | train_apply | marker_hit) begin
        exit_empty <= 1'b0;
      end else if (exit_apply) begin
        exit_empty <= 1'b1;
      end
    end
  end

  // pending upshift alignment
  always @(posedge clk) begin
    if (!rst_n) begin
      pending_align <= 3'd0;
      pending_valid <= 1'b0;
    end else if (disabled | train_apply | marker_hit | exit_apply) begin
      pending_valid <= 1'b0;
    end else if (dsk_up_req) begin
      pending_align <= up_align;
      pending_valid <= up_fit;
    end
  end

  // request results
  always @(posedge clk) begin
    if (!rst_n) begin
      dsk_done <= 1'b0;
      dsk_fit  <= 1'b0;
    end else begin
      dsk_done <= dsk_train_req | dsk_up_req;
      dsk_fit  <= dsk_train_req ? train_apply : (dsk_up_req & up_fit & ~disabled);
    end
  end

  // L0s exit tracking
  always @(posedge clk) begin
    if (!rst_n) begin
      peer_idle_delayed <= 1'b0;
      lane_fresh        <= {NUM_LANES{1'b0}};
      exit_wait         <= 1'b0;
      rx_exit_done      <= 1'b0;
    end else begin
      peer_idle_delayed <= rx_peer_idle;
      rx_exit_done      <= exit_apply;
      // A lane that loses lock after its FTS may relock at another latency,
      // so it needs a new FTS before the exit can align.
      lane_fresh        <= exit_start ? {NUM_LANES{1'b0}} : lane_ready;
      if (disabled | train_apply | exit_apply | ~rx_peer_idle) begin
        exit_wait <= 1'b0;
      end else if (exit_begin) begin
        exit_wait <= 1'b1;
      end
    end
  end

endmodule
