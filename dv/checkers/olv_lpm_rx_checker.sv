// Assertions on the receive path

`include "olv_lpm_defs.vh"

module olv_lpm_rx_checker #(
    parameter LANE_W = 320
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             m_rx_valid,
    input logic                             m_rx_ready,
    input logic [`OLV_NUM_LANES*LANE_W-1:0] m_rx_data,
    input logic [                      2:0] link_state,
    input logic                             rx_check_en,
    input logic                             rx_peer_idle,
    input logic                             dsk_train_req,
    input logic                             dsk_up_req,
    input logic                             dsk_done,
    input logic                             rx_armed,
    input logic                             rx_marker_seen,
    input logic [                      1:0] rx_width,
    input logic                             rx_msg_valid,
    input logic                             rx_ctrl_reject,
    input logic                             rx_exit_done,
    input logic                             rx_fault,
    input logic [     2*`OLV_NUM_LANES-1:0] lane_delay,
    input logic [       `OLV_NUM_LANES-1:0] slot_lock,
    input logic [       `OLV_NUM_LANES-1:0] slot_eidle,
    input logic                             slot_empty,
    input logic                             exit_wait,
    input logic                             data_slot,
    input logic                             lost_slot,
    input logic                             flush,
    input logic [                      1:0] count_width,
    input logic                             ctrl_slot,
    input logic                             slot_abort,
    input logic                             vote_abort,
    input logic                             vote_valid,
    input logic                             marker_hit,
    input logic                             train_apply,
    input logic                             halted,
    input logic [                      1:0] chunk_count,
    input logic                             flit_complete,
    input logic                             flit_mark
);

  localparam int NUM_LANES = `OLV_NUM_LANES;

  logic [NUM_LANES-1:0] active;
  logic                 disabled;

  always_comb begin
    case (rx_width)
      `OLV_WIDTH_X8: active = 8'hFF;
      `OLV_WIDTH_X4: active = 8'h0F;
      `OLV_WIDTH_X2: active = 8'h03;
      default:       active = 8'h00;
    endcase
  end

  assign disabled = (link_state == `OLV_LINK_DISABLED);

  // Checks start at the first clock edge that sees reset. Before it every flop
  // of the design, and of this checker apart from this one, may hold a random
  // value, so the flag gets a declared initial value.
  logic reset_seen = 1'b0;
  logic checking;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen;

  // presented flit held until taken, in every link state
  a_valid_hold :
  assert property (@(posedge clk) disable iff (!checking)
      m_rx_valid && !m_rx_ready |=> m_rx_valid && $stable(m_rx_data));

  // nothing presented in reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (!reset_seen) !rst_n |-> !m_rx_valid);

  // In DISABLED a flit is newly presented only in the first cycle, when its
  // last chunk was written in the cycle before.
  a_disabled_no_new :
  assert property (@(posedge clk) disable iff (!checking)
      disabled && m_rx_valid |-> $past(m_rx_valid && !m_rx_ready) ||
          $past(!disabled && flit_complete && !flit_mark));

  // a flit is never completed for presentation while halted
  a_no_complete_halted :
  assert property (@(posedge clk) disable iff (!checking) flit_complete && !flit_mark |-> !halted);

  // while halted only a flit held from before may stay presented
  a_halted_quiet :
  assert property (@(posedge clk) disable iff (!checking) halted && m_rx_valid |-> $past(
      m_rx_valid && !m_rx_ready
  ));

  // lane delays stay in the buffer
  generate
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_delay
      a_delay_range :
      assert property (@(posedge clk) disable iff (!checking) lane_delay[2*lane+:2] != 2'd3);
    end
  endgenerate

  // data only from locked, active, non-idle lanes
  a_data_locked :
  assert property (@(posedge clk) disable iff (!checking)
      data_slot |-> ((slot_lock & active) == active) && ((slot_eidle & active) == '0) &&
          active != '0);

  // in training with the checks off a majority of the lanes is enough
  a_ctrl_locked :
  assert property (@(posedge clk) disable iff (!checking)
      ctrl_slot && (link_state != `OLV_LINK_TRAINING || rx_check_en) |->
          ((slot_lock & active) == active) && ((slot_eidle & active) == '0));

  // slot classes
  a_slot_class :
  assert property (@(posedge clk) disable iff (!checking)
      !(data_slot && ctrl_slot) && !((data_slot || ctrl_slot) && (slot_empty || halted || exit_wait)));

  // an abandoned L0s exit halts delivery
  a_exit_abandon :
  assert property (@(posedge clk) disable iff (!checking)
      exit_wait && !rx_peer_idle && !train_apply |=> halted);

  // messages only from control slots
  a_msg_from_ctrl :
  assert property (@(posedge clk) disable iff (!checking) rx_msg_valid || rx_ctrl_reject |-> $past(
      vote_valid
  ) && $past(
      ctrl_slot, 2
  ));

  a_msg_or_reject :
  assert property (@(posedge clk) disable iff (!checking) !(rx_msg_valid && rx_ctrl_reject));

  // faults only with checks on, or in the slot right after an L0s exit
  a_fault_checked :
  assert property (@(posedge clk) disable iff (!checking) rx_fault |-> $past(
      rx_check_en
  ) || $past(
      rx_check_en, 2
  ) || $past(
      rx_exit_done
  ) || $past(
      rx_exit_done, 2
  ));

  // a bad slot right after an L0s exit trains, as one in L0 does
  a_fault_after_exit :
  assert property (@(posedge clk) disable iff (!checking)
      slot_abort && rx_exit_done && link_state != `OLV_LINK_DISABLED |=> rx_fault);

  // an abort halts delivery
  a_abort_halts :
  assert property (@(posedge clk) disable iff (!checking)
      (slot_abort || vote_abort) && !train_apply |=> halted);

  a_release_on_train :
  assert property (@(posedge clk) disable iff (!checking) $fell(halted) |-> $past(train_apply));

  // deskew answers in time
  a_dsk_done :
  assert property (@(posedge clk) disable iff (!checking)
      dsk_train_req || dsk_up_req |-> ##[1:2] dsk_done);

  // marker clears the armed state
  a_marker_armed :
  assert property (@(posedge clk) disable iff (!checking) marker_hit |-> rx_armed ##1 rx_marker_seen);

  a_marker_slot :
  assert property (@(posedge clk) disable iff (!checking) marker_hit |-> ctrl_slot);

  // width moves only at reset, training, a marker or DISABLED
  a_width_change :
  assert property (@(posedge clk) disable iff (!checking) rx_width != $past(
      rx_width
  ) |-> $past(
      !rst_n || train_apply || marker_hit || disabled
  ));

  // chunk count fits the counting width
  a_chunk_range :
  assert property (@(posedge clk) disable iff (!checking)
      (count_width == `OLV_WIDTH_X8 |-> chunk_count == 2'd0) and
      (count_width == `OLV_WIDTH_X4 |-> chunk_count[1] == 1'b0));

  // lost chunks only after a fault, never delivered
  a_lost_slot :
  assert property (@(posedge clk) disable iff (!checking)
      lost_slot |-> !data_slot && !ctrl_slot && (halted || exit_wait || slot_abort || vote_abort));

  // counting width differs from the receive width only in loss mode
  a_count_width :
  assert property (@(posedge clk) disable iff (!checking)
      count_width != rx_width |-> halted || vote_abort);

  // a flush ends every partial flit
  a_flush_clears :
  assert property (@(posedge clk) disable iff (!checking) flush |=> chunk_count == 2'd0);

  // exit realignment only after the peer went idle
  a_exit_done :
  assert property (@(posedge clk) disable iff (!checking) rx_exit_done |-> $past(rx_peer_idle));

  // While an exit is pending every lane shows its words two cycles late, so
  // a flit counted lost then has no chunk that the exit can still deliver.
  a_exit_delay :
  assert property (@(posedge clk) disable iff (!checking)
      exit_wait |-> lane_delay == {NUM_LANES{2'd2}});

  a_exit_no_drop :
  assert property (@(posedge clk) disable iff (!checking)
      lost_slot && exit_wait |-> !rx_exit_done [* 4]);

  // In the two cycles after the exit applied, a lane whose slot word arrived
  // in the exit cycle or before shows it locked, unless the slot is skipped.
  // A word from before the lane's counted FTS would not be.
  logic exit_second;

  always_ff @(posedge clk) begin
    exit_second <= rst_n && rx_exit_done && !train_apply && !marker_hit;
  end

  generate
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_exit_lane
      a_exit_lane_locked :
      assert property (@(posedge clk) disable iff (!checking)
          !slot_empty && active[lane] && ((rx_exit_done && lane_delay[2*lane+:2] != 2'd0) ||
          (exit_second && lane_delay[2*lane+:2] == 2'd2)) |-> slot_lock[lane]);
    end
  endgenerate

  // held in DISABLED, for the covers
  logic held_disabled;

  always_ff @(posedge clk) begin
    if (!rst_n || !m_rx_valid || m_rx_ready) begin
      held_disabled <= 1'b0;
    end else if (disabled) begin
      held_disabled <= 1'b1;
    end
  end

  // coverage
  c_hold :
  cover property (@(posedge clk) disable iff (!checking) m_rx_valid && !m_rx_ready);
  c_present_first_disabled :
  cover property (@(posedge clk) disable iff (!checking)
      disabled && m_rx_valid && !$past(m_rx_valid && !m_rx_ready));
  c_hold_disabled_taken :
  cover property (@(posedge clk) disable iff (!checking) held_disabled && m_rx_valid && m_rx_ready);
  c_hold_disabled_taken_later :
  cover property (@(posedge clk) disable iff (!checking)
      held_disabled && !disabled && m_rx_valid && m_rx_ready);
  c_marker :
  cover property (@(posedge clk) disable iff (!checking) marker_hit);
  c_vote_abort :
  cover property (@(posedge clk) disable iff (!checking) vote_abort);
  c_exit :
  cover property (@(posedge clk) disable iff (!checking) rx_exit_done);
  c_exit_skip :
  cover property (@(posedge clk) disable iff (!checking) rx_exit_done && slot_empty);

endmodule

bind olv_lpm_rx olv_lpm_rx_checker #(
    .LANE_W(LANE_W)
) u_rx_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_rx_valid    (m_rx_valid),
    .m_rx_ready    (m_rx_ready),
    .m_rx_data     (m_rx_data),
    .link_state    (link_state),
    .rx_check_en   (rx_check_en),
    .rx_peer_idle  (rx_peer_idle),
    .dsk_train_req (dsk_train_req),
    .dsk_up_req    (dsk_up_req),
    .dsk_done      (dsk_done),
    .rx_armed      (rx_armed),
    .rx_marker_seen(rx_marker_seen),
    .rx_width      (rx_width),
    .rx_msg_valid  (rx_msg_valid),
    .rx_ctrl_reject(rx_ctrl_reject),
    .rx_exit_done  (rx_exit_done),
    .rx_fault      (rx_fault),
    .lane_delay    (lane_delay),
    .slot_lock     (slot_lock),
    .slot_eidle    (slot_eidle),
    .slot_empty    (slot_empty),
    .exit_wait     (exit_wait),
    .data_slot     (data_slot),
    .lost_slot     (lost_slot),
    .flush         (flush),
    .count_width   (count_width),
    .ctrl_slot     (u_decode.ctrl_slot),
    .slot_abort    (u_decode.slot_abort),
    .vote_abort    (u_decode.vote_abort),
    .vote_valid    (u_decode.vote_valid),
    .marker_hit    (marker_hit),
    .train_apply   (train_apply),
    .halted        (u_decode.halted),
    .chunk_count   (u_flit.chunk_count),
    .flit_complete (u_flit.complete),
    .flit_mark     (u_flit.mark)
);

// Flit assembly against a count of the flits kept here: every flit that
// completes is presented whole once or dropped with one ll_rx_drop pulse.
// The formal proof rx_assembly states the same properties.
module olv_lpm_rx_flit_checker #(
    parameter LANE_W = 320
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [                      2:0] link_state,
    input logic [`OLV_NUM_LANES*LANE_W-1:0] slot_data_n,
    input logic [                      1:0] rx_width,
    input logic [                      1:0] count_width,
    input logic                             data_slot,
    input logic                             lost_slot,
    input logic                             flush,
    input logic                             flit_partial,
    input logic                             m_rx_valid,
    input logic                             m_rx_ready,
    input logic [`OLV_NUM_LANES*LANE_W-1:0] m_rx_data,
    input logic                             rx_drop
);

  localparam int NUM_LANES = `OLV_NUM_LANES;

  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire checking = rst_n && reset_seen;
  wire disabled = (link_state == `OLV_LINK_DISABLED);

  // slots per flit at the counting width, lanes at the receive width
  logic [2:0] slots_per_flit;
  int         lanes;

  always_comb begin
    case (count_width)
      `OLV_WIDTH_X8: slots_per_flit = 3'd1;
      `OLV_WIDTH_X4: slots_per_flit = 3'd2;
      default:       slots_per_flit = 3'd4;
    endcase
    case (rx_width)
      `OLV_WIDTH_X8: lanes = 8;
      `OLV_WIDTH_X4: lanes = 4;
      default:       lanes = 2;
    endcase
  end

  // flit count
  logic                        chunk;
  logic                        flushing;
  logic                        last;
  logic                        held;
  logic                        ends_whole;
  logic                        ends_dropped;
  logic [                 2:0] position;
  logic                        marked;
  logic                        presented;
  logic                        owed;
  logic [NUM_LANES*LANE_W-1:0] assembled;
  logic [NUM_LANES*LANE_W-1:0] assembly;
  logic [                 1:0] last_rx_width;
  logic [                 1:0] last_count_width;

  always_comb begin
    chunk = data_slot || lost_slot;
    flushing = flush || disabled;
    last = chunk && (position + 3'd1 == slots_per_flit);
    held = m_rx_valid && !m_rx_ready;
    ends_whole = last && !flushing && !marked && !held && !lost_slot;
    ends_dropped = (last && !flushing && (marked || held || lost_slot)) ||
        (flushing && (position != 3'd0 || chunk));
    assembled = assembly;
    if (data_slot) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane < lanes) begin
          assembled[(int'(position)*lanes+lane)*LANE_W+:LANE_W] = ~slot_data_n[lane*LANE_W+:LANE_W];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    last_rx_width    <= rx_width;
    last_count_width <= count_width;
    if (!rst_n) begin
      position  <= 3'd0;
      marked    <= 1'b0;
      presented <= 1'b0;
      owed      <= 1'b0;
    end else begin
      if (flushing) begin
        position <= 3'd0;
        marked   <= 1'b0;
      end else if (chunk) begin
        position <= last ? 3'd0 : position + 3'd1;
        marked   <= !last && (marked || held || lost_slot);
        assembly <= assembled;
      end
      if (ends_whole) begin
        presented <= 1'b1;
      end else if (m_rx_ready) begin
        presented <= 1'b0;
      end
      owed <= ends_dropped;
    end
  end

  // what the decode promises the assembly
  a_width_at_boundary :
  assert property (@(posedge clk) disable iff (!checking)
      $past(rst_n) && (rx_width != last_rx_width || count_width != last_count_width) |->
      !flit_partial);

  a_data_slot_width :
  assert property (@(posedge clk) disable iff (!checking)
      data_slot |-> rx_width != `OLV_WIDTH_NONE && count_width == rx_width && !lost_slot);

  a_no_slot_disabled :
  assert property (@(posedge clk) disable iff (!checking)
      disabled |-> !data_slot && !lost_slot && !flush);

  // flit boundaries agree
  a_flit_boundary :
  assert property (@(posedge clk) disable iff (!checking) flit_partial == (position != 3'd0));

  // A whole flit is presented, in chunk order, until taken, and only then.
  // DISABLED drops only the flits in assembly.
  a_presented :
  assert property (@(posedge clk) disable iff (!checking) m_rx_valid == presented);

  a_whole_flit :
  assert property (@(posedge clk) disable iff (!checking) ends_whole |=> m_rx_data == $past(
      assembled
  ));

  a_held_unchanged :
  assert property (@(posedge clk) disable iff (!checking)
      m_rx_valid && !m_rx_ready |=> $stable(m_rx_data));

  // a dropped flit is never presented, and each drop gives one pulse
  a_dropped_hidden :
  assert property (@(posedge clk) disable iff (!checking)
      ends_dropped |=> !m_rx_valid || $past(held));

  // at most one flit ends dropped in a cycle, and its pulse follows at once
  a_drop_pulses :
  assert property (@(posedge clk) disable iff (!checking) rx_drop == owed);

  c_whole_held :
  cover property (@(posedge clk) disable iff (!checking) ends_dropped && held);

endmodule

bind olv_lpm_rx_flit olv_lpm_rx_flit_checker #(
    .LANE_W(LANE_W)
) u_rx_flit_checker (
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

// A lane's slot word and its status come from the one PHY cycle its delay
// picks. The formal proof rx_lock (lane) states the same property.
module olv_lpm_rx_lane_checker #(
    parameter LANE_W = 320
) (
    input logic              clk,
    input logic              rst_n,
    input logic [LANE_W-1:0] phy_data,
    input logic              phy_ctrl,
    input logic              phy_lock,
    input logic              phy_eidle,
    input logic [       1:0] delay,
    input logic [LANE_W-1:0] slot_data_n,
    input logic              slot_ctrl,
    input logic              slot_lock,
    input logic              slot_eidle
);

  // cycles since reset, up to 2
  /* verilator lint_off PROCASSINIT */
  logic [1:0] age = 2'd0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= 2'd0;
    end else if (age != 2'd2) begin
      age <= age + 2'd1;
    end
  end

  a_lane_delay_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      delay == 2'd0 || delay == 2'd3 |-> ~slot_data_n == phy_data && slot_ctrl == phy_ctrl &&
      slot_lock == phy_lock && slot_eidle == phy_eidle);

  a_lane_delay_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      delay == 2'd1 && age >= 2'd1 |-> ~slot_data_n == $past(phy_data) &&
      slot_ctrl == $past(phy_ctrl) && slot_lock == $past(phy_lock) && slot_eidle == $past(phy_eidle));

  a_lane_delay_2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      delay == 2'd2 && age == 2'd2 |-> ~slot_data_n == $past(phy_data, 2) &&
      slot_ctrl == $past(phy_ctrl, 2) && slot_lock == $past(phy_lock, 2) &&
      slot_eidle == $past(phy_eidle, 2));

endmodule

bind olv_lpm_rx_lane olv_lpm_rx_lane_checker #(
    .LANE_W(LANE_W)
) u_rx_lane_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .phy_data   (phy_data),
    .phy_ctrl   (phy_ctrl),
    .phy_lock   (phy_lock),
    .phy_eidle  (phy_eidle),
    .delay      (delay),
    .slot_data_n(slot_data_n),
    .slot_ctrl  (slot_ctrl),
    .slot_lock  (slot_lock),
    .slot_eidle (slot_eidle)
);

// The vote counts only lanes that were usable in their control slot. The
// formal proof rx_lock (decode) states the same property.
module olv_lpm_rx_vote_checker (
    input logic                      clk,
    input logic                      rst_n,
    input logic [`OLV_NUM_LANES-1:0] slot_lock,
    input logic [`OLV_NUM_LANES-1:0] slot_eidle,
    input logic [               1:0] rx_width,
    input logic                      ctrl_slot,
    input logic                      vote_valid,
    input logic [`OLV_NUM_LANES-1:0] vote_crc_ok
);

  logic [`OLV_NUM_LANES-1:0] active;
  logic [`OLV_NUM_LANES-1:0] vote_lanes;

  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  always_comb begin
    case (rx_width)
      `OLV_WIDTH_X8: active = 8'hFF;
      `OLV_WIDTH_X4: active = 8'h0F;
      `OLV_WIDTH_X2: active = 8'h03;
      default:       active = 8'h00;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vote_lanes <= '0;
    end else if (ctrl_slot) begin
      vote_lanes <= slot_lock & ~slot_eidle & active;
    end
  end

  a_vote_usable_lanes :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      vote_valid |-> (vote_crc_ok & ~vote_lanes) == '0);

endmodule

bind olv_lpm_rx_decode olv_lpm_rx_vote_checker u_rx_vote_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .slot_lock  (slot_lock),
    .slot_eidle (slot_eidle),
    .rx_width   (rx_width),
    .ctrl_slot  (ctrl_slot),
    .vote_valid (vote_valid),
    .vote_crc_ok(vote_crc_ok)
);
