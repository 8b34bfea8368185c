// Olivares-MTL receive unit

`include "olv_mtl_defs.vh"

// Each VC holds one received flit and hands its messages out one per cycle,
// in slot order, VC 0 to the completer and VC 1 to the requester. The format
// checks run on the payload as it is loaded, so the register keeps for every
// slot whether it still has to leave and whether it is malformed. A malformed
// message leaves without a handshake and pulses malformed for its VC. We take
// a new flit in the cycle the last message of the old one leaves.

module olv_mtl_rx #(
    parameter NUM_TAGS = 256
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Olivares-RPL, receive
    input  wire                          m_rx_valid,
    output wire [   `OLV_MTL_NUM_VC-1:0] m_rx_ready,
    input  wire [     `OLV_MTL_VC_W-1:0] m_rx_vc,
    input  wire [`OLV_MTL_PAYLOAD_W-1:0] m_rx_data,

    // requests, VC 0, to the completer
    output wire                       req_valid,
    input  wire                       req_ready,
    output wire [`OLV_MTL_SLOT_W-1:0] req_header,
    output wire [`OLV_MTL_DATA_W-1:0] req_data,
    output wire [`OLV_MTL_MASK_W-1:0] req_mask,

    // responses, VC 1, to the requester
    output wire                       rsp_valid,
    input  wire                       rsp_ready,
    input  wire                       rsp_room,
    output wire [`OLV_MTL_SLOT_W-1:0] rsp_header,
    output wire [`OLV_MTL_DATA_W-1:0] rsp_data,

    output wire [`OLV_MTL_NUM_VC-1:0] malformed
);

  localparam PAYLOAD_W = `OLV_MTL_PAYLOAD_W;
  localparam SLOT_W = `OLV_MTL_SLOT_W;
  localparam SLOTS = `OLV_MTL_NUM_SLOTS;
  localparam SLOTS_W = `OLV_MTL_SLOTS_W;
  localparam LANES = `OLV_MTL_NUM_LANES;
  localparam DATA_W = `OLV_MTL_DATA_W;
  localparam DATA_LO = `OLV_MTL_DATA_LO;
  localparam MASK_W = `OLV_MTL_MASK_W;
  localparam MASK_LO = `OLV_MTL_MASK_LO;
  localparam NUM_VC = `OLV_MTL_NUM_VC;
  localparam TYPE_W = `OLV_MTL_TYPE_W;
  localparam TAG_W = `OLV_MTL_WIRE_TAG_W;
  localparam STATUS_W = `OLV_MTL_STATUS_W;

  localparam integer NUM_TAGS_VALUE = NUM_TAGS;
  localparam [TAG_W:0] TAG_LIMIT = NUM_TAGS_VALUE[TAG_W:0];

  // lanes first to first + count - 1, count given less one
  function [LANES-1:0] line_lanes;
    input [1:0] first;
    input [1:0] count_less_one;
    reg [LANES-1:0] span;
    begin
      case (count_less_one)
        2'd0: span = 4'b0001;
        2'd1: span = 4'b0011;
        2'd2: span = 4'b0111;
        default: span = 4'b1111;
      endcase
      line_lanes = span << first;
    end
  endfunction

  // Format checks of a whole flit. Returns the malformed slots above the
  // slots that leave as messages. Only well-formed messages claim lanes, so
  // a message never loses its lanes to a malformed one before it.
  function [2*SLOTS-1:0] flit_checks;
    input [SLOTS_W-1:0] slots;
    input response_vc;
    reg     [  SLOT_W-1:0] header;
    reg     [  TYPE_W-1:0] kind;
    reg     [STATUS_W-1:0] status;
    reg     [   LANES-1:0] lanes;
    reg     [   LANES-1:0] owned;
    reg     [   SLOTS-1:0] bad;
    reg     [   SLOTS-1:0] leave;
    reg                    empty_seen;
    reg                    whole_flit;
    reg                    is_read;
    reg                    is_write;
    reg                    is_masked;
    reg                    is_atomic;
    reg                    is_read_data;
    reg                    is_write_done;
    reg                    is_atomic_done;
    reg                    known;
    reg                    lines_fit;
    reg                    rsp_lines_fit;
    reg                    aligned;
    reg                    fields_ok;
    integer                slot;
    begin
      owned      = {LANES{1'b0}};
      empty_seen = 1'b0;
      whole_flit = slots[`OLV_MTL_H_TYPE] == `OLV_MTL_T_WRITE_MASKED;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        header = slots[slot*SLOT_W+:SLOT_W];
        kind = header[`OLV_MTL_H_TYPE];
        status = header[`OLV_MTL_H_STATUS];

        // type and VC
        is_read = kind == `OLV_MTL_T_READ;
        is_write = kind == `OLV_MTL_T_WRITE;
        is_masked = kind == `OLV_MTL_T_WRITE_MASKED;
        is_atomic = kind == `OLV_MTL_T_ATOMIC;
        is_read_data = kind == `OLV_MTL_T_READ_DATA;
        is_write_done = kind == `OLV_MTL_T_WRITE_DONE;
        is_atomic_done = kind == `OLV_MTL_T_ATOMIC_DONE;
        if (response_vc) begin
          known = is_read_data | is_write_done | is_atomic_done;
        end else begin
          known = is_read | is_write | is_masked | is_atomic;
        end

        // fields of each type
        lines_fit = {1'b0, header[`OLV_MTL_H_FIRST_LINE]} + {1'b0, header[`OLV_MTL_H_LINE_COUNT]} <= 3'd3;
        rsp_lines_fit = {1'b0, header[`OLV_MTL_H_RSP_FIRST_LINE]} +
            {1'b0, header[`OLV_MTL_H_RSP_LINE_COUNT]} <= 3'd3;
        if (header[`OLV_MTL_H_AMO_SIZE] == `OLV_MTL_SIZE_64) begin
          aligned = header[18:16] == 3'd0;
        end else begin
          aligned = header[17:16] == 2'd0;
        end
        fields_ok = ((is_read | is_write | is_masked) & lines_fit) |
            (is_atomic & aligned & (header[`OLV_MTL_H_AMO_OP] <= `OLV_MTL_AMO_LAST)) |
            ((is_read_data | is_write_done | is_atomic_done) &
             ({1'b0, header[`OLV_MTL_H_TAG]} < TAG_LIMIT) &
             ((status == `OLV_MTL_ST_OK) | (status == `OLV_MTL_ST_ADDRESS_ERROR) |
              (status == `OLV_MTL_ST_MEMORY_ERROR)) &
             (~is_read_data | rsp_lines_fit));

        // lanes the message carries
        lanes = {LANES{1'b0}};
        if (is_write | is_masked) begin
          lanes = line_lanes(header[`OLV_MTL_H_FIRST_LINE], header[`OLV_MTL_H_LINE_COUNT]);
        end
        if (is_atomic) begin
          lanes = 4'b0001 << header[23:22];
        end
        if (is_read_data && status == `OLV_MTL_ST_OK) begin
          lanes = line_lanes(header[`OLV_MTL_H_RSP_FIRST_LINE], header[`OLV_MTL_H_RSP_LINE_COUNT]);
        end

        bad[slot] = ~known | ~fields_ok | empty_seen | (|(lanes & owned)) |
            (is_masked & (slot != 0));
        leave[slot] = (slot == 0) | (~whole_flit & (kind != `OLV_MTL_T_EMPTY));

        empty_seen = empty_seen | (kind == `OLV_MTL_T_EMPTY);
        if (!bad[slot]) begin
          owned = owned | lanes;
        end
      end
      flit_checks = {bad, leave};
    end
  endfunction

  // consumers, by VC
  wire [NUM_VC-1:0] out_ready;
  wire [NUM_VC-1:0] out_room;
  wire [NUM_VC-1:0] out_valid;
  wire [NUM_VC-1:0] drop;
  wire [NUM_VC-1:0] load;
  reg [NUM_VC*SLOT_W-1:0] out_header;
  wire [NUM_VC*PAYLOAD_W-1:0] flit_word;

  assign out_ready = {rsp_ready, req_ready};
  assign out_room  = {rsp_room, req_ready};

  // slot state: still to leave, and malformed
  reg     [NUM_VC*SLOTS-1:0] left_reg;
  reg     [NUM_VC*SLOTS-1:0] left_next;
  reg     [NUM_VC*SLOTS-1:0] bad_reg;
  reg     [NUM_VC*SLOTS-1:0] bad_next;
  reg     [NUM_VC*SLOTS-1:0] current;
  reg     [      NUM_VC-1:0] busy;
  reg     [      NUM_VC-1:0] last;
  reg     [      NUM_VC-1:0] current_bad;
  reg     [     2*SLOTS-1:0] checks;
  integer                    vc;

  always @(*) begin
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      current[vc*SLOTS+:SLOTS] = left_reg[vc*SLOTS+:SLOTS] & ~(left_reg[vc*SLOTS+:SLOTS] - 1'b1);
      busy[vc] = |left_reg[vc*SLOTS+:SLOTS];
      last[vc] = busy[vc] & (current[vc*SLOTS+:SLOTS] == left_reg[vc*SLOTS+:SLOTS]);
      current_bad[vc] = |(current[vc*SLOTS+:SLOTS] & bad_reg[vc*SLOTS+:SLOTS]);
    end
  end

  // Ready is a few gates from the consumer's ready, because the replay layer
  // turns it into its receive RAM address in the same cycle. Everything else
  // in it comes from flops.
  genvar gv;
  generate
    for (gv = 0; gv < NUM_VC; gv = gv + 1) begin : g_vc
      wire                 gated_clk;
      reg  [PAYLOAD_W-1:0] flit_reg;

      assign m_rx_ready[gv] = rst_n & (~busy[gv] | (last[gv] & (current_bad[gv] | out_room[gv])));
      assign load[gv] = m_rx_valid & m_rx_ready[gv] & (m_rx_vc == gv);
      assign out_valid[gv] = busy[gv] & ~current_bad[gv] & ~flush;
      assign drop[gv] = busy[gv] & current_bad[gv] & ~flush;

      // flit register, loaded on a gated clock and not reset
      olv_mtl_clock_gate u_gate (
          .clk      (clk),
          .enable   (load[gv]),
          .gated_clk(gated_clk)
      );

      always @(posedge gated_clk) begin
        flit_reg <= m_rx_data;
      end

      assign flit_word[gv*PAYLOAD_W+:PAYLOAD_W] = flit_reg;
    end
  endgenerate

  // A payload taken in the cycle of a flush arrived after the replay layer
  // discarded its state, so it is kept while the old flit goes.
  always @(*) begin
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      checks = flit_checks(m_rx_data[SLOTS_W-1:0], vc[0]);
      left_next[vc*SLOTS+:SLOTS] = left_reg[vc*SLOTS+:SLOTS];
      bad_next[vc*SLOTS+:SLOTS] = bad_reg[vc*SLOTS+:SLOTS];
      if (load[vc]) begin
        left_next[vc*SLOTS+:SLOTS] = checks[SLOTS-1:0];
        bad_next[vc*SLOTS+:SLOTS]  = checks[2*SLOTS-1:SLOTS];
      end else if (flush) begin
        left_next[vc*SLOTS+:SLOTS] = {SLOTS{1'b0}};
      end else if (drop[vc] || (out_valid[vc] && out_ready[vc])) begin
        left_next[vc*SLOTS+:SLOTS] = left_reg[vc*SLOTS+:SLOTS] & ~current[vc*SLOTS+:SLOTS];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      left_reg <= {NUM_VC * SLOTS{1'b0}};
      bad_reg  <= {NUM_VC * SLOTS{1'b0}};
    end else begin
      left_reg <= left_next;
      bad_reg  <= bad_next;
    end
  end

  // header of the current slot
  reg     [SLOT_W-1:0] header_pick;
  integer              slot;

  always @(*) begin
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      header_pick = {SLOT_W{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        header_pick = header_pick |
            ({SLOT_W{current[vc*SLOTS+slot]}} & flit_word[vc*PAYLOAD_W+slot*SLOT_W+:SLOT_W]);
      end
      out_header[vc*SLOT_W+:SLOT_W] = header_pick;
    end
  end

  // outputs
  assign req_valid  = out_valid[0];
  assign req_header = out_header[0+:SLOT_W];
  assign req_data   = flit_word[DATA_LO+:DATA_W];
  assign req_mask   = flit_word[MASK_LO+:MASK_W];

  assign rsp_valid  = out_valid[1];
  assign rsp_header = out_header[SLOT_W+:SLOT_W];
  assign rsp_data   = flit_word[PAYLOAD_W+DATA_LO+:DATA_W];

  assign malformed  = drop;

endmodule
