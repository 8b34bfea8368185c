// Assertions on the sequence tracker

`include "olv_rpl_defs.vh"

module olv_rpl_seq_checker (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          flush,
    input logic                          seq_new,
    input logic                          seq_dup,
    input logic [    `OLV_RPL_SEQ_W-1:0] rx_seq,
    input logic                          rx_write,
    input logic                          tx_nak_sent,
    input logic [    `OLV_RPL_SEQ_W-1:0] seq_ack,
    input logic                          nak_valid,
    input logic [    `OLV_RPL_SEQ_W-1:0] nak_seq,
    input logic [`OLV_RPL_NAK_LEN_W-1:0] nak_len,
    input logic                          ev_nak_timeout,
    input logic [    `OLV_RPL_SEQ_W-1:0] unseen_reg,
    input logic [   `OLV_RPL_WINDOW-1:0] bitmap_reg,
    input logic                          timer_run_reg,
    input logic                          gap
);

  localparam int SEQ_W = `OLV_RPL_SEQ_W;
  localparam int WINDOW = `OLV_RPL_WINDOW;
  localparam int STEP = 8;
  localparam logic [SEQ_W-1:0] WINDOW_D = SEQ_W'(WINDOW);
  localparam logic [SEQ_W-1:0] STEP_D = SEQ_W'(STEP);

  default clocking cb @(posedge clk);
  endclocking

  // Flops start with random values in simulation, so the checks wait for the
  // first clock edge in reset. The flag has a declared initial value.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  default disable iff (!rst_n || !reset_seen);

  // distances from a
  logic [SEQ_W-1:0] unseen_dist;
  logic [SEQ_W-1:0] start_dist;
  logic [SEQ_W-1:0] end_dist;
  logic [SEQ_W-1:0] ack_step;
  logic [SEQ_W-1:0] ack_before;
  logic [ STEP-1:0] ahead_before;
  logic [ STEP-1:0] ahead;
  logic             stray_bit;
  logic [      7:0] bit_dist;
  logic             after_reset;

  assign unseen_dist = unseen_reg - seq_ack;
  assign start_dist = nak_seq - seq_ack;
  assign end_dist = nak_seq + {2'b00, nak_len} + 1'b1 - seq_ack;

  // bits from a, and any bit set outside [a, n)
  always_comb begin
    for (int index = 0; index < STEP; index++) begin
      ahead[index] = bitmap_reg[8'(seq_ack[7:0]+index)];
    end
    stray_bit = 1'b0;
    for (int index = 0; index < WINDOW; index++) begin
      bit_dist = index[7:0] - seq_ack[7:0];
      if (bitmap_reg[index] && {2'b00, bit_dist} >= unseen_dist) begin
        stray_bit = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    ack_before   <= seq_ack;
    ahead_before <= ahead;
    after_reset  <= !rst_n;
  end

  assign ack_step = seq_ack - ack_before;

  // numbers written since a last passed them, kept apart from the bitmap
  logic [WINDOW-1:0] written;
  logic [WINDOW-1:0] passed_now;

  always_comb begin
    passed_now = '0;
    for (int index = 0; index < STEP; index++) begin
      if (index < int'(ack_step)) begin
        passed_now[8'(ack_before[7:0]+index)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      written <= '0;
    end else begin
      written <= (written & ~passed_now) | (rx_write ? (WINDOW'(1) << rx_seq[7:0]) : '0);
    end
  end

  // window bounds
  a_unseen_in_reach :
  assert property (unseen_dist <= WINDOW_D);

  a_bits_inside :
  assert property (!stray_bit);

  a_nak_inside :
  assert property (nak_valid |-> start_dist < unseen_dist + 1 && end_dist <= unseen_dist + 1 &&
      end_dist <= WINDOW_D && end_dist > start_dist);

  // the NAK timer runs only while a number is missing
  a_timer_missing :
  assert property (timer_run_reg |-> unseen_dist != '0);

  // look-ups
  a_lookup_exclusive :
  assert property (!(seq_new && seq_dup));

  a_write_new :
  assert property (rx_write |-> seq_new);

  a_sent_pending :
  assert property (tx_nak_sent |-> nak_valid);

  // acknowledgement moves forward over received numbers only
  a_ack_step :
  assert property (!$past(flush) && !after_reset |-> ack_step <= STEP_D);

  a_ack_received :
  assert property (!$past(
      flush
  ) && !after_reset |-> (ahead_before & ((1 << ack_step) - 1)) == ((1 << ack_step) - 1));

  a_ack_written :
  assert property (!$past(flush) && !after_reset |-> (passed_now & ~written) == '0);

  // flush and timeout
  a_flush_clear :
  assert property (flush |=> seq_ack == '0 && unseen_reg == '0 && !nak_valid && !timer_run_reg);

  a_timeout_repeat :
  assert property (ev_nak_timeout && !flush |=> nak_valid && nak_seq == seq_ack);

  c_gap :
  cover property (gap);

  c_coalesce :
  cover property (nak_valid && gap && !tx_nak_sent);

  c_catch_up :
  cover property (ack_step == STEP_D ##1 ack_step != 0);

  c_timeout :
  cover property (ev_nak_timeout);

  c_wrap :
  cover property (seq_ack < ack_before);

endmodule

bind olv_rpl_seq olv_rpl_seq_checker u_seq_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (flush),
    .seq_new       (seq_new),
    .seq_dup       (seq_dup),
    .rx_seq        (rx_seq),
    .rx_write      (rx_write),
    .tx_nak_sent   (tx_nak_sent),
    .seq_ack       (seq_ack),
    .nak_valid     (nak_valid),
    .nak_seq       (nak_seq),
    .nak_len       (nak_len),
    .ev_nak_timeout(ev_nak_timeout),
    .unseen_reg    (unseen_reg),
    .bitmap_reg    (bitmap_reg),
    .timer_run_reg (timer_run_reg),
    .gap           (gap)
);
