// Olivares-LPM register file

`include "olv_lpm_defs.vh"

// APB3 slave holding the control and timer registers, the status and
// interrupt registers and the error and residency counters. Every access
// completes in its access phase with no wait state, and read data is a plain
// mux of the register outputs. Configuration fields drive the control units
// straight from their flops, and CMD bits leave as one-cycle pulses.

module olv_lpm_regs #(
    parameter LANE_W        = 320,
    parameter HAS_L0S       = 1,
    parameter HAS_X2        = 1,
    parameter HAS_RESIDENCY = 1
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

    // configuration
    output wire        cfg_enable,
    output wire        cfg_l0s_en,
    output wire        cfg_l1_en,
    output wire        cfg_tie_break,
    output wire [ 1:0] cfg_target_width,
    output wire        cfg_target_write,
    output wire        cfg_retrain_req,
    output wire        cfg_wake_req,
    output wire [11:0] cfg_l0s_idle,
    output wire [18:0] cfg_l1_idle,
    output wire [ 7:0] cfg_fts_count,
    output wire [11:0] cfg_l0s_exit_timeout,
    output wire [15:0] cfg_lock_timeout,
    output wire [15:0] cfg_cfg_timeout,
    output wire [ 3:0] cfg_cfg_count,
    output wire [11:0] cfg_resp_timeout,
    output wire [ 2:0] cfg_retry_count,
    output wire [15:0] cfg_upshift_timeout,
    output wire [15:0] cfg_marker_deadline,
    output wire [15:0] cfg_l1_hs_timeout,

    // status
    input wire [                 2:0] sts_link_state,
    input wire [                 1:0] sts_tx_width,
    input wire [                 1:0] sts_rx_width,
    input wire [                 1:0] sts_tx_l0s,
    input wire                        sts_rx_l0s,
    input wire                        sts_width_busy,
    input wire [                 3:0] sts_width_result,
    input wire                        sts_rx_armed,
    input wire                        sts_peer_l0s_cap,
    input wire                        sts_peer_x2_cap,
    input wire [  `OLV_NUM_LANES-1:0] sts_rx_lock,
    input wire [  `OLV_NUM_LANES-1:0] sts_rx_eidle,
    input wire [2*`OLV_NUM_LANES-1:0] sts_tx_pstate,
    input wire [2*`OLV_NUM_LANES-1:0] sts_rx_pstate,

    // events
    input wire ev_link_up,
    input wire ev_link_down,
    input wire ev_retrain,
    input wire ev_l1_enter,
    input wire ev_l1_exit,
    input wire ev_l1_abandon,
    input wire ev_width_done,
    input wire ev_width_fail,
    input wire ev_marker_deadline,
    input wire ev_drop,
    input wire ev_ctrl_reject,

    output wire irq
);

  localparam NUM_LANES = `OLV_NUM_LANES;
  localparam IRQ_W = 10;
  localparam CNT_W = 16;
  localparam NUM_CNT = 4;
  localparam RES_W = 32;
  localparam NUM_RES = 6;

  // word addresses
  localparam [9:0] ADDR_ID = 10'h000;
  localparam [9:0] ADDR_CAP = 10'h001;
  localparam [9:0] ADDR_CTRL = 10'h002;
  localparam [9:0] ADDR_CMD = 10'h003;
  localparam [9:0] ADDR_STATUS = 10'h004;
  localparam [9:0] ADDR_LANE_STATUS = 10'h005;
  localparam [9:0] ADDR_IRQ_STATUS = 10'h006;
  localparam [9:0] ADDR_IRQ_ENABLE = 10'h007;
  localparam [9:0] ADDR_L0S_IDLE = 10'h008;
  localparam [9:0] ADDR_L1_IDLE = 10'h009;
  localparam [9:0] ADDR_L0S_EXIT = 10'h00A;
  localparam [9:0] ADDR_TRAIN_TIMEOUT = 10'h00B;
  localparam [9:0] ADDR_TRAIN_CFG = 10'h00C;
  localparam [9:0] ADDR_WIDTH_TIMEOUT = 10'h00D;
  localparam [9:0] ADDR_UPSHIFT_TIMEOUT = 10'h00E;
  localparam [9:0] ADDR_MARKER_DEADLINE = 10'h00F;
  localparam [9:0] ADDR_L1_HS_TIMEOUT = 10'h010;
  localparam [9:0] ADDR_CNT_DROP = 10'h020;
  localparam [9:0] ADDR_CNT_REJECT = 10'h021;
  localparam [9:0] ADDR_CNT_RETRAIN = 10'h022;
  localparam [9:0] ADDR_CNT_WIDTH_FAIL = 10'h023;
  localparam [9:0] ADDR_RES_X8 = 10'h028;
  localparam [9:0] ADDR_RES_X4 = 10'h029;
  localparam [9:0] ADDR_RES_X2 = 10'h02A;
  localparam [9:0] ADDR_RES_L0S = 10'h02B;
  localparam [9:0] ADDR_RES_L1 = 10'h02C;
  localparam [9:0] ADDR_RES_TRAIN = 10'h02D;

  localparam [31:0] ID_VALUE = 32'h4F4C_0100;

  // counter numbers
  localparam CNT_DROP = 0;
  localparam CNT_REJECT = 1;
  localparam CNT_RETRAIN = 2;
  localparam CNT_WIDTH_FAIL = 3;
  localparam RES_X8 = 0;
  localparam RES_X4 = 1;
  localparam RES_X2 = 2;
  localparam RES_L0S = 3;
  localparam RES_L1 = 4;
  localparam RES_TRAIN = 5;

  // APB decode
  wire [9:0] word_addr;
  wire       access;
  wire       write;
  reg        mapped;

  assign word_addr = s_apb_paddr[11:2];
  assign access = s_apb_psel & s_apb_penable;
  assign write = access & s_apb_pwrite & mapped;

  always @(*) begin
    case (word_addr)
      ADDR_ID, ADDR_CAP, ADDR_CTRL, ADDR_CMD, ADDR_STATUS, ADDR_LANE_STATUS,
      ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_L0S_IDLE, ADDR_L1_IDLE,
      ADDR_L0S_EXIT, ADDR_TRAIN_TIMEOUT, ADDR_TRAIN_CFG, ADDR_WIDTH_TIMEOUT,
      ADDR_UPSHIFT_TIMEOUT, ADDR_MARKER_DEADLINE, ADDR_L1_HS_TIMEOUT,
      ADDR_CNT_DROP, ADDR_CNT_REJECT, ADDR_CNT_RETRAIN, ADDR_CNT_WIDTH_FAIL,
      ADDR_RES_X8, ADDR_RES_X4, ADDR_RES_X2, ADDR_RES_L0S, ADDR_RES_L1,
      ADDR_RES_TRAIN:
      mapped = 1'b1;
      default: mapped = 1'b0;
    endcase
  end

  // Ready follows reset directly so that an access in the first cycle after
  // reset completes without a wait state. The reset input comes from a flop
  // outside the block, and the SDC budgets this path like any other.
  assign s_apb_pready  = rst_n;
  assign s_apb_pslverr = access & ~mapped;

  wire       wr_ctrl = write & (word_addr == ADDR_CTRL);
  wire       wr_cmd = write & (word_addr == ADDR_CMD);
  wire       wr_irq_status = write & (word_addr == ADDR_IRQ_STATUS);
  wire       wr_irq_enable = write & (word_addr == ADDR_IRQ_ENABLE);
  wire       wr_l0s_idle = write & (word_addr == ADDR_L0S_IDLE);
  wire       wr_l1_idle = write & (word_addr == ADDR_L1_IDLE);
  wire       wr_l0s_exit = write & (word_addr == ADDR_L0S_EXIT);
  wire       wr_train_timeout = write & (word_addr == ADDR_TRAIN_TIMEOUT);
  wire       wr_train_cfg = write & (word_addr == ADDR_TRAIN_CFG);
  wire       wr_width_timeout = write & (word_addr == ADDR_WIDTH_TIMEOUT);
  wire       wr_upshift_timeout = write & (word_addr == ADDR_UPSHIFT_TIMEOUT);
  wire       wr_marker_deadline = write & (word_addr == ADDR_MARKER_DEADLINE);
  wire       wr_l1_hs_timeout = write & (word_addr == ADDR_L1_HS_TIMEOUT);

  // control
  reg        enable_reg;
  reg        l0s_en_reg;
  reg        l1_en_reg;
  reg        tie_break_reg;
  reg  [1:0] target_width_reg;
  reg        target_write_reg;
  reg        retrain_req_reg;
  reg        wake_req_reg;

  // The target write pulse fires on every CTRL write, even with an unchanged
  // value, because rewriting the target is how software retries a width
  // that was refused.
  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg       <= 1'b0;
      l0s_en_reg       <= 1'b0;
      l1_en_reg        <= 1'b0;
      tie_break_reg    <= 1'b0;
      target_width_reg <= `OLV_WIDTH_X8;
      target_write_reg <= 1'b0;
      retrain_req_reg  <= 1'b0;
      wake_req_reg     <= 1'b0;
    end else begin
      if (wr_ctrl) begin
        enable_reg       <= s_apb_pwdata[0];
        l0s_en_reg       <= s_apb_pwdata[1];
        l1_en_reg        <= s_apb_pwdata[2];
        tie_break_reg    <= s_apb_pwdata[3];
        target_width_reg <= s_apb_pwdata[5:4];
      end
      target_write_reg <= wr_ctrl;
      retrain_req_reg  <= wr_cmd & s_apb_pwdata[0];
      wake_req_reg     <= wr_cmd & s_apb_pwdata[1];
    end
  end

  assign cfg_enable = enable_reg;
  assign cfg_l0s_en = l0s_en_reg;
  assign cfg_l1_en = l1_en_reg;
  assign cfg_tie_break = tie_break_reg;
  assign cfg_target_width = target_width_reg;
  assign cfg_target_write = target_write_reg;
  assign cfg_retrain_req = retrain_req_reg;
  assign cfg_wake_req = wake_req_reg;

  // timer values
  reg [11:0] l0s_idle_reg;
  reg [18:0] l1_idle_reg;
  reg [ 7:0] fts_count_reg;
  reg [11:0] l0s_exit_timeout_reg;
  reg [15:0] lock_timeout_reg;
  reg [15:0] cfg_timeout_reg;
  reg [ 3:0] cfg_count_reg;
  reg [11:0] resp_timeout_reg;
  reg [ 2:0] retry_count_reg;
  reg [15:0] upshift_timeout_reg;
  reg [15:0] marker_deadline_reg;
  reg [15:0] l1_hs_timeout_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      l0s_idle_reg         <= 12'd320;
      l1_idle_reg          <= 19'd32000;
      fts_count_reg        <= 8'd16;
      l0s_exit_timeout_reg <= 12'd256;
      lock_timeout_reg     <= 16'd4096;
      cfg_timeout_reg      <= 16'd4096;
      cfg_count_reg        <= 4'd4;
      resp_timeout_reg     <= 12'd256;
      retry_count_reg      <= 3'd3;
      upshift_timeout_reg  <= 16'd4096;
      marker_deadline_reg  <= 16'd20480;
      l1_hs_timeout_reg    <= 16'd1024;
    end else begin
      if (wr_l0s_idle) begin
        l0s_idle_reg <= s_apb_pwdata[11:0];
      end
      if (wr_l1_idle) begin
        l1_idle_reg <= s_apb_pwdata[18:0];
      end
      if (wr_l0s_exit) begin
        fts_count_reg        <= s_apb_pwdata[7:0];
        l0s_exit_timeout_reg <= s_apb_pwdata[27:16];
      end
      if (wr_train_timeout) begin
        lock_timeout_reg <= s_apb_pwdata[15:0];
        cfg_timeout_reg  <= s_apb_pwdata[31:16];
      end
      if (wr_train_cfg) begin
        cfg_count_reg <= s_apb_pwdata[3:0];
      end
      if (wr_width_timeout) begin
        resp_timeout_reg <= s_apb_pwdata[11:0];
        retry_count_reg  <= s_apb_pwdata[14:12];
      end
      if (wr_upshift_timeout) begin
        upshift_timeout_reg <= s_apb_pwdata[15:0];
      end
      if (wr_marker_deadline) begin
        marker_deadline_reg <= s_apb_pwdata[15:0];
      end
      if (wr_l1_hs_timeout) begin
        l1_hs_timeout_reg <= s_apb_pwdata[15:0];
      end
    end
  end

  assign cfg_l0s_idle = l0s_idle_reg;
  assign cfg_l1_idle = l1_idle_reg;
  assign cfg_fts_count = fts_count_reg;
  assign cfg_l0s_exit_timeout = l0s_exit_timeout_reg;
  assign cfg_lock_timeout = lock_timeout_reg;
  assign cfg_cfg_timeout = cfg_timeout_reg;
  assign cfg_cfg_count = cfg_count_reg;
  assign cfg_resp_timeout = resp_timeout_reg;
  assign cfg_retry_count = retry_count_reg;
  assign cfg_upshift_timeout = upshift_timeout_reg;
  assign cfg_marker_deadline = marker_deadline_reg;
  assign cfg_l1_hs_timeout = l1_hs_timeout_reg;

  // interrupts
  wire [IRQ_W-1:0] irq_event;
  reg  [IRQ_W-1:0] irq_status_reg;
  reg  [IRQ_W-1:0] irq_status_next;
  reg  [IRQ_W-1:0] irq_enable_reg;

  assign irq_event = {
    ev_drop,
    ev_l1_abandon,
    ev_l1_exit,
    ev_l1_enter,
    ev_marker_deadline,
    ev_width_fail,
    ev_width_done,
    ev_retrain,
    ev_link_down,
    ev_link_up
  };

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

  // error and residency counters
  wire [NUM_CNT*CNT_W-1:0] error_count;
  wire [NUM_RES*RES_W-1:0] residency_count;
  wire [      NUM_CNT-1:0] error_event;
  wire [      NUM_CNT-1:0] error_clear;
  wire [      NUM_RES-1:0] residency_clear;

  assign error_event[CNT_DROP] = ev_drop;
  assign error_event[CNT_REJECT] = ev_ctrl_reject;
  assign error_event[CNT_RETRAIN] = ev_retrain;
  assign error_event[CNT_WIDTH_FAIL] = ev_width_fail;

  assign error_clear[CNT_DROP] = write & (word_addr == ADDR_CNT_DROP);
  assign error_clear[CNT_REJECT] = write & (word_addr == ADDR_CNT_REJECT);
  assign error_clear[CNT_RETRAIN] = write & (word_addr == ADDR_CNT_RETRAIN);
  assign error_clear[CNT_WIDTH_FAIL] = write & (word_addr == ADDR_CNT_WIDTH_FAIL);

  assign residency_clear[RES_X8] = write & (word_addr == ADDR_RES_X8);
  assign residency_clear[RES_X4] = write & (word_addr == ADDR_RES_X4);
  assign residency_clear[RES_X2] = write & (word_addr == ADDR_RES_X2);
  assign residency_clear[RES_L0S] = write & (word_addr == ADDR_RES_L0S);
  assign residency_clear[RES_L1] = write & (word_addr == ADDR_RES_L1);
  assign residency_clear[RES_TRAIN] = write & (word_addr == ADDR_RES_TRAIN);

  olv_lpm_counters #(
      .HAS_RESIDENCY(HAS_RESIDENCY)
  ) u_counters (
      .clk            (clk),
      .rst_n          (rst_n),
      .link_state     (sts_link_state),
      .tx_width       (sts_tx_width),
      .tx_l0s_state   (sts_tx_l0s),
      .error_event    (error_event),
      .error_clear    (error_clear),
      .residency_clear(residency_clear),
      .error_count    (error_count),
      .residency_count(residency_count)
  );

  // read-only words
  wire [31:0] cap_word;
  wire [31:0] status_word;
  wire [31:0] lane_status_word;
  reg [NUM_LANES-1:0] tx_lane_p0;
  reg [NUM_LANES-1:0] rx_lane_p0;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < NUM_LANES; lane = lane + 1) begin
      tx_lane_p0[lane] = (sts_tx_pstate[2*lane+:2] == `OLV_PS_P0);
      rx_lane_p0[lane] = (sts_rx_pstate[2*lane+:2] == `OLV_PS_P0);
    end
  end

  assign cap_word = {
    4'd0, LANE_W[11:0], 13'd0, (HAS_RESIDENCY != 0), (HAS_X2 != 0), (HAS_L0S != 0)
  };

  assign status_word = {
    12'd0,
    sts_width_result,
    1'b0,
    sts_peer_x2_cap,
    sts_peer_l0s_cap,
    sts_rx_armed,
    sts_width_busy,
    sts_rx_l0s,
    sts_tx_l0s,
    sts_rx_width,
    sts_tx_width,
    1'b0,
    sts_link_state
  };

  assign lane_status_word = {rx_lane_p0, tx_lane_p0, sts_rx_eidle, sts_rx_lock};

  // read data, zero for unmapped and write-only words
  always @(*) begin
    case (word_addr)
      ADDR_ID: s_apb_prdata = ID_VALUE;
      ADDR_CAP: s_apb_prdata = cap_word;
      ADDR_CTRL:
      s_apb_prdata = {26'd0, target_width_reg, tie_break_reg, l1_en_reg, l0s_en_reg, enable_reg};
      ADDR_STATUS: s_apb_prdata = status_word;
      ADDR_LANE_STATUS: s_apb_prdata = lane_status_word;
      ADDR_IRQ_STATUS: s_apb_prdata = {{(32 - IRQ_W) {1'b0}}, irq_status_reg};
      ADDR_IRQ_ENABLE: s_apb_prdata = {{(32 - IRQ_W) {1'b0}}, irq_enable_reg};
      ADDR_L0S_IDLE: s_apb_prdata = {20'd0, l0s_idle_reg};
      ADDR_L1_IDLE: s_apb_prdata = {13'd0, l1_idle_reg};
      ADDR_L0S_EXIT: s_apb_prdata = {4'd0, l0s_exit_timeout_reg, 8'd0, fts_count_reg};
      ADDR_TRAIN_TIMEOUT: s_apb_prdata = {cfg_timeout_reg, lock_timeout_reg};
      ADDR_TRAIN_CFG: s_apb_prdata = {28'd0, cfg_count_reg};
      ADDR_WIDTH_TIMEOUT: s_apb_prdata = {17'd0, retry_count_reg, resp_timeout_reg};
      ADDR_UPSHIFT_TIMEOUT: s_apb_prdata = {16'd0, upshift_timeout_reg};
      ADDR_MARKER_DEADLINE: s_apb_prdata = {16'd0, marker_deadline_reg};
      ADDR_L1_HS_TIMEOUT: s_apb_prdata = {16'd0, l1_hs_timeout_reg};
      ADDR_CNT_DROP: s_apb_prdata = {16'd0, error_count[CNT_DROP*CNT_W+:CNT_W]};
      ADDR_CNT_REJECT: s_apb_prdata = {16'd0, error_count[CNT_REJECT*CNT_W+:CNT_W]};
      ADDR_CNT_RETRAIN: s_apb_prdata = {16'd0, error_count[CNT_RETRAIN*CNT_W+:CNT_W]};
      ADDR_CNT_WIDTH_FAIL: s_apb_prdata = {16'd0, error_count[CNT_WIDTH_FAIL*CNT_W+:CNT_W]};
      ADDR_RES_X8: s_apb_prdata = residency_count[RES_X8*RES_W+:RES_W];
      ADDR_RES_X4: s_apb_prdata = residency_count[RES_X4*RES_W+:RES_W];
      ADDR_RES_X2: s_apb_prdata = residency_count[RES_X2*RES_W+:RES_W];
      ADDR_RES_L0S: s_apb_prdata = residency_count[RES_L0S*RES_W+:RES_W];
      ADDR_RES_L1: s_apb_prdata = residency_count[RES_L1*RES_W+:RES_W];
      ADDR_RES_TRAIN: s_apb_prdata = residency_count[RES_TRAIN*RES_W+:RES_W];
      default: s_apb_prdata = 32'd0;
    endcase
  end

endmodule
