// Completer and its hazard table, wired as in the top

`include "olv_mtl_defs.vh"

module olv_mtl_cpl_tb #(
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
    output wire                             busy,

    // requests from the receive unit
    input  wire                       req_valid,
    output wire                       req_ready,
    input  wire [`OLV_MTL_SLOT_W-1:0] req_header,
    input  wire [`OLV_MTL_DATA_W-1:0] req_data,
    input  wire [`OLV_MTL_MASK_W-1:0] req_mask,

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

  localparam CPL_W = $clog2(CPL_DEPTH);
  localparam LANES = `OLV_MTL_NUM_LANES;

  wire [   `OLV_MTL_MATCH_W-1:0] next_match;
  wire [              LANES-1:0] next_lines;
  wire                           next_write;
  wire                           next_ordered;
  wire                           stage_load;
  wire                           stage_clear;
  wire                           free_valid;
  wire [              CPL_W-1:0] free_index;
  wire                           issue;
  wire [      `OLV_MTL_OP_W-1:0] issue_op;
  wire [`OLV_MTL_WIRE_TAG_W-1:0] issue_tag;
  wire                           retire;
  wire [              CPL_W-1:0] retire_index;
  wire                           retire_live;
  wire                           retire_orphan;
  wire [      `OLV_MTL_OP_W-1:0] retire_op;
  wire [`OLV_MTL_WIRE_TAG_W-1:0] retire_tag;
  wire [                    1:0] retire_first_line;
  wire [                    1:0] retire_line_count;

  olv_mtl_hazard #(
      .CPL_DEPTH(CPL_DEPTH)
  ) u_hazard (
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
      .busy             (busy)
  );

  olv_mtl_cpl #(
      .CPL_DEPTH(CPL_DEPTH)
  ) u_cpl (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .cfg_enable        (cfg_enable),
      .cfg_aperture_base (cfg_aperture_base),
      .cfg_aperture_limit(cfg_aperture_limit),
      .mem_idle          (mem_idle),
      .mem_ready         (mem_ready),
      .req_valid         (req_valid),
      .req_ready         (req_ready),
      .req_header        (req_header),
      .req_data          (req_data),
      .req_mask          (req_mask),
      .next_match        (next_match),
      .next_lines        (next_lines),
      .next_write        (next_write),
      .next_ordered      (next_ordered),
      .stage_load        (stage_load),
      .stage_clear       (stage_clear),
      .free_valid        (free_valid),
      .free_index        (free_index),
      .issue             (issue),
      .issue_op          (issue_op),
      .issue_tag         (issue_tag),
      .retire            (retire),
      .retire_index      (retire_index),
      .retire_live       (retire_live),
      .retire_orphan     (retire_orphan),
      .retire_op         (retire_op),
      .retire_tag        (retire_tag),
      .retire_first_line (retire_first_line),
      .retire_line_count (retire_line_count),
      .m_mem_req_valid   (m_mem_req_valid),
      .m_mem_req_ready   (m_mem_req_ready),
      .m_mem_req_op      (m_mem_req_op),
      .m_mem_req_addr    (m_mem_req_addr),
      .m_mem_req_lines   (m_mem_req_lines),
      .m_mem_req_mask    (m_mem_req_mask),
      .m_mem_req_data    (m_mem_req_data),
      .m_mem_req_amo_op  (m_mem_req_amo_op),
      .m_mem_req_amo_size(m_mem_req_amo_size),
      .m_mem_req_tag     (m_mem_req_tag),
      .s_mem_rsp_valid   (s_mem_rsp_valid),
      .s_mem_rsp_ready   (s_mem_rsp_ready),
      .s_mem_rsp_tag     (s_mem_rsp_tag),
      .s_mem_rsp_error   (s_mem_rsp_error),
      .s_mem_rsp_data    (s_mem_rsp_data),
      .msg_valid         (msg_valid),
      .msg_ready         (msg_ready),
      .msg_header        (msg_header),
      .msg_lanes         (msg_lanes),
      .msg_data          (msg_data),
      .ev_address_error  (ev_address_error),
      .ev_memory_error   (ev_memory_error),
      .ev_completion     (ev_completion)
  );

endmodule
