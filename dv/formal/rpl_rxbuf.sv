// Formal harness of the receive buffer: 8-bit payload, RX_DEPTH 32, NUM_VC set by the job

`include "olv_rpl_defs.vh"

module rpl_rxbuf #(
    parameter NUM_VC   = 2,
    parameter RX_DEPTH = 32
) (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             flush,
    input wire [NUM_VC*`OLV_RPL_CNT_W-1:0] local_size,
    input wire                             rx_write,
    input wire [          `OLV_RPL_VC_W-1:0] rx_vc,
    input wire [        `OLV_RPL_SLOT_W-1:0] rx_slot,
    input wire [     `OLV_RPL_PAYLOAD_W-1:0] rx_payload,
    input wire [                 NUM_VC-1:0] m_rx_ready
);

  localparam VC_W = `OLV_RPL_VC_W;
  localparam SLOT_W = `OLV_RPL_SLOT_W;
  localparam CNT_W = `OLV_RPL_CNT_W;
  localparam PAYLOAD_W = `OLV_RPL_PAYLOAD_W;
  localparam ADDR_W = $clog2(RX_DEPTH);
  // last cycle of the receive bound, counted from the first cycle of a wait
  localparam LIMIT = (NUM_VC > 2) ? NUM_VC - 1 : 1;

  wire                    slot_busy;
  wire                    m_rx_valid;
  wire [       VC_W-1:0]  m_rx_vc;
  wire [  PAYLOAD_W-1:0]  m_rx_data;
  wire [NUM_VC*CNT_W-1:0] freed;
  wire                    rxbuf_empty;

  olv_rpl_rxbuf #(
      .NUM_VC  (NUM_VC),
      .RX_DEPTH(RX_DEPTH)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .local_size (local_size),
      .rx_write   (rx_write),
      .rx_vc      (rx_vc),
      .rx_slot    (rx_slot),
      .rx_payload (rx_payload),
      .slot_busy  (slot_busy),
      .m_rx_valid (m_rx_valid),
      .m_rx_ready (m_rx_ready),
      .m_rx_vc    (m_rx_vc),
      .m_rx_data  (m_rx_data),
      .freed      (freed),
      .rxbuf_empty(rxbuf_empty)
  );

  // reset in the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) if (!started) assume (!rst_n);

  // The region bases load a cycle after reset, as local_size only changes
  // on leaving DISABLED, long before the first write. Here the sizes are
  // fixed for the run and no write comes in the first cycle out of reset.
  reg live = 1'b0;
  reg [NUM_VC*CNT_W-1:0] last_size;
  always @(posedge clk) begin
    live <= rst_n;
    last_size <= local_size;
  end

  reg [CNT_W+1:0] size_sum;
  integer v;
  always @(*) begin
    size_sum = 0;
    for (v = 0; v < NUM_VC; v = v + 1) size_sum = size_sum + local_size[v*CNT_W+:CNT_W];
  end

  always @(*) begin
    if (started) assume (local_size == last_size);
    assume (size_sum <= RX_DEPTH);
  end

  // size of a VC's region
  function automatic [CNT_W-1:0] size_of;
    input [VC_W-1:0] vc;
    integer index;
    begin
      size_of = 0;
      for (index = 0; index < NUM_VC; index = index + 1) begin
        if (vc == index) size_of = local_size[index*CNT_W+:CNT_W];
      end
    end
  endfunction

  // The receive check writes a new payload only into a free slot of its
  // VC's region (slot_busy low, slot below the region size).
  wire rx_vc_ok = (rx_vc < NUM_VC);
  wire rx_slot_ok = rx_vc_ok && ({1'b0, rx_slot} < size_of(rx_vc));
  always @(*) if (rx_write) assume (rst_n && live && rx_slot_ok && !slot_busy);

  // one tracked slot of one VC, chosen by the solver at the start
  reg [VC_W-1:0] track_vc;
  reg [ADDR_W-1:0] track_slot;
  always @(posedge clk) begin
    track_vc   <= track_vc;
    track_slot <= track_slot;
  end
  always @(*) assume (track_vc < NUM_VC && {{(CNT_W - ADDR_W) {1'b0}}, track_slot} < size_of(track_vc));

  // transfer and the head of each VC, counted here
  reg [NUM_VC*ADDR_W-1:0] head;
  reg ready_now;
  always @(*) begin
    ready_now = 1'b0;
    for (v = 0; v < NUM_VC; v = v + 1) begin
      if (m_rx_vc == v) ready_now = m_rx_ready[v];
    end
  end
  wire transfer = m_rx_valid && ready_now;

  reg track_full;
  reg [PAYLOAD_W-1:0] track_data;
  wire track_write = rx_write && rx_vc == track_vc && rx_slot == track_slot;
  reg [ADDR_W-1:0] track_head_slot;
  always @(*) begin
    track_head_slot = 0;
    for (v = 0; v < NUM_VC; v = v + 1) if (track_vc == v) track_head_slot = head[v*ADDR_W+:ADDR_W];
  end
  wire track_head = (track_head_slot == track_slot);
  wire track_taken = transfer && m_rx_vc == track_vc && track_head;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      head <= 0;
      track_full <= 1'b0;
    end else begin
      for (v = 0; v < NUM_VC; v = v + 1) begin
        if (transfer && m_rx_vc == v) begin
          head[v*ADDR_W+:ADDR_W] <= ({{(CNT_W - ADDR_W) {1'b0}}, head[v*ADDR_W+:ADDR_W]} + 1'b1 ==
              local_size[v*CNT_W+:CNT_W]) ? 0 : head[v*ADDR_W+:ADDR_W] + 1'b1;
        end
      end
      if (track_write) begin
        track_full <= 1'b1;
        track_data <= rx_payload;
      end else if (track_taken) begin
        track_full <= 1'b0;
      end
    end
  end

  // the cycle before
  reg            last_hold = 1'b0;
  reg [VC_W-1:0] last_vc;
  reg [PAYLOAD_W-1:0] last_data;
  reg [NUM_VC-1:0] last_ready;
  reg            last_cleared = 1'b1;
  reg            last_transfer;
  reg            last_head_ready = 1'b0;
  reg            last_open;
  reg            last_waiting = 1'b0;
  reg            last_taken;

  // the tracked slot is its VC's head, written, not presented, and ready
  wire track_ready = rst_n && track_full && track_head && m_rx_ready[track_vc] &&
      !(m_rx_valid && m_rx_vc == track_vc);

  // the tracked slot waits at its VC's head with its consumer ready
  wire waiting = rst_n && track_full && track_head && m_rx_ready[track_vc];
  reg [2:0] wait_count = 3'd0;

  always @(posedge clk) begin
    last_hold <= rst_n && m_rx_valid && !transfer && !flush;
    last_vc <= m_rx_vc;
    last_data <= m_rx_data;
    last_ready <= m_rx_ready;
    last_cleared <= !rst_n || flush;
    last_transfer <= transfer;
    last_head_ready <= track_ready && !flush;
    last_open <= !m_rx_valid || transfer;
    last_waiting <= waiting && !flush;
    last_taken <= track_taken;
    if (!rst_n || flush || !waiting || track_taken) wait_count <= 3'd0;
    else if (wait_count != 3'd7) wait_count <= wait_count + 3'd1;
  end

  // A consumer keeps its ready high until a payload of its VC transfers,
  // from the second cycle of the tracked slot's wait on.
  always @(*) begin
    if (last_waiting && !last_taken && !last_cleared) begin
      for (v = 0; v < NUM_VC; v = v + 1) begin
        if (last_ready[v] && !(last_transfer && last_vc == v)) assume (m_rx_ready[v]);
      end
    end
  end

  // lemmas on the buffer's own state, for the induction
  reg [ADDR_W-1:0] track_addr;
  always @(*) begin
    track_addr = track_slot;
    for (v = 0; v < NUM_VC; v = v + 1) begin
      if (v < track_vc) track_addr = track_addr + local_size[v*CNT_W+:ADDR_W];
    end
  end

  genvar vc;
  generate
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin : g_vc
      reg [ADDR_W-1:0] base;
      integer below;
      always @(*) begin
        base = 0;
        for (below = 0; below < vc; below = below + 1) base = base + local_size[below*CNT_W+:ADDR_W];
      end

      wire [CNT_W-1:0] size = local_size[vc*CNT_W+:CNT_W];
      wire [ADDR_W-1:0] slot = head[vc*ADDR_W+:ADDR_W];
      wire [ADDR_W-1:0] slot_after = ({{(CNT_W - ADDR_W) {1'b0}}, slot} + 1'b1 == size) ? 0 : slot + 1'b1;
      wire [ADDR_W-1:0] read_slot = dut.read_slot_reg[vc*ADDR_W+:ADDR_W];
      wire shown_here = dut.present_reg && dut.present_vc_reg == vc;

      always @(*) begin
        if (started && rst_n && live) begin
          assert (dut.base_reg[vc*ADDR_W+:ADDR_W] == base);
          assert (dut.last_reg[vc*CNT_W+:CNT_W] == size - 1'b1);
          if (size != 0) assert ({{(CNT_W - ADDR_W) {1'b0}}, slot} < size);
          else assert (slot == 0 && read_slot == 0 && !shown_here);
          if (shown_here) begin
            assert (dut.present_slot_reg == slot && read_slot == slot_after);
            assert (dut.present_addr_reg == base + slot);
          end
          else assert (read_slot == slot);
        end
      end
    end
  endgenerate

  always @(*) begin
    if (started && rst_n) begin
      if (!live) assert (dut.valid_reg == 0 && !dut.present_reg && !track_full);
      assert (dut.valid_reg[track_addr] == track_full && dut.present_vc_reg < NUM_VC);
      if (dut.present_reg) begin
        assert (dut.valid_reg[dut.present_addr_reg]);
        if (m_rx_vc == track_vc && track_head) assert (dut.present_addr_reg == track_addr);
      end
`ifndef CHECK_PROGRESS
      if (track_full) assert (dut.u_ram.memory[track_addr] == track_data);
      if (dut.present_reg) assert (m_rx_data == dut.u_ram.memory[dut.present_addr_reg]);
`endif
    end
  end

`ifdef CHECK_PROGRESS
  // Lemmas of the bound. With nothing presented, nothing was read in the
  // cycle before, so at most the VC written then has a head to read. In a
  // wait after its first cycle, the presented VC was read with its ready
  // high, and it comes before the tracked VC in the round robin by no more
  // than the cycles left.
  reg [2:0] ahead;
  reg [2:0] heads_open;
  always @(*) begin
    ahead = (track_vc >= m_rx_vc) ? track_vc - m_rx_vc : track_vc + NUM_VC - m_rx_vc;
    heads_open = 0;
    for (v = 0; v < NUM_VC; v = v + 1) heads_open = heads_open + dut.read_ok[v];
  end

  always @(*) begin
    if (started && rst_n && live) begin
      if (!dut.present_reg) assert (heads_open <= 1);
      if (waiting && wait_count != 0) begin
        assert (dut.present_reg && {1'b0, wait_count} + ahead <= LIMIT);
        if (m_rx_vc != track_vc) assert (last_ready[m_rx_vc] && !(last_transfer && last_vc == m_rx_vc));
      end
    end
  end
`endif

`ifdef CHECK_PROGRESS
  always @(*) begin
    if (started && waiting) assert (wait_count <= LIMIT);
  end
`else
  always @(*) begin
    if (started && rst_n) begin
      // slot look-up of a slot in range
      if (rx_vc == track_vc && rx_slot == track_slot) assert (slot_busy == track_full);

      // a presented payload is its VC's head, written and not yet delivered
      if (m_rx_valid) begin
        assert (m_rx_vc < NUM_VC);
        if (m_rx_vc == track_vc && track_head) assert (track_full && m_rx_data == track_data);
      end

      // An untaken payload stays, or is replaced by the head of a VC that
      // was ready while the presented one was not.
      if (last_hold) begin
        assert (m_rx_valid);
        if (m_rx_vc == last_vc) assert (m_rx_data == last_data);
        else assert (last_ready[m_rx_vc] && !last_ready[last_vc]);
      end

      // a ready VC's head replaces an untaken payload at once
      if (last_hold && last_head_ready) assert (m_rx_valid && m_rx_vc != last_vc && last_ready[m_rx_vc]);

      // after a transfer or with nothing presented, a ready VC's head goes first
      if (!last_cleared && last_open && last_head_ready) assert (m_rx_valid && last_ready[m_rx_vc]);
    end
  end
`endif

  // reachability
  always @(*) begin
    if (started && rst_n) begin
      if (NUM_VC > 1) cover (last_hold && m_rx_vc != last_vc);
      cover (track_taken && track_slot != 0);
      cover (track_taken && size_of(track_vc) == 1 && local_size[0+:CNT_W] != 0);
      cover (transfer && last_hold && m_rx_vc == last_vc);
      cover (track_taken && wait_count == LIMIT);
      cover (track_taken && {{(CNT_W - ADDR_W) {1'b0}}, track_slot} + 1'b1 == size_of(track_vc) &&
             track_slot != 0);
    end
  end

endmodule
