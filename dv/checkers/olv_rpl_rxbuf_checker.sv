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
  logic cleared_q;
  logic [MAX_VC-1:0] ready_q;
  logic [NUM_VC*CNT_W-1:0] freed_q;

  assign ready_all = MAX_VC'(m_rx_ready);
  assign transfer  = m_rx_valid && ready_all[m_rx_vc];

  always_ff @(posedge clk) begin
    cleared_q <= !rst_n || flush;
    ready_q   <= ready_all;
    freed_q   <= freed;
  end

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

  // cycles the presented payload has been on the port, this one included
  logic present_kept;
  logic [`OLV_RPL_VC_W-1:0] present_vc_q;
  logic [3:0] shown;
  logic [3:0] shown_q;

  assign shown = (present_kept && m_rx_vc == present_vc_q) ?
      ((shown_q == 4'd8) ? shown_q : shown_q + 4'd1) : 4'd1;

  always_ff @(posedge clk) begin
    present_kept <= rst_n && m_rx_valid && !transfer && !flush;
    present_vc_q <= m_rx_vc;
    shown_q <= shown;
  end

  // Cycles each VC's head has waited without a transfer, and whether its
  // ready stayed low for 8 cycles in a row meanwhile.
  localparam int BOUND = 10 * NUM_VC;

  logic [NUM_VC-1:0] head_full;
  logic [NUM_VC-1:0] head_out;
  logic [5:0] wait_count[NUM_VC];
  logic [2:0] quiet[NUM_VC];
  logic [NUM_VC-1:0] gap_seen;

  always_comb begin
    for (int v = 0; v < NUM_VC; v++) begin
      head_full[v] = !last_reg[v*CNT_W+CNT_W-1] &&
          valid_reg[ADDR_W'(base_reg[v*ADDR_W+:ADDR_W] + head[v])];
      head_out[v] = transfer && int'(m_rx_vc) == v;
    end
  end

  always_ff @(posedge clk) begin
    for (int v = 0; v < NUM_VC; v++) begin
      if (!rst_n || flush || !head_full[v] || head_out[v]) begin
        wait_count[v] <= '0;
        gap_seen[v] <= 1'b0;
      end else begin
        wait_count[v] <= (wait_count[v] == '1) ? wait_count[v] : wait_count[v] + 1'b1;
        gap_seen[v] <= gap_seen[v] || (quiet[v] == 3'd7 && !m_rx_ready[v]);
      end
      quiet[v] <= m_rx_ready[v] ? 3'd0 : (quiet[v] == 3'd7) ? quiet[v] : quiet[v] + 3'd1;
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

  // presented payload held until it transfers, or replaced by a ready VC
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

  // a switch only after the hold, to a VC that was ready while the presented one was not
  a_switch_hold :
  assert property (m_rx_valid && !transfer && !flush ##1 m_rx_vc != $past(m_rx_vc) |->
      $past(shown) == 4'd8 && !$past(ready_all[$past(m_rx_vc)]));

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
    // The interface specification's switching bound. The proof
    // rpl_rxbuf_progress finds a wait of 23 cycles at NUM_VC 2.
    a_progress :
    assert property (head_full[v] && !gap_seen[v] |-> wait_count[v] <= 6'(BOUND));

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
