// Olivares-RPL register file

`include "olv_rpl_defs.vh"

// APB3 slave with the control, credit split and timer registers, the status
// and interrupt registers and the event counters. Every access completes in
// its access phase with no wait state, and read data is a plain mux of the
// register outputs. We check the credit split here, so that the link unit
// and the split error interrupt see the same sum.

module olv_rpl_regs #(
    parameter NUM_VC       = 2,
    parameter REPLAY_DEPTH = 128,
    parameter RX_DEPTH     = 128
) (
    input wire clk,
    input wire rst_n,

    // APB3 slave
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    output reg  [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    output wire        irq,

    // configuration
    output wire                             cfg_enable,
    output wire                             cfg_split_ok,
    output wire [NUM_VC*`OLV_RPL_CNT_W-1:0] cfg_credit,
    output wire [ `OLV_RPL_ACK_DELAY_W-1:0] cfg_ack_delay,
    output wire [     `OLV_RPL_TIMER_W-1:0] cfg_replay_timeout,
    output wire [     `OLV_RPL_TIMER_W-1:0] cfg_nak_timeout,
    output wire [     `OLV_RPL_TIMER_W-1:0] cfg_refresh_timeout,
    output wire [     `OLV_RPL_TIMER_W-1:0] cfg_init_interval,
    output wire [     `OLV_RPL_RETRY_W-1:0] cfg_retry_limit,

    // status
    input wire [`OLV_RPL_STATE_W-1:0] state,
    input wire                        peer_init_seen,
    input wire                        retrain_blocked,
    input wire                        replay_busy,

    // events
    input wire                        ev_up,
    input wire [`OLV_RPL_NUM_CNT-1:0] events
);

  localparam CNT_W = `OLV_RPL_CNT_W;
  localparam MAX_VC = `OLV_RPL_MAX_VC;
  localparam ACK_DELAY_W = `OLV_RPL_ACK_DELAY_W;
  localparam TIMER_W = `OLV_RPL_TIMER_W;
  localparam RETRY_W = `OLV_RPL_RETRY_W;
  localparam IRQ_W = `OLV_RPL_IRQ_W;
  localparam NUM_CNT = `OLV_RPL_NUM_CNT;
  localparam COUNT_W = `OLV_RPL_CNT_W16;
  localparam DEPTH_W = 9;
  localparam SUM_W = CNT_W + 2;

  // reset values
  localparam integer CREDIT_SHARE = RX_DEPTH / NUM_VC;
  localparam [CNT_W-1:0] CREDIT_RESET = CREDIT_SHARE[CNT_W-1:0];
  localparam [ACK_DELAY_W-1:0] ACK_DELAY_RESET = 16;
  localparam [TIMER_W-1:0] REPLAY_TIMEOUT_RESET = 1024;
  localparam [TIMER_W-1:0] NAK_TIMEOUT_RESET = 256;
  localparam [TIMER_W-1:0] REFRESH_TIMEOUT_RESET = 2048;
  localparam [TIMER_W-1:0] INIT_INTERVAL_RESET = 64;
  localparam [RETRY_W-1:0] RETRY_LIMIT_RESET = 3;

  localparam integer RX_DEPTH_VALUE = RX_DEPTH;
  localparam integer REPLAY_DEPTH_VALUE = REPLAY_DEPTH;
  localparam integer NUM_VC_VALUE = NUM_VC;
  localparam [SUM_W-1:0] SPLIT_LIMIT = RX_DEPTH_VALUE[SUM_W-1:0];
  localparam [DEPTH_W-1:0] CAP_REPLAY_DEPTH = REPLAY_DEPTH_VALUE[DEPTH_W-1:0];
  localparam [DEPTH_W-1:0] CAP_RX_DEPTH = RX_DEPTH_VALUE[DEPTH_W-1:0];
  localparam [2:0] CAP_NUM_VC = NUM_VC_VALUE[2:0];

  // word offsets of the credit and counter registers
  function [11:0] credit_addr;
    input [9:0] index;
    begin
      credit_addr = `OLV_RPL_A_CREDIT0 + {index, 2'b00};
    end
  endfunction

  function [11:0] counter_addr;
    input [9:0] index;
    begin
      counter_addr = `OLV_RPL_A_CNT_CRC + {index, 2'b00};
    end
  endfunction

  // APB decode
  wire [11:0] addr;
  wire        access;
  wire        write;
  reg         mapped;
  reg         counter_word;

  // Byte address bits 1:0 and write data above the widest field are unused.
  wire        unused_apb_bits = ^{s_apb_paddr[1:0], s_apb_pwdata[31:TIMER_W]};

  assign addr   = {s_apb_paddr[11:2], 2'b00};
  assign access = s_apb_psel & s_apb_penable;
  assign write  = access & s_apb_pwrite;

  always @(*) begin
    counter_word = 1'b0;
    case (addr)
      `OLV_RPL_A_CNT_CRC, `OLV_RPL_A_CNT_DROP, `OLV_RPL_A_CNT_DUP, `OLV_RPL_A_CNT_NAK_TX,
      `OLV_RPL_A_CNT_NAK_RX, `OLV_RPL_A_CNT_REPLAY, `OLV_RPL_A_CNT_REPLAY_TIMER,
      `OLV_RPL_A_CNT_PROTO, `OLV_RPL_A_CNT_FLUSH, `OLV_RPL_A_CNT_RETRAIN,
      `OLV_RPL_A_CNT_NAK_TIMEOUT, `OLV_RPL_A_CNT_REFRESH:
      counter_word = 1'b1;
      default: counter_word = 1'b0;
    endcase
  end

  always @(*) begin
    case (addr)
      `OLV_RPL_A_ID, `OLV_RPL_A_CAP, `OLV_RPL_A_CTRL, `OLV_RPL_A_STATUS, `OLV_RPL_A_IRQ_STATUS,
      `OLV_RPL_A_IRQ_ENABLE, `OLV_RPL_A_CREDIT0, `OLV_RPL_A_CREDIT1, `OLV_RPL_A_CREDIT2,
      `OLV_RPL_A_CREDIT3, `OLV_RPL_A_ACK_DELAY, `OLV_RPL_A_REPLAY_TIMEOUT,
      `OLV_RPL_A_NAK_TIMEOUT, `OLV_RPL_A_REFRESH_TIMEOUT, `OLV_RPL_A_INIT_INTERVAL,
      `OLV_RPL_A_RETRY_LIMIT:
      mapped = 1'b1;
      default: mapped = counter_word;
    endcase
  end

  // Ready follows reset directly, so that an access phase in the first cycle
  // after reset completes at once. A write to a read-only register is
  // ignored without an error, since the address holds a register.
  assign s_apb_pready  = rst_n & access;
  assign s_apb_pslverr = rst_n & access & ~mapped;

  wire wr_ctrl = write & (addr == `OLV_RPL_A_CTRL);
  wire wr_irq_status = write & (addr == `OLV_RPL_A_IRQ_STATUS);
  wire wr_irq_enable = write & (addr == `OLV_RPL_A_IRQ_ENABLE);
  wire wr_ack_delay = write & (addr == `OLV_RPL_A_ACK_DELAY);
  wire wr_replay_timeout = write & (addr == `OLV_RPL_A_REPLAY_TIMEOUT);
  wire wr_nak_timeout = write & (addr == `OLV_RPL_A_NAK_TIMEOUT);
  wire wr_refresh_timeout = write & (addr == `OLV_RPL_A_REFRESH_TIMEOUT);
  wire wr_init_interval = write & (addr == `OLV_RPL_A_INIT_INTERVAL);
  wire wr_retry_limit = write & (addr == `OLV_RPL_A_RETRY_LIMIT);

  // control
  reg  enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg <= 1'b0;
    end else if (wr_ctrl) begin
      enable_reg <= s_apb_pwdata[0];
    end
  end

  assign cfg_enable = enable_reg;

  // credit split, one register per VC of the build
  reg     [NUM_VC*CNT_W-1:0] credit_reg;
  reg     [       SUM_W-1:0] credit_sum;
  wire    [MAX_VC*CNT_W-1:0] credit_word;
  integer                    vc;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= {NUM_VC{CREDIT_RESET}};
    end else begin
      for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
        if (write && addr == credit_addr(vc[9:0])) begin
          credit_reg[vc*CNT_W+:CNT_W] <= s_apb_pwdata[CNT_W-1:0];
        end
      end
    end
  end

  always @(*) begin
    credit_sum = {SUM_W{1'b0}};
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      credit_sum = credit_sum + {2'b00, credit_reg[vc*CNT_W+:CNT_W]};
    end
  end

  generate
    if (NUM_VC < MAX_VC) begin : g_credit_pad
      assign credit_word = {{(MAX_VC - NUM_VC) * CNT_W{1'b0}}, credit_reg};
    end else begin : g_credit_full
      assign credit_word = credit_reg;
    end
  endgenerate

  assign cfg_credit   = credit_reg;
  assign cfg_split_ok = credit_sum <= SPLIT_LIMIT;

  // timer values
  reg [ACK_DELAY_W-1:0] ack_delay_reg;
  reg [    TIMER_W-1:0] replay_timeout_reg;
  reg [    TIMER_W-1:0] nak_timeout_reg;
  reg [    TIMER_W-1:0] refresh_timeout_reg;
  reg [    TIMER_W-1:0] init_interval_reg;
  reg [    RETRY_W-1:0] retry_limit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_delay_reg       <= ACK_DELAY_RESET;
      replay_timeout_reg  <= REPLAY_TIMEOUT_RESET;
      nak_timeout_reg     <= NAK_TIMEOUT_RESET;
      refresh_timeout_reg <= REFRESH_TIMEOUT_RESET;
      init_interval_reg   <= INIT_INTERVAL_RESET;
      retry_limit_reg     <= RETRY_LIMIT_RESET;
    end else begin
      if (wr_ack_delay) begin
        ack_delay_reg <= s_apb_pwdata[ACK_DELAY_W-1:0];
      end
      if (wr_replay_timeout) begin
        replay_timeout_reg <= s_apb_pwdata[TIMER_W-1:0];
      end
      if (wr_nak_timeout) begin
        nak_timeout_reg <= s_apb_pwdata[TIMER_W-1:0];
      end
      if (wr_refresh_timeout) begin
        refresh_timeout_reg <= s_apb_pwdata[TIMER_W-1:0];
      end
      if (wr_init_interval) begin
        init_interval_reg <= s_apb_pwdata[TIMER_W-1:0];
      end
      if (wr_retry_limit) begin
        retry_limit_reg <= s_apb_pwdata[RETRY_W-1:0];
      end
    end
  end

  assign cfg_ack_delay = ack_delay_reg;
  assign cfg_replay_timeout = replay_timeout_reg;
  assign cfg_nak_timeout = nak_timeout_reg;
  assign cfg_refresh_timeout = refresh_timeout_reg;
  assign cfg_init_interval = init_interval_reg;
  assign cfg_retry_limit = retry_limit_reg;

  // interrupts
  wire [IRQ_W-1:0] irq_event;
  reg  [IRQ_W-1:0] irq_status_reg;
  reg  [IRQ_W-1:0] irq_status_next;
  reg  [IRQ_W-1:0] irq_enable_reg;
  wire             split_refused;

  // Every write of ENABLE as 1 with too large a split is refused, also one
  // that finds ENABLE already set.
  assign split_refused = wr_ctrl & s_apb_pwdata[0] & ~cfg_split_ok;

  assign irq_event[`OLV_RPL_IRQ_UP] = ev_up;
  assign irq_event[`OLV_RPL_IRQ_FLUSH] = events[`OLV_RPL_E_FLUSH];
  assign irq_event[`OLV_RPL_IRQ_CRC] = events[`OLV_RPL_E_CRC];
  assign irq_event[`OLV_RPL_IRQ_DROP] = events[`OLV_RPL_E_DROP];
  assign irq_event[`OLV_RPL_IRQ_PROTO] = events[`OLV_RPL_E_PROTO];
  assign irq_event[`OLV_RPL_IRQ_RETRY] = events[`OLV_RPL_E_RETRAIN];
  assign irq_event[`OLV_RPL_IRQ_SPLIT] = split_refused;
  assign irq_event[`OLV_RPL_IRQ_REPLAY_TIMER] = events[`OLV_RPL_E_REPLAY_TIMER];

  // a new event beats a clear of the same bit
  always @(*) begin
    irq_status_next = irq_status_reg;
    if (wr_irq_status) begin
      irq_status_next = irq_status_reg & ~s_apb_pwdata[IRQ_W-1:0];
    end
    irq_status_next = irq_status_next | irq_event;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
    end else begin
      irq_status_reg <= irq_status_next;
      if (wr_irq_enable) begin
        irq_enable_reg <= s_apb_pwdata[IRQ_W-1:0];
      end
    end
  end

  assign irq = |(irq_status_reg & irq_enable_reg);

  // event counters, saturating, cleared by any write
  //
  // Several events come late in the cycle from the received flit. Each one
  // is caught in a flop of its own and added to the stored count in the next
  // cycle, so the count that reads is the stored count plus the caught event.
  // A clear that meets an event leaves a count of one, so the event is kept.
  reg     [NUM_CNT*COUNT_W-1:0] count_base_reg;
  reg     [NUM_CNT*COUNT_W-1:0] count_base_next;
  reg     [        NUM_CNT-1:0] count_event_reg;
  reg     [NUM_CNT*COUNT_W-1:0] count_value;
  reg     [        NUM_CNT-1:0] count_clear;
  integer                       counter;

  always @(*) begin
    for (counter = 0; counter < NUM_CNT; counter = counter + 1) begin
      count_clear[counter] = write && addr == counter_addr(counter[9:0]);
      count_value[counter*COUNT_W+:COUNT_W] = count_base_reg[counter*COUNT_W+:COUNT_W];
      if (count_event_reg[counter] && !(&count_base_reg[counter*COUNT_W+:COUNT_W])) begin
        count_value[counter*COUNT_W+:COUNT_W] = count_base_reg[counter*COUNT_W+:COUNT_W] + 1'b1;
      end
      count_base_next[counter*COUNT_W+:COUNT_W] = count_value[counter*COUNT_W+:COUNT_W];
      if (count_clear[counter]) begin
        count_base_next[counter*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_base_reg  <= {NUM_CNT * COUNT_W{1'b0}};
      count_event_reg <= {NUM_CNT{1'b0}};
    end else begin
      count_base_reg  <= count_base_next;
      count_event_reg <= events;
    end
  end

  // read-only words
  wire [31:0] cap_word;
  wire [31:0] status_word;
  wire        split_error;

  // The error shows while ENABLE is set and the split holds the layer in
  // DISABLED.
  assign split_error = enable_reg & ~cfg_split_ok & (state == `OLV_RPL_ST_DISABLED);

  assign cap_word = {7'd0, CAP_RX_DEPTH, 3'd0, CAP_REPLAY_DEPTH, 1'b0, CAP_NUM_VC};

  assign status_word = {26'd0, split_error, replay_busy, retrain_blocked, peer_init_seen, state};

  // read data, zero for unmapped words
  reg [COUNT_W-1:0] count_word;
  reg [  CNT_W-1:0] credit_field;

  always @(*) begin
    count_word = {COUNT_W{1'b0}};
    for (counter = 0; counter < NUM_CNT; counter = counter + 1) begin
      if (addr == counter_addr(counter[9:0])) begin
        count_word = count_value[counter*COUNT_W+:COUNT_W];
      end
    end
  end

  always @(*) begin
    credit_field = {CNT_W{1'b0}};
    for (vc = 0; vc < MAX_VC; vc = vc + 1) begin
      if (addr == credit_addr(vc[9:0])) begin
        credit_field = credit_word[vc*CNT_W+:CNT_W];
      end
    end
  end

  always @(*) begin
    case (addr)
      `OLV_RPL_A_ID: s_apb_prdata = `OLV_RPL_ID_VALUE;
      `OLV_RPL_A_CAP: s_apb_prdata = cap_word;
      `OLV_RPL_A_CTRL: s_apb_prdata = {31'd0, enable_reg};
      `OLV_RPL_A_STATUS: s_apb_prdata = status_word;
      `OLV_RPL_A_IRQ_STATUS: s_apb_prdata = {{(32 - IRQ_W) {1'b0}}, irq_status_reg};
      `OLV_RPL_A_IRQ_ENABLE: s_apb_prdata = {{(32 - IRQ_W) {1'b0}}, irq_enable_reg};
      `OLV_RPL_A_CREDIT0, `OLV_RPL_A_CREDIT1, `OLV_RPL_A_CREDIT2, `OLV_RPL_A_CREDIT3:
      s_apb_prdata = {{(32 - CNT_W) {1'b0}}, credit_field};
      `OLV_RPL_A_ACK_DELAY: s_apb_prdata = {{(32 - ACK_DELAY_W) {1'b0}}, ack_delay_reg};
      `OLV_RPL_A_REPLAY_TIMEOUT: s_apb_prdata = {{(32 - TIMER_W) {1'b0}}, replay_timeout_reg};
      `OLV_RPL_A_NAK_TIMEOUT: s_apb_prdata = {{(32 - TIMER_W) {1'b0}}, nak_timeout_reg};
      `OLV_RPL_A_REFRESH_TIMEOUT: s_apb_prdata = {{(32 - TIMER_W) {1'b0}}, refresh_timeout_reg};
      `OLV_RPL_A_INIT_INTERVAL: s_apb_prdata = {{(32 - TIMER_W) {1'b0}}, init_interval_reg};
      `OLV_RPL_A_RETRY_LIMIT: s_apb_prdata = {{(32 - RETRY_W) {1'b0}}, retry_limit_reg};
      default: s_apb_prdata = {{(32 - COUNT_W) {1'b0}}, count_word};
    endcase
  end

endmodule
