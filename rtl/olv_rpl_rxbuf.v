// Olivares-RPL receive buffer
//
// We write each new DATA payload into its VC's region of a 1R1W RAM at its
// slot and set the slot's valid bit, and each region delivers in slot order
// from its head, whatever order the flits arrived in. The RAM's held read
// data is the payload on m_rx. We read the next head, round robin among the
// VCs whose consumer is ready, in the cycle the presented payload transfers
// or when nothing is presented, and at once when the presented VC is not
// ready and another VC with a head waiting is.

`include "olv_rpl_defs.vh"

module olv_rpl_rxbuf #(
    parameter NUM_VC   = 2,
    parameter RX_DEPTH = 128
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // region sizes
    input wire [NUM_VC*`OLV_RPL_CNT_W-1:0] local_size,

    // received payload
    input  wire                          rx_write,
    input  wire [     `OLV_RPL_VC_W-1:0] rx_vc,
    input  wire [   `OLV_RPL_SLOT_W-1:0] rx_slot,
    input  wire [`OLV_RPL_PAYLOAD_W-1:0] rx_payload,
    output wire                          slot_busy,

    // transaction layer
    output wire                          m_rx_valid,
    input  wire [            NUM_VC-1:0] m_rx_ready,
    output wire [     `OLV_RPL_VC_W-1:0] m_rx_vc,
    output wire [`OLV_RPL_PAYLOAD_W-1:0] m_rx_data,

    // credits and quiesce
    output wire [NUM_VC*`OLV_RPL_CNT_W-1:0] freed,
    output wire                             rxbuf_empty
);

  localparam VC_W = `OLV_RPL_VC_W;
  localparam SLOT_W = `OLV_RPL_SLOT_W;
  localparam CNT_W = `OLV_RPL_CNT_W;
  localparam PAYLOAD_W = `OLV_RPL_PAYLOAD_W;
  localparam ADDR_W = $clog2(RX_DEPTH);

  // region bases and last slots
  reg     [NUM_VC*ADDR_W-1:0] base_reg;
  reg     [ NUM_VC*CNT_W-1:0] last_reg;
  reg     [NUM_VC*ADDR_W-1:0] base_sum;

  // slot state
  reg     [     RX_DEPTH-1:0] valid_reg;
  reg     [     RX_DEPTH-1:0] valid_next;

  // per-VC read pointers and freed counts
  reg     [NUM_VC*ADDR_W-1:0] read_slot_reg;
  reg     [NUM_VC*ADDR_W-1:0] read_slot_next;
  reg     [ NUM_VC*CNT_W-1:0] freed_reg;
  reg     [ NUM_VC*CNT_W-1:0] freed_next;

  // presented payload
  reg                         present_reg;
  reg                         present_next;
  reg     [         VC_W-1:0] present_vc_reg;
  reg     [         VC_W-1:0] present_vc_next;
  reg     [       ADDR_W-1:0] present_slot_reg;
  reg     [       ADDR_W-1:0] present_slot_next;
  reg     [       ADDR_W-1:0] present_addr_reg;
  reg     [       ADDR_W-1:0] present_addr_next;

  // The bases follow local_size one cycle late. local_size changes only when
  // the layer leaves DISABLED, and the first write comes after the INIT
  // exchange, so the lag is never seen. The running sums are at most three
  // 8-bit adds in series from registers, well inside the cycle.
  reg     [       ADDR_W-1:0] base_running;
  integer                     v;

  always @(*) begin
    base_running = {ADDR_W{1'b0}};
    for (v = 0; v < NUM_VC; v = v + 1) begin
      base_sum[v*ADDR_W+:ADDR_W] = base_running;
      base_running = base_running + local_size[v*CNT_W+:ADDR_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      base_reg <= {NUM_VC * ADDR_W{1'b0}};
      last_reg <= {NUM_VC * CNT_W{1'b0}};
    end else begin
      base_reg <= base_sum;
      for (v = 0; v < NUM_VC; v = v + 1) begin
        last_reg[v*CNT_W+:CNT_W] <= local_size[v*CNT_W+:CNT_W] - 1'b1;
      end
    end
  end

  // received slot look-up
  reg [ADDR_W-1:0] rx_base;

  always @(*) begin
    rx_base = {ADDR_W{1'b0}};
    for (v = 0; v < NUM_VC; v = v + 1) begin
      if (rx_vc == v[VC_W-1:0]) begin
        rx_base = base_reg[v*ADDR_W+:ADDR_W];
      end
    end
  end

  // Slots past the buffer alias, but the receiver rejects any slot at or
  // above the region size, so such a write never happens.
  wire [ CNT_W-1:0] write_sum = {{(CNT_W - ADDR_W) {1'b0}}, rx_base} + {{(CNT_W - SLOT_W) {1'b0}}, rx_slot};
  wire [ADDR_W-1:0] write_addr = write_sum[ADDR_W-1:0];
  wire unused_write_sum = ^write_sum[CNT_W-1:ADDR_W];

  assign slot_busy = valid_reg[write_addr];

  wire [RX_DEPTH-1:0] write_mask;

  olv_rpl_write_decode #(
      .WIDTH(RX_DEPTH)
  ) u_write_decode (
      .write(rx_write),
      .index(write_addr),
      .mask (write_mask)
  );

  // candidates: the slot each VC would read next
  reg [NUM_VC*ADDR_W-1:0] read_addr;
  reg [       NUM_VC-1:0] read_ok;

  always @(*) begin
    for (v = 0; v < NUM_VC; v = v + 1) begin
      read_addr[v*ADDR_W+:ADDR_W] = base_reg[v*ADDR_W+:ADDR_W] + read_slot_reg[v*ADDR_W+:ADDR_W];
      read_ok[v] = valid_reg[read_addr[v*ADDR_W+:ADDR_W]];
    end

    // An empty region shares its base with the next region, so its slot 0
    // is someone else's. Its last slot then reads 511, the only value with
    // the top bit set. A one-slot region wraps its read pointer onto the
    // presented slot, which is still valid until it transfers.
    for (v = 0; v < NUM_VC; v = v + 1) begin
      if (last_reg[v*CNT_W+CNT_W-1]) begin
        read_ok[v] = 1'b0;
      end
      if (present_reg && present_vc_reg == v[VC_W-1:0] &&
          read_slot_reg[v*ADDR_W+:ADDR_W] == present_slot_reg) begin
        read_ok[v] = 1'b0;
      end
    end
  end

  // transfer and eligibility
  reg [NUM_VC-1:0] present_onehot;

  always @(*) begin
    for (v = 0; v < NUM_VC; v = v + 1) begin
      present_onehot[v] = present_reg && present_vc_reg == v[VC_W-1:0];
    end
  end

  wire              transfer = |(present_onehot & m_rx_ready);
  wire              open_all = !present_reg || transfer;
  wire [NUM_VC-1:0] ready_ok = read_ok & m_rx_ready;

  // A VC whose consumer is not ready is read only when nothing is presented
  // or left after a transfer, and no ready VC has a head waiting. While a
  // payload is presented to a consumer that is not ready, only a ready VC
  // can replace it, so the presented VC itself is never in ready_ok then.
  wire [NUM_VC-1:0] eligible = (open_all && ready_ok == {NUM_VC{1'b0}}) ? read_ok : ready_ok;
  wire              read = |eligible;
  wire              switch = read && !open_all;

  // Round robin from the VC after the one last read, which present_vc_reg
  // keeps even when nothing is presented.
  reg  [  VC_W-1:0] pick;
  reg               pick_found;

  always @(*) begin
    pick = {VC_W{1'b0}};
    pick_found = 1'b0;
    for (v = 0; v < NUM_VC; v = v + 1) begin
      if (!pick_found && eligible[v] && v[VC_W-1:0] > present_vc_reg) begin
        pick = v[VC_W-1:0];
        pick_found = 1'b1;
      end
    end
    for (v = 0; v < NUM_VC; v = v + 1) begin
      if (!pick_found && eligible[v]) begin
        pick = v[VC_W-1:0];
        pick_found = 1'b1;
      end
    end
  end

  reg [ADDR_W-1:0] pick_addr;
  reg [ADDR_W-1:0] pick_slot;
  reg [ CNT_W-1:0] pick_last;

  always @(*) begin
    pick_addr = {ADDR_W{1'b0}};
    pick_slot = {ADDR_W{1'b0}};
    pick_last = {CNT_W{1'b0}};
    for (v = 0; v < NUM_VC; v = v + 1) begin
      if (pick == v[VC_W-1:0]) begin
        pick_addr = read_addr[v*ADDR_W+:ADDR_W];
        pick_slot = read_slot_reg[v*ADDR_W+:ADDR_W];
        pick_last = last_reg[v*CNT_W+:CNT_W];
      end
    end
  end

  wire [ADDR_W-1:0] pick_slot_inc = ({{(CNT_W - ADDR_W) {1'b0}}, pick_slot} == pick_last) ?
      {ADDR_W{1'b0}} : pick_slot + 1'b1;

  // next state
  always @(*) begin
    valid_next = valid_reg;
    read_slot_next = read_slot_reg;
    freed_next = freed_reg;
    present_next = present_reg;
    present_vc_next = present_vc_reg;
    present_slot_next = present_slot_reg;
    present_addr_next = present_addr_reg;

    // Per-VC fields are selected by comparison, so a VC number past NUM_VC
    // never indexes beyond the vectors.
    if (transfer) begin
      valid_next[present_addr_reg] = 1'b0;
      present_next = 1'b0;
      for (v = 0; v < NUM_VC; v = v + 1) begin
        if (present_onehot[v]) begin
          freed_next[v*CNT_W+:CNT_W] = freed_reg[v*CNT_W+:CNT_W] + 1'b1;
        end
      end
    end

    valid_next = valid_next | write_mask;

    // the replaced payload stays the head of its VC
    if (switch) begin
      for (v = 0; v < NUM_VC; v = v + 1) begin
        if (present_onehot[v]) begin
          read_slot_next[v*ADDR_W+:ADDR_W] = present_slot_reg;
        end
      end
    end

    if (read) begin
      for (v = 0; v < NUM_VC; v = v + 1) begin
        if (pick == v[VC_W-1:0]) begin
          read_slot_next[v*ADDR_W+:ADDR_W] = pick_slot_inc;
        end
      end
      present_next = 1'b1;
      present_vc_next = pick;
      present_slot_next = pick_slot;
      present_addr_next = pick_addr;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= {RX_DEPTH{1'b0}};
      read_slot_reg <= {NUM_VC * ADDR_W{1'b0}};
      freed_reg <= {NUM_VC * CNT_W{1'b0}};
      present_reg <= 1'b0;
      present_vc_reg <= {VC_W{1'b0}};
      present_slot_reg <= {ADDR_W{1'b0}};
      present_addr_reg <= {ADDR_W{1'b0}};
    end else begin
      valid_reg <= valid_next;
      read_slot_reg <= read_slot_next;
      freed_reg <= freed_next;
      present_reg <= present_next;
      present_vc_reg <= present_vc_next;
      present_slot_reg <= present_slot_next;
      present_addr_reg <= present_addr_next;
    end
  end

  // payload RAM
  olv_rpl_ram_1r1w #(
      .DEPTH(RX_DEPTH),
      .WIDTH(PAYLOAD_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (rx_write),
      .wr_addr(write_addr),
      .wr_data(rx_payload),
      .rd_en  (read),
      .rd_addr(pick_addr),
      .rd_data(m_rx_data)
  );

  assign m_rx_valid = present_reg;
  assign m_rx_vc = present_vc_reg;
  assign freed = freed_reg;
  assign rxbuf_empty = ~|valid_reg;

endmodule
