// Olivares-RPL replay buffer and scheduler

`include "olv_rpl_defs.vh"

// We keep every DATA flit sent in a one-port RAM at its sequence number modulo
// REPLAY_DEPTH until the peer's acknowledgement passes it, and replay the run
// [ptr, end) ahead of new flits on a NAK, on the replay timer or whenever the
// link returns. A new run merges with the one under way. The RAM is
// read one flit ahead only while replay_busy keeps new DATA out, so it is
// never read and written in one cycle.

module olv_rpl_replay #(
    parameter REPLAY_DEPTH = 128
) (
    input wire clk,
    input wire rst_n,

    // configuration
    input wire [`OLV_RPL_TIMER_W-1:0] cfg_replay_timeout,
    input wire [`OLV_RPL_RETRY_W-1:0] cfg_retry_limit,

    // layer and link state
    input wire running,
    input wire flush,
    input wire ll_link_up,

    // received acknowledgement and NAK
    input wire                          rx_hdr_ok,
    input wire [    `OLV_RPL_SEQ_W-1:0] rx_ack,
    input wire                          rx_nak_valid,
    input wire [    `OLV_RPL_SEQ_W-1:0] rx_nak_seq,
    input wire [`OLV_RPL_NAK_LEN_W-1:0] rx_nak_len,

    // new DATA flit
    input wire                          tx_data_load,
    input wire [     `OLV_RPL_VC_W-1:0] tx_data_vc,
    input wire [   `OLV_RPL_SLOT_W-1:0] tx_data_slot,
    input wire [`OLV_RPL_PAYLOAD_W-1:0] tx_data_payload,

    // replay flit
    input  wire                          rp_take,
    output wire [    `OLV_RPL_SEQ_W-1:0] next_seq,
    output wire                          window_open,
    output wire                          replay_busy,
    output wire                          replay_empty,
    output wire                          rp_valid,
    output wire [    `OLV_RPL_SEQ_W-1:0] rp_seq,
    output wire [     `OLV_RPL_VC_W-1:0] rp_vc,
    output wire [   `OLV_RPL_SLOT_W-1:0] rp_slot,
    output wire [`OLV_RPL_PAYLOAD_W-1:0] rp_payload,

    // retraining and events
    output wire ll_retrain_req,
    output wire retrain_blocked,
    output wire ev_replay,
    output wire ev_replay_timer,
    output wire ev_retrain,
    output wire ev_ack_err
);

  localparam SEQ_W = `OLV_RPL_SEQ_W;
  localparam VC_W = `OLV_RPL_VC_W;
  localparam SLOT_W = `OLV_RPL_SLOT_W;
  localparam PAYLOAD_W = `OLV_RPL_PAYLOAD_W;
  localparam NAK_LEN_W = `OLV_RPL_NAK_LEN_W;
  localparam TIMER_W = `OLV_RPL_TIMER_W;
  localparam RETRY_W = `OLV_RPL_RETRY_W;
  localparam ADDR_W = $clog2(REPLAY_DEPTH);
  localparam ENTRY_W = PAYLOAD_W + VC_W + SLOT_W;
  localparam COUNT_W = RETRY_W + 1;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [SEQ_W-1:0] SEQ_ONE = {{(SEQ_W - 1) {1'b0}}, 1'b1};
  localparam [SEQ_W-1:0] SEQ_ZERO = {SEQ_W{1'b0}};

  // window
  reg  [  SEQ_W-1:0] oldest_reg;
  reg  [  SEQ_W-1:0] oldest_next;
  reg  [  SEQ_W-1:0] next_reg;
  reg  [  SEQ_W-1:0] next_next;
  reg  [  SEQ_W-1:0] count_reg;
  reg  [  SEQ_W-1:0] count_next;

  // run and presented flit
  reg                run_reg;
  reg                run_next;
  reg  [  SEQ_W-1:0] ptr_reg;
  reg  [  SEQ_W-1:0] ptr_next;
  reg  [  SEQ_W-1:0] end_reg;
  reg  [  SEQ_W-1:0] end_next;
  reg                rp_valid_reg;
  reg                rp_valid_next;
  reg  [  SEQ_W-1:0] rp_seq_reg;
  reg  [  SEQ_W-1:0] rp_seq_next;
  reg                busy_reg;
  reg                busy_next;

  // timer, retries and link
  reg  [TIMER_W-1:0] timer_reg;
  reg  [TIMER_W-1:0] timer_next;
  reg  [COUNT_W-1:0] retry_reg;
  reg  [COUNT_W-1:0] retry_next;
  reg                retrain_reg;
  reg                retrain_next;
  reg                blocked_reg;
  reg                blocked_next;
  reg                link_up_reg;

  // acknowledgement check
  wire [  SEQ_W-1:0] ack_offset;
  wire [  SEQ_W-1:0] ack_count;
  wire               ack_in_range;
  wire               ack_hit;
  wire               ack_advance;

  assign ack_offset = rx_ack - oldest_reg;
  assign ack_count = next_reg - rx_ack;
  assign ack_in_range = (ack_offset <= count_reg);
  assign ack_hit = ack_in_range && (ack_offset != SEQ_ZERO);
  assign ack_advance = rx_hdr_ok && ack_hit;
  assign ev_ack_err = rx_hdr_ok && !ack_in_range;

  // Every link-up replays the window. After L1 the window is empty, and after
  // an L1 entry that ended in a fault training it holds flits lost in flight.
  wire link_rise;

  assign link_rise = ll_link_up && !link_up_reg;

  // replay timer
  wire             timer_count;
  wire [TIMER_W:0] timer_elapsed;
  wire             timer_fire;

  assign timer_count = running && ll_link_up && (count_reg != SEQ_ZERO) && !busy_reg;
  assign timer_elapsed = {1'b0, timer_reg} + 1'b1;
  assign timer_fire = timer_count && (timer_elapsed >= {1'b0, cfg_replay_timeout});

  always @(*) begin
    timer_next = timer_reg;
    if (flush || ack_advance || timer_fire || busy_reg || count_reg == SEQ_ZERO) begin
      timer_next = {TIMER_W{1'b0}};
    end else if (timer_count) begin
      timer_next = timer_elapsed[TIMER_W-1:0];
    end
  end

  // NAK clipped to [oldest, next)
  wire [SEQ_W-1:0] nak_end;
  wire [SEQ_W-1:0] nak_start_offset;
  wire [SEQ_W-1:0] nak_end_offset;
  wire             nak_inside;
  wire             nak_behind;
  wire             nak_clip;
  wire             nak_hit;
  wire             nak_take;
  wire [SEQ_W-1:0] nak_first_offset;
  wire [SEQ_W-1:0] nak_first;
  wire [SEQ_W-1:0] nak_last_offset;
  wire [SEQ_W-1:0] nak_last;

  assign nak_end = rx_nak_seq + {{(SEQ_W - NAK_LEN_W) {1'b0}}, rx_nak_len} + SEQ_ONE;
  assign nak_start_offset = rx_nak_seq - oldest_reg;
  assign nak_end_offset = nak_end - oldest_reg;
  assign nak_inside = (nak_start_offset < count_reg);

  // A NAK that starts up to 256 numbers behind the oldest flit can still
  // reach into the window. Its end then wraps past the oldest number, to an
  // offset from 1 to 255, while an end that does not wrap stays at 769 or
  // more (or exactly 0).
  assign nak_behind = (nak_start_offset[SEQ_W-1:SEQ_W-2] == 2'b11) &&
      (nak_end_offset[SEQ_W-1:SEQ_W-2] == 2'b00) && (nak_end_offset != SEQ_ZERO) &&
      (count_reg != SEQ_ZERO);
  assign nak_clip = (nak_end_offset > count_reg);
  assign nak_hit = rx_nak_valid && (nak_inside || nak_behind);
  assign nak_take = rx_hdr_ok && nak_hit;
  assign nak_first_offset = nak_inside ? nak_start_offset : SEQ_ZERO;
  assign nak_first = nak_inside ? rx_nak_seq : oldest_reg;
  assign nak_last_offset = nak_clip ? count_reg : nak_end_offset;
  assign nak_last = nak_clip ? next_reg : nak_end;

  // run triggers
  wire full_take;

  assign full_take = timer_fire || (link_rise && count_reg != SEQ_ZERO);

  // read ahead of the output register
  wire             read_en;
  wire [SEQ_W-1:0] ptr_offset;
  wire [SEQ_W-1:0] run_first_offset;
  wire [SEQ_W-1:0] run_first;
  wire [SEQ_W-1:0] run_last_offset;
  wire             run_live;
  wire             read_acked;

  assign read_en = run_reg && (!rp_valid_reg || rp_take);
  assign ptr_offset = ptr_reg - oldest_reg;
  assign run_first_offset = ptr_offset + {{(SEQ_W - 1) {1'b0}}, read_en};
  assign run_first = ptr_reg + {{(SEQ_W - 1) {1'b0}}, read_en};
  assign run_last_offset = end_reg - oldest_reg;
  assign run_live = run_reg && (run_first_offset < run_last_offset);
  assign read_acked = ack_advance && (ptr_offset < ack_offset);

  // Run without a handled flit. It goes on, or restarts over the window.
  wire             idle_valid;
  wire [SEQ_W-1:0] idle_first;
  wire [SEQ_W-1:0] idle_last;

  assign idle_valid = full_take || run_live;
  assign idle_first = full_take ? oldest_reg : run_first;
  assign idle_last  = full_take ? next_reg : end_reg;

  // Run with a handled flit, its NAK merged in, then trimmed to the new
  // oldest flit. Both runs are built from the header fields, and the late
  // rx_hdr_ok only picks one of them.
  reg             merged_valid;
  reg [SEQ_W-1:0] merged_first_offset;
  reg [SEQ_W-1:0] merged_first;
  reg [SEQ_W-1:0] merged_last_offset;
  reg [SEQ_W-1:0] merged_last;
  reg             hdr_valid;
  reg [SEQ_W-1:0] hdr_first;

  always @(*) begin
    merged_valid        = 1'b1;
    merged_first_offset = run_first_offset;
    merged_first        = run_first;
    merged_last_offset  = run_last_offset;
    merged_last         = end_reg;
    if (full_take) begin
      merged_first_offset = SEQ_ZERO;
      merged_first        = oldest_reg;
      merged_last_offset  = count_reg;
      merged_last         = next_reg;
    end else if (nak_hit && run_live) begin
      if (nak_first_offset < run_first_offset) begin
        merged_first_offset = nak_first_offset;
        merged_first        = nak_first;
      end
      if (nak_last_offset > run_last_offset) begin
        merged_last_offset = nak_last_offset;
        merged_last        = nak_last;
      end
    end else if (nak_hit) begin
      merged_first_offset = nak_first_offset;
      merged_first        = nak_first;
      merged_last_offset  = nak_last_offset;
      merged_last         = nak_last;
    end else if (!run_live) begin
      merged_valid = 1'b0;
    end
  end

  always @(*) begin
    hdr_first = merged_first;
    hdr_valid = merged_valid;
    if (ack_hit && merged_first_offset < ack_offset) begin
      hdr_first = rx_ack;
      hdr_valid = merged_valid && (ack_offset < merged_last_offset);
    end
  end

  always @(*) begin
    ptr_next = rx_hdr_ok ? hdr_first : idle_first;
    end_next = rx_hdr_ok ? merged_last : idle_last;
    run_next = !flush && (rx_hdr_ok ? hdr_valid : idle_valid);
  end

  // presented flit
  always @(*) begin
    rp_valid_next = (rp_valid_reg && !rp_take) || (read_en && !read_acked);
    rp_seq_next   = read_en ? ptr_reg : rp_seq_reg;
    if (flush) begin
      rp_valid_next = 1'b0;
    end
    busy_next = run_next || rp_valid_next;
  end

  // window
  always @(*) begin
    next_next   = next_reg + {{(SEQ_W - 1) {1'b0}}, tx_data_load};
    oldest_next = ack_advance ? rx_ack : oldest_reg;
    count_next  = (ack_advance ? ack_count : count_reg) + {{(SEQ_W - 1) {1'b0}}, tx_data_load};
    if (flush) begin
      next_next   = SEQ_ZERO;
      oldest_next = SEQ_ZERO;
      count_next  = SEQ_ZERO;
    end
  end

  // retry count and retraining request
  wire retry_inc;
  wire retry_clear;

  assign retry_inc   = timer_fire || (nak_take && nak_first_offset == SEQ_ZERO);
  assign retry_clear = flush || ack_advance || link_rise;

  always @(*) begin
    retrain_next = retry_inc && !retry_clear && !blocked_reg &&
        (retry_reg >= {1'b0, cfg_retry_limit});
    retry_next = retry_reg;
    if (retry_clear || retrain_next) begin
      retry_next = {COUNT_W{1'b0}};
    end else if (retry_inc && retry_reg != COUNT_MAX) begin
      retry_next = retry_reg + 1'b1;
    end
    blocked_next = blocked_reg;
    if (flush || ack_advance) begin
      blocked_next = 1'b0;
    end else if (retrain_next) begin
      blocked_next = 1'b1;
    end
  end

  // registers
  always @(posedge clk) begin
    if (!rst_n) begin
      oldest_reg   <= SEQ_ZERO;
      next_reg     <= SEQ_ZERO;
      count_reg    <= SEQ_ZERO;
      run_reg      <= 1'b0;
      ptr_reg      <= SEQ_ZERO;
      end_reg      <= SEQ_ZERO;
      rp_valid_reg <= 1'b0;
      rp_seq_reg   <= SEQ_ZERO;
      busy_reg     <= 1'b0;
      timer_reg    <= {TIMER_W{1'b0}};
      retry_reg    <= {COUNT_W{1'b0}};
      retrain_reg  <= 1'b0;
      blocked_reg  <= 1'b0;
      link_up_reg  <= 1'b0;
    end else begin
      oldest_reg   <= oldest_next;
      next_reg     <= next_next;
      count_reg    <= count_next;
      run_reg      <= run_next;
      ptr_reg      <= ptr_next;
      end_reg      <= end_next;
      rp_valid_reg <= rp_valid_next;
      rp_seq_reg   <= rp_seq_next;
      busy_reg     <= busy_next;
      timer_reg    <= timer_next;
      retry_reg    <= retry_next;
      retrain_reg  <= retrain_next;
      blocked_reg  <= blocked_next;
      link_up_reg  <= ll_link_up;
    end
  end

  // replay RAM
  wire [ENTRY_W-1:0] entry;

  olv_rpl_ram_1p #(
      .DEPTH(REPLAY_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (tx_data_load),
      .wr_addr(next_reg[ADDR_W-1:0]),
      .wr_data({tx_data_slot, tx_data_vc, tx_data_payload}),
      .rd_en  (read_en),
      .rd_addr(ptr_reg[ADDR_W-1:0]),
      .rd_data(entry)
  );

  // outputs
  assign next_seq = next_reg;
  assign window_open = (count_reg[SEQ_W-1:ADDR_W] == {(SEQ_W - ADDR_W) {1'b0}});
  assign replay_busy = busy_reg;
  assign replay_empty = (count_reg == SEQ_ZERO);
  assign rp_valid = rp_valid_reg;
  assign rp_seq = rp_seq_reg;
  assign rp_payload = entry[PAYLOAD_W-1:0];
  assign rp_vc = entry[PAYLOAD_W+:VC_W];
  assign rp_slot = entry[PAYLOAD_W+VC_W+:SLOT_W];
  assign ll_retrain_req = retrain_reg;
  assign retrain_blocked = blocked_reg;
  assign ev_replay = (nak_take || full_take) && !flush;
  assign ev_replay_timer = timer_fire && !flush;
  assign ev_retrain = retrain_reg;

endmodule
