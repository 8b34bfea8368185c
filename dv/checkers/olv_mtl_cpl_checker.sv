// Assertions on the Olivares-MTL completer

`include "olv_mtl_defs.vh"

module olv_mtl_cpl_checker #(
    parameter CPL_DEPTH = 64
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             flush,
    input logic                             mem_idle,
    input logic                             mem_ready,
    input logic                             req_valid,
    input logic                             req_ready,
    input logic [      `OLV_MTL_SLOT_W-1:0] req_header,
    input logic                             stage_load,
    input logic                             stage_clear,
    input logic                             free_valid,
    input logic [    $clog2(CPL_DEPTH)-1:0] free_index,
    input logic                             issue,
    input logic                             retire,
    input logic [    $clog2(CPL_DEPTH)-1:0] retire_index,
    input logic                             retire_live,
    input logic                             retire_orphan,
    input logic                             m_mem_req_valid,
    input logic                             m_mem_req_ready,
    input logic [        `OLV_MTL_OP_W-1:0] m_mem_req_op,
    input logic [`OLV_MTL_BLOCK_ADDR_W-1:0] m_mem_req_addr,
    input logic [   `OLV_MTL_NUM_LANES-1:0] m_mem_req_lines,
    input logic [      `OLV_MTL_MASK_W-1:0] m_mem_req_mask,
    input logic [      `OLV_MTL_DATA_W-1:0] m_mem_req_data,
    input logic [       `OLV_MTL_AMO_W-1:0] m_mem_req_amo_op,
    input logic                             m_mem_req_amo_size,
    input logic [    $clog2(CPL_DEPTH)-1:0] m_mem_req_tag,
    input logic                             s_mem_rsp_valid,
    input logic                             s_mem_rsp_ready,
    input logic [    $clog2(CPL_DEPTH)-1:0] s_mem_rsp_tag,
    input logic                             s_mem_rsp_error,
    input logic [      `OLV_MTL_DATA_W-1:0] s_mem_rsp_data,
    input logic                             msg_valid,
    input logic                             msg_ready,
    input logic [      `OLV_MTL_SLOT_W-1:0] msg_header,
    input logic [   `OLV_MTL_NUM_LANES-1:0] msg_lanes,
    input logic [      `OLV_MTL_DATA_W-1:0] msg_data,
    input logic                             ev_address_error,
    input logic                             ev_memory_error,
    input logic                             ev_completion,
    input logic                             stage_valid_reg,
    input logic                             stage_inside_reg
);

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

  // mem_idle seen since reset, kept apart from the design's own flag
  logic seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen <= 1'b0;
    end else if (mem_idle) begin
      seen <= 1'b1;
    end
  end

  // Assumptions on the environment. The receive unit holds its head and
  // shows nothing during a flush, and the memory holds its response and
  // answers only entries at memory.
  env_req_hold :
  assert property (req_valid && !req_ready && !flush |=> flush || (req_valid && $stable(
      req_header
  )));

  env_req_flush :
  assert property (flush |-> !req_valid);

  env_rsp_hold :
  assert property (s_mem_rsp_valid && !s_mem_rsp_ready |=> s_mem_rsp_valid && $stable(
      s_mem_rsp_tag
  ) && $stable(
      s_mem_rsp_error
  ) && $stable(
      s_mem_rsp_data
  ));

  env_rsp_at_memory :
  assert property (s_mem_rsp_valid && seen |-> retire_live);

  env_mem_idle :
  assert property (s_mem_rsp_valid |-> !mem_idle);

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !m_mem_req_valid && !s_mem_rsp_ready && !msg_valid);

  a_mem_ready :
  assert property (mem_ready == seen);

  // memory requests
  a_mem_req_hold :
  assert property (m_mem_req_valid && !m_mem_req_ready |=> m_mem_req_valid && $stable(
      m_mem_req_op
  ) && $stable(
      m_mem_req_addr
  ) && $stable(
      m_mem_req_lines
  ) && $stable(
      m_mem_req_mask
  ) && $stable(
      m_mem_req_data
  ) && $stable(
      m_mem_req_amo_op
  ) && $stable(
      m_mem_req_amo_size
  ) && $stable(
      m_mem_req_tag
  ));

  a_mem_req_seen :
  assert property (m_mem_req_valid |-> seen);

  a_mem_req_clear :
  assert property (m_mem_req_valid |-> stage_clear && free_valid && m_mem_req_tag == free_index);

  a_issue :
  assert property (issue == (m_mem_req_valid && m_mem_req_ready));

  a_mem_req_lines :
  assert property (m_mem_req_valid |-> m_mem_req_lines != '0);

  a_stage_load :
  assert property (stage_load == (req_valid && req_ready));

  a_address_error_stage :
  assert property (m_mem_req_valid |-> stage_valid_reg && stage_inside_reg);

  // memory responses
  a_retire :
  assert property (retire == (s_mem_rsp_valid && s_mem_rsp_ready) && (!retire || retire_index == s_mem_rsp_tag));

  a_drop_before_seen :
  assert property (s_mem_rsp_valid && !seen |-> s_mem_rsp_ready);

  a_drop_orphan :
  assert property (s_mem_rsp_valid && retire_live && retire_orphan |-> s_mem_rsp_ready);

  a_response_at_once :
  assert property (s_mem_rsp_valid && s_mem_rsp_ready && seen && retire_live && !retire_orphan && !flush |->
      msg_valid && msg_ready && ev_completion);

  // response messages
  a_completion :
  assert property (ev_completion == (msg_valid && msg_ready));

  a_event_one :
  assert property (!(ev_address_error && ev_memory_error));

  a_event_sent :
  assert property (ev_address_error || ev_memory_error |-> ev_completion);

  a_msg_status :
  assert property (msg_valid |-> msg_header[`OLV_MTL_H_STATUS] == `OLV_MTL_ST_OK ||
      msg_header[`OLV_MTL_H_STATUS] == `OLV_MTL_ST_ADDRESS_ERROR ||
      msg_header[`OLV_MTL_H_STATUS] == `OLV_MTL_ST_MEMORY_ERROR);

  a_msg_lanes_ok :
  assert property (msg_valid && msg_lanes != '0 |-> msg_header[`OLV_MTL_H_TYPE] == `OLV_MTL_T_READ_DATA &&
      msg_header[`OLV_MTL_H_STATUS] == `OLV_MTL_ST_OK);

  c_issue_in_flush :
  cover property (flush && issue);

  c_presented_across_flush :
  cover property (flush && m_mem_req_valid && !m_mem_req_ready);

  c_dropped_before_seen :
  cover property (s_mem_rsp_valid && s_mem_rsp_ready && !seen);

  c_orphan_dropped :
  cover property (s_mem_rsp_valid && retire_live && retire_orphan);

  c_both_messages :
  cover property (s_mem_rsp_valid && seen && retire_live && !retire_orphan && stage_valid_reg && !stage_inside_reg);

  c_memory_error :
  cover property (ev_memory_error);

  c_address_error :
  cover property (ev_address_error);

  c_full_stall :
  cover property (stage_valid_reg && stage_inside_reg && !free_valid);

endmodule

bind olv_mtl_cpl olv_mtl_cpl_checker #(
    .CPL_DEPTH(CPL_DEPTH)
) u_cpl_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .flush             (flush),
    .mem_idle          (mem_idle),
    .mem_ready         (mem_ready),
    .req_valid         (req_valid),
    .req_ready         (req_ready),
    .req_header        (req_header),
    .stage_load        (stage_load),
    .stage_clear       (stage_clear),
    .free_valid        (free_valid),
    .free_index        (free_index),
    .issue             (issue),
    .retire            (retire),
    .retire_index      (retire_index),
    .retire_live       (retire_live),
    .retire_orphan     (retire_orphan),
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
    .ev_completion     (ev_completion),
    .stage_valid_reg   (stage_valid_reg),
    .stage_inside_reg  (stage_inside_reg)
);
