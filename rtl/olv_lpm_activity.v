// Olivares-LPM activity monitor and idle-timer bank
//
// Three counters: the transmit L0s timer (idle time in L0, or the exit while
// the power controller runs it), the receive L0s exit timer and the L1 idle
// timer. A timer expires in the cycle that is the programmed number of
// counted cycles, and the expiry is registered into a one-cycle pulse. A busy
// cycle clears an idle count, so activity in the cycle that would expire wins.

`include "olv_lpm_defs.vh"

module olv_lpm_activity (
    input wire clk,
    input wire rst_n,

    // port state and activity
    input wire [2:0] link_state,
    input wire [1:0] tx_l0s_state,
    input wire       tx_busy,
    input wire       rx_busy,

    // timer values
    input wire [11:0] cfg_l0s_idle,
    input wire [18:0] cfg_l1_idle,
    input wire [11:0] cfg_l0s_exit_timeout,

    // exit timing runs
    input wire tx_tmr_exit_run,
    input wire rx_tmr_exit_run,

    // expiry pulses
    output reg act_tx_l0s_expire,
    output reg act_l1_expire,
    output reg act_tx_exit_expire,
    output reg act_rx_exit_expire
);

  localparam L0S_W = 12;
  localparam L1_W = 19;

  reg  [L0S_W-1:0] tx_count_reg;
  reg  [L0S_W-1:0] rx_count_reg;
  reg  [ L1_W-1:0] l1_count_reg;

  wire             link_in_l0 = (link_state == `OLV_LINK_L0);

  // A counted cycle expires when it is the programmed one, that is when its
  // own number (count + 1) reaches the value. The incremented count is the
  // one the counter loads anyway, so the compare costs no second adder.
  wire [  L0S_W:0] tx_count_inc = {1'b0, tx_count_reg} + 1'b1;
  wire [  L0S_W:0] rx_count_inc = {1'b0, rx_count_reg} + 1'b1;
  wire [   L1_W:0] l1_count_inc = {1'b0, l1_count_reg} + 1'b1;

  // transmit L0s timer, idle or exit
  wire             tx_idle = link_in_l0 && (tx_l0s_state == `OLV_TXS_L0) && !tx_busy;
  wire             tx_count_on = tx_tmr_exit_run || tx_idle;
  wire [L0S_W-1:0] tx_limit = tx_tmr_exit_run ? cfg_l0s_exit_timeout : cfg_l0s_idle;
  wire             tx_expire = tx_count_on && (tx_count_inc >= {1'b0, tx_limit});

  // receive L0s exit timer
  wire             rx_expire = rx_tmr_exit_run && (rx_count_inc >= {1'b0, cfg_l0s_exit_timeout});

  // L1 idle timer
  wire             l1_idle = link_in_l0 && !tx_busy && !rx_busy;
  wire             l1_expire = l1_idle && (l1_count_inc >= {1'b0, cfg_l1_idle});

  // Counts restart from zero after an expiry. A count stays below the
  // largest value of its limit, so no counter can wrap.
  always @(posedge clk) begin
    if (!rst_n) begin
      tx_count_reg <= {L0S_W{1'b0}};
      rx_count_reg <= {L0S_W{1'b0}};
      l1_count_reg <= {L1_W{1'b0}};
    end else begin
      if (!tx_count_on || tx_expire) begin
        tx_count_reg <= {L0S_W{1'b0}};
      end else begin
        tx_count_reg <= tx_count_inc[L0S_W-1:0];
      end

      if (!rx_tmr_exit_run || rx_expire) begin
        rx_count_reg <= {L0S_W{1'b0}};
      end else begin
        rx_count_reg <= rx_count_inc[L0S_W-1:0];
      end

      if (!l1_idle || l1_expire) begin
        l1_count_reg <= {L1_W{1'b0}};
      end else begin
        l1_count_reg <= l1_count_inc[L1_W-1:0];
      end
    end
  end

  // expiry pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      act_tx_l0s_expire <= 1'b0;
      act_tx_exit_expire <= 1'b0;
      act_rx_exit_expire <= 1'b0;
      act_l1_expire <= 1'b0;
    end else begin
      act_tx_l0s_expire <= tx_expire && !tx_tmr_exit_run;
      act_tx_exit_expire <= tx_expire && tx_tmr_exit_run;
      act_rx_exit_expire <= rx_expire;
      act_l1_expire <= l1_expire;
    end
  end

endmodule
