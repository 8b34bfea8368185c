// Receive slot decode: slot checks, armed marker, majority vote

`include "olv_lpm_defs.vh"

// Every aligned slot of the active lanes is classed as data, control or
// ignored, and checked for lane status, block-type agreement and a control
// slot inside a flit. While armed, the marker is recognised in its own slot by
// comparing each lane with the expected block. The general vote runs one cycle
// behind on a registered copy of the slot, so its result, and any lost or bad
// marker it finds, is known in the cycle after the slot. A failed check halts
// delivery until a training alignment succeeds. From the faulty slot on, and
// while an L0s exit is pending, each lane counts the flits it still receives,
// and we report a lost flit whenever one lane has seen more than we reported.
module olv_lpm_rx_decode (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire [                          2:0] link_state,
    input  wire                                 rx_check_en,
    input  wire [`OLV_NUM_LANES*`OLV_BLK_W-1:0] slot_block,
    input  wire [           `OLV_NUM_LANES-1:0] slot_ctrl,
    input  wire [           `OLV_NUM_LANES-1:0] slot_crc_ok,
    input  wire [           `OLV_NUM_LANES-1:0] slot_lock,
    input  wire [           `OLV_NUM_LANES-1:0] slot_eidle,
    input  wire [                          1:0] rx_width,
    input  wire [                          2:0] rx_count,
    input  wire [                          2:0] alignment,
    input  wire                                 slot_empty,
    input  wire                                 exit_empty,
    input  wire [           `OLV_NUM_LANES-1:0] exit_unlocked,
    input  wire                                 exit_wait,
    input  wire                                 exit_done,
    input  wire                                 follow_start,
    input  wire                                 rx_peer_idle,
    input  wire                                 train_apply,
    input  wire                                 flit_partial,
    input  wire                                 rx_arm,
    input  wire [                          1:0] rx_arm_width,
    input  wire [                          1:0] rx_arm_tag,
    input  wire                                 rx_disarm,
    output wire                                 data_slot,
    output wire                                 lost_slot,
    output wire                                 flush,
    output wire [                          1:0] count_width,
    output wire                                 marker_hit,
    output reg  [                          1:0] armed_width,
    output reg                                  rx_armed,
    output reg                                  rx_marker_seen,
    output reg                                  rx_msg_valid,
    output reg  [               `OLV_MSG_W-1:0] rx_msg,
    output reg                                  rx_data_slot,
    output reg                                  rx_ctrl_reject,
    output reg                                  rx_peer_train,
    output reg                                  rx_fault
);

  localparam NUM_LANES = `OLV_NUM_LANES;
  localparam BLK_W = `OLV_BLK_W;
  localparam MSG_W = `OLV_MSG_W;
  localparam NUM_CANDIDATES = 4;
  localparam [7:0] TYPE_MARKER = `OLV_BT_MARKER;
  localparam [7:0] TYPE_TRAIN = `OLV_BT_TRAIN;
  localparam [7:0] TYPE_FTS = `OLV_BT_FTS;

  // lanes of a width
  function [NUM_LANES-1:0] width_mask;
    input [1:0] width;
    begin
      case (width)
        `OLV_WIDTH_X8: width_mask = 8'hFF;
        `OLV_WIDTH_X4: width_mask = 8'h0F;
        `OLV_WIDTH_X2: width_mask = 8'h03;
        default:       width_mask = 8'h00;
      endcase
    end
  endfunction

  // block of this type and lane number, the other fields masked
  function lane_block;
    input [BLK_W-1:0] block;
    input [7:0] block_type;
    input [2:0] lane;
    reg [BLK_W-1:0] expected;
    reg [BLK_W-1:0] care;
    begin
      expected = {BLK_W{1'b0}};
      care = {BLK_W{1'b0}};
      expected[`OLV_F_TYPE] = block_type;
      expected[`OLV_F_LANE] = lane;
      care[`OLV_F_TYPE] = 8'hFF;
      care[`OLV_F_LANE] = 3'h7;
      lane_block = (((block ^ expected) & care) == {BLK_W{1'b0}});
    end
  endfunction

  // TRAIN or FTS of any lane
  function per_lane_block;
    input [MSG_W-1:0] msg;
    reg [MSG_W-1:0] care;
    begin
      care = {MSG_W{1'b0}};
      care[`OLV_F_TYPE] = 8'hFF;
      per_lane_block = ((msg & care) == {{(MSG_W - 8) {1'b0}}, TYPE_TRAIN}) ||
          ((msg & care) == {{(MSG_W - 8) {1'b0}}, TYPE_FTS});
    end
  endfunction

  // lanes set in a mask
  function [3:0] lane_count;
    input [NUM_LANES-1:0] lanes;
    integer lane;
    begin
      lane_count = 4'd0;
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
        lane_count = lane_count + {3'd0, lanes[lane]};
      end
    end
  endfunction

  // strictly more than half of the active lanes
  function majority;
    input [NUM_LANES-1:0] votes;
    input [1:0] width;
    reg [3:0] count;
    begin
      count = lane_count(votes);
      case (width)
        `OLV_WIDTH_X8: majority = (count >= 4'd5);
        `OLV_WIDTH_X4: majority = (count >= 4'd3);
        `OLV_WIDTH_X2: majority = (count >= 4'd2);
        default:       majority = 1'b0;
      endcase
    end
  endfunction

  wire                       disabled;
  reg                        halted;
  wire [      NUM_LANES-1:0] active_mask;

  // slot checks
  wire                       slot_live;
  wire                       slot_considered;
  wire [      NUM_LANES-1:0] lane_bad;
  wire [      NUM_LANES-1:0] lane_voting;
  wire                       all_ctrl;
  wire                       no_ctrl;
  wire                       vote_tolerant;
  wire                       ctrl_majority;
  wire                       slot_is_ctrl;
  wire                       slot_good;
  wire                       inside_flit;
  wire                       slot_data_ok;
  wire                       ctrl_slot;
  wire                       slot_abort;
  wire                       skip_checked;
  wire [      NUM_LANES-1:0] skip_bad;
  wire                       skip_abort;
  wire                       vote_abort;
  wire                       fault_now;
  wire                       halt_fault;
  reg                        halt_unreported;

  // loss counting
  wire [      NUM_LANES-1:0] lane_good;
  wire [      NUM_LANES-1:0] lane_trusted;
  wire                       fault_mode;
  wire                       exit_abandon;
  reg  [      NUM_LANES-1:0] lane_tainted;
  wire                       loss_mode;
  wire [      NUM_LANES-1:0] loss_lanes;
  wire [      NUM_LANES-1:0] loss_usable;
  wire [      NUM_LANES-1:0] loss_chunk;
  wire [                1:0] loss_last;
  wire [                1:0] loss_phase_init;
  reg  [      NUM_LANES-1:0] loss_start;
  reg  [      NUM_LANES-1:0] loss_ahead;
  reg  [    2*NUM_LANES-1:0] loss_phase_next;
  reg  [    2*NUM_LANES-1:0] loss_behind_next;
  reg  [      NUM_LANES-1:0] loss_out_next;
  wire                       loss_report;
  reg                        loss_run_reg;
  reg  [    2*NUM_LANES-1:0] loss_phase_reg;
  reg  [    2*NUM_LANES-1:0] loss_behind_reg;
  reg  [      NUM_LANES-1:0] loss_out_reg;
  reg  [      NUM_LANES-1:0] loss_seen_reg;
  wire                       marker_part;
  wire                       lost_switch;
  wire                       vote_switch;
  wire [                1:0] vote_switch_width;
  reg                        loss_width_valid;
  reg  [                1:0] loss_width;

  // armed marker compare
  reg  [                1:0] armed_tag;
  wire [                2:0] expected_slot;
  wire [          MSG_W-1:0] marker_msg;
  wire [                7:0] marker_crc;
  wire [          BLK_W-1:0] marker_block;
  reg  [      NUM_LANES-1:0] marker_match;
  wire                       marker_found;

  // aligned TRAIN
  reg  [      NUM_LANES-1:0] lane_train;
  wire                       any_train;

  // vote stage
  reg                        vote_valid;
  reg  [NUM_LANES*MSG_W-1:0] vote_msg;
  reg  [      NUM_LANES-1:0] vote_crc_ok;
  reg  [                1:0] vote_width;
  reg                        vote_armed;
  reg                        vote_marker_hit;
  reg                        vote_marker_part;
  reg                        vote_check_en;
  reg  [      NUM_LANES-1:0] vote_is_train;
  reg  [ NUM_CANDIDATES-1:0] vote_accept;
  reg  [          MSG_W-1:0] vote_winner;
  wire                       vote_any_accept;
  wire                       vote_train_slot;
  wire                       vote_lost_marker;
  wire                       vote_bad_marker;

  assign disabled = (link_state == `OLV_LINK_DISABLED);
  assign active_mask = width_mask(rx_width);

  // slot classification
  assign slot_live = ~slot_empty & ~disabled & (active_mask != 8'h00);
  // The power control stops the checks in the cycle following starts, and
  // the exit wait begins a cycle later, so that slot is skipped. It holds the
  // peer's guard IDLE, and a bad lane there must not halt the receiver.
  assign slot_considered = slot_live & ~halted & ~exit_wait & ~follow_start;
  assign lane_good = active_mask & slot_lock & ~slot_eidle;
  assign lane_trusted = lane_good & ~lane_tainted;
  assign lane_bad = active_mask & ~lane_trusted;
  assign lane_voting = active_mask & ~lane_bad & slot_ctrl;
  assign all_ctrl = ((slot_ctrl & active_mask) == active_mask);
  assign no_ctrl = ((slot_ctrl & active_mask) == 8'h00);

  // In training with the checks off, a slot in which more than half of the
  // active lanes are usable and carry a control block is a control slot, and
  // only those lanes vote. A lane that lost lock or went idle there is tainted
  // until the next training alignment, since it may relock at another latency.
  assign vote_tolerant = (link_state == `OLV_LINK_TRAINING) & ~rx_check_en;
  assign ctrl_majority = vote_tolerant & majority(lane_voting, rx_width);
  assign slot_is_ctrl = all_ctrl | ctrl_majority;
  assign slot_good = slot_considered &
      (((lane_bad == 8'h00) & (all_ctrl | no_ctrl)) | ctrl_majority);
  assign inside_flit = slot_good & slot_is_ctrl & flit_partial;

  // The slots that an L0s exit skips hold the end of the FTS run, and a lane
  // that loses lock there may come back at another latency, so its status is
  // checked. A lane whose first skipped word may predate its lock is not.
  assign skip_checked = slot_empty & exit_empty & ~disabled & ~halted & (active_mask != 8'h00);
  assign skip_bad = active_mask & ~exit_unlocked & ~lane_good;
  assign skip_abort = skip_checked & (skip_bad != 8'h00);

  // an unusable slot halts even with checks off, because it may have held the
  // marker or a chunk, and skipping it would misassemble the next flits
  assign slot_abort = (slot_considered & ~slot_good) | inside_flit | skip_abort;

  assign slot_data_ok = slot_good & no_ctrl;
  assign data_slot = slot_data_ok & ~vote_abort;
  assign ctrl_slot = slot_good & slot_is_ctrl & ~inside_flit;

  // A lane that was bad at any slot since a fault may come back at another
  // latency, so it is not trusted (lane_trusted) until training. While an L0s
  // exit is pending the deskew holds every lane at delay 2, so a chunk reaches
  // the loss count only once the exit can no longer deliver it.
  assign fault_mode = halted | slot_abort | vote_abort;
  assign loss_mode = fault_mode | exit_wait;

  // An L0s exit given up by the power control means training, which after a
  // failed exit delivers nothing until the new alignment.
  assign exit_abandon = exit_wait & ~rx_peer_idle;

  // Lost flits. In loss mode every slot ends the flit in progress, which is
  // dropped if it had a chunk. Each lane of the counting width also counts on
  // its own the flits it sees a chunk of, by its position within the flit, so
  // a lane that relocked at another latency still counts right. We keep how
  // far each lane is behind the flits reported so far, and report one more
  // flit whenever a lane level with the reports starts a flit. A lane more
  // than three flits behind, or one that drops out after it has seen data,
  // stays out of the count until loss mode ends, so the count can fall short
  // but never exceeds the flits received.
  assign loss_lanes = width_mask(count_width);
  assign loss_usable = loss_lanes & slot_lock & ~slot_eidle;
  assign loss_chunk = loss_usable & ~slot_ctrl;
  assign loss_last = (count_width == `OLV_WIDTH_X2) ? 2'd3 :
      ((count_width == `OLV_WIDTH_X4) ? 2'd1 : 2'd0);

  // The flit in progress is dropped by the flush. A lane entering loss mode
  // inside it waits for at most the rest of it before a new flit can start.
  assign loss_phase_init = {1'b0, flit_partial};

  always @(*) begin : loss_lane_start
    integer lane;
    reg [1:0] phase;
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      phase = loss_run_reg ? loss_phase_reg[2*lane+:2] : loss_phase_init;
      loss_start[lane] = loss_chunk[lane] & (phase == 2'd0) & ~loss_out_reg[lane];
      loss_ahead[lane] = loss_start[lane] & (loss_behind_reg[2*lane+:2] == 2'd0);
      if (!loss_chunk[lane] || phase == loss_last) begin
        loss_phase_next[2*lane+:2] = 2'd0;
      end else begin
        loss_phase_next[2*lane+:2] = phase + 2'd1;
      end
    end
  end

  assign loss_report = slot_live & loss_mode & ~train_apply & (loss_ahead != 8'h00);

  always @(*) begin : loss_lane_behind
    integer lane;
    reg [1:0] behind;
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      behind = loss_behind_reg[2*lane+:2];
      loss_behind_next[2*lane+:2] = behind;
      loss_out_next[lane] = loss_out_reg[lane] | (loss_seen_reg[lane] & ~loss_usable[lane]);
      if (loss_report && !loss_start[lane]) begin
        if (behind == 2'd3) begin
          loss_out_next[lane] = 1'b1;
        end else begin
          loss_behind_next[2*lane+:2] = behind + 2'd1;
        end
      end else if (!loss_report && loss_start[lane]) begin
        loss_behind_next[2*lane+:2] = behind - 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      loss_run_reg    <= 1'b0;
      loss_phase_reg  <= {2 * NUM_LANES{1'b0}};
      loss_behind_reg <= {2 * NUM_LANES{1'b0}};
      loss_out_reg    <= {NUM_LANES{1'b0}};
      loss_seen_reg   <= {NUM_LANES{1'b0}};
    end else if (!loss_mode || train_apply) begin
      loss_run_reg    <= 1'b0;
      loss_behind_reg <= {2 * NUM_LANES{1'b0}};
      loss_out_reg    <= {NUM_LANES{1'b0}};
      loss_seen_reg   <= {NUM_LANES{1'b0}};
    end else begin
      loss_run_reg <= 1'b1;
      if (slot_live) begin
        loss_phase_reg  <= loss_phase_next;
        loss_behind_reg <= loss_behind_next;
        loss_out_reg    <= loss_out_next;
        loss_seen_reg   <= loss_seen_reg | loss_chunk;
      end else if (!loss_run_reg) begin
        loss_phase_reg <= {NUM_LANES{loss_phase_init}};
      end
    end
  end

  assign lost_slot = loss_report;
  assign flush = (slot_live & loss_mode) | train_apply;

  // expected marker block
  assign expected_slot = rx_count - alignment;
  assign marker_msg = {{(MSG_W - 15) {1'b0}}, armed_tag, armed_width, expected_slot, TYPE_MARKER};

  olv_lpm_crc8 u_marker_crc (
      .msg(marker_msg),
      .crc(marker_crc)
  );

  assign marker_block = {marker_crc, marker_msg};

  always @(*) begin : marker_lanes
    integer lane;
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      marker_match[lane] = (slot_block[BLK_W*lane+:BLK_W] == marker_block);
    end
  end

  assign marker_found = rx_armed & ctrl_slot & majority(marker_match & lane_voting, rx_width);
  assign marker_hit = marker_found & ~vote_abort;
  assign marker_part = rx_armed & ((marker_match & lane_trusted & slot_ctrl) != 8'h00);

  // A marker lost to a fault or a failed vote still switched the peer, so the
  // chunks that follow are counted at the marker's width.
  assign lost_switch = slot_live & fault_mode & marker_part;
  assign vote_switch = (vote_lost_marker & vote_marker_part) | vote_bad_marker;
  assign vote_switch_width = vote_bad_marker ? vote_winner[`OLV_F_WIDTH] : armed_width;
  assign count_width = vote_switch ? vote_switch_width : (loss_width_valid ? loss_width : rx_width);

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_tainted <= {NUM_LANES{1'b0}};
    end else if (disabled | train_apply) begin
      lane_tainted <= {NUM_LANES{1'b0}};
    end else if ((slot_live & fault_mode & ~exit_wait) | (slot_considered & vote_tolerant)) begin
      lane_tainted <= lane_tainted | (active_mask & ~lane_good);
    end else if (skip_abort) begin
      lane_tainted <= lane_tainted | skip_bad;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      loss_width_valid <= 1'b0;
      loss_width       <= `OLV_WIDTH_NONE;
    end else if (disabled | train_apply) begin
      loss_width_valid <= 1'b0;
    end else if (vote_switch) begin
      loss_width_valid <= 1'b1;
      loss_width       <= vote_switch_width;
    end else if (lost_switch) begin
      loss_width_valid <= 1'b1;
      loss_width       <= armed_width;
    end
  end

  // aligned TRAIN on an active lane
  always @(*) begin : train_lanes
    integer lane;
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      lane_train[lane] = active_mask[lane] & ~slot_empty & slot_lock[lane] & slot_ctrl[lane] &
          slot_crc_ok[lane] & lane_block(slot_block[BLK_W*lane+:BLK_W], TYPE_TRAIN, lane[2:0]);
    end
  end

  assign any_train = |lane_train;

  // vote stage register
  always @(posedge clk) begin
    if (!rst_n) begin
      vote_valid       <= 1'b0;
      vote_crc_ok      <= {NUM_LANES{1'b0}};
      vote_width       <= `OLV_WIDTH_NONE;
      vote_armed       <= 1'b0;
      vote_marker_hit  <= 1'b0;
      vote_marker_part <= 1'b0;
      vote_check_en    <= 1'b0;
    end else begin
      vote_valid <= ctrl_slot & ~vote_abort;
      if (ctrl_slot) begin
        vote_crc_ok      <= slot_crc_ok & lane_voting;
        vote_width       <= rx_width;
        vote_armed       <= rx_armed;
        vote_marker_hit  <= marker_hit;
        vote_marker_part <= marker_part;
        vote_check_en    <= rx_check_en | exit_done;
      end
    end
  end

  // slot messages, not reset
  always @(posedge clk) begin : vote_capture
    integer lane;
    if (ctrl_slot) begin
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
        vote_msg[MSG_W*lane+:MSG_W] <= slot_block[BLK_W*lane+:MSG_W];
      end
    end
  end

  // candidates on lanes 0 to 3 against every lane
  always @(*) begin : vote_count
    integer candidate;
    integer lane;
    reg [NUM_LANES-1:0] agree;
    for (candidate = 0; candidate < NUM_CANDIDATES; candidate = candidate + 1) begin
      for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
        agree[lane] = vote_crc_ok[lane] &
            (vote_msg[MSG_W*lane+:MSG_W] == vote_msg[MSG_W*candidate+:MSG_W]);
      end
      vote_accept[candidate] = vote_crc_ok[candidate] & majority(agree, vote_width);
    end
  end

  always @(*) begin : vote_pick
    integer candidate;
    vote_winner = vote_msg[MSG_W*(NUM_CANDIDATES-1)+:MSG_W];
    for (candidate = NUM_CANDIDATES - 2; candidate >= 0; candidate = candidate - 1) begin
      if (vote_accept[candidate]) begin
        vote_winner = vote_msg[MSG_W*candidate+:MSG_W];
      end
    end
  end

  always @(*) begin : vote_train
    integer lane;
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      vote_is_train[lane] = vote_crc_ok[lane] & per_lane_block(vote_msg[MSG_W*lane+:MSG_W]);
    end
  end

  // TRAIN and FTS are per-lane blocks and take no part in the vote
  assign vote_train_slot = |vote_is_train;
  assign vote_any_accept = |vote_accept;
  assign vote_lost_marker = vote_valid & ~vote_train_slot & vote_armed & ~vote_any_accept;
  assign vote_bad_marker  = vote_valid & ~vote_train_slot & vote_any_accept & ~vote_marker_hit &
      (vote_winner[`OLV_F_TYPE] == TYPE_MARKER);
  assign vote_abort = vote_lost_marker | vote_bad_marker;

  // halt and fault
  // The power control turns the checks on only in the second cycle after an
  // L0s exit, so the slot right after the exit takes its checks from the
  // exit itself. Otherwise a bad slot there would halt with no training.
  assign fault_now = (slot_abort & (rx_check_en | exit_done)) | (vote_abort & vote_check_en);

  // A stop with the checks off, for example by idle lanes late in
  // configuration, can last into L0. We keep it and report it as a fault in
  // the first slot with the checks on, since only a training restarts the
  // receiver.
  assign halt_fault = slot_live & halt_unreported & rx_check_en;

  always @(posedge clk) begin
    if (!rst_n) begin
      halt_unreported <= 1'b0;
    end else if (disabled | train_apply | halt_fault) begin
      halt_unreported <= 1'b0;
    end else if ((slot_abort | vote_abort | exit_abandon) & ~fault_now) begin
      halt_unreported <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      halted   <= 1'b1;
      rx_fault <= 1'b0;
    end else begin
      rx_fault <= (fault_now | halt_fault) & ~disabled;
      if (disabled) begin
        halted <= 1'b1;
      end else if (train_apply) begin
        halted <= 1'b0;
      end else if (slot_abort | vote_abort | exit_abandon) begin
        halted <= 1'b1;
      end
    end
  end

  // armed state
  always @(posedge clk) begin
    if (!rst_n) begin
      rx_armed    <= 1'b0;
      armed_width <= `OLV_WIDTH_NONE;
      armed_tag   <= 2'd0;
    end else if (rx_arm) begin
      rx_armed    <= 1'b1;
      armed_width <= rx_arm_width;
      armed_tag   <= rx_arm_tag;
    end else if (disabled | rx_disarm | marker_hit | any_train) begin
      rx_armed <= 1'b0;
    end
  end

  // events
  always @(posedge clk) begin
    if (!rst_n) begin
      rx_marker_seen <= 1'b0;
      rx_msg_valid   <= 1'b0;
      rx_data_slot   <= 1'b0;
      rx_ctrl_reject <= 1'b0;
      rx_peer_train  <= 1'b0;
    end else begin
      rx_marker_seen <= marker_hit;
      rx_msg_valid   <= vote_valid & ~vote_train_slot & vote_any_accept & ~vote_bad_marker;
      rx_data_slot   <= data_slot;
      rx_ctrl_reject <= vote_valid & ~vote_train_slot & ~vote_any_accept;
      rx_peer_train  <= any_train & rx_check_en;
    end
  end

  always @(posedge clk) begin
    if (vote_valid) begin
      rx_msg <= vote_winner;
    end
  end

endmodule
