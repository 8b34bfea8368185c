// Olivares-MTL completer

`include "olv_mtl_defs.vh"

// Requests from VC 0 pass one at a time through a one-entry issue stage to
// the local memory, in arrival order. We decode the head of the receive
// register and check its aperture while the request ahead of it is still in
// the stage, so a staged request issues from flops alone. Memory responses
// and ADDRESS_ERROR answers leave as response messages, taking turns.

module olv_mtl_cpl #(
    parameter CPL_DEPTH = 64
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // configuration and memory state
    input  wire                             cfg_enable,
    input  wire [`OLV_MTL_BLOCK_ADDR_W-1:0] cfg_aperture_base,
    input  wire [`OLV_MTL_BLOCK_ADDR_W-1:0] cfg_aperture_limit,
    input  wire                             mem_idle,
    output wire                             mem_ready,

    // requests from the receive unit
    input  wire                       req_valid,
    output wire                       req_ready,
    // A request header ends at bit 77, and the bits above it are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`OLV_MTL_SLOT_W-1:0] req_header,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`OLV_MTL_DATA_W-1:0] req_data,
    input  wire [`OLV_MTL_MASK_W-1:0] req_mask,

    // hazard table
    output wire [   `OLV_MTL_MATCH_W-1:0] next_match,
    output wire [ `OLV_MTL_NUM_LANES-1:0] next_lines,
    output wire                           next_write,
    output wire                           next_ordered,
    output wire                           stage_load,
    input  wire                           stage_clear,
    input  wire                           free_valid,
    input  wire [  $clog2(CPL_DEPTH)-1:0] free_index,
    output wire                           issue,
    output wire [      `OLV_MTL_OP_W-1:0] issue_op,
    output wire [`OLV_MTL_WIRE_TAG_W-1:0] issue_tag,
    output wire                           retire,
    output wire [  $clog2(CPL_DEPTH)-1:0] retire_index,
    input  wire                           retire_live,
    input  wire                           retire_orphan,
    input  wire [      `OLV_MTL_OP_W-1:0] retire_op,
    input  wire [`OLV_MTL_WIRE_TAG_W-1:0] retire_tag,
    input  wire [                    1:0] retire_first_line,
    input  wire [                    1:0] retire_line_count,

    // local memory
    output wire                             m_mem_req_valid,
    input  wire                             m_mem_req_ready,
    output wire [        `OLV_MTL_OP_W-1:0] m_mem_req_op,
    output wire [`OLV_MTL_BLOCK_ADDR_W-1:0] m_mem_req_addr,
    output wire [   `OLV_MTL_NUM_LANES-1:0] m_mem_req_lines,
    output wire [      `OLV_MTL_MASK_W-1:0] m_mem_req_mask,
    output wire [      `OLV_MTL_DATA_W-1:0] m_mem_req_data,
    output wire [       `OLV_MTL_AMO_W-1:0] m_mem_req_amo_op,
    output wire                             m_mem_req_amo_size,
    output wire [    $clog2(CPL_DEPTH)-1:0] m_mem_req_tag,
    input  wire                             s_mem_rsp_valid,
    output wire                             s_mem_rsp_ready,
    input  wire [    $clog2(CPL_DEPTH)-1:0] s_mem_rsp_tag,
    input  wire                             s_mem_rsp_error,
    input  wire [      `OLV_MTL_DATA_W-1:0] s_mem_rsp_data,

    // response messages to the packer
    output wire                          msg_valid,
    input  wire                          msg_ready,
    output wire [   `OLV_MTL_SLOT_W-1:0] msg_header,
    output wire [`OLV_MTL_NUM_LANES-1:0] msg_lanes,
    output wire [   `OLV_MTL_DATA_W-1:0] msg_data,

    // events
    output wire ev_address_error,
    output wire ev_memory_error,
    output wire ev_completion
);

  localparam SLOT_W = `OLV_MTL_SLOT_W;
  localparam DATA_W = `OLV_MTL_DATA_W;
  localparam MASK_W = `OLV_MTL_MASK_W;
  localparam LANES = `OLV_MTL_NUM_LANES;
  localparam LINE_BYTES = MASK_W / LANES;
  localparam ADDR_W = `OLV_MTL_ADDR_W;
  localparam LINE_ADDR_W = `OLV_MTL_LINE_ADDR_W;
  localparam BLOCK_W = `OLV_MTL_BLOCK_ADDR_W;
  localparam MATCH_W = `OLV_MTL_MATCH_W;
  localparam OP_W = `OLV_MTL_OP_W;
  localparam TYPE_W = `OLV_MTL_TYPE_W;
  localparam TAG_W = `OLV_MTL_WIRE_TAG_W;
  localparam STATUS_W = `OLV_MTL_STATUS_W;
  localparam AMO_W = `OLV_MTL_AMO_W;

  // a >= b as a prefix tree over bit pairs. Synthesis builds the plain
  // compare as a ripple chain, too slow behind the receive unit's slot pick.
  localparam TREE_W = 64;

  function at_least;
    input [BLOCK_W-1:0] a;
    input [BLOCK_W-1:0] b;
    reg     [TREE_W-1:0] greater;
    reg     [TREE_W-1:0] equal;
    integer              span;
    integer              node;
    begin
      greater = {TREE_W{1'b0}};
      equal = {TREE_W{1'b1}};
      greater[BLOCK_W-1:0] = a & ~b;
      equal[BLOCK_W-1:0] = ~(a ^ b);
      for (span = 1; span < TREE_W; span = span * 2) begin
        for (node = 0; node + span < TREE_W; node = node + 2 * span) begin
          greater[node] = greater[node+span] | (equal[node+span] & greater[node]);
          equal[node]   = equal[node+span] & equal[node];
        end
      end
      at_least = greater[0] | equal[0];
    end
  endfunction

  function [LANES-1:0] line_run;
    input [1:0] first;
    input [1:0] count;
    begin
      line_run = (4'b1111 >> (2'd3 - count)) << first;
    end
  endfunction

  // head of the receive register
  wire [     TYPE_W-1:0] head_type;
  wire                   head_read;
  wire                   head_masked;
  wire                   head_atomic;
  wire [     ADDR_W-1:0] head_addr;
  wire [LINE_ADDR_W-1:0] head_line_addr;
  wire [    BLOCK_W-1:0] head_block;
  wire [            1:0] head_first;
  wire [            1:0] head_count;
  wire [      LANES-1:0] head_lines;
  wire [       OP_W-1:0] head_op;
  wire                   head_inside;

  assign head_type = req_header[`OLV_MTL_H_TYPE];
  assign head_read = (head_type == `OLV_MTL_T_READ);
  assign head_masked = (head_type == `OLV_MTL_T_WRITE_MASKED);
  assign head_atomic = (head_type == `OLV_MTL_T_ATOMIC);
  assign head_addr = req_header[`OLV_MTL_H_ADDR];
  assign head_line_addr = req_header[`OLV_MTL_H_LINE_ADDR];
  assign head_block = head_atomic ? head_addr[ADDR_W-1:8] : head_line_addr[LINE_ADDR_W-1:2];
  assign head_first = head_atomic ? head_addr[`OLV_MTL_LINE_SEL] : head_line_addr[1:0];
  assign head_count = head_atomic ? 2'd0 : req_header[`OLV_MTL_H_LINE_COUNT];
  assign head_lines = line_run(head_first, head_count);
  assign head_op = head_read ? `OLV_MTL_OP_READ : head_atomic ? `OLV_MTL_OP_ATOMIC : `OLV_MTL_OP_WRITE;
  assign head_inside = cfg_enable && at_least(
      head_block, cfg_aperture_base
  ) && at_least(
      cfg_aperture_limit, head_block
  );

  assign next_match = head_block[MATCH_W-1:0];
  assign next_lines = head_lines;
  assign next_write = !head_read;
  assign next_ordered = req_header[`OLV_MTL_H_ORDERED];

  // bytes the memory request touches
  reg     [MASK_W-1:0] line_bytes;
  reg     [MASK_W-1:0] atomic_bytes;
  reg     [MASK_W-1:0] head_bytes;
  integer              lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      line_bytes[lane*LINE_BYTES+:LINE_BYTES] = {LINE_BYTES{head_lines[lane]}};
    end
    atomic_bytes = {{(MASK_W - 8) {1'b0}}, {4{req_header[`OLV_MTL_H_AMO_SIZE]}}, 4'hF} << head_addr[7:0];
    if (head_atomic) begin
      head_bytes = atomic_bytes;
    end else if (head_masked) begin
      head_bytes = req_mask & line_bytes;
    end else begin
      head_bytes = line_bytes;
    end
  end

  // issue stage
  reg                stage_valid_reg;
  reg                stage_inside_reg;
  reg  [   OP_W-1:0] stage_op_reg;
  reg  [  TAG_W-1:0] stage_tag_reg;
  reg  [BLOCK_W-1:0] stage_block_reg;
  reg  [  LANES-1:0] stage_lines_reg;
  reg  [        1:0] stage_first_reg;
  reg  [        1:0] stage_count_reg;
  reg  [  AMO_W-1:0] stage_amo_op_reg;
  reg                stage_amo_size_reg;
  reg  [ MASK_W-1:0] stage_mask_reg;
  reg  [ DATA_W-1:0] stage_data_reg;
  reg                seen_reg;

  wire               answer_valid;
  wire               memory_valid;
  wire               answer_taken;
  wire               stage_leave;
  wire               stage_gated_clk;

  assign m_mem_req_valid = rst_n && stage_valid_reg && stage_inside_reg && stage_clear && free_valid && seen_reg;
  assign issue = m_mem_req_valid && m_mem_req_ready;
  // An answered request leaves the stage a cycle before the next head can
  // enter, because the answer's turn depends on the memory response tag,
  // which must stay off m_rx_ready and so off the replay layer's RAM address.
  assign stage_leave = issue || answer_taken;
  assign req_ready = !stage_valid_reg || issue;
  assign stage_load = req_valid && req_ready;

  // A flush drops a staged request unless it is already presented to the
  // memory, which may take it in any later cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 1'b0;
    end else if (stage_load) begin
      stage_valid_reg <= 1'b1;
    end else if (stage_leave) begin
      stage_valid_reg <= 1'b0;
    end else if (flush) begin
      stage_valid_reg <= m_mem_req_valid;
    end
  end

  always @(posedge clk) begin
    if (stage_load) begin
      stage_inside_reg   <= head_inside;
      stage_op_reg       <= head_op;
      stage_tag_reg      <= req_header[`OLV_MTL_H_TAG];
      stage_block_reg    <= head_block;
      stage_lines_reg    <= head_lines;
      stage_first_reg    <= head_first;
      stage_count_reg    <= head_count;
      stage_amo_op_reg   <= head_atomic ? req_header[`OLV_MTL_H_AMO_OP] : {AMO_W{1'b0}};
      stage_amo_size_reg <= head_atomic && req_header[`OLV_MTL_H_AMO_SIZE];
    end
  end

  // mask and data, on a gated clock and not reset
  olv_mtl_clock_gate u_stage_gate (
      .clk      (clk),
      .enable   (stage_load),
      .gated_clk(stage_gated_clk)
  );

  always @(posedge stage_gated_clk) begin
    stage_mask_reg <= head_bytes;
    stage_data_reg <= req_data;
  end

  assign m_mem_req_op = stage_op_reg;
  assign m_mem_req_addr = stage_block_reg;
  assign m_mem_req_lines = stage_lines_reg;
  assign m_mem_req_mask = stage_mask_reg;
  assign m_mem_req_data = stage_data_reg;
  assign m_mem_req_amo_op = stage_amo_op_reg;
  assign m_mem_req_amo_size = stage_amo_size_reg;
  assign m_mem_req_tag = free_index;
  assign issue_op = stage_op_reg;
  assign issue_tag = stage_tag_reg;

  // mem_idle seen since reset
  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reg <= 1'b0;
    end else if (mem_idle) begin
      seen_reg <= 1'b1;
    end
  end

  assign mem_ready = seen_reg;

  // Memory responses. Before mem_idle has been seen, for an orphan, for an
  // entry not at memory and in the cycle of a flush, the response is taken
  // and dropped at once.
  reg  answer_turn_reg;
  wire pick_answer;
  wire keep;

  assign keep = retire_live && !retire_orphan && seen_reg && !flush;
  assign memory_valid = s_mem_rsp_valid && keep;
  assign answer_valid = stage_valid_reg && !stage_inside_reg && !flush;
  assign pick_answer = answer_valid && (!memory_valid || answer_turn_reg);
  assign answer_taken = pick_answer && msg_ready;

  assign s_mem_rsp_ready = rst_n && (!keep || (!pick_answer && msg_ready));
  assign retire = s_mem_rsp_valid && s_mem_rsp_ready;
  assign retire_index = s_mem_rsp_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      answer_turn_reg <= 1'b0;
    end else if (msg_valid && msg_ready) begin
      answer_turn_reg <= !pick_answer;
    end
  end

  // response message
  wire [    OP_W-1:0] msg_op;
  wire [   TAG_W-1:0] msg_tag;
  wire [         1:0] msg_first;
  wire [         1:0] msg_count;
  wire [STATUS_W-1:0] msg_status;
  reg  [  SLOT_W-1:0] header;

  assign msg_op = pick_answer ? stage_op_reg : retire_op;
  assign msg_tag = pick_answer ? stage_tag_reg : retire_tag;
  assign msg_first = pick_answer ? stage_first_reg : retire_first_line;
  assign msg_count = pick_answer ? stage_count_reg : retire_line_count;
  assign msg_status = pick_answer ? `OLV_MTL_ST_ADDRESS_ERROR :
      s_mem_rsp_error ? `OLV_MTL_ST_MEMORY_ERROR : `OLV_MTL_ST_OK;

  always @(*) begin
    header = {SLOT_W{1'b0}};
    header[`OLV_MTL_H_TAG] = msg_tag;
    header[`OLV_MTL_H_STATUS] = msg_status;
    case (msg_op)
      `OLV_MTL_OP_READ: begin
        header[`OLV_MTL_H_TYPE] = `OLV_MTL_T_READ_DATA;
        header[`OLV_MTL_H_RSP_FIRST_LINE] = msg_first;
        header[`OLV_MTL_H_RSP_LINE_COUNT] = msg_count;
      end
      `OLV_MTL_OP_ATOMIC: begin
        header[`OLV_MTL_H_TYPE] = `OLV_MTL_T_ATOMIC_DONE;
        if (msg_status == `OLV_MTL_ST_OK) begin
          header[`OLV_MTL_H_OLD_VALUE] = s_mem_rsp_data[63:0];
        end
      end
      default: begin
        header[`OLV_MTL_H_TYPE] = `OLV_MTL_T_WRITE_DONE;
      end
    endcase
  end

  assign msg_valid = rst_n && (memory_valid || answer_valid);
  assign msg_header = header;
  assign msg_lanes = (msg_op == `OLV_MTL_OP_READ && msg_status == `OLV_MTL_ST_OK) ? line_run(
      msg_first, msg_count
  ) : {LANES{1'b0}};
  assign msg_data = s_mem_rsp_data;

  // events
  assign ev_completion = msg_valid && msg_ready;
  assign ev_address_error = ev_completion && pick_answer;
  assign ev_memory_error = ev_completion && !pick_answer && s_mem_rsp_error;

endmodule
