// Assertions on the receive buffer

`include "olv_rpl_defs.vh"

module olv_rpl_rxbuf_checker #(
    parameter NUM_VC   = 2,
    parameter RX_DEPTH = 128
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               flush,
    input logic                               rx_write,
    input logic [     `OLV_RPL_PAYLOAD_W-1:0] rx_payload,
    input logic [          `OLV_RPL_VC_W-1:0] rx_vc,
    input logic [        `OLV_RPL_SLOT_W-1:0] rx_slot,
    input logic                               slot_busy,
    input logic [       $clog2(RX_DEPTH)-1:0] write_addr,
    input logic                               read,
    input logic [       $clog2(RX_DEPTH)-1:0] pick_addr,
    input logic [               RX_DEPTH-1:0] valid_reg,
    input logic [NUM_VC*$clog2(RX_DEPTH)-1:0] base_reg,
    input logic [  NUM_VC*`OLV_RPL_CNT_W-1:0] last_reg,
    input logic [       $clog2(RX_DEPTH)-1:0] present_addr_reg,
    input logic [       $clog2(RX_DEPTH)-1:0] present_slot_reg,
    input logic                               m_rx_valid,
    input logic [                 NUM_VC-1:0] m_rx_ready,
    input logic [          `OLV_RPL_VC_W-1:0] m_rx_vc,
    input logic [     `OLV_RPL_PAYLOAD_W-1:0] m_rx_data,
    input logic [  NUM_VC*`OLV_RPL_CNT_W-1:0] freed,
    input logic                               rxbuf_empty
);

  localparam int ADDR_W = $clog2(RX_DEPTH);
  localparam int CNT_W = `OLV_RPL_CNT_W;
  localparam int MAX_VC = `OLV_RPL_MAX_VC;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [MAX_VC-1:0] ready_all;
  logic transfer;
  logic [MAX_VC-1:0] taken;
  logic cleared_q;
  logic [MAX_VC-1:0] ready_q;
  logic [MAX_VC-1:0] taken_q;
  logic [NUM_VC*CNT_W-1:0] freed_q;

  assign ready_all = MAX_VC'(m_rx_ready);
  assign transfer  = m_rx_valid && ready_all[m_rx_vc];
  assign taken     = transfer ? MAX_VC'(1) << m_rx_vc : '0;

  always_ff @(posedge clk) begin
    cleared_q <= !rst_n || flush;
    ready_q   <= ready_all;
    taken_q   <= taken;
    freed_q   <= freed;
  end

  // A consumer breaks the receive rule when its ready falls without a
  // transfer of its VC, flush or reset in the cycle before.
  logic rule_broken;

  assign rule_broken = !cleared_q && (ready_q & ~ready_all & ~taken_q) != '0;

  // own head pointer per VC, from the transfers seen
  logic [ADDR_W-1:0] head[MAX_VC];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int v = 0; v < MAX_VC; v++) begin
        head[v] <= '0;
      end
    end else if (transfer) begin
      if (CNT_W'(head[m_rx_vc]) == last_reg[m_rx_vc*CNT_W+:CNT_W]) begin
        head[m_rx_vc] <= '0;
      end else begin
        head[m_rx_vc] <= head[m_rx_vc] + 1'b1;
      end
    end
  end

  // payloads written and not yet delivered, by address
  logic [RX_DEPTH-1:0] held;
  logic [`OLV_RPL_PAYLOAD_W-1:0] stored[RX_DEPTH];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held <= '0;
    end else begin
      if (transfer) begin
        held[present_addr_reg] <= 1'b0;
      end
      if (rx_write) begin
        held[write_addr]   <= 1'b1;
        stored[write_addr] <= rx_payload;
      end
    end
  end

  // Each VC's head waiting with its consumer ready, and the cycles it has
  // waited so far. A wait that sees the rule broken after its first cycle
  // is void.
  localparam int LIMIT = (NUM_VC > 2) ? NUM_VC - 1 : 1;

  logic [NUM_VC-1:0] head_full;
  logic [NUM_VC-1:0] waiting;
  logic [NUM_VC-1:0] void_now;
  logic [NUM_VC-1:0] void_q;
  logic [2:0] wait_count[NUM_VC];

  always_comb begin
    for (int v = 0; v < NUM_VC; v++) begin
      head_full[v] = !last_reg[v*CNT_W+CNT_W-1] &&
          valid_reg[ADDR_W'(base_reg[v*ADDR_W+:ADDR_W] + head[v])];
      waiting[v] = head_full[v] && m_rx_ready[v];
      void_now[v] = wait_count[v] != '0 && (void_q[v] || rule_broken);
    end
  end

  always_ff @(posedge clk) begin
    for (int v = 0; v < NUM_VC; v++) begin
      if (!rst_n || flush || !waiting[v] || taken[v]) begin
        wait_count[v] <= '0;
        void_q[v] <= 1'b0;
      end else begin
        wait_count[v] <= (wait_count[v] == '1) ? wait_count[v] : wait_count[v] + 1'b1;
        void_q[v] <= void_now[v];
      end
    end
  end

  // heads waiting with their consumer ready, other than the presented one
  logic [MAX_VC-1:0] ready_heads;

  always_comb begin
    ready_heads = '0;
    for (int v = 0; v < NUM_VC; v++) begin
      ready_heads[v] = waiting[v] && !(m_rx_valid && int'(m_rx_vc) == v);
    end
  end

  // regions completely filled
  logic [NUM_VC-1:0] region_full;

  always_comb begin
    for (int v = 0; v < NUM_VC; v++) begin
      int first;
      int size;
      first = int'(base_reg[v*ADDR_W+:ADDR_W]);
      size = int'(last_reg[v*CNT_W+:CNT_W]) + 1;
      region_full[v] = size > 0 && size <= RX_DEPTH;
      for (int a = 0; a < RX_DEPTH; a++) begin
        if (a >= first && a < first + size && !valid_reg[a]) begin
          region_full[v] = 1'b0;
        end
      end
    end
  end

  // freed counts move by one on a transfer, on nothing else
  logic [NUM_VC-1:0] freed_step;
  logic [NUM_VC-1:0] freed_moved;

  always_comb begin
    for (int v = 0; v < NUM_VC; v++) begin
      freed_step[v]  = freed[v*CNT_W+:CNT_W] == CNT_W'(freed_q[v*CNT_W+:CNT_W] + 1'b1);
      freed_moved[v] = freed[v*CNT_W+:CNT_W] != freed_q[v*CNT_W+:CNT_W];
    end
  end

  a_freed_one :
  assert property (!cleared_q |-> $countones(
      freed_moved
  ) <= 1 && (freed_moved & ~freed_step) == '0);

  a_freed_on_transfer :
  assert property (!cleared_q |-> (freed_moved != '0) == $past(transfer));

  // presented payload held until it transfers, or replaced by a VC that was ready
  a_present_hold :
  assert property (m_rx_valid && !transfer && !flush |=> m_rx_valid && (($stable(
      m_rx_vc
  ) && $stable(
      m_rx_data
  ) && $stable(
      present_addr_reg
  )) || (m_rx_vc != $past(
      m_rx_vc
  ) && ready_q[m_rx_vc])));

  a_present_vc :
  assert property (m_rx_valid |-> int'(m_rx_vc) < NUM_VC);

  // Delivery in slot order, once, of written payloads only: the presented
  // payload sits at its VC's head slot and is what was written there.
  a_present_written :
  assert property (m_rx_valid |-> held[present_addr_reg] && m_rx_data == stored[present_addr_reg] &&
      present_addr_reg == ADDR_W'(base_reg[m_rx_vc*ADDR_W+:ADDR_W] + present_slot_reg));

  // the slot look-up of a slot in range
  a_slot_busy :
  assert property (int'(rx_vc) < NUM_VC && !cleared_q &&
      CNT_W'(rx_slot) <= last_reg[rx_vc*CNT_W+:CNT_W] && !last_reg[rx_vc*CNT_W+CNT_W-1] |->
      slot_busy == held[write_addr]);

  // a payload whose consumer is not ready is replaced at once by a ready VC's head
  a_switch_at_once :
  assert property (m_rx_valid && !transfer && !flush && ready_heads != '0 |=>
      m_rx_valid && m_rx_vc != $past(m_rx_vc) && ready_q[m_rx_vc]);

  // after a transfer or with nothing presented, a ready VC's head goes first
  a_ready_first :
  assert property ((!m_rx_valid || transfer) && !flush && ready_heads != '0 |=>
      m_rx_valid && ready_q[m_rx_vc]);

  // the presented payload is its VC's head and still held
  a_present_head :
  assert property (m_rx_valid |-> valid_reg[present_addr_reg] && present_slot_reg == head[m_rx_vc]);

  // slot and RAM port rules
  a_write_free_slot :
  assert property (rx_write |-> !valid_reg[write_addr]);

  a_read_valid_slot :
  assert property (read |-> valid_reg[pick_addr]);

  a_read_write_apart :
  assert property (!(rx_write && read && write_addr == pick_addr));

  // flush and reset clear the buffer
  a_cleared :
  assert property (cleared_q |-> !m_rx_valid && valid_reg == '0 && freed == '0);

  a_empty :
  assert property (rxbuf_empty == (valid_reg == '0));

  c_switch :
  cover property (m_rx_valid && !transfer && !flush ##1 m_rx_valid && m_rx_vc != $past(m_rx_vc));

  c_back_to_back :
  cover property (transfer ##1 transfer ##1 transfer);

  c_transfer_in_flush :
  cover property (transfer && flush);

  for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
    a_bound :
    assert property (waiting[v] && !void_now[v] |-> wait_count[v] <= 3'(LIMIT));

    c_bound_reached :
    cover property (waiting[v] && taken[v] && wait_count[v] == 3'(LIMIT));

    c_transfer :
    cover property (transfer && m_rx_vc == v);

    c_region_full :
    cover property (region_full[v]);
  end

endmodule

bind olv_rpl_rxbuf olv_rpl_rxbuf_checker #(
    .NUM_VC  (NUM_VC),
    .RX_DEPTH(RX_DEPTH)
) u_rxbuf_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .rx_write        (rx_write),
    .rx_payload      (rx_payload),
    .rx_vc           (rx_vc),
    .rx_slot         (rx_slot),
    .slot_busy       (slot_busy),
    .write_addr      (write_addr),
    .read            (read),
    .pick_addr       (pick_addr),
    .valid_reg       (valid_reg),
    .base_reg        (base_reg),
    .last_reg        (last_reg),
    .present_addr_reg(present_addr_reg),
    .present_slot_reg(present_slot_reg),
    .m_rx_valid      (m_rx_valid),
    .m_rx_ready      (m_rx_ready),
    .m_rx_vc         (m_rx_vc),
    .m_rx_data       (m_rx_data),
    .freed           (freed),
    .rxbuf_empty     (rxbuf_empty)
);
