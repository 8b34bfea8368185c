// Olivares-MTL completer entry table

`include "olv_mtl_defs.vh"

// Every request at memory holds one entry with what its response needs and
// what later requests are compared against. The head of the receive register
// is compared with the entries a cycle before it can issue, and the result is
// loaded with it into a conflict vector whose bits drop out as responses are
// taken, so the issue decision only ORs that vector and reads the fence.

module olv_mtl_hazard #(
    parameter CPL_DEPTH = 64
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // head of the receive register, a cycle ahead
    input wire [  `OLV_MTL_MATCH_W-1:0] next_match,
    input wire [`OLV_MTL_NUM_LANES-1:0] next_lines,
    input wire                          next_write,
    input wire                          next_ordered,
    input wire                          stage_load,

    // issue
    output wire                           stage_clear,
    output wire                           free_valid,
    output wire [  $clog2(CPL_DEPTH)-1:0] free_index,
    input  wire                           issue,
    input  wire [      `OLV_MTL_OP_W-1:0] issue_op,
    input  wire [`OLV_MTL_WIRE_TAG_W-1:0] issue_tag,

    // memory responses
    input  wire                           retire,
    input  wire [  $clog2(CPL_DEPTH)-1:0] retire_index,
    output wire                           retire_live,
    output wire                           retire_orphan,
    output wire [      `OLV_MTL_OP_W-1:0] retire_op,
    output wire [`OLV_MTL_WIRE_TAG_W-1:0] retire_tag,
    output wire [                    1:0] retire_first_line,
    output wire [                    1:0] retire_line_count,

    output wire busy
);

  localparam CPL_W = $clog2(CPL_DEPTH);
  localparam MATCH_W = `OLV_MTL_MATCH_W;
  localparam LANES = `OLV_MTL_NUM_LANES;
  localparam OP_W = `OLV_MTL_OP_W;
  localparam TAG_W = `OLV_MTL_WIRE_TAG_W;

  // entries
  reg  [        CPL_DEPTH-1:0] live_reg;
  reg  [        CPL_DEPTH-1:0] live_next;
  reg  [        CPL_DEPTH-1:0] orphan_reg;
  reg  [        CPL_DEPTH-1:0] orphan_next;
  reg  [   CPL_DEPTH*OP_W-1:0] op_reg;
  reg  [  CPL_DEPTH*TAG_W-1:0] tag_reg;
  reg  [  CPL_DEPTH*LANES-1:0] lines_reg;
  reg  [CPL_DEPTH*MATCH_W-1:0] match_reg;

  // staged request
  reg  [          MATCH_W-1:0] staged_match_reg;
  reg  [            LANES-1:0] staged_lines_reg;
  reg                          staged_write_reg;
  reg                          staged_ordered_reg;
  reg                          staged_orphan_reg;
  reg  [        CPL_DEPTH-1:0] conflict_reg;
  reg  [        CPL_DEPTH-1:0] conflict_next;

  // fence: at most one ordered request is at memory, and then alone
  reg                          fence_reg;
  reg  [            CPL_W-1:0] fence_index_reg;

  // response lookup
  wire [        CPL_DEPTH-1:0] retire_hit;
  wire [            LANES-1:0] retire_lines;

  assign retire_hit = {{(CPL_DEPTH - 1) {1'b0}}, retire} << retire_index;
  assign retire_live = live_reg[retire_index];
  assign retire_orphan = orphan_reg[retire_index];
  assign retire_op = op_reg[retire_index*OP_W+:OP_W];
  assign retire_tag = tag_reg[retire_index*TAG_W+:TAG_W];
  assign retire_lines = lines_reg[retire_index*LANES+:LANES];

  // A READ's lines are one run, so its first line and count come back from
  // the line mask instead of being kept twice.
  assign retire_first_line = retire_lines[0] ? 2'd0 : retire_lines[1] ? 2'd1 : retire_lines[2] ? 2'd2 : 2'd3;
  assign retire_line_count = {1'b0, retire_lines[0]} + {1'b0, retire_lines[1]} +
      {1'b0, retire_lines[2]} + {1'b0, retire_lines[3]} - 2'd1;

  // Free list. The entry handed out is registered and moves only when it is
  // taken or when none was free, so the tag of a request presented to the
  // memory never changes under it. The next one is the lowest entry free
  // before this cycle's response other than the one handed out now. Only
  // when there is none does the entry freed in this cycle go next, through
  // a mux after the search, because the memory's response tag arrives too
  // late to go through the search itself.
  reg                     free_valid_reg;
  reg     [    CPL_W-1:0] free_index_reg;
  reg     [CPL_DEPTH-1:0] free_first;
  wire    [CPL_DEPTH-1:0] free_other;
  reg     [CPL_DEPTH-1:0] free_below;
  reg     [    CPL_W-1:0] free_other_index;
  wire                    freed_now;
  integer                 i;

  assign free_other = ~live_reg & ~free_first;
  assign freed_now  = retire && live_reg[retire_index];

  // lowest set bit by a prefix OR in log steps, then its number
  always @(*) begin
    free_below = free_other << 1;
    for (i = 1; i < CPL_DEPTH; i = i * 2) begin
      free_below = free_below | (free_below << i);
    end
    free_other_index = {CPL_W{1'b0}};
    for (i = 0; i < CPL_DEPTH; i = i + 1) begin
      if (free_other[i] && !free_below[i]) begin
        free_other_index = free_other_index | i[CPL_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_valid_reg <= 1'b1;
      free_index_reg <= {CPL_W{1'b0}};
    end else if (issue || !free_valid_reg) begin
      free_valid_reg <= |free_other || freed_now;
      free_index_reg <= (|free_other) ? free_other_index : retire_index;
    end
  end

  always @(*) begin
    free_first = {CPL_DEPTH{1'b0}};
    free_first[free_index_reg] = free_valid_reg;
  end

  assign free_valid = free_valid_reg;
  assign free_index = free_index_reg;

  // conflicts of the head
  reg  [CPL_DEPTH-1:0] head_hits;
  wire                 head_meets_stage;

  always @(*) begin
    for (i = 0; i < CPL_DEPTH; i = i + 1) begin
      head_hits[i] = live_reg[i] && (match_reg[i*MATCH_W+:MATCH_W] == next_match) &&
          (|(lines_reg[i*LANES+:LANES] & next_lines)) &&
          (next_write || (op_reg[i*OP_W+:OP_W] != `OLV_MTL_OP_READ));
    end
  end

  assign head_meets_stage = (staged_match_reg == next_match) && (|(staged_lines_reg & next_lines)) &&
      (next_write || staged_write_reg);

  // An entry whose response is taken in the load cycle is free in the next,
  // so its bit is left out or the stage would wait for it for ever.
  always @(*) begin
    if (stage_load) begin
      conflict_next = head_hits & ~retire_hit;
      if (issue && head_meets_stage) begin
        conflict_next = conflict_next | free_first;
      end
    end else begin
      conflict_next = conflict_reg & ~retire_hit;
    end
  end

  assign stage_clear = !(|conflict_reg) && !fence_reg && (!staged_ordered_reg || !(|live_reg));
  assign busy = |live_reg;

  // table
  wire [CPL_DEPTH-1:0] taken;

  assign taken = issue ? free_first : {CPL_DEPTH{1'b0}};

  always @(*) begin
    live_next   = (live_reg & ~retire_hit) | taken;
    orphan_next = orphan_reg | (flush ? live_reg : {CPL_DEPTH{1'b0}});
    for (i = 0; i < CPL_DEPTH; i = i + 1) begin
      if (taken[i]) begin
        orphan_next[i] = staged_orphan_reg || flush;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg     <= {CPL_DEPTH{1'b0}};
      orphan_reg   <= {CPL_DEPTH{1'b0}};
      conflict_reg <= {CPL_DEPTH{1'b0}};
    end else begin
      live_reg     <= live_next;
      orphan_reg   <= orphan_next;
      conflict_reg <= conflict_next;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < CPL_DEPTH; i = i + 1) begin
      if (taken[i]) begin
        op_reg[i*OP_W+:OP_W]          <= issue_op;
        tag_reg[i*TAG_W+:TAG_W]       <= issue_tag;
        lines_reg[i*LANES+:LANES]     <= staged_lines_reg;
        match_reg[i*MATCH_W+:MATCH_W] <= staged_match_reg;
      end
    end
  end

  // staged request
  always @(posedge clk) begin
    if (stage_load) begin
      staged_match_reg   <= next_match;
      staged_lines_reg   <= next_lines;
      staged_write_reg   <= next_write;
      staged_ordered_reg <= next_ordered;
    end
  end

  // A request presented on m_mem_req through a flush is still issued, as
  // an orphan.
  always @(posedge clk) begin
    if (!rst_n) begin
      staged_orphan_reg <= 1'b0;
    end else if (stage_load) begin
      staged_orphan_reg <= 1'b0;
    end else if (flush) begin
      staged_orphan_reg <= 1'b1;
    end
  end

  // fence
  always @(posedge clk) begin
    if (!rst_n) begin
      fence_reg <= 1'b0;
    end else if (issue && staged_ordered_reg) begin
      fence_reg <= 1'b1;
    end else if (retire && retire_live && retire_index == fence_index_reg) begin
      fence_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      fence_index_reg <= free_index;
    end
  end

endmodule
