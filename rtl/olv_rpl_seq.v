// Olivares-RPL sequence tracker

`include "olv_rpl_defs.vh"

// We keep one received bit per sequence number of the window [a, a+256),
// indexed by the number modulo 256, and move the cumulative acknowledgement a
// over up to 8 set bits a cycle. The 8 bits from a, and the step over them,
// are also kept in registers, so the advance and the NAK range start from
// flops rather than from a look-up of the bitmap. The next unseen number n
// follows the highest DATA or ACK sequence number seen, and every gap behind
// it, corrupt flit or drop report is merged into the one pending NAK range. A
// NAK timer started by each NAK sent repeats [a, n) when the first number it
// named is still missing.
module olv_rpl_seq (
    input wire clk,
    input wire rst_n,

    // configuration and link
    input wire [`OLV_RPL_TIMER_W-1:0] cfg_nak_timeout,
    input wire                        flush,
    input wire                        ll_link_up,

    // received flit
    input  wire [`OLV_RPL_SEQ_W-1:0] rx_seq,
    output wire                      seq_new,
    output wire                      seq_dup,
    input  wire                      rx_write,
    input  wire                      rx_ack_flit,
    input  wire                      rx_bad,

    // NAK sent in the header loaded
    input wire tx_nak_sent,

    // acknowledgement and pending NAK
    output wire [    `OLV_RPL_SEQ_W-1:0] seq_ack,
    output wire                          nak_valid,
    output wire [    `OLV_RPL_SEQ_W-1:0] nak_seq,
    output wire [`OLV_RPL_NAK_LEN_W-1:0] nak_len,
    output wire                          ev_nak_timeout
);

  localparam SEQ_W = `OLV_RPL_SEQ_W;
  localparam LEN_W = `OLV_RPL_NAK_LEN_W;
  localparam TIMER_W = `OLV_RPL_TIMER_W;
  localparam WINDOW = `OLV_RPL_WINDOW;
  localparam INDEX_W = 8;
  // distances from a, 0 to 256
  localparam DIST_W = 9;
  localparam STEP = 8;
  localparam STEP_W = 4;

  reg  [  SEQ_W-1:0] ack_reg;
  reg  [  SEQ_W-1:0] ack_next;
  reg  [  SEQ_W-1:0] unseen_reg;
  reg  [  SEQ_W-1:0] unseen_next;
  reg  [ WINDOW-1:0] bitmap_reg;
  reg  [ WINDOW-1:0] bitmap_next;
  reg  [   STEP-1:0] ahead_reg;
  reg  [   STEP-1:0] ahead_next;
  reg  [ STEP_W-1:0] step_reg;
  reg                nak_pend_reg;
  reg                nak_pend_next;
  reg  [  SEQ_W-1:0] nak_start_reg;
  reg  [  SEQ_W-1:0] nak_start_next;
  reg  [ DIST_W-1:0] nak_end_reg;
  reg  [ DIST_W-1:0] nak_end_next;
  reg                timer_run_reg;
  reg                timer_run_next;
  reg  [TIMER_W-1:0] timer_count_reg;
  reg  [TIMER_W-1:0] timer_count_next;

  // distances from a
  wire [  SEQ_W-1:0] rx_dist_full;
  wire [ DIST_W-1:0] rx_dist;
  wire [ DIST_W-1:0] unseen_dist;
  wire [ DIST_W-1:0] start_dist;
  wire [ DIST_W-1:0] end_dist;

  // acknowledgement step
  wire [   STEP-1:0] far;
  wire [ 3*STEP-1:0] ahead_pair;
  wire [   STEP-1:0] ahead_moved;
  wire [  SEQ_W-1:0] ack_moved;
  wire [ WINDOW-1:0] ack_onehot;
  wire [ WINDOW-1:0] passed           [0:STEP-1];
  reg  [ WINDOW-1:0] clear_mask;
  wire [ WINDOW-1:0] set_mask;
  wire [ DIST_W-1:0] moved_dist;
  wire [   STEP-1:0] ahead_set;

  // next unseen number and gaps
  wire               rx_bit;
  wire               data_past;
  wire               data_gap;
  wire               ack_in_reach;
  wire               ack_gap;
  wire               gap;
  wire               bad_nak;

  // NAK timer
  wire               timer_due;
  wire               timer_expire;
  wire               timer_passed;
  wire               start_passed;

  // pending NAK range
  wire               keep;
  wire [ DIST_W-1:0] keep_start;
  wire [ DIST_W-1:0] timer_end;
  wire [ DIST_W-1:0] old_end;
  wire               rx_beyond;

  // look-up of the received number
  assign rx_dist_full = rx_seq - ack_reg;
  assign rx_dist = rx_dist_full[DIST_W-1:0];
  assign rx_bit = bitmap_reg[rx_seq[INDEX_W-1:0]];
  assign seq_new = (rx_dist_full[SEQ_W-1:INDEX_W] == 2'd0) && !rx_bit;
  assign seq_dup = ((rx_dist_full[SEQ_W-1:INDEX_W] == 2'd0) && rx_bit) || rx_dist_full[SEQ_W-1];

  // number of set bits from bit 0 up to the first clear one
  function [STEP_W-1:0] run_length;
    input [STEP-1:0] bits;
    integer index;
    begin
      run_length = STEP[STEP_W-1:0];
      for (index = STEP - 1; index >= 0; index = index - 1) begin
        if (!bits[index]) begin
          run_length = index[STEP_W-1:0];
        end
      end
    end
  endfunction

  // The step over the 8 bits from a is worked out a cycle ahead and kept in
  // step_reg, so the NAK range starts from a flop. The bits passed are taken
  // from ahead_reg, which keeps the 256-bit clear mask off the step's flops.
  assign ack_moved = ack_reg + {{(SEQ_W - STEP_W) {1'b0}}, step_reg};

  // The next 8 bits are read from the bitmap at a+8 in parallel with the
  // step, and the bits from the new a are picked from both bytes at the end.
  // A step never passes a clear bit, so the number written in this cycle is
  // at or past the new a.
  genvar far_bit;
  generate
    for (far_bit = 0; far_bit < STEP; far_bit = far_bit + 1) begin : g_far
      localparam [INDEX_W-1:0] AFTER = STEP + far_bit;
      wire [INDEX_W-1:0] index = ack_reg[INDEX_W-1:0] + AFTER;

      assign far[far_bit] = bitmap_reg[index];
    end
  endgenerate

  // The step is at most 8. The zero byte on top only keeps the select of
  // its unused values 9 to 15 inside the vector, so they give no X.
  assign ahead_pair  = {{STEP{1'b0}}, far, ahead_reg};
  assign ahead_moved = ahead_pair[{1'b0, step_reg}+:STEP];

  assign moved_dist  = rx_dist - {{(DIST_W - STEP_W) {1'b0}}, step_reg};

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < STEP; bit_index = bit_index + 1) begin : g_ahead_set
      localparam [DIST_W-1:0] AT = bit_index;
      assign ahead_set[bit_index] = rx_write && (moved_dist == AT);
    end
  endgenerate

  // bits passed by a
  assign ack_onehot = {{(WINDOW - 1) {1'b0}}, 1'b1} << ack_reg[INDEX_W-1:0];

  genvar offset;
  generate
    for (offset = 0; offset < STEP; offset = offset + 1) begin : g_passed
      wire [WINDOW-1:0] rotated;
      if (offset == 0) begin : g_first
        assign rotated = ack_onehot;
      end else begin : g_rest
        assign rotated = {ack_onehot[WINDOW-1-offset:0], ack_onehot[WINDOW-1:WINDOW-offset]};
      end
      assign passed[offset] = (&ahead_reg[offset:0]) ? rotated : {WINDOW{1'b0}};
    end
  endgenerate

  always @(*) begin : passed_bits
    integer index;
    clear_mask = {WINDOW{1'b0}};
    for (index = 0; index < STEP; index = index + 1) begin
      clear_mask = clear_mask | passed[index];
    end
  end

  olv_rpl_write_decode #(
      .WIDTH(WINDOW)
  ) u_write_decode (
      .write(rx_write),
      .index(rx_seq[INDEX_W-1:0]),
      .mask (set_mask)
  );

  // gaps behind a DATA or ACK flit past n
  assign unseen_dist = unseen_reg[DIST_W-1:0] - ack_reg[DIST_W-1:0];
  assign data_past = (rx_dist >= unseen_dist);
  assign rx_beyond = (rx_dist > unseen_dist);
  assign data_gap = rx_write && rx_beyond;
  assign ack_in_reach = (rx_dist_full <= WINDOW);
  assign ack_gap = rx_ack_flit && ack_in_reach && rx_beyond;
  assign gap = data_gap || ack_gap;

  // A drop with n already at the end of the window is not NAKed, because
  // the peer can't have sent n yet and the range would grow past 256.
  assign bad_nak = rx_bad && (unseen_dist != WINDOW);

  // The timer runs while a number is known to be missing, and stops when a
  // reaches n. Stopping on the first NAKed number instead would leave a later
  // number of the same NAK, lost again, to the peer's replay timer.
  assign timer_passed = (unseen_dist <= {{(DIST_W - STEP_W) {1'b0}}, step_reg});
  // With n at a after this cycle's advance nothing is known to be missing, so
  // an expiry then stops the timer and sends nothing, to let an idle link
  // fall silent.
  assign timer_due = timer_run_reg && ll_link_up && (timer_count_reg >= cfg_nak_timeout);
  assign timer_expire = timer_due && (unseen_dist > {{(DIST_W - STEP_W) {1'b0}}, step_reg});

  // pending range, as distances from a
  assign start_dist = nak_start_reg[DIST_W-1:0] - ack_reg[DIST_W-1:0];
  assign end_dist = nak_end_reg - ack_reg[DIST_W-1:0];

  // The part of the pending range that a passes in this cycle is dropped, so
  // the range stays inside [a, n] and later merges can't make it too long.
  assign start_passed = (start_dist < {{(DIST_W - STEP_W) {1'b0}}, step_reg});
  assign keep = nak_pend_reg && !tx_nak_sent && (end_dist > {{(DIST_W - STEP_W) {1'b0}}, step_reg});
  assign keep_start = start_passed ? {{(DIST_W - STEP_W) {1'b0}}, step_reg} : start_dist;
  assign timer_end = (unseen_dist > {{(DIST_W - STEP_W) {1'b0}}, step_reg}) ? unseen_dist :
      {{(DIST_W - STEP_W) {1'b0}}, step_reg} + 1'b1;
  assign old_end = (!keep || (timer_expire && (timer_end > end_dist))) ? timer_end : end_dist;

  // next state
  always @(*) begin
    ack_next = ack_moved;
    bitmap_next = (bitmap_reg & ~clear_mask) | set_mask;
    ahead_next = ahead_moved | ahead_set;

    unseen_next = unseen_reg;
    if (rx_write && data_past) begin
      unseen_next = rx_seq + 1'b1;
    end else if (ack_gap) begin
      unseen_next = rx_seq;
    end

    // A kept or repeated range starts at or before n and ends by n + 1, so a
    // new range from n can only move the end. The range is held as its first
    // number and the number after its last, modulo 512, so the received flit,
    // which decides late in the cycle, only picks one of three ends.
    nak_pend_next = keep || timer_expire || gap || bad_nak;
    if (timer_expire) begin
      nak_start_next = ack_moved;
    end else if (keep) begin
      nak_start_next = ack_reg + {1'b0, keep_start};
    end else begin
      nak_start_next = unseen_reg;
    end
    if (gap) begin
      nak_end_next = rx_seq[DIST_W-1:0];
    end else if (bad_nak) begin
      nak_end_next = unseen_reg[DIST_W-1:0] + 1'b1;
    end else begin
      nak_end_next = ack_reg[DIST_W-1:0] + old_end;
    end

    timer_run_next   = timer_run_reg;
    timer_count_next = timer_count_reg;
    if (tx_nak_sent) begin
      timer_run_next   = !timer_passed;
      timer_count_next = {TIMER_W{1'b0}};
    end else if (timer_due || timer_passed) begin
      timer_run_next = 1'b0;
    end else if (timer_run_reg && ll_link_up) begin
      timer_count_next = timer_count_reg + 1'b1;
    end

    if (flush) begin
      ack_next = {SEQ_W{1'b0}};
      unseen_next = {SEQ_W{1'b0}};
      bitmap_next = {WINDOW{1'b0}};
      ahead_next = {STEP{1'b0}};
      nak_pend_next = 1'b0;
      timer_run_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_reg <= {SEQ_W{1'b0}};
      unseen_reg <= {SEQ_W{1'b0}};
      bitmap_reg <= {WINDOW{1'b0}};
      ahead_reg <= {STEP{1'b0}};
      step_reg <= {STEP_W{1'b0}};
      nak_pend_reg <= 1'b0;
      nak_start_reg <= {SEQ_W{1'b0}};
      nak_end_reg <= {{(DIST_W - 1) {1'b0}}, 1'b1};
      timer_run_reg <= 1'b0;
      timer_count_reg <= {TIMER_W{1'b0}};
    end else begin
      ack_reg <= ack_next;
      unseen_reg <= unseen_next;
      bitmap_reg <= bitmap_next;
      ahead_reg <= ahead_next;
      step_reg <= run_length(ahead_next);
      nak_pend_reg <= nak_pend_next;
      nak_start_reg <= nak_start_next;
      nak_end_reg <= nak_end_next;
      timer_run_reg <= timer_run_next;
      timer_count_reg <= timer_count_next;
    end
  end

  // outputs
  assign seq_ack = ack_reg;
  assign nak_valid = nak_pend_reg;
  assign nak_seq = nak_start_reg;
  assign nak_len = nak_end_reg[LEN_W-1:0] - nak_start_reg[LEN_W-1:0] - 1'b1;
  assign ev_nak_timeout = timer_expire;

endmodule
