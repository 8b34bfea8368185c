// Assertions on the link control: layer state, transmit credits and quiesce

`include "olv_rpl_defs.vh"

module olv_rpl_link_checker #(
    parameter NUM_VC = 2
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             cfg_enable,
    input logic                             cfg_split_ok,
    input logic                             ll_link_up,
    input logic                             ll_quiesce_req,
    input logic                             ll_quiesce_ack,
    input logic                             tl_up,
    input logic                             tl_flushed,
    input logic [     `OLV_RPL_STATE_W-1:0] state,
    input logic                             running,
    input logic                             rx_enable,
    input logic                             flush,
    input logic [               NUM_VC-1:0] tx_credit,
    input logic [               NUM_VC-1:0] tx_credit_two,
    input logic [NUM_VC*`OLV_RPL_SLOT_W-1:0] tx_slot,
    input logic                             init_due,
    input logic                             ack_due,
    input logic                             hdr_refresh,
    input logic [        `OLV_RPL_VC_W-1:0] hdr_credit_vc,
    input logic                             rx_init,
    input logic                             rx_init_seen,
    input logic [NUM_VC*`OLV_RPL_CNT_W-1:0] rx_init_credit,
    input logic                             rx_hdr_ok,
    input logic                             rx_credit_valid,
    input logic [        `OLV_RPL_VC_W-1:0] rx_credit_vc,
    input logic [       `OLV_RPL_CNT_W-1:0] rx_credit_count,
    input logic                             tx_data_load,
    input logic [        `OLV_RPL_VC_W-1:0] tx_data_vc,
    input logic                             tx_load,
    input logic [      `OLV_RPL_TYPE_W-1:0] tx_load_type,
    input logic                             tx_valid,
    input logic                             tx_taken,
    input logic                             out_valid,
    input logic [      `OLV_RPL_TYPE_W-1:0] out_type,
    input logic                             nak_valid,
    input logic                             replay_empty,
    input logic                             rxbuf_empty,
    input logic                             ev_up,
    input logic                             ev_flush,
    input logic                             ev_refresh,
    input logic                             ev_credit_err,
    input logic                             idle_fire,
    input logic [NUM_VC*`OLV_RPL_CNT_W-1:0] in_flight_all
);

  localparam int CNT_W = `OLV_RPL_CNT_W;
  localparam int VC_W = `OLV_RPL_VC_W;
  localparam logic [1:0] DISABLED = `OLV_RPL_ST_DISABLED;
  localparam logic [1:0] INIT = `OLV_RPL_ST_INIT;
  localparam logic [1:0] RUNNING = `OLV_RPL_ST_RUNNING;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // properties that look one cycle back hold from the second cycle out of reset
  logic settled;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  // Shadow counts of the transmit credits, kept from the strobes alone. A
  // credit return is judged here a cycle after its flit, as in the design.
  logic [          CNT_W-1:0] used            [NUM_VC];
  logic [          CNT_W-1:0] returned        [NUM_VC];
  logic [          CNT_W-1:0] peer_size       [NUM_VC];
  logic [          CNT_W-1:0] in_flight       [NUM_VC];
  logic                       ret_valid;
  logic [           VC_W-1:0] ret_vc;
  logic [          CNT_W-1:0] ret_count;
  logic                       ret_in_range;
  logic                       all_back;
  logic [         NUM_VC-1:0] credit_expected;
  logic [         NUM_VC-1:0] credit_two_expected;
  logic                       take_init;
  logic [`OLV_RPL_MAX_VC-1:0] credit_any;
  logic [`OLV_RPL_MAX_VC-1:0] credit_two_any;

  assign credit_any = `OLV_RPL_MAX_VC'(tx_credit);
  assign credit_two_any = `OLV_RPL_MAX_VC'(tx_credit_two);

  assign take_init  = rx_init && (state == INIT || (state == RUNNING && !rx_init_seen));

  // own INIT waiting in the output register
  logic init_queued;

  assign init_queued = out_valid && out_type == `OLV_RPL_T_INIT;

  // Headers since each VC's count last went out, counted while RUNNING
  logic                       hdr_load;
  logic [                3:0] since_sent      [NUM_VC];

  assign hdr_load = tx_load && (tx_load_type == `OLV_RPL_T_DATA || tx_load_type == `OLV_RPL_T_ACK);

  always_ff @(posedge clk) begin
    for (int v = 0; v < NUM_VC; v++) begin
      if (!rst_n || !running) begin
        since_sent[v] <= '0;
      end else if (hdr_load) begin
        since_sent[v] <= (int'(hdr_credit_vc) == v) ? 4'd0 : since_sent[v] + 4'd1;
      end
    end
  end

  always_comb begin
    all_back = 1'b1;
    ret_in_range = 1'b0;
    for (int v = 0; v < NUM_VC; v++) begin
      in_flight[v] = used[v] - returned[v];
      all_back = all_back && (in_flight[v] == '0);
      credit_expected[v] = running && (in_flight[v] < peer_size[v]);
      credit_two_expected[v] = running && (int'(in_flight[v]) + 2 <= int'(peer_size[v]));
      if (int'(ret_vc) == v) begin
        ret_in_range = (CNT_W'(ret_count - returned[v]) <= in_flight[v]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_valid <= 1'b0;
      ret_vc <= '0;
      ret_count <= '0;
      for (int v = 0; v < NUM_VC; v++) begin
        used[v] <= '0;
        returned[v] <= '0;
        peer_size[v] <= '0;
      end
    end else begin
      ret_valid <= rx_hdr_ok && rx_credit_valid && !flush;
      ret_vc <= rx_credit_vc;
      ret_count <= rx_credit_count;
      for (int v = 0; v < NUM_VC; v++) begin
        if (take_init) begin
          peer_size[v] <= rx_init_credit[v*CNT_W+CNT_W-1] ? CNT_W'(`OLV_RPL_WINDOW) :
              rx_init_credit[v*CNT_W+:CNT_W];
        end
        if (flush) begin
          used[v] <= '0;
          returned[v] <= '0;
        end else begin
          if (tx_data_load && int'(tx_data_vc) == v) begin
            used[v] <= used[v] + 1'b1;
          end
          if (ret_valid && int'(ret_vc) == v && ret_in_range) begin
            returned[v] <= ret_count;
          end
        end
      end
    end
  end

  // Slots in flight per VC, freed by the peer in slot order from its own
  // head, which starts at slot 0 after every flush.
  localparam int REGION_MAX = `OLV_RPL_WINDOW;

  logic [REGION_MAX-1:0] slot_out[NUM_VC];
  logic [CNT_W-1:0] peer_head[NUM_VC];
  logic [NUM_VC-1:0] slot_taken_free;
  logic [NUM_VC-1:0] return_frees_out;
  logic [REGION_MAX-1:0] return_map[NUM_VC];

  always_comb begin
    for (int v = 0; v < NUM_VC; v++) begin
      int slot;
      int step;
      slot = int'(tx_slot[v*`OLV_RPL_SLOT_W+:`OLV_RPL_SLOT_W]);
      slot_taken_free[v] = slot < int'(peer_size[v]) && !slot_out[v][slot];
      return_map[v] = '0;
      step = int'(CNT_W'(ret_count - returned[v]));
      if (ret_valid && int'(ret_vc) == v && ret_in_range) begin
        for (int k = 0; k < REGION_MAX; k++) begin
          if (k < step && peer_size[v] != 0) begin
            return_map[v][(int'(peer_head[v]) + k) % int'(peer_size[v])] = 1'b1;
          end
        end
      end
      return_frees_out[v] = (return_map[v] & ~slot_out[v]) == '0 && step <= int'(in_flight[v]);
    end
  end

  always_ff @(posedge clk) begin
    for (int v = 0; v < NUM_VC; v++) begin
      if (!rst_n || flush) begin
        slot_out[v]  <= '0;
        peer_head[v] <= '0;
      end else begin
        slot_out[v] <= slot_out[v] & ~return_map[v];
        if (tx_data_load && int'(tx_data_vc) == v) begin
          slot_out[v][tx_slot[v*`OLV_RPL_SLOT_W+:`OLV_RPL_SLOT_W]] <= 1'b1;
        end
        if (ret_valid && int'(ret_vc) == v && ret_in_range && peer_size[v] != 0) begin
          peer_head[v] <= CNT_W'((int'(peer_head[v]) + int'(CNT_W'(ret_count - returned[v]))) %
                                 int'(peer_size[v]));
        end
      end
    end
  end

  // verilog_format: off

  // layer state
  a_state_legal :
  assert property (state inside {DISABLED, INIT, RUNNING});

  a_state_moves :
  assert property (settled && state != $past(state) |->
      ($past(state) == DISABLED && state == INIT) ||
      ($past(state) == INIT && state == RUNNING) ||
      ($past(state) == RUNNING && state == INIT) ||
      state == DISABLED);

  a_enable :
  assert property (settled && $past(state) == DISABLED && state == INIT |->
      $past(cfg_enable && cfg_split_ok));

  a_disable :
  assert property (settled && $past(state) != DISABLED && state == DISABLED |-> !$past(cfg_enable));

  a_peer_reset :
  assert property (settled && $past(state) == RUNNING && state == INIT |->
      $past(flush && rx_init && !rx_init_seen));

  a_flush_state :
  assert property (flush |-> state == INIT || state == RUNNING);

  a_tl_up :
  assert property (tl_up == running);

  a_flushed :
  assert property (settled |-> tl_flushed == $past(flush && running) && ev_flush == tl_flushed);

  a_up_event :
  assert property (settled |-> ev_up == ($past(state) == INIT && state == RUNNING));

  a_rx_enable :
  assert property (rx_hdr_ok |-> rx_enable);

  a_init_due :
  assert property (init_due |-> state == INIT);

  a_init_held :
  assert property (settled && $past(state) == INIT && state == RUNNING |-> !$past(init_queued));

  a_init_held_rx :
  assert property (state == INIT && init_queued |-> !rx_enable);

  a_ack_due :
  assert property (ack_due || hdr_refresh |-> running);

  // transmit credits
  a_credit_running :
  assert property (tx_credit != '0 |-> running);

  a_credit_model :
  assert property (tx_credit == credit_expected);

  a_credit_used :
  assert property (tx_data_load |-> credit_any[tx_data_vc]);

  a_credit_two_model :
  assert property (tx_credit_two == credit_two_expected);

  a_credit_two_within :
  assert property ((tx_credit_two & ~tx_credit) == '0);

  a_return_judged :
  assert property (ret_valid |-> ev_credit_err == !ret_in_range);

  a_return_only :
  assert property (ev_credit_err |-> ret_valid);

  generate
    for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
      // every VC's count goes out in every 2 x NUM_VC headers
      a_credit_turn :
      assert property (since_sent[v] < 4'(2 * NUM_VC));

      a_in_flight :
      assert property (in_flight[v] <= peer_size[v]);

      a_in_flight_design :
      assert property (in_flight_all[v*CNT_W+:CNT_W] == in_flight[v]);

      // a second credit leaves one for the next cycle, whatever is sent now
      a_credit_two_next :
      assert property (tx_credit_two[v] && !flush |=> tx_credit[v]);

      // a new flit never takes a slot still in flight
      a_slot_free :
      assert property (tx_data_load && int'(tx_data_vc) == v |-> slot_taken_free[v]);

      // a return frees only slots in flight
      a_return_in_flight :
      assert property (ret_valid && int'(ret_vc) == v && ret_in_range |-> return_frees_out[v]);
    end
  endgenerate

  // quiesce
  a_quiesce_idle :
  assert property (ll_quiesce_ack |-> $past(ll_quiesce_req) && ($past(state) == DISABLED ||
      $past(running && replay_empty && rxbuf_empty && all_back && !out_valid && !tx_taken &&
            !nak_valid && !ack_due && !hdr_refresh)));

  a_quiesce_disabled :
  assert property (settled && $past(state) == DISABLED |->
      ll_quiesce_ack == ($past(ll_quiesce_req) && ll_quiesce_req && !tx_valid));

  a_quiesce_request :
  assert property (ll_quiesce_ack |-> ll_quiesce_req);

  a_quiesce_payload :
  assert property (tx_valid |-> !ll_quiesce_ack);

  a_quiesce_init :
  assert property (settled && $past(state) == INIT |-> !ll_quiesce_ack);

  // coverage
  c_enable :
  cover property ($past(state) == DISABLED && state == INIT);

  c_running :
  cover property ($past(state) == INIT && state == RUNNING);

  c_peer_reset :
  cover property ($past(state) == RUNNING && state == INIT);

  c_disable_running :
  cover property ($past(state) == RUNNING && state == DISABLED);

  c_disable_init :
  cover property ($past(state) == INIT && state == DISABLED);

  c_refresh :
  cover property (ev_refresh);

  c_credit_err :
  cover property (ev_credit_err);

  c_idle_ack :
  cover property (idle_fire);

  c_credit_out :
  cover property (running && tx_credit != {NUM_VC{1'b1}});

  c_credit_last :
  cover property (tx_data_load && credit_any[tx_data_vc] &&
      !credit_two_any[tx_data_vc]);

  c_credit_two_used :
  cover property (tx_data_load && credit_two_any[tx_data_vc] ##1
      tx_data_load && $stable(tx_data_vc));

  c_quiesce_running :
  cover property (ll_quiesce_ack && running);

  c_quiesce_withdrawn :
  cover property (running && $past(ll_quiesce_ack) && tx_valid && $past(ll_quiesce_req));

  c_init_held :
  cover property (state == INIT && init_queued && rx_init && rx_init_seen);

  c_running_late :
  cover property ($past(state) == INIT && state == RUNNING && $past(init_queued, 2));

  // verilog_format: on

endmodule

bind olv_rpl_link olv_rpl_link_checker #(
    .NUM_VC(NUM_VC)
) u_olv_rpl_link_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_enable     (cfg_enable),
    .cfg_split_ok   (cfg_split_ok),
    .ll_link_up     (ll_link_up),
    .ll_quiesce_req (ll_quiesce_req),
    .ll_quiesce_ack (ll_quiesce_ack),
    .tl_up          (tl_up),
    .tl_flushed     (tl_flushed),
    .state          (state),
    .running        (running),
    .rx_enable      (rx_enable),
    .flush          (flush),
    .tx_credit      (tx_credit),
    .tx_credit_two  (tx_credit_two),
    .tx_slot        (tx_slot),
    .init_due       (init_due),
    .ack_due        (ack_due),
    .hdr_refresh    (hdr_refresh),
    .hdr_credit_vc  (hdr_credit_vc),
    .rx_init        (rx_init),
    .rx_init_seen   (rx_init_seen),
    .rx_init_credit (rx_init_credit),
    .rx_hdr_ok      (rx_hdr_ok),
    .rx_credit_valid(rx_credit_valid),
    .rx_credit_vc   (rx_credit_vc),
    .rx_credit_count(rx_credit_count),
    .tx_data_load   (tx_data_load),
    .tx_data_vc     (tx_data_vc),
    .tx_load        (tx_load),
    .tx_load_type   (tx_load_type),
    .tx_valid       (tx_valid),
    .tx_taken       (tx_taken),
    .out_valid      (out_valid),
    .out_type       (out_type),
    .nak_valid      (nak_valid),
    .replay_empty   (replay_empty),
    .rxbuf_empty    (rxbuf_empty),
    .ev_up          (ev_up),
    .ev_flush       (ev_flush),
    .ev_refresh     (ev_refresh),
    .ev_credit_err  (ev_credit_err),
    .idle_fire      (idle_fire),
    .in_flight_all  (in_flight_all)
);
