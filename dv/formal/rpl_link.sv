// Formal harness of the link control's transmit credits at NUM_VC 2 and peer regions of up to 8 slots

`include "olv_rpl_defs.vh"

module rpl_link #(
    parameter NUM_VC = 2,
    parameter PEER_MAX = 8
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             cfg_enable,
    input wire                             cfg_split_ok,
    input wire [NUM_VC*`OLV_RPL_CNT_W-1:0] cfg_credit,
    input wire [ `OLV_RPL_ACK_DELAY_W-1:0] cfg_ack_delay,
    input wire [     `OLV_RPL_TIMER_W-1:0] cfg_init_interval,
    input wire [     `OLV_RPL_TIMER_W-1:0] cfg_refresh_timeout,
    input wire                             ll_link_up,
    input wire                             ll_quiesce_req,
    input wire                             rx_init,
    input wire                             rx_init_seen,
    input wire [NUM_VC*`OLV_RPL_CNT_W-1:0] rx_init_credit,
    input wire                             rx_hdr_ok,
    input wire                             rx_credit_valid,
    input wire [        `OLV_RPL_VC_W-1:0] rx_credit_vc,
    input wire [       `OLV_RPL_CNT_W-1:0] rx_credit_count,
    input wire                             rx_refresh,
    input wire                             rx_dup,
    input wire                             tx_load,
    input wire [      `OLV_RPL_TYPE_W-1:0] tx_load_type,
    input wire                             tx_data_load,
    input wire [        `OLV_RPL_VC_W-1:0] tx_data_vc,
    input wire                             tx_valid,
    input wire                             tx_taken,
    input wire                             out_valid,
    input wire [      `OLV_RPL_TYPE_W-1:0] out_type,
    input wire [       `OLV_RPL_SEQ_W-1:0] seq_ack,
    input wire                             nak_valid,
    input wire                             replay_empty,
    input wire                             rxbuf_empty,
    input wire [NUM_VC*`OLV_RPL_CNT_W-1:0] freed
);

  localparam VC_W = `OLV_RPL_VC_W;
  localparam SLOT_W = `OLV_RPL_SLOT_W;
  localparam CNT_W = `OLV_RPL_CNT_W;
  localparam MAP_W = $clog2(PEER_MAX);

  wire                        ll_quiesce_ack;
  wire                        tl_up;
  wire                        tl_flushed;
  wire [`OLV_RPL_STATE_W-1:0] state;
  wire                        running;
  wire                        rx_enable;
  wire                        flush;
  wire                        peer_init_seen;
  wire [  NUM_VC*CNT_W-1:0]   local_size;
  wire [        NUM_VC-1:0]   tx_credit;
  wire [        NUM_VC-1:0]   tx_credit_two;
  wire [ NUM_VC*SLOT_W-1:0]   tx_slot;
  wire                        init_due;
  wire                        ack_due;
  wire                        hdr_credit_valid;
  wire [          VC_W-1:0]   hdr_credit_vc;
  wire [         CNT_W-1:0]   hdr_credit_count;
  wire                        hdr_refresh;
  wire                        ev_up;
  wire                        ev_flush;
  wire                        ev_refresh;
  wire                        ev_credit_err;

  olv_rpl_link #(
      .NUM_VC(NUM_VC)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_enable         (cfg_enable),
      .cfg_split_ok       (cfg_split_ok),
      .cfg_credit         (cfg_credit),
      .cfg_ack_delay      (cfg_ack_delay),
      .cfg_init_interval  (cfg_init_interval),
      .cfg_refresh_timeout(cfg_refresh_timeout),
      .ll_link_up         (ll_link_up),
      .ll_quiesce_req     (ll_quiesce_req),
      .ll_quiesce_ack     (ll_quiesce_ack),
      .tl_up              (tl_up),
      .tl_flushed         (tl_flushed),
      .state              (state),
      .running            (running),
      .rx_enable          (rx_enable),
      .flush              (flush),
      .peer_init_seen     (peer_init_seen),
      .local_size         (local_size),
      .tx_credit          (tx_credit),
      .tx_credit_two      (tx_credit_two),
      .tx_slot            (tx_slot),
      .init_due           (init_due),
      .ack_due            (ack_due),
      .hdr_credit_valid   (hdr_credit_valid),
      .hdr_credit_vc      (hdr_credit_vc),
      .hdr_credit_count   (hdr_credit_count),
      .hdr_refresh        (hdr_refresh),
      .rx_init            (rx_init),
      .rx_init_seen       (rx_init_seen),
      .rx_init_credit     (rx_init_credit),
      .rx_hdr_ok          (rx_hdr_ok),
      .rx_credit_valid    (rx_credit_valid),
      .rx_credit_vc       (rx_credit_vc),
      .rx_credit_count    (rx_credit_count),
      .rx_refresh         (rx_refresh),
      .rx_dup             (rx_dup),
      .tx_load            (tx_load),
      .tx_load_type       (tx_load_type),
      .tx_data_load       (tx_data_load),
      .tx_data_vc         (tx_data_vc),
      .tx_valid           (tx_valid),
      .tx_taken           (tx_taken),
      .out_valid          (out_valid),
      .out_type           (out_type),
      .seq_ack            (seq_ack),
      .nak_valid          (nak_valid),
      .replay_empty       (replay_empty),
      .rxbuf_empty        (rxbuf_empty),
      .freed              (freed),
      .ev_up              (ev_up),
      .ev_flush           (ev_flush),
      .ev_refresh         (ev_refresh),
      .ev_credit_err      (ev_credit_err)
  );

  // reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // The receive check hands over a good INIT outside DISABLED and the fields
  // of a DATA or ACK flit only when rx_enable is high, never both at once.
  // The transmitter loads a new DATA flit only for a VC with credit. The
  // peer's region sizes are kept to PEER_MAX slots so that the in-flight
  // slots fit in a small map. Returns, timers and the rest are free.
  reg credit_of_vc;
  integer index;
  always @(*) begin
    credit_of_vc = 1'b0;
    for (index = 0; index < NUM_VC; index = index + 1) begin
      if (tx_data_vc == index) credit_of_vc = tx_credit[index];
    end
  end

  always @(*) begin
    if (rx_init) assume (rst_n && state != `OLV_RPL_ST_DISABLED && !rx_hdr_ok);
    if (rx_hdr_ok) assume (rst_n && rx_enable);
    if (tx_data_load) begin
      assume (rst_n && tx_data_vc < NUM_VC && credit_of_vc);
      assume (tx_load && tx_load_type == `OLV_RPL_T_DATA);
    end
    for (index = 0; index < NUM_VC; index = index + 1) begin
      assume (rx_init_credit[index*CNT_W+:CNT_W] <= PEER_MAX);
    end
  end

  wire take_init = rx_init && (state == `OLV_RPL_ST_INIT ||
                               (state == `OLV_RPL_ST_RUNNING && !rx_init_seen));

  // per VC: the peer's size, the slots in flight and the peer's next slot to free
  genvar v;
  generate
    for (v = 0; v < NUM_VC; v = v + 1) begin : g_vc
      reg  [    CNT_W-1:0] size;
      reg  [ PEER_MAX-1:0] map;
      reg  [    CNT_W-1:0] count;
      reg  [    MAP_W-1:0] head;
      wire [   SLOT_W-1:0] slot = tx_slot[v*SLOT_W+:SLOT_W];
      wire                 load = tx_data_load && tx_data_vc == v;
      wire                 returned = dut.ret_valid_reg && dut.ret_vc_reg == v && !ev_credit_err;
      wire [    CNT_W-1:0] step = dut.ret_count_reg - dut.g_vc[v].peer_freed_reg;
      wire [    CNT_W-1:0] design_flight = dut.g_vc[v].used_reg - dut.g_vc[v].peer_freed_reg;
      reg  [ PEER_MAX-1:0] freed_map;
      reg  [    MAP_W:0]   free_slot;
      integer              offset;
      reg                  two_kept;

      // slots the return frees, from the peer's head in slot order
      always @(*) begin
        freed_map = 0;
        for (offset = 0; offset < PEER_MAX; offset = offset + 1) begin
          free_slot = head + offset;
          if (free_slot >= size) free_slot = free_slot - size;
          if (returned && offset < step) freed_map[free_slot[MAP_W-1:0]] = 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          size  <= 0;
          map   <= 0;
          count <= 0;
          head  <= 0;
        end else begin
          if (take_init) size <= rx_init_credit[v*CNT_W+:CNT_W];
          if (flush) begin
            map   <= 0;
            count <= 0;
            head  <= 0;
          end else begin
            map <= (map & ~freed_map) | (load ? ({{(PEER_MAX - 1) {1'b0}}, 1'b1} << slot) : 0);
            count <= count + load - (returned ? step : 0);
            if (returned) head <= (head + step >= size) ? head + step - size : head + step;
          end
        end
      end

      always @(*) begin
        if (started && rst_n) begin
          // the slots in flight never exceed the peer's region
          assert (design_flight == count);
          assert (count <= size);
          assert (dut.g_vc[v].peer_size_reg == size);

          // a new flit takes a free slot of the region
          if (load) assert (slot < size && !map[slot[MAP_W-1:0]]);

          // a return frees only slots in flight
          if (returned) assert (step <= count && (freed_map & ~map) == 0);

          // sizes change only with nothing in flight
          if (take_init && !flush) assert (count == 0);

          // one and two credits, from the slots in flight
          assert (tx_credit[v] == (running && count < size));
          assert (tx_credit_two[v] == (running && count + 2 <= size));

          // two credits leave one for the next cycle, whatever was sent
          if (two_kept) assert (tx_credit[v]);
        end
      end

      always @(posedge clk) begin
        two_kept <= rst_n && tx_credit_two[v] && !flush;
      end

      // lemmas for the induction: the slots in flight run from the peer's
      // head, and the next slot follows them
      reg [PEER_MAX-1:0] run_map;
      reg [MAP_W:0] run_slot;
      always @(*) begin
        run_map = 0;
        for (offset = 0; offset < PEER_MAX; offset = offset + 1) begin
          run_slot = head + offset;
          if (run_slot >= size) run_slot = run_slot - size;
          if (offset < count) run_map[run_slot[MAP_W-1:0]] = 1'b1;
        end
        run_slot = head + count;
        if (run_slot >= size) run_slot = run_slot - size;
      end

      always @(*) begin
        if (started && rst_n) begin
          assert (size <= PEER_MAX);
          if (!running) assert (count == 0 && head == 0 && !tx_credit[v]);
          assert (map == run_map);
          assert (slot == run_slot);
          if (size != 0) assert (head < size);
          else assert (head == 0);
        end
      end
    end
  endgenerate

  // reachability
  always @(*) begin
    if (started && rst_n) begin
      cover (g_vc[1].load && g_vc[1].count == 2 && g_vc[1].size == 3 && g_vc[1].head == 2);
      cover (g_vc[0].returned && g_vc[0].step == 2 && g_vc[0].count == 3);
      cover (ev_credit_err && dut.ret_vc_reg == 0);
      cover (running && tx_credit == 0 && g_vc[0].size != 0 && g_vc[1].size != 0);
      cover (g_vc[0].load && tx_credit[0] && !tx_credit_two[0] && g_vc[0].size == 3);
      cover (g_vc[1].two_kept && g_vc[1].count == g_vc[1].size - 1 && g_vc[1].size == 4);
    end
  end

endmodule
