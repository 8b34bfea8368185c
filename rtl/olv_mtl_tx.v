// Olivares-MTL transmit packer

`include "olv_mtl_defs.vh"

// Each VC gathers its messages in an open flit of four header slots, and
// both VCs share one data field that the first flit to put data in it holds
// until that flit is sent. The flit to send is chosen from state and credits
// only. The producers' readies are worked out for both values of s_tx_ready
// and picked by it at the end, so that path is a single mux.

module olv_mtl_tx (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            flush,
    input wire [`OLV_MTL_PACK_WAIT_W-1:0] cfg_pack_wait,

    // request messages, VC 0
    input  wire                          req_valid,
    output wire                          req_ready,
    input  wire [   `OLV_MTL_SLOT_W-1:0] req_header,
    input  wire [`OLV_MTL_NUM_LANES-1:0] req_lanes,
    input  wire                          req_masked,
    input  wire [   `OLV_MTL_MASK_W-1:0] req_mask,
    input  wire [   `OLV_MTL_DATA_W-1:0] req_data,

    // response messages, VC 1
    input  wire                          cpl_valid,
    output wire                          cpl_ready,
    input  wire [   `OLV_MTL_SLOT_W-1:0] cpl_header,
    input  wire [`OLV_MTL_NUM_LANES-1:0] cpl_lanes,
    input  wire [   `OLV_MTL_DATA_W-1:0] cpl_data,

    // Olivares-RPL
    output wire                          s_tx_valid,
    input  wire                          s_tx_ready,
    output wire [     `OLV_MTL_VC_W-1:0] s_tx_vc,
    output wire [`OLV_MTL_PAYLOAD_W-1:0] s_tx_data,
    input  wire [   `OLV_MTL_NUM_VC-1:0] tx_credit,
    input  wire [   `OLV_MTL_NUM_VC-1:0] tx_credit_two
);

  localparam SLOT_W = `OLV_MTL_SLOT_W;
  localparam NUM_SLOTS = `OLV_MTL_NUM_SLOTS;
  localparam SLOTS_W = `OLV_MTL_SLOTS_W;
  localparam LANE_W = `OLV_MTL_LANE_W;
  localparam LANES = `OLV_MTL_NUM_LANES;
  localparam DATA_W = `OLV_MTL_DATA_W;
  localparam MASK_W = `OLV_MTL_MASK_W;
  localparam NUM_VC = `OLV_MTL_NUM_VC;
  localparam VC_W = `OLV_MTL_VC_W;
  localparam WAIT_W = `OLV_MTL_PACK_WAIT_W;
  localparam COUNT_W = 3;
  localparam FULL = 3'd4;
  localparam MASK_PAD_W = (NUM_SLOTS - 1) * SLOT_W - MASK_W;

  integer vc;
  integer slot;
  integer outcome;
  genvar g_vc;
  genvar g_slot;
  genvar g_lane;

  // open flits and the data field
  reg  [NUM_VC*COUNT_W-1:0] count_reg;
  reg  [NUM_VC*COUNT_W-1:0] count_next;
  reg  [        NUM_VC-1:0] owns_reg;
  reg  [        NUM_VC-1:0] owns_next;
  reg  [         LANES-1:0] lanes_reg;
  reg  [         LANES-1:0] lanes_next;
  reg                       older_reg;
  reg                       older_next;
  reg                       claimed_reg;
  reg                       claimed_next;
  reg  [ NUM_VC*WAIT_W-1:0] wait_reg;
  reg  [ NUM_VC*WAIT_W-1:0] wait_next;
  wire [NUM_VC*SLOTS_W-1:0] slot_bus;
  wire [        DATA_W-1:0] field_bus;

  // producers by VC
  wire [        NUM_VC-1:0] msg_valid;
  wire [  NUM_VC*LANES-1:0] msg_lanes;
  wire [        NUM_VC-1:0] msg_masked;
  wire [        NUM_VC-1:0] msg_field;

  assign msg_valid  = {cpl_valid, req_valid};
  assign msg_lanes  = {cpl_lanes, req_lanes};
  assign msg_masked = {1'b0, req_masked};
  assign msg_field  = {|cpl_lanes, |req_lanes || req_masked};

  // flit states
  reg [NUM_VC-1:0] open;
  reg [NUM_VC-1:0] eligible;
  reg [NUM_VC-1:0] go_now;
  reg [NUM_VC-1:0] part;
  reg [NUM_VC-1:0] expired;
  reg [NUM_VC-1:0] yield;

  always @(*) begin
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      open[vc] = count_reg[vc*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}};
      eligible[vc] = open[vc] && tx_credit[vc];
      go_now[vc] = eligible[vc] && (owns_reg[vc] || count_reg[vc*COUNT_W+:COUNT_W] == FULL);
      part[vc] = eligible[vc] && !go_now[vc];
      expired[vc] = wait_reg[vc*WAIT_W+:WAIT_W] >= cfg_pack_wait;
    end
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      yield[vc] = part[vc] && !expired[vc] && go_now[1-vc];
    end
  end

  // send policy
  reg  sel;
  wire any_eligible;

  assign any_eligible = |eligible;

  always @(*) begin
    if (go_now[0] && go_now[1]) begin
      sel = older_reg;
    end else if (go_now[0]) begin
      sel = part[1] && expired[1];
    end else if (go_now[1]) begin
      sel = !(part[0] && expired[0]);
    end else if (part[0] && part[1]) begin
      sel = older_reg;
    end else begin
      sel = !part[0];
    end
  end

  assign s_tx_valid = rst_n && !flush && s_tx_ready && any_eligible;
  assign s_tx_vc = {{(VC_W - 1) {1'b0}}, sel};

  // Join checks for both outcomes of the cycle: 0 when no flit leaves,
  // 1 when the chosen flit leaves.
  reg [NUM_VC-1:0] gone;
  reg [NUM_VC-1:0] holds;
  reg [NUM_VC-1:0] slot_ok;
  reg [NUM_VC-1:0] credit_ok;
  reg [NUM_VC-1:0] add_ok;
  reg [NUM_VC-1:0] claim_ok;
  reg [NUM_VC-1:0] want_claim;
  reg [NUM_VC-1:0] ready_now;
  reg [NUM_VC-1:0] ready_if_idle;
  reg [NUM_VC-1:0] ready_if_sent;
  reg              field_free;

  always @(*) begin
    ready_if_idle = {NUM_VC{1'b0}};
    ready_if_sent = {NUM_VC{1'b0}};
    for (outcome = 0; outcome < 2; outcome = outcome + 1) begin
      for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
        gone[vc] = (outcome == 1) && any_eligible && (sel == vc[0]);
        holds[vc] = owns_reg[vc] && !gone[vc];
        credit_ok[vc] = gone[vc] ? tx_credit_two[vc] : tx_credit[vc];
        if (msg_masked[vc]) begin
          slot_ok[vc] = gone[vc] || !open[vc];
        end else begin
          slot_ok[vc] = gone[vc] || count_reg[vc*COUNT_W+:COUNT_W] != FULL;
        end
        add_ok[vc] = holds[vc] && !msg_masked[vc] && !(|(msg_lanes[vc*LANES+:LANES] & lanes_reg));
      end
      field_free = !(|holds);
      for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
        claim_ok[vc]   = field_free && credit_ok[vc];
        want_claim[vc] = msg_valid[vc] && msg_field[vc] && slot_ok[vc] && claim_ok[vc];
      end

      // When both VCs claim a free field, the VC that claimed it last waits.
      for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
        ready_now[vc] = slot_ok[vc] && (!msg_field[vc] || add_ok[vc] ||
                        (claim_ok[vc] && !(want_claim[1-vc] && claimed_reg == vc[0])));
      end
      if (outcome == 1) begin
        ready_if_sent = ready_now;
      end else begin
        ready_if_idle = ready_now;
      end
    end
  end

  wire [NUM_VC-1:0] ready;
  wire [NUM_VC-1:0] take;
  wire [NUM_VC-1:0] sent;

  assign ready = flush ? {NUM_VC{1'b0}} : s_tx_ready ? ready_if_sent : ready_if_idle;
  assign take = msg_valid & ready;
  assign sent = {s_tx_valid && sel, s_tx_valid && !sel};

  assign req_ready = ready[0];
  assign cpl_ready = ready[1];

  // next state
  reg [ COUNT_W-1:0] base_count;
  reg [  NUM_VC-1:0] kept;
  reg [  NUM_VC-1:0] stay;
  reg [  NUM_VC-1:0] claim;
  reg [   LANES-1:0] new_lanes;
  reg [  WAIT_W-1:0] wait_count;
  reg [NUM_VC*NUM_SLOTS-1:0] slot_load;

  always @(*) begin
    new_lanes = {LANES{1'b0}};
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      base_count = sent[vc] ? {COUNT_W{1'b0}} : count_reg[vc*COUNT_W+:COUNT_W];
      kept[vc]   = owns_reg[vc] && !sent[vc];
      stay[vc]   = open[vc] && !sent[vc];
      claim[vc]  = take[vc] && msg_field[vc] && !kept[vc];
      if (take[vc] && msg_field[vc]) begin
        new_lanes = new_lanes | msg_lanes[vc*LANES+:LANES];
      end

      if (flush) begin
        count_next[vc*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      end else if (take[vc] && msg_masked[vc]) begin
        count_next[vc*COUNT_W+:COUNT_W] = FULL;
      end else if (take[vc]) begin
        count_next[vc*COUNT_W+:COUNT_W] = base_count + 1'b1;
      end else begin
        count_next[vc*COUNT_W+:COUNT_W] = base_count;
      end
      owns_next[vc] = !flush && (kept[vc] || claim[vc]);

      // slots written by this message
      for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
        slot_load[vc*NUM_SLOTS+slot] = take[vc] && (msg_masked[vc] || base_count == slot[COUNT_W-1:0]);
      end

      // yield time, counted from the first cycle the flit yielded
      wait_count = wait_reg[vc*WAIT_W+:WAIT_W];
      if (flush || sent[vc]) begin
        wait_next[vc*WAIT_W+:WAIT_W] = {WAIT_W{1'b0}};
      end else if ((wait_count != {WAIT_W{1'b0}} || yield[vc]) && !(&wait_count)) begin
        wait_next[vc*WAIT_W+:WAIT_W] = wait_count + 1'b1;
      end else begin
        wait_next[vc*WAIT_W+:WAIT_W] = wait_count;
      end
    end

    if (flush) begin
      lanes_next = {LANES{1'b0}};
    end else if (|kept) begin
      lanes_next = lanes_reg | new_lanes;
    end else begin
      lanes_next = new_lanes;
    end

    claimed_next = claim[1] ? 1'b1 : claim[0] ? 1'b0 : claimed_reg;

    // age of the open flits, VC 1 counting as older on a tie
    if (stay[0] && !stay[1]) begin
      older_next = 1'b0;
    end else if (stay[1] && !stay[0]) begin
      older_next = 1'b1;
    end else if (!stay[0]) begin
      older_next = 1'b1;
    end else begin
      older_next = older_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg   <= {(NUM_VC * COUNT_W) {1'b0}};
      owns_reg    <= {NUM_VC{1'b0}};
      lanes_reg   <= {LANES{1'b0}};
      older_reg   <= 1'b1;
      claimed_reg <= 1'b1;
      wait_reg    <= {(NUM_VC * WAIT_W) {1'b0}};
    end else begin
      count_reg   <= count_next;
      owns_reg    <= owns_next;
      lanes_reg   <= lanes_next;
      older_reg   <= older_next;
      claimed_reg <= claimed_next;
      wait_reg    <= wait_next;
    end
  end

  // header slots, each clock-gated by its own load
  wire [(NUM_SLOTS-1)*SLOT_W-1:0] mask_slots;
  wire [       NUM_VC*SLOT_W-1:0] msg_header;

  assign mask_slots = {{MASK_PAD_W{1'b0}}, req_mask};
  assign msg_header = {cpl_header, req_header};

  generate
    for (g_vc = 0; g_vc < NUM_VC; g_vc = g_vc + 1) begin : g_slots
      for (g_slot = 0; g_slot < NUM_SLOTS; g_slot = g_slot + 1) begin : g_slot_reg
        wire              slot_clk;
        wire [SLOT_W-1:0] slot_in;
        reg  [SLOT_W-1:0] slot_reg;

        if (g_vc == 0 && g_slot > 0) begin : g_mask
          assign slot_in = req_masked ? mask_slots[(g_slot-1)*SLOT_W+:SLOT_W] : req_header;
        end else begin : g_header
          assign slot_in = msg_header[g_vc*SLOT_W+:SLOT_W];
        end

        olv_mtl_clock_gate u_gate (
            .clk      (clk),
            .enable   (slot_load[g_vc*NUM_SLOTS+g_slot]),
            .gated_clk(slot_clk)
        );

        always @(posedge slot_clk) begin
          slot_reg <= slot_in;
        end

        assign slot_bus[g_vc*SLOTS_W+g_slot*SLOT_W+:SLOT_W] = slot_reg;
      end
    end
  endgenerate

  // data field, one gate per lane
  generate
    for (g_lane = 0; g_lane < LANES; g_lane = g_lane + 1) begin : g_field
      wire              lane_clk;
      wire              from_req;
      wire              from_cpl;
      reg  [LANE_W-1:0] lane_reg;

      assign from_req = take[0] && msg_field[0] && req_lanes[g_lane];
      assign from_cpl = take[1] && msg_field[1] && cpl_lanes[g_lane];

      olv_mtl_clock_gate u_gate (
          .clk      (clk),
          .enable   (from_req || from_cpl),
          .gated_clk(lane_clk)
      );

      always @(posedge lane_clk) begin
        lane_reg <= from_cpl ? cpl_data[g_lane*LANE_W+:LANE_W] : req_data[g_lane*LANE_W+:LANE_W];
      end

      assign field_bus[g_lane*LANE_W+:LANE_W] = lane_reg;
    end
  endgenerate

  // payload: slots past the last message read as EMPTY
  reg [SLOTS_W-1:0] slots_out;
  reg [ SLOT_W-1:0] slot_word;

  always @(*) begin
    slots_out = {SLOTS_W{1'b0}};
    for (slot = 0; slot < NUM_SLOTS; slot = slot + 1) begin
      slot_word = {SLOT_W{1'b0}};
      for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
        if (sel == vc[0] && count_reg[vc*COUNT_W+:COUNT_W] > slot[COUNT_W-1:0]) begin
          slot_word = slot_word | slot_bus[vc*SLOTS_W+slot*SLOT_W+:SLOT_W];
        end
      end
      slots_out[slot*SLOT_W+:SLOT_W] = slot_word;
    end
  end

  assign s_tx_data = {field_bus, slots_out};

endmodule
