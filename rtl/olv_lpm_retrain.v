// Olivares-LPM retraining state machine
//
// On train_start we set the transmit width to x8 and send TRAIN in every slot,
// while the receiver tries x8, x4 and x2 in turn: lock and a valid TRAIN on
// the width's lanes within the lock timeout, then a deskew. Once the peer's
// TRAIN shows that it has found a width too, both ends swap CFG blocks and
// leave configuration when each has seen the other's ack. The peer's
// reported receive width becomes our transmit width at train_done. A one-bit
// epoch, toggled at each entry, goes out in TRAIN and CFG, and a CFG from the
// peer counts only when it echoes our current epoch.

`include "olv_lpm_defs.vh"

module olv_lpm_retrain #(
    parameter HAS_L0S = 1,
    parameter HAS_X2  = 1
) (
    input wire clk,
    input wire rst_n,

    // timeouts and policy
    input wire [15:0] cfg_lock_timeout,
    input wire [15:0] cfg_cfg_timeout,
    input wire [ 3:0] cfg_cfg_count,
    input wire        cfg_tie_break,

    // power controller
    input  wire [2:0] link_state,
    input  wire       train_start,
    output wire       train_busy,
    output reg        train_done,
    output reg        train_fail,
    output reg        peer_l0s_cap,
    output reg        peer_x2_cap,

    // receive status
    input wire [`OLV_NUM_LANES-1:0] phy_rx_lock,
    input wire [`OLV_NUM_LANES-1:0] rx_lane_train,
    input wire [               1:0] rx_train_found,
    input wire                      rx_train_epoch,
    input wire                      rx_msg_valid,
    input wire [    `OLV_MSG_W-1:0] rx_msg,
    input wire                      rx_data_slot,

    // deskew
    output reg        dsk_train_req,
    output reg  [1:0] dsk_train_width,
    input  wire       dsk_done,
    input  wire       dsk_fit,

    // injector, TRAIN source
    output wire                  train_req,
    output reg  [`OLV_MSG_W-1:0] train_msg,
    input  wire                  train_grant,

    // transmit width
    output reg       tx_width_load,
    output reg [1:0] tx_width_value
);

  localparam NUM_LANES = `OLV_NUM_LANES;
  localparam TIMER_W = 16;

  localparam ST_IDLE = 3'd0;
  localparam ST_SEARCH = 3'd1;
  localparam ST_DESKEW = 3'd2;
  localparam ST_WAIT_PEER = 3'd3;
  localparam ST_CONFIG = 3'd4;

  // the wait for the peer's width may last the peer's whole search
  localparam [1:0] PEER_WAIT_PERIODS = 2'd3;

  reg  [          2:0] state_reg;
  reg  [          2:0] state_next;
  reg  [          1:0] try_width_reg;
  reg  [          1:0] try_width_next;
  reg  [          1:0] found_width_reg;
  reg  [          1:0] found_width_next;
  reg  [  TIMER_W-1:0] timer_reg;
  reg  [          1:0] period_reg;
  reg  [          1:0] period_next;
  reg  [NUM_LANES-1:0] train_seen_reg;
  reg                  restart_timer;
  reg                  peer_ready_reg;
  reg                  first_cycle_reg;
  reg                  finish_done;
  reg                  finish_fail;

  reg                  peer_cfg_seen_reg;
  reg                  peer_ack_reg;
  reg  [          1:0] peer_width_reg;
  reg  [          3:0] acked_sent_reg;

  reg                  msg_cfg_reg;
  reg  [          1:0] msg_width_reg;
  reg                  msg_ack_reg;
  reg                  msg_tie_reg;
  reg                  msg_epoch_reg;
  reg                  msg_echo_reg;

  reg                  epoch_reg;
  reg                  peer_epoch_reg;
  reg                  cfg_sent_reg;
  wire                 abort;
  wire                 rx_cfg_any;
  wire                 peer_step;

  reg  [NUM_LANES-1:0] try_lanes;
  wire                 timer_expired;
  wire                 lanes_ready;
  wire                 rx_cfg;
  wire                 rx_cfg_bad;
  wire                 rx_peer_ack;
  wire                 rx_idle;
  wire                 peer_found;
  wire                 last_try;
  wire                 config_done;
  wire                 msg_load;
  wire                 unused_msg_bits;

  // slot, tie-break and upper payload of a received message are not needed here
  assign unused_msg_bits = ^{rx_msg[`OLV_MSG_W-1:19], rx_msg[16], rx_msg[`OLV_F_SLOT]};

  // software disable ends the training at once, without a result
  assign abort = (link_state == `OLV_LINK_DISABLED) && !train_start;

  // lanes of the width being tried
  always @(*) begin
    case (try_width_reg)
      `OLV_WIDTH_X2: try_lanes = 8'h03;
      `OLV_WIDTH_X4: try_lanes = 8'h0F;
      default:       try_lanes = 8'hFF;
    endcase
  end

  assign lanes_ready = ((phy_rx_lock & try_lanes) == try_lanes) &&
                       (((train_seen_reg | rx_lane_train) & try_lanes) == try_lanes);

  assign last_try = (try_width_reg == `OLV_WIDTH_X2) ||
                    ((HAS_X2 == 0) && (try_width_reg == `OLV_WIDTH_X4));

  assign timer_expired = (state_reg == ST_CONFIG) ? (timer_reg >= cfg_cfg_timeout) :
                                                    (timer_reg >= cfg_lock_timeout);

  // peer's messages
  // A CFG counts only after our search, and only when it echoes this
  // training's epoch. Anything else is left over from an earlier training.
  assign peer_step = (state_reg == ST_WAIT_PEER) || (state_reg == ST_CONFIG);
  assign rx_cfg_any = rx_msg_valid && (rx_msg[`OLV_F_TYPE] == `OLV_BT_CFG);
  assign rx_cfg = rx_cfg_any && peer_step && (rx_msg[`OLV_F_CFG_ECHO] == epoch_reg) && !train_start;
  assign rx_cfg_bad = (rx_msg[`OLV_F_WIDTH] == `OLV_WIDTH_NONE) ||
                      ((HAS_X2 == 0) && (rx_msg[`OLV_F_WIDTH] == `OLV_WIDTH_X2));
  assign rx_idle = rx_msg_valid && (rx_msg[`OLV_F_TYPE] == `OLV_BT_IDLE);
  assign rx_peer_ack = (rx_cfg && rx_msg[`OLV_F_CFG_ACK]) ||
                       (peer_cfg_seen_reg && (rx_data_slot || rx_idle));
  assign peer_found = (|rx_lane_train) && (rx_train_found != `OLV_WIDTH_NONE);

  // a CFG_COUNT of 0 counts as 1
  assign config_done = peer_cfg_seen_reg && peer_ack_reg && (acked_sent_reg != 4'd0) &&
                       (acked_sent_reg >= cfg_cfg_count);

  // next state
  always @(*) begin
    state_next = state_reg;
    try_width_next = try_width_reg;
    found_width_next = found_width_reg;
    period_next = period_reg;
    restart_timer = 1'b0;
    finish_done = 1'b0;
    finish_fail = 1'b0;

    case (state_reg)
      ST_SEARCH: begin
        if (lanes_ready) begin
          state_next = ST_DESKEW;
        end else if (timer_expired) begin
          restart_timer = 1'b1;
          if (last_try) begin
            state_next  = ST_IDLE;
            finish_fail = 1'b1;
          end else begin
            try_width_next = try_width_reg - 2'd1;
          end
        end
      end

      // the try's lock timer keeps running, so a missing answer ends the try
      ST_DESKEW: begin
        if (dsk_done && dsk_fit) begin
          state_next = ST_WAIT_PEER;
          found_width_next = try_width_reg;
          restart_timer = 1'b1;
          period_next = 2'd0;
        end else if (dsk_done || timer_expired) begin
          restart_timer = 1'b1;
          if (last_try) begin
            state_next  = ST_IDLE;
            finish_fail = 1'b1;
          end else begin
            state_next = ST_SEARCH;
            try_width_next = try_width_reg - 2'd1;
          end
        end
      end

      ST_WAIT_PEER: begin
        if (peer_ready_reg || peer_found || rx_cfg) begin
          state_next = ST_CONFIG;
          restart_timer = 1'b1;
        end else if (timer_expired) begin
          restart_timer = 1'b1;
          if (period_reg == PEER_WAIT_PERIODS - 2'd1) begin
            state_next  = ST_IDLE;
            finish_fail = 1'b1;
          end else begin
            period_next = period_reg + 2'd1;
          end
        end
      end

      // CFG_TIMEOUT runs from the first CFG on the lanes
      ST_CONFIG: begin
        if (!cfg_sent_reg && !(train_grant && msg_cfg_reg)) begin
          restart_timer = 1'b1;
        end
        if (config_done) begin
          state_next  = ST_IDLE;
          finish_done = 1'b1;
        end else if (timer_expired) begin
          state_next  = ST_IDLE;
          finish_fail = 1'b1;
        end
      end

      default: begin
      end
    endcase

    // a CFG with a width we can't transmit ends training at once
    if (rx_cfg && rx_cfg_bad) begin
      state_next  = ST_IDLE;
      finish_done = 1'b0;
      finish_fail = 1'b1;
    end

    if (abort) begin
      state_next  = ST_IDLE;
      finish_done = 1'b0;
      finish_fail = 1'b0;
    end

    if (train_start) begin
      state_next = ST_SEARCH;
      try_width_next = `OLV_WIDTH_X8;
      found_width_next = `OLV_WIDTH_NONE;
      restart_timer = 1'b1;
      finish_done = 1'b0;
      finish_fail = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      try_width_reg <= `OLV_WIDTH_X8;
      found_width_reg <= `OLV_WIDTH_NONE;
      period_reg <= 2'd0;
      timer_reg <= {TIMER_W{1'b0}};
      train_seen_reg <= {NUM_LANES{1'b0}};
      peer_ready_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      try_width_reg <= try_width_next;
      found_width_reg <= found_width_next;
      period_reg <= period_next;

      // The timer holds the cycles of the running step including this one,
      // so a step of LOCK_TIMEOUT cycles ends where the two are equal. The
      // first try starts in the entry cycle, before we see train_start.
      if (train_start) begin
        timer_reg <= 16'd2;
      end else if (restart_timer) begin
        timer_reg <= 16'd1;
      end else if (state_reg != ST_IDLE && timer_reg != {TIMER_W{1'b1}}) begin
        timer_reg <= timer_reg + 1'b1;
      end

      // TRAIN seen on each lane, and the peer's search done, since the entry
      if (train_start) begin
        train_seen_reg <= rx_lane_train;
        peer_ready_reg <= peer_found;
      end else begin
        train_seen_reg <= train_seen_reg | rx_lane_train;
        peer_ready_reg <= peer_ready_reg || peer_found || rx_cfg;
      end
    end
  end

  // deskew request, one per try
  always @(posedge clk) begin
    if (!rst_n) begin
      dsk_train_req   <= 1'b0;
      dsk_train_width <= `OLV_WIDTH_X8;
    end else begin
      dsk_train_req   <= (state_reg == ST_SEARCH) && (state_next == ST_DESKEW) && !train_start;
      dsk_train_width <= try_width_reg;
    end
  end

  // epochs, ours toggled at each entry and the peer's from its latest TRAIN or
  // counted CFG
  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_reg <= 1'b0;
      peer_epoch_reg <= 1'b0;
      cfg_sent_reg <= 1'b0;
    end else begin
      if (train_start) begin
        epoch_reg <= ~epoch_reg;
      end
      if (rx_cfg) begin
        peer_epoch_reg <= rx_msg[`OLV_F_CFG_EPOCH];
      end else if ((train_start || state_reg != ST_IDLE) && (|rx_lane_train)) begin
        peer_epoch_reg <= rx_train_epoch;
      end
      if (train_start) begin
        cfg_sent_reg <= 1'b0;
      end else if (train_grant && msg_cfg_reg) begin
        cfg_sent_reg <= 1'b1;
      end
    end
  end

  // peer's CFG
  always @(posedge clk) begin
    if (!rst_n) begin
      peer_cfg_seen_reg <= 1'b0;
      peer_ack_reg <= 1'b0;
      peer_width_reg <= `OLV_WIDTH_NONE;
      peer_l0s_cap <= 1'b0;
      peer_x2_cap <= 1'b0;
    end else if (train_start) begin
      peer_cfg_seen_reg <= 1'b0;
      peer_ack_reg <= 1'b0;
    end else begin
      if (rx_cfg && !rx_cfg_bad) begin
        peer_cfg_seen_reg <= 1'b1;
        peer_width_reg <= rx_msg[`OLV_F_WIDTH];
        peer_l0s_cap <= rx_msg[`OLV_F_CFG_CAP_L0S];
        peer_x2_cap <= rx_msg[`OLV_F_CFG_CAP_X2];
      end
      if (state_reg == ST_CONFIG && rx_peer_ack) begin
        peer_ack_reg <= 1'b1;
      end
    end
  end

  // acked CFG blocks sent, saturating
  always @(posedge clk) begin
    if (!rst_n) begin
      acked_sent_reg <= 4'd0;
    end else if (train_start) begin
      acked_sent_reg <= 4'd0;
    end else if (train_grant && msg_cfg_reg && msg_ack_reg && acked_sent_reg != 4'hF) begin
      acked_sent_reg <= acked_sent_reg + 4'd1;
    end
  end

  // outgoing block
  // The message may only change while it is not waiting for a grant, so its
  // fields are sampled into registers at a grant or while no request is up.
  // The request drops in the first cycle of a training, so that a block
  // left over from an interrupted one is replaced before it can go out. It
  // stays up in the cycle of train_fail, while the link state is still
  // TRAINING, because an empty slot there would carry IDLE, which the peer
  // takes as the ack of its configuration. The ack flag also takes a CFG
  // accepted in the sampling cycle, so the next CFG already carries it.
  assign train_req = ((state_reg != ST_IDLE) && !first_cycle_reg) || train_fail;
  assign msg_load  = train_grant || !train_req;

  always @(posedge clk) begin
    if (!rst_n) begin
      msg_cfg_reg   <= 1'b0;
      msg_width_reg <= `OLV_WIDTH_NONE;
      msg_ack_reg   <= 1'b0;
      msg_tie_reg   <= 1'b0;
      msg_epoch_reg <= 1'b0;
      msg_echo_reg  <= 1'b0;
    end else if (msg_load) begin
      msg_cfg_reg   <= (state_next == ST_CONFIG);
      msg_width_reg <= found_width_next;
      msg_ack_reg   <= peer_cfg_seen_reg || (rx_cfg && !rx_cfg_bad);
      msg_tie_reg   <= cfg_tie_break;
      msg_epoch_reg <= epoch_reg;
      msg_echo_reg  <= peer_epoch_reg;
    end
  end

  always @(*) begin
    train_msg = {`OLV_MSG_W{1'b0}};
    if (msg_cfg_reg) begin
      train_msg[`OLV_F_TYPE] = `OLV_BT_CFG;
      train_msg[`OLV_F_WIDTH] = msg_width_reg;
      train_msg[`OLV_F_CFG_ACK] = msg_ack_reg;
      train_msg[`OLV_F_CFG_CAP_L0S] = (HAS_L0S != 0);
      train_msg[`OLV_F_CFG_CAP_X2] = (HAS_X2 != 0);
      train_msg[`OLV_F_TIE] = msg_tie_reg;
      train_msg[`OLV_F_CFG_EPOCH] = msg_epoch_reg;
      train_msg[`OLV_F_CFG_ECHO] = msg_echo_reg;
    end else begin
      train_msg[`OLV_F_TYPE] = `OLV_BT_TRAIN;
      train_msg[`OLV_F_TRAIN_FOUND] = msg_width_reg;
      train_msg[`OLV_F_TRAIN_EPOCH] = msg_epoch_reg;
    end
  end

  // results
  assign train_busy = (state_reg != ST_IDLE);

  always @(posedge clk) begin
    if (!rst_n) begin
      train_done <= 1'b0;
      train_fail <= 1'b0;
      first_cycle_reg <= 1'b0;
      tx_width_load <= 1'b0;
      tx_width_value <= `OLV_WIDTH_X8;
    end else begin
      train_done <= finish_done;
      train_fail <= finish_fail;
      tx_width_load <= train_start || finish_done;
      first_cycle_reg <= train_start;
      tx_width_value <= train_start ? `OLV_WIDTH_X8 : peer_width_reg;
    end
  end

endmodule
