// Olivares-RPL link control
//
// We keep the layer state and run the INIT exchange with the peer, and we count
// the credits of both directions: per VC the slots used in the peer's region
// against the peer's returns, and the freed counts we still owe the peer in
// our headers. From the same counts we decide when an INIT or an ACK flit is
// due, when to ask the peer for a credit refresh, and when the layer is idle
// enough to acknowledge the LPM's quiesce request.

`include "olv_rpl_defs.vh"

module olv_rpl_link #(
    parameter NUM_VC = 2
) (
    input wire clk,
    input wire rst_n,

    // configuration
    input wire                             cfg_enable,
    input wire                             cfg_split_ok,
    input wire [NUM_VC*`OLV_RPL_CNT_W-1:0] cfg_credit,
    input wire [ `OLV_RPL_ACK_DELAY_W-1:0] cfg_ack_delay,
    input wire [     `OLV_RPL_TIMER_W-1:0] cfg_init_interval,
    input wire [     `OLV_RPL_TIMER_W-1:0] cfg_refresh_timeout,

    // Olivares-LPM control
    input  wire ll_link_up,
    input  wire ll_quiesce_req,
    output wire ll_quiesce_ack,

    // transaction layer status
    output wire tl_up,
    output wire tl_flushed,

    // layer state
    output wire [     `OLV_RPL_STATE_W-1:0] state,
    output wire                             running,
    output wire                             rx_enable,
    output wire                             flush,
    output wire                             peer_init_seen,
    output wire [NUM_VC*`OLV_RPL_CNT_W-1:0] local_size,

    // transmit scheduling
    output wire [                NUM_VC-1:0] tx_credit,
    output wire [                NUM_VC-1:0] tx_credit_two,
    output wire [NUM_VC*`OLV_RPL_SLOT_W-1:0] tx_slot,
    output wire                              init_due,
    output wire                              ack_due,
    output wire                              hdr_credit_valid,
    output wire [         `OLV_RPL_VC_W-1:0] hdr_credit_vc,
    output wire [        `OLV_RPL_CNT_W-1:0] hdr_credit_count,
    output wire                              hdr_refresh,

    // received INIT
    input wire                             rx_init,
    input wire                             rx_init_seen,
    input wire [NUM_VC*`OLV_RPL_CNT_W-1:0] rx_init_credit,

    // common fields of a handled DATA or ACK flit
    input wire                      rx_hdr_ok,
    input wire                      rx_credit_valid,
    input wire [ `OLV_RPL_VC_W-1:0] rx_credit_vc,
    input wire [`OLV_RPL_CNT_W-1:0] rx_credit_count,
    input wire                      rx_refresh,
    input wire                      rx_dup,

    // transmit
    input wire                       tx_load,
    input wire [`OLV_RPL_TYPE_W-1:0] tx_load_type,
    input wire                       tx_data_load,
    input wire [  `OLV_RPL_VC_W-1:0] tx_data_vc,
    input wire                       tx_valid,
    input wire                       tx_taken,
    input wire                       out_valid,
    input wire [`OLV_RPL_TYPE_W-1:0] out_type,

    // sequence tracker, replay and receive buffers
    input wire [       `OLV_RPL_SEQ_W-1:0] seq_ack,
    input wire                             nak_valid,
    input wire                             replay_empty,
    input wire                             rxbuf_empty,
    input wire [NUM_VC*`OLV_RPL_CNT_W-1:0] freed,

    // events
    output wire ev_up,
    output wire ev_flush,
    output wire ev_refresh,
    output wire ev_credit_err
);

  localparam SEQ_W = `OLV_RPL_SEQ_W;
  localparam VC_W = `OLV_RPL_VC_W;
  localparam SLOT_W = `OLV_RPL_SLOT_W;
  localparam CNT_W = `OLV_RPL_CNT_W;
  localparam STATE_W = `OLV_RPL_STATE_W;
  localparam TIMER_W = `OLV_RPL_TIMER_W;
  localparam DELAY_W = `OLV_RPL_ACK_DELAY_W;
  localparam MAX_VC = `OLV_RPL_MAX_VC;

  localparam [STATE_W-1:0] ST_DISABLED = `OLV_RPL_ST_DISABLED;
  localparam [STATE_W-1:0] ST_INIT = `OLV_RPL_ST_INIT;
  localparam [STATE_W-1:0] ST_RUNNING = `OLV_RPL_ST_RUNNING;

  localparam integer LAST_VC_NUM = NUM_VC - 1;
  localparam [VC_W-1:0] LAST_VC = LAST_VC_NUM[VC_W-1:0];

  // largest region the slot field can address
  localparam [CNT_W-1:0] MAX_REGION = `OLV_RPL_WINDOW;

  // layer state
  reg  [     STATE_W-1:0] state_reg;
  reg  [     STATE_W-1:0] state_next;
  reg                     peer_init_seen_reg;
  reg                     tl_up_reg;
  reg                     flushed_reg;
  reg                     ev_up_reg;
  reg                     cause_kept_reg;
  wire                    cause_kept_next;
  wire                    run_cause;
  wire                    init_queued;
  wire                    go_running;
  wire                    reset_armed;
  wire                    peer_reset;
  wire                    disable_now;
  wire                    leave_disabled;
  wire                    take_init;
  wire                    running_next;

  // INIT interval
  reg  [     TIMER_W-1:0] init_count_reg;
  reg  [     TIMER_W-1:0] init_count_next;
  reg                     init_due_reg;
  wire                    init_sent;

  // credit return from the peer, one cycle behind the flit
  reg                     ret_valid_reg;
  reg  [        VC_W-1:0] ret_vc_reg;
  reg  [       CNT_W-1:0] ret_count_reg;

  // per-VC views
  wire [      MAX_VC-1:0] ret_ok;
  wire [      MAX_VC-1:0] ret_raise;
  wire [      MAX_VC-1:0] changed;
  wire [      NUM_VC-1:0] slots_out;
  wire [NUM_VC*CNT_W-1:0] in_flight_all;
  wire [MAX_VC*CNT_W-1:0] freed_all;

  // credit return choice for our headers
  reg  [        VC_W-1:0] choice_reg;
  reg  [        VC_W-1:0] choice_next;
  reg                     choice_changed_reg;
  reg                     choice_changed_next;
  reg                     changed_turn_reg;
  reg                     changed_turn_next;
  reg  [        VC_W-1:0] changed_last_reg;
  reg  [        VC_W-1:0] changed_last_next;
  reg  [        VC_W-1:0] all_next_reg;
  reg  [        VC_W-1:0] all_next_next;
  reg  [      MAX_VC-1:0] choice_skip;
  wire [      MAX_VC-1:0] choice_candidates;
  wire                    hdr_load;
  wire                    data_flit_load;

  // refresh
  reg  [     TIMER_W-1:0] refresh_count_reg;
  reg  [     TIMER_W-1:0] refresh_count_next;
  reg                     refresh_pending_reg;
  reg                     ev_refresh_reg;
  wire [       TIMER_W:0] refresh_count_inc;
  wire                    refresh_on;
  wire                    refresh_restart;
  wire                    refresh_expire;

  // ACK schedule
  reg  [       SEQ_W-1:0] ack_sent_reg;
  reg                     dup_reg;
  reg                     ack_due_reg;
  reg  [     DELAY_W-1:0] ack_count_reg;
  reg  [     DELAY_W-1:0] ack_count_next;
  reg  [     DELAY_W-1:0] idle_count_reg;
  reg  [     DELAY_W-1:0] idle_count_next;
  reg                     idle_armed_reg;
  wire [       DELAY_W:0] ack_count_inc;
  wire [       DELAY_W:0] idle_count_inc;
  wire                    ack_owed;
  wire                    ack_count_on;
  wire                    ack_timer_fire;
  wire                    idle_on;
  wire                    idle_reach;
  wire                    idle_fire;
  wire                    ack_now;
  wire                    ack_due_next;

  // quiesce
  reg                     quiesce_ack_reg;
  wire                    layer_idle;

  // step to the next VC, wrapping at NUM_VC
  function [VC_W-1:0] vc_after;
    input [VC_W-1:0] from;
    begin
      if (from == LAST_VC) begin
        vc_after = {VC_W{1'b0}};
      end else begin
        vc_after = from + 1'b1;
      end
    end
  endfunction

  // first VC from start on, in turn, whose mask bit is set
  function [VC_W-1:0] rr_pick;
    input [VC_W-1:0] start;
    input [MAX_VC-1:0] mask;
    integer step;
    reg [VC_W-1:0] index;
    reg found;
    begin
      rr_pick = start;
      index   = start;
      found   = 1'b0;
      for (step = 0; step < NUM_VC; step = step + 1) begin
        if (!found && mask[index]) begin
          rr_pick = index;
          found   = 1'b1;
        end
        index = vc_after(index);
      end
    end
  endfunction

  // state decode
  assign leave_disabled = (state_reg == ST_DISABLED) && cfg_enable && cfg_split_ok;
  assign disable_now = ((state_reg == ST_INIT) || (state_reg == ST_RUNNING)) && !cfg_enable;
  assign reset_armed = (state_reg == ST_RUNNING) && !rx_init_seen;
  assign peer_reset = rx_init && reset_armed;
  // A cause for going RUNNING that meets one of our own INITs in the output
  // register is kept until the INIT has gone. Otherwise a SEEN INIT held over a
  // peer reset would reach the reset peer later and start it on a stale flit.
  // An INIT entering the register in this cycle counts as queued too, so the
  // cause is kept rather than acted on with that INIT still to go out.
  assign init_queued = out_valid && (out_type == `OLV_RPL_T_INIT);
  assign run_cause = (rx_init && rx_init_seen) || rx_hdr_ok || (cause_kept_reg && ll_link_up);
  assign go_running = (state_reg == ST_INIT) && cfg_enable && run_cause && !init_queued && !init_sent;
  assign cause_kept_next = (state_reg == ST_INIT) && cfg_enable && ll_link_up &&
                           (init_queued || init_sent) && run_cause;

  // a stale INIT with SEEN in RUNNING leaves the peer's sizes alone
  assign take_init = rx_init && ((state_reg == ST_INIT) || peer_reset);

  assign flush = disable_now || peer_reset;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_DISABLED: begin
        if (leave_disabled) begin
          state_next = ST_INIT;
        end
      end

      ST_INIT: begin
        if (!cfg_enable) begin
          state_next = ST_DISABLED;
        end else if (go_running) begin
          state_next = ST_RUNNING;
        end
      end

      ST_RUNNING: begin
        if (!cfg_enable) begin
          state_next = ST_DISABLED;
        end else if (peer_reset) begin
          state_next = ST_INIT;
        end
      end

      default: begin
        state_next = ST_DISABLED;
      end
    endcase
  end

  assign running_next = (state_next == ST_RUNNING);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_DISABLED;
      cause_kept_reg <= 1'b0;
      peer_init_seen_reg <= 1'b0;
      tl_up_reg <= 1'b0;
      flushed_reg <= 1'b0;
      ev_up_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      cause_kept_reg <= cause_kept_next;
      peer_init_seen_reg <= cfg_enable && (state_reg != ST_DISABLED) &&
                            (peer_init_seen_reg || rx_init);
      tl_up_reg <= running_next;
      flushed_reg <= flush && running;
      ev_up_reg <= go_running;
    end
  end

  assign state = state_reg;
  assign running = (state_reg == ST_RUNNING);
  assign rx_enable = running || ((state_reg == ST_INIT) && peer_init_seen_reg && !init_queued);
  assign peer_init_seen = peer_init_seen_reg;
  assign tl_up = tl_up_reg;
  assign tl_flushed = flushed_reg;
  assign ev_flush = flushed_reg;
  assign ev_up = ev_up_reg;

  // INIT interval
  // The count saturates at the interval, so it never wraps. Outside INIT it is
  // held at all ones, so the first INIT goes at once. Only the late state
  // decode of the received flit gates the due flag, at its end. No INIT is due
  // while a cause is kept, or with a short interval a fresh INIT could follow
  // each one taken and the layer would never go RUNNING.
  assign init_sent = tx_load && (tx_load_type == `OLV_RPL_T_INIT);

  always @(*) begin
    if (state_reg != ST_INIT) begin
      init_count_next = {TIMER_W{1'b1}};
    end else if (init_sent) begin
      init_count_next = {{(TIMER_W - 1) {1'b0}}, 1'b1};
    end else if (init_count_reg < cfg_init_interval) begin
      init_count_next = init_count_reg + 1'b1;
    end else begin
      init_count_next = init_count_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      init_count_reg <= {TIMER_W{1'b1}};
      init_due_reg   <= 1'b0;
    end else begin
      init_count_reg <= init_count_next;
      init_due_reg <= (state_next == ST_INIT) && !cause_kept_next &&
                      (init_count_next >= cfg_init_interval);
    end
  end

  assign init_due = init_due_reg;

  // credit return stage
  // We check the peer's return a cycle after its flit, to keep the range check
  // and the credit update behind it off the path from the received flit.
  always @(posedge clk) begin
    if (!rst_n) begin
      ret_valid_reg <= 1'b0;
      ret_vc_reg <= {VC_W{1'b0}};
      ret_count_reg <= {CNT_W{1'b0}};
    end else begin
      ret_valid_reg <= rx_hdr_ok && rx_credit_valid && !flush;
      ret_vc_reg <= rx_credit_vc;
      ret_count_reg <= rx_credit_count;
    end
  end

  // per-VC credits
  assign hdr_load = tx_load && ((tx_load_type == `OLV_RPL_T_DATA) ||
                                (tx_load_type == `OLV_RPL_T_ACK));

  genvar v;
  generate
    for (v = 0; v < NUM_VC; v = v + 1) begin : g_vc
      localparam [VC_W-1:0] VC_ID = v;

      reg  [ CNT_W-1:0] local_size_reg;
      reg  [ CNT_W-1:0] peer_size_reg;
      reg  [ CNT_W-1:0] peer_size_next;
      reg  [ CNT_W-1:0] used_reg;
      reg  [ CNT_W-1:0] used_next;
      reg  [ CNT_W-1:0] peer_freed_reg;
      reg  [ CNT_W-1:0] peer_freed_next;
      reg  [SLOT_W-1:0] slot_reg;
      reg  [SLOT_W-1:0] slot_next;
      reg               tx_credit_reg;
      reg               tx_credit_two_reg;
      reg  [ CNT_W-1:0] sent_reg;
      reg               mark_reg;
      wire [ CNT_W-1:0] init_size;
      wire [ CNT_W-1:0] in_flight;
      wire [ CNT_W-1:0] in_flight_next;
      wire [   CNT_W:0] in_flight_two;
      wire              credit_kept;
      wire              credit_init;
      wire              credit_two_kept;
      wire              credit_two_init;
      wire [ CNT_W-1:0] ret_step;
      wire [ CNT_W-1:0] slot_inc;
      wire [ CNT_W-1:0] freed_count;
      wire              data_here;
      wire              ret_here;
      wire              sent_here;

      // A peer size above 256 is taken as 256, so slots never alias.
      assign init_size = rx_init_credit[v*CNT_W+CNT_W-1] ? MAX_REGION :
                         rx_init_credit[v*CNT_W+:CNT_W];

      // transmit side
      assign data_here = tx_data_load && (tx_data_vc == VC_ID);
      assign ret_here = ret_valid_reg && (ret_vc_reg == VC_ID);
      assign in_flight = used_reg - peer_freed_reg;
      assign ret_step = ret_count_reg - peer_freed_reg;
      assign ret_ok[v] = (ret_step <= in_flight);
      assign ret_raise[v] = ret_here && ret_ok[v] && (ret_step != {CNT_W{1'b0}});
      assign slot_inc = {1'b0, slot_reg} + 1'b1;

      always @(*) begin
        peer_size_next = peer_size_reg;
        used_next = used_reg;
        peer_freed_next = peer_freed_reg;
        slot_next = slot_reg;
        if (take_init) begin
          peer_size_next = init_size;
        end
        if (data_here) begin
          used_next = used_reg + 1'b1;
          if (slot_inc == peer_size_reg) begin
            slot_next = {SLOT_W{1'b0}};
          end else begin
            slot_next = slot_inc[SLOT_W-1:0];
          end
        end
        if (ret_here && ret_ok[v]) begin
          peer_freed_next = ret_count_reg;
        end
      end

      // Nothing is in flight when an INIT is taken: in INIT nothing was sent,
      // and in RUNNING the INIT flushes. The late INIT strobe then only picks
      // between two compares made in parallel. A flush never leaves the layer
      // RUNNING, so the credit is taken from the counts before the flush.
      assign in_flight_next = used_next - peer_freed_next;
      assign credit_kept = (in_flight_next < peer_size_reg);
      assign credit_init = (init_size != {CNT_W{1'b0}});

      // second credit, on the same counts as the first
      assign in_flight_two = {1'b0, in_flight_next} + {{(CNT_W - 1) {1'b0}}, 2'd2};
      assign credit_two_kept = (in_flight_two <= {1'b0, peer_size_reg});
      assign credit_two_init = (init_size > {{(CNT_W - 1) {1'b0}}, 1'b1});

      always @(posedge clk) begin
        if (!rst_n) begin
          local_size_reg <= {CNT_W{1'b0}};
          peer_size_reg  <= {CNT_W{1'b0}};
        end else begin
          if (leave_disabled) begin
            local_size_reg <= cfg_credit[v*CNT_W+:CNT_W];
          end
          peer_size_reg <= peer_size_next;
        end
      end

      // flush as a synchronous clear, the last gate before the flops
      always @(posedge clk) begin
        if (!rst_n || flush) begin
          used_reg <= {CNT_W{1'b0}};
          peer_freed_reg <= {CNT_W{1'b0}};
          slot_reg <= {SLOT_W{1'b0}};
          tx_credit_reg <= 1'b0;
          tx_credit_two_reg <= 1'b0;
        end else begin
          used_reg <= used_next;
          peer_freed_reg <= peer_freed_next;
          slot_reg <= slot_next;
          tx_credit_reg <= running_next && (take_init ? credit_init : credit_kept);
          tx_credit_two_reg <= running_next && (take_init ? credit_two_init : credit_two_kept);
        end
      end

      assign in_flight_all[v*CNT_W+:CNT_W] = in_flight;
      assign slots_out[v] = (in_flight_all[v*CNT_W+:CNT_W] != {CNT_W{1'b0}});
      assign local_size[v*CNT_W+:CNT_W] = local_size_reg;
      assign tx_slot[v*SLOT_W+:SLOT_W] = slot_reg;
      assign tx_credit[v] = tx_credit_reg;
      assign tx_credit_two[v] = tx_credit_two_reg;

      // receive side: freed counts owed to the peer
      assign freed_count = freed[v*CNT_W+:CNT_W];
      assign sent_here = hdr_load && (choice_reg == VC_ID);
      assign changed[v] = (freed_count != sent_reg) || mark_reg;
      assign freed_all[v*CNT_W+:CNT_W] = freed_count;

      always @(posedge clk) begin
        if (!rst_n) begin
          sent_reg <= {CNT_W{1'b0}};
          mark_reg <= 1'b0;
        end else if (flush) begin
          sent_reg <= {CNT_W{1'b0}};
          mark_reg <= 1'b0;
        end else begin
          if (sent_here) begin
            sent_reg <= freed_count;
          end
          if (rx_hdr_ok && rx_refresh) begin
            mark_reg <= 1'b1;
          end else if (sent_here) begin
            mark_reg <= 1'b0;
          end
        end
      end
    end

    // VCs the build lacks: a return for one is out of range
    for (v = NUM_VC; v < MAX_VC; v = v + 1) begin : g_absent
      assign ret_ok[v] = 1'b0;
      assign ret_raise[v] = 1'b0;
      assign changed[v] = 1'b0;
      assign freed_all[v*CNT_W+:CNT_W] = {CNT_W{1'b0}};
    end
  endgenerate

  assign ev_credit_err = ret_valid_reg && !ret_ok[ret_vc_reg];

  // credit return choice
  // Headers alternate between the next changed VC and the next of all VCs,
  // each with its own turn, so a VC whose count keeps changing can't starve
  // the others. In the changed turn the choice follows the changed set
  // between loads. A header of the changed turn that finds nothing changed
  // takes the next of all VCs and leaves the turn where it is.
  always @(*) begin
    choice_skip = {MAX_VC{1'b0}};
    if (hdr_load) begin
      choice_skip[choice_reg] = 1'b1;
    end
  end

  assign choice_candidates = changed & ~choice_skip;

  always @(*) begin
    changed_turn_next = changed_turn_reg;
    changed_last_next = changed_last_reg;
    all_next_next = all_next_reg;
    if (hdr_load) begin
      if (choice_changed_reg) begin
        changed_last_next = choice_reg;
        changed_turn_next = 1'b0;
      end else begin
        all_next_next = vc_after(all_next_reg);
        changed_turn_next = 1'b1;
      end
    end
    if (flush) begin
      changed_turn_next = 1'b1;
      changed_last_next = LAST_VC;
      all_next_next = {VC_W{1'b0}};
    end

    if (changed_turn_next && (|choice_candidates) && !flush) begin
      choice_next = rr_pick(vc_after(changed_last_next), choice_candidates);
      choice_changed_next = 1'b1;
    end else begin
      choice_next = all_next_next;
      choice_changed_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      choice_reg <= {VC_W{1'b0}};
      choice_changed_reg <= 1'b0;
      changed_turn_reg <= 1'b1;
      changed_last_reg <= LAST_VC;
      all_next_reg <= {VC_W{1'b0}};
    end else begin
      choice_reg <= choice_next;
      choice_changed_reg <= choice_changed_next;
      changed_turn_reg <= changed_turn_next;
      changed_last_reg <= changed_last_next;
      all_next_reg <= all_next_next;
    end
  end

  assign hdr_credit_valid = running;
  assign hdr_credit_vc = choice_reg;
  assign hdr_credit_count = freed_all[choice_reg*CNT_W+:CNT_W];

  // refresh timer
  // It runs only while slots are out, and clears when every slot is back.
  assign refresh_on = running && ll_link_up && (|slots_out);
  assign refresh_restart = |ret_raise;
  assign refresh_count_inc = {1'b0, refresh_count_reg} + 1'b1;
  assign refresh_expire = refresh_on && !refresh_restart &&
                          (refresh_count_inc >= {1'b0, cfg_refresh_timeout});

  always @(*) begin
    if (refresh_restart || refresh_expire || !(|slots_out)) begin
      refresh_count_next = {TIMER_W{1'b0}};
    end else if (refresh_on) begin
      refresh_count_next = refresh_count_inc[TIMER_W-1:0];
    end else begin
      refresh_count_next = refresh_count_reg;
    end
  end

  // The timer counts are not cleared by a flush. The flush reaches too many
  // flops late in the cycle, and no stale count is ever used: a flush leaves
  // no slot out, so the refresh count clears in the next cycle, the idle
  // count only runs once a DATA flit has cleared it, and an ACK is due at
  // once on going RUNNING, so the ACK count clears before its timer matters.
  always @(posedge clk) begin
    if (!rst_n) begin
      refresh_count_reg <= {TIMER_W{1'b0}};
      ack_count_reg <= {DELAY_W{1'b0}};
      idle_count_reg <= {DELAY_W{1'b0}};
    end else begin
      refresh_count_reg <= refresh_count_next;
      ack_count_reg <= ack_count_next;
      idle_count_reg <= idle_count_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      refresh_pending_reg <= 1'b0;
      ev_refresh_reg <= 1'b0;
    end else begin
      refresh_pending_reg <= refresh_expire || (refresh_pending_reg && !hdr_load);
      ev_refresh_reg <= refresh_expire;
    end
  end

  assign hdr_refresh = refresh_pending_reg;
  assign ev_refresh = ev_refresh_reg;

  // ACK owed
  assign ack_owed = (seq_ack != ack_sent_reg) || (|changed) || dup_reg || nak_valid ||
                    refresh_pending_reg;

  // ACK timer, over the cycles an ACK is owed
  // Both timers stop counting once they reach the delay, so they never wrap.
  // The ACK timer runs on while the link is down, because the LPM also holds
  // ll_link_up low on its way into L1 and an owed ACK has to withdraw that.
  assign ack_count_on = running && ack_owed && !hdr_load;
  assign ack_count_inc = {1'b0, ack_count_reg} + 1'b1;
  assign ack_timer_fire = ack_count_on && (ack_count_inc >= {1'b0, cfg_ack_delay});

  always @(*) begin
    if (hdr_load) begin
      ack_count_next = {DELAY_W{1'b0}};
    end else if (ack_count_on && !ack_timer_fire) begin
      ack_count_next = ack_count_inc[DELAY_W-1:0];
    end else begin
      ack_count_next = ack_count_reg;
    end
  end

  // idle sender, over the cycles since the last DATA flit
  assign data_flit_load = tx_load && (tx_load_type == `OLV_RPL_T_DATA);
  assign idle_on = running && ll_link_up && idle_armed_reg && !data_flit_load;
  assign idle_count_inc = {1'b0, idle_count_reg} + 1'b1;
  assign idle_reach = idle_on && (idle_count_inc >= {1'b0, cfg_ack_delay});
  assign idle_fire = idle_reach && !replay_empty;

  always @(*) begin
    if (data_flit_load) begin
      idle_count_next = {DELAY_W{1'b0}};
    end else if (idle_on && !idle_reach) begin
      idle_count_next = idle_count_inc[DELAY_W-1:0];
    end else begin
      idle_count_next = idle_count_reg;
    end
  end

  // ACK flits due at once, or when a timer fires
  assign ack_now = go_running || (running && rx_init && rx_init_seen) ||
                   (nak_valid && !hdr_load) || (refresh_pending_reg && !hdr_load) ||
                   refresh_expire || ack_timer_fire || idle_fire;
  assign ack_due_next = running_next && (ack_now || (ack_due_reg && !hdr_load));

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ack_sent_reg <= {SEQ_W{1'b0}};
      dup_reg <= 1'b0;
      ack_due_reg <= 1'b0;
      idle_armed_reg <= 1'b0;
    end else begin
      ack_due_reg <= ack_due_next;
      if (hdr_load) begin
        ack_sent_reg <= seq_ack;
      end
      dup_reg <= rx_dup || (dup_reg && !hdr_load);
      idle_armed_reg <= data_flit_load || (idle_armed_reg && !idle_fire);
    end
  end

  assign ack_due = ack_due_reg;

  // quiesce
  // INIT is never idle: the exchange has to finish before the link may sleep.
  // The request has to be held in this cycle as well, and a presented payload
  // drops the acknowledgement in its own cycle. These are the only paths from
  // an input to a port of the block; the LPM drives the request from a flop.
  assign layer_idle = replay_empty && rxbuf_empty && !(|slots_out) && !ack_owed &&
                      !ack_due_reg && !out_valid && !tx_taken;

  always @(posedge clk) begin
    if (!rst_n) begin
      quiesce_ack_reg <= 1'b0;
    end else begin
      quiesce_ack_reg <= ll_quiesce_req && ((state_reg == ST_DISABLED) || (running && layer_idle));
    end
  end

  assign ll_quiesce_ack = quiesce_ack_reg && ll_quiesce_req && !tx_valid;

endmodule
