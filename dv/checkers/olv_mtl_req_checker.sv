// Assertions on the requester: handshakes, tag states and the response register

`include "olv_mtl_defs.vh"

module olv_mtl_req_checker #(
    parameter NUM_TAGS = 256,
    parameter ID_W     = 10
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          s_req_valid,
    input logic                          s_req_ready,
    input logic [     `OLV_MTL_OP_W-1:0] s_req_op,
    input logic [              ID_W-1:0] s_req_id,
    input logic [   `OLV_MTL_ADDR_W-1:0] s_req_addr,
    input logic [                   2:0] s_req_lines,
    input logic                          s_req_ordered,
    input logic [   `OLV_MTL_MASK_W-1:0] s_req_mask,
    input logic [   `OLV_MTL_DATA_W-1:0] s_req_data,
    input logic [    `OLV_MTL_AMO_W-1:0] s_req_amo_op,
    input logic                          s_req_amo_size,
    input logic                          m_rsp_valid,
    input logic                          m_rsp_ready,
    input logic [              ID_W-1:0] m_rsp_id,
    input logic [ `OLV_MTL_STATUS_W-1:0] m_rsp_status,
    input logic [   `OLV_MTL_DATA_W-1:0] m_rsp_data,
    input logic                          tl_up,
    input logic                          tl_flushed,
    input logic                          cfg_enable,
    input logic                          msg_valid,
    input logic                          msg_ready,
    input logic [   `OLV_MTL_SLOT_W-1:0] msg_header,
    input logic [`OLV_MTL_NUM_LANES-1:0] msg_lanes,
    input logic                          msg_masked,
    input logic                          rsp_valid,
    input logic                          rsp_ready,
    input logic                          rsp_room,
    input logic [   `OLV_MTL_SLOT_W-1:0] rsp_header,
    input logic                          busy,
    input logic                          ev_bad_request,
    input logic                          ev_link_down,
    input logic                          ev_timeout,
    input logic                          ev_late,
    input logic                          ev_bad_response,
    input logic                          ev_request,
    input logic                          ev_response,
    input logic [          NUM_TAGS-1:0] outstanding_reg,
    input logic [          NUM_TAGS-1:0] quarantined_reg,
    input logic [          NUM_TAGS-1:0] timeout_mark_reg,
    input logic [          NUM_TAGS-1:0] reset_mark_reg,
    input logic                          timeout_any_reg,
    input logic                          reset_any_reg,
    input logic [          NUM_TAGS-1:0] free_tags,
    input logic [  $clog2(NUM_TAGS)-1:0] alloc_tag,
    input logic                          accept_send,
    input logic                          accept_answer,
    input logic                          answer_here,
    input logic [ `OLV_MTL_STATUS_W-1:0] answer_status,
    input logic                          wait_expired,
    input logic                          answer_valid,
    input logic                          link_wait,
    input logic                          local_wait,
    input logic                          load_link,
    input logic                          load_local,
    input logic                          load_tag,
    input logic                          load_bypass,
    input logic                          reset_any,
    input logic [          NUM_TAGS-1:0] local_one_hot,
    input logic [          NUM_TAGS-1:0] rsp_one_hot,
    input logic                          rsp_deliverable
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

  // properties that look one cycle back hold from the second cycle out of reset
  logic settled;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  logic [NUM_TAGS-1:0] below_alloc;
  logic                rsp_fire;
  logic                msg_fire;

  assign below_alloc = (NUM_TAGS'(1) << alloc_tag) - NUM_TAGS'(1);
  assign rsp_fire = rsp_valid && rsp_ready;
  assign msg_fire = msg_valid && msg_ready;

  // Loads that a class made in a row while the other class waited
  logic [1:0] link_run;
  logic [1:0] local_run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_run  <= '0;
      local_run <= '0;
    end else begin
      if (load_link) begin
        link_run  <= local_wait ? link_run + 2'd1 : 2'd0;
        local_run <= 2'd0;
      end else if (load_local || load_bypass) begin
        local_run <= link_wait ? local_run + 2'd1 : 2'd0;
        link_run  <= 2'd0;
      end
    end
  end

  // verilog_format: off

  // handshakes
  a_req_stable :
  assert property (s_req_valid && !s_req_ready |=> s_req_valid && $stable(s_req_op) &&
      $stable(s_req_id) && $stable(s_req_addr) && $stable(s_req_lines) && $stable(s_req_ordered) &&
      $stable(s_req_mask) && $stable(s_req_data) && $stable(s_req_amo_op) &&
      $stable(s_req_amo_size));

  a_rsp_hold :
  assert property (m_rsp_valid && !m_rsp_ready |=> m_rsp_valid && $stable(m_rsp_id) &&
      $stable(m_rsp_status) && $stable(m_rsp_data));

  // A waiting message falls only when the link goes down, requests are
  // disabled, the wait times out or the layer flushes. Its tag may move to a
  // lower tag freed meanwhile, so the tag field is left out.
  a_msg_hold :
  assert property (msg_valid && !msg_ready |=> (msg_valid &&
      $stable(msg_header[`OLV_MTL_SLOT_W-1:15]) && $stable(msg_header[`OLV_MTL_H_TYPE]) &&
      $stable(msg_lanes) && $stable(msg_masked)) ||
      !tl_up || !cfg_enable || tl_flushed || wait_expired);

  a_msg_from_req :
  assert property (msg_valid |-> s_req_valid && !answer_here && tl_up && cfg_enable && !tl_flushed);

  a_send_fire :
  assert property (accept_send == msg_fire);

  a_answer_no_msg :
  assert property (accept_answer |-> !msg_valid);

  a_rsp_flush :
  assert property (tl_flushed |-> !rsp_ready);

  // the receive unit's m_rx_ready counts on room meaning ready
  assert property (rsp_valid && rsp_room |-> rsp_ready);

  // the receive unit drops a response whose tag is NUM_TAGS or more
  a_rsp_tag_range :
  assert property (rsp_valid |-> int'(rsp_header[`OLV_MTL_H_TAG]) < NUM_TAGS);

  a_rsp_deliver :
  assert property (rsp_fire && rsp_deliverable |-> load_link);

  // tag states
  a_one_state :
  assert property ((outstanding_reg & quarantined_reg) == '0);

  a_reset_mark :
  assert property ((reset_mark_reg & ~outstanding_reg) == '0);

  a_timeout_mark :
  assert property ((timeout_mark_reg & ~outstanding_reg) == '0);

  a_one_mark :
  assert property ((timeout_mark_reg & reset_mark_reg) == '0);

  // the registered flags stand in for the OR of each mark set
  a_timeout_any :
  assert property (timeout_any_reg == (timeout_mark_reg != '0));

  a_reset_any :
  assert property (reset_any_reg == (reset_mark_reg != '0));

  a_free_tags :
  assert property (free_tags == ~(outstanding_reg | quarantined_reg));

  a_alloc_lowest :
  assert property (accept_send |-> free_tags[alloc_tag] && (free_tags & below_alloc) == '0);

  a_alloc_taken :
  assert property (accept_send |=> outstanding_reg[$past(alloc_tag)]);

  a_flush_frees :
  assert property (tl_flushed |=> quarantined_reg == '0 && timeout_mark_reg == '0);

  a_flush_marks :
  assert property (tl_flushed |=> reset_mark_reg == ($past(outstanding_reg) &
      ~($past(local_one_hot) & {NUM_TAGS{$past(load_tag)}})));

  a_busy :
  assert property (busy == ((outstanding_reg | quarantined_reg) != '0));

  // response register
  a_status_code :
  assert property (m_rsp_valid |-> m_rsp_status <= `OLV_MTL_ST_MEMORY_ERROR);

  a_one_load :
  assert property ($onehot0({load_link, load_local, load_bypass}));

  a_load_when_free :
  assert property (load_link || load_local || load_bypass |-> !m_rsp_valid || m_rsp_ready);

  a_link_status :
  assert property (load_link |=> m_rsp_status inside {`OLV_MTL_ST_OK, `OLV_MTL_ST_ADDRESS_ERROR,
      `OLV_MTL_ST_MEMORY_ERROR});

  a_local_status :
  assert property (load_local || load_bypass |=> m_rsp_status inside {`OLV_MTL_ST_BAD_REQUEST,
      `OLV_MTL_ST_LINK_DOWN, `OLV_MTL_ST_TIMEOUT, `OLV_MTL_ST_LINK_RESET});

  a_reset_first :
  assert property (load_tag && reset_any |=> m_rsp_status == `OLV_MTL_ST_LINK_RESET);

  a_reset_frees :
  assert property (load_tag && reset_any |=> (outstanding_reg & $past(local_one_hot)) == '0);

  a_timeout_quarantines :
  assert property (load_tag && !reset_any && !tl_flushed |=>
      (quarantined_reg & $past(local_one_hot)) != '0);

  a_turns :
  assert property (link_run < 2'd2 && local_run < 2'd2);

  a_bypass_alone :
  assert property (load_bypass |-> !link_wait && !local_wait && accept_answer);

  // an empty answer slot holds ST_OK, so no answer may carry it
  a_answer_status :
  assert property (answer_here |-> answer_status != `OLV_MTL_ST_OK);

  a_answer_room :
  assert property (accept_answer && !load_bypass |-> !answer_valid || (load_local && !load_tag));

  // events
  a_ev_bad_request :
  assert property (settled |-> ev_bad_request == $past(accept_answer &&
      answer_status == `OLV_MTL_ST_BAD_REQUEST));

  a_ev_link_down :
  assert property (settled |-> ev_link_down == $past(accept_answer &&
      answer_status == `OLV_MTL_ST_LINK_DOWN));

  a_ev_request :
  assert property (settled |-> ev_request == $past(accept_send));

  a_ev_response :
  assert property (settled |-> ev_response == $past(load_link));

  a_ev_late :
  assert property (settled |-> ev_late == $past(rsp_fire && (quarantined_reg & rsp_one_hot) != '0));

  a_ev_bad_response :
  assert property (settled |-> ev_bad_response == $past(rsp_fire && !rsp_deliverable &&
      (quarantined_reg & rsp_one_hot) == '0));

  a_ev_timeout :
  assert property (settled |-> ev_timeout == ($past(load_local || load_bypass) &&
      m_rsp_status == `OLV_MTL_ST_TIMEOUT));

  // coverage
  c_tags_exhausted :
  cover property (s_req_valid && !answer_here && free_tags == '0);

  c_wait_timeout :
  cover property (accept_answer && answer_status == `OLV_MTL_ST_TIMEOUT);

  c_timeout_taken :
  cover property (load_tag && !reset_any);

  c_timeout_race :
  cover property (load_tag && !reset_any && link_wait &&
      (local_one_hot & rsp_one_hot) != '0);

  c_late :
  cover property (ev_late);

  c_bad_response :
  cover property (ev_bad_response);

  c_flush_outstanding :
  cover property (tl_flushed && outstanding_reg != '0);

  c_flush_quarantined :
  cover property (tl_flushed && quarantined_reg != '0);

  c_flush_timeout_taken :
  cover property (tl_flushed && load_tag && !reset_any);

  c_link_reset :
  cover property (load_tag && reset_any);

  c_both_classes :
  cover property (link_wait && local_wait && (!m_rsp_valid || m_rsp_ready));

  c_answer_waits :
  cover property (s_req_valid && answer_here && answer_valid && !s_req_ready);

  c_bypass :
  cover property (load_bypass);

  c_msg_wait :
  cover property (msg_valid && !msg_ready);

  // verilog_format: on

endmodule

bind olv_mtl_req olv_mtl_req_checker #(
    .NUM_TAGS(NUM_TAGS),
    .ID_W    (ID_W)
) u_olv_mtl_req_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_req_valid     (s_req_valid),
    .s_req_ready     (s_req_ready),
    .s_req_op        (s_req_op),
    .s_req_id        (s_req_id),
    .s_req_addr      (s_req_addr),
    .s_req_lines     (s_req_lines),
    .s_req_ordered   (s_req_ordered),
    .s_req_mask      (s_req_mask),
    .s_req_data      (s_req_data),
    .s_req_amo_op    (s_req_amo_op),
    .s_req_amo_size  (s_req_amo_size),
    .m_rsp_valid     (m_rsp_valid),
    .m_rsp_ready     (m_rsp_ready),
    .m_rsp_id        (m_rsp_id),
    .m_rsp_status    (m_rsp_status),
    .m_rsp_data      (m_rsp_data),
    .tl_up           (tl_up),
    .tl_flushed      (tl_flushed),
    .cfg_enable      (cfg_enable),
    .msg_valid       (msg_valid),
    .msg_ready       (msg_ready),
    .msg_header      (msg_header),
    .msg_lanes       (msg_lanes),
    .msg_masked      (msg_masked),
    .rsp_valid       (rsp_valid),
    .rsp_ready       (rsp_ready),
    .rsp_room        (rsp_room),
    .rsp_header      (rsp_header),
    .busy            (busy),
    .ev_bad_request  (ev_bad_request),
    .ev_link_down    (ev_link_down),
    .ev_timeout      (ev_timeout),
    .ev_late         (ev_late),
    .ev_bad_response (ev_bad_response),
    .ev_request      (ev_request),
    .ev_response     (ev_response),
    .outstanding_reg (outstanding_reg),
    .quarantined_reg (quarantined_reg),
    .timeout_mark_reg(timeout_mark_reg),
    .reset_mark_reg  (reset_mark_reg),
    .timeout_any_reg (timeout_any_reg),
    .reset_any_reg   (reset_any_reg),
    .free_tags       (free_tags),
    .alloc_tag       (alloc_tag),
    .accept_send     (accept_send),
    .accept_answer   (accept_answer),
    .answer_here     (answer_here),
    .answer_status   (answer_status),
    .wait_expired    (wait_expired),
    .answer_valid    (answer_valid),
    .link_wait       (link_wait),
    .local_wait      (local_wait),
    .load_link       (load_link),
    .load_local      (load_local),
    .load_tag        (load_tag),
    .load_bypass     (load_bypass),
    .reset_any       (reset_any),
    .local_one_hot   (local_one_hot),
    .rsp_one_hot     (rsp_one_hot),
    .rsp_deliverable (rsp_deliverable)
);
