// Assertions on the Olivares-MTL completer's hazard table

`include "olv_mtl_defs.vh"

module olv_mtl_hazard_checker #(
    parameter CPL_DEPTH = 64
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           flush,
    input logic [   `OLV_MTL_MATCH_W-1:0] next_match,
    input logic [ `OLV_MTL_NUM_LANES-1:0] next_lines,
    input logic                           next_write,
    input logic                           next_ordered,
    input logic                           stage_load,
    input logic                           stage_clear,
    input logic                           free_valid,
    input logic [  $clog2(CPL_DEPTH)-1:0] free_index,
    input logic                           issue,
    input logic [      `OLV_MTL_OP_W-1:0] issue_op,
    input logic [`OLV_MTL_WIRE_TAG_W-1:0] issue_tag,
    input logic                           retire,
    input logic [  $clog2(CPL_DEPTH)-1:0] retire_index,
    input logic                           retire_live,
    input logic                           retire_orphan,
    input logic [      `OLV_MTL_OP_W-1:0] retire_op,
    input logic [`OLV_MTL_WIRE_TAG_W-1:0] retire_tag,
    input logic [                    1:0] retire_first_line,
    input logic [                    1:0] retire_line_count,
    input logic                           busy,
    input logic [          CPL_DEPTH-1:0] live_reg,
    input logic [          CPL_DEPTH-1:0] conflict_reg
);

  localparam int MATCH_W = `OLV_MTL_MATCH_W;
  localparam int LANES = `OLV_MTL_NUM_LANES;

  default clocking @(posedge clk);
  endclocking

  // Flops start with random values in simulation, so the checks wait for the
  // first clock edge in reset. The flag has a declared initial value.
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  default disable iff (!rst_n || !reset_seen);

  // Our own copy of the table, kept from the handshakes alone
  logic [CPL_DEPTH-1:0] live;
  logic [CPL_DEPTH-1:0] orphan;
  logic [CPL_DEPTH-1:0] write;
  logic [CPL_DEPTH-1:0] ordered;
  logic [MATCH_W-1:0] match[CPL_DEPTH];
  logic [LANES-1:0] lines[CPL_DEPTH];
  logic [`OLV_MTL_OP_W-1:0] op[CPL_DEPTH];
  logic [`OLV_MTL_WIRE_TAG_W-1:0] tag[CPL_DEPTH];

  // the staged request, as loaded
  logic [MATCH_W-1:0] staged_match;
  logic [LANES-1:0] staged_lines;
  logic staged_write;
  logic staged_ordered;
  logic staged_orphan;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live <= '0;
      orphan <= '0;
      staged_orphan <= 1'b0;
    end else begin
      if (retire && live[retire_index]) begin
        live[retire_index] <= 1'b0;
      end
      if (issue) begin
        live[free_index] <= 1'b1;
        orphan[free_index] <= staged_orphan || flush;
        write[free_index] <= staged_write;
        ordered[free_index] <= staged_ordered;
        match[free_index] <= staged_match;
        lines[free_index] <= staged_lines;
        op[free_index] <= issue_op;
        tag[free_index] <= issue_tag;
      end
      if (flush) begin
        for (int i = 0; i < CPL_DEPTH; i++) begin
          if (live[i] && !(retire && retire_index == i)) begin
            orphan[i] <= 1'b1;
          end
        end
      end
      if (stage_load) begin
        staged_orphan <= 1'b0;
      end else if (flush) begin
        staged_orphan <= 1'b1;
      end
    end
    if (stage_load) begin
      staged_match   <= next_match;
      staged_lines   <= next_lines;
      staged_write   <= next_write;
      staged_ordered <= next_ordered;
    end
  end

  // counts and pairs
  int                   at_memory;
  int                   ordered_at_memory;
  logic                 pair_conflict;
  logic                 staged_blocked;
  logic [CPL_DEPTH-1:0] next_hits;

  function automatic logic clash(input logic [MATCH_W-1:0] match_a, input logic [LANES-1:0] lines_a,
                                 input logic write_a, input logic [MATCH_W-1:0] match_b,
                                 input logic [LANES-1:0] lines_b, input logic write_b);
    return match_a == match_b && (lines_a & lines_b) != '0 && (write_a || write_b);
  endfunction

  always_comb begin
    at_memory = 0;
    ordered_at_memory = 0;
    pair_conflict = 1'b0;
    staged_blocked = 1'b0;
    for (int i = 0; i < CPL_DEPTH; i++) begin
      next_hits[i] = live[i] &&
          clash(match[i], lines[i], write[i], next_match, next_lines, next_write);
      if (live[i]) begin
        at_memory++;
        if (ordered[i]) begin
          ordered_at_memory++;
        end
        if (clash(match[i], lines[i], write[i], staged_match, staged_lines, staged_write)) begin
          staged_blocked = 1'b1;
        end
        for (int j = i + 1; j < CPL_DEPTH; j++) begin
          if (live[j] && clash(match[i], lines[i], write[i], match[j], lines[j], write[j])) begin
            pair_conflict = 1'b1;
          end
        end
      end
    end
  end

  // table against our copy
  a_live :
  assert property (live_reg == live);

  a_busy :
  assert property (busy == (at_memory != 0));

  a_free_valid :
  assert property (free_valid == (at_memory != CPL_DEPTH));

  a_free_index :
  assert property (free_valid |-> !live[free_index]);

  a_conflict_bits_live :
  assert property ((conflict_reg & ~live) == '0);

  // the rules at memory
  a_no_double_allocation :
  assert property (issue |-> free_valid && !live[free_index]);

  a_issue_clear :
  assert property (issue |-> stage_clear);

  a_issue_no_conflict :
  assert property (issue |-> !staged_blocked);

  a_issue_fence :
  assert property (issue |-> ordered_at_memory == 0 && (!staged_ordered || at_memory == 0));

  a_no_conflicting_pair :
  assert property (!pair_conflict);

  a_ordered_alone :
  assert property (ordered_at_memory != 0 |-> at_memory == 1);

  // what the response needs
  a_retire_live :
  assert property (retire |-> retire_live == live[retire_index]);

  a_retire_fields :
  assert property (retire && retire_live |-> retire_orphan == orphan[retire_index] &&
      retire_op == op[retire_index] && retire_tag == tag[retire_index]);

  logic [LANES-1:0] retire_lines;

  assign retire_lines = LANES'((4'b1111 >> (2'd3 - retire_line_count)) << retire_first_line);

  a_retire_lines :
  assert property (retire && retire_live && op[retire_index] == `OLV_MTL_OP_READ |->
      retire_lines == lines[retire_index]);

  c_table_full :
  cover property (at_memory == CPL_DEPTH);

  c_head_meets_issue :
  cover property (stage_load && issue && clash(
      staged_match, staged_lines, staged_write, next_match, next_lines, next_write
  ));

  c_head_meets_retire :
  cover property (stage_load && retire && retire_live && next_hits[retire_index]);

  c_reuse_next_cycle :
  cover property (retire && retire_live ##1 issue && free_index == $past(retire_index));

  c_ordered_at_memory :
  cover property (ordered_at_memory != 0);

  c_orphan_retired :
  cover property (retire && retire_live && retire_orphan);

  c_flush_presented :
  cover property (flush && issue);

endmodule

bind olv_mtl_hazard olv_mtl_hazard_checker #(
    .CPL_DEPTH(CPL_DEPTH)
) u_hazard_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .flush            (flush),
    .next_match       (next_match),
    .next_lines       (next_lines),
    .next_write       (next_write),
    .next_ordered     (next_ordered),
    .stage_load       (stage_load),
    .stage_clear      (stage_clear),
    .free_valid       (free_valid),
    .free_index       (free_index),
    .issue            (issue),
    .issue_op         (issue_op),
    .issue_tag        (issue_tag),
    .retire           (retire),
    .retire_index     (retire_index),
    .retire_live      (retire_live),
    .retire_orphan    (retire_orphan),
    .retire_op        (retire_op),
    .retire_tag       (retire_tag),
    .retire_first_line(retire_first_line),
    .retire_line_count(retire_line_count),
    .busy             (busy),
    .live_reg         (live_reg),
    .conflict_reg     (conflict_reg)
);
