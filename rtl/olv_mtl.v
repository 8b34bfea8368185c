// Olivares-MTL memory-semantic transaction layer, one port

`include "olv_mtl_defs.vh"

module olv_mtl #(
    parameter NUM_TAGS  = 256,
    parameter ID_W      = 10,
    parameter CPL_DEPTH = 64
) (
    input wire clk,
    input wire rst_n,

    // local requests
    input  wire                       s_req_valid,
    output wire                       s_req_ready,
    input  wire [  `OLV_MTL_OP_W-1:0] s_req_op,
    input  wire [           ID_W-1:0] s_req_id,
    input  wire [`OLV_MTL_ADDR_W-1:0] s_req_addr,
    input  wire [                2:0] s_req_lines,
    input  wire                       s_req_ordered,
    input  wire [`OLV_MTL_MASK_W-1:0] s_req_mask,
    input  wire [`OLV_MTL_DATA_W-1:0] s_req_data,
    input  wire [ `OLV_MTL_AMO_W-1:0] s_req_amo_op,
    input  wire                       s_req_amo_size,

    // local responses
    output wire                         m_rsp_valid,
    input  wire                         m_rsp_ready,
    output wire [             ID_W-1:0] m_rsp_id,
    output wire [`OLV_MTL_STATUS_W-1:0] m_rsp_status,
    output wire [  `OLV_MTL_DATA_W-1:0] m_rsp_data,

    // local memory, requests of the completer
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

    // local memory, responses
    input  wire                         s_mem_rsp_valid,
    output wire                         s_mem_rsp_ready,
    input  wire [$clog2(CPL_DEPTH)-1:0] s_mem_rsp_tag,
    input  wire                         s_mem_rsp_error,
    input  wire [  `OLV_MTL_DATA_W-1:0] s_mem_rsp_data,
    input  wire                         mem_idle,

    // Olivares-RPL, transmit
    output wire                          s_tx_valid,
    input  wire                          s_tx_ready,
    output wire [     `OLV_MTL_VC_W-1:0] s_tx_vc,
    output wire [`OLV_MTL_PAYLOAD_W-1:0] s_tx_data,
    input  wire [   `OLV_MTL_NUM_VC-1:0] tx_credit,
    input  wire [   `OLV_MTL_NUM_VC-1:0] tx_credit_two,

    // Olivares-RPL, receive
    input  wire                          m_rx_valid,
    output wire [   `OLV_MTL_NUM_VC-1:0] m_rx_ready,
    input  wire [     `OLV_MTL_VC_W-1:0] m_rx_vc,
    input  wire [`OLV_MTL_PAYLOAD_W-1:0] m_rx_data,
    input  wire                          tl_up,
    input  wire                          tl_flushed,

    // APB3 registers
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    output wire        irq
);

  localparam CPL_W = $clog2(CPL_DEPTH);
  localparam SLOT_W = `OLV_MTL_SLOT_W;
  localparam DATA_W = `OLV_MTL_DATA_W;
  localparam MASK_W = `OLV_MTL_MASK_W;
  localparam LANES = `OLV_MTL_NUM_LANES;

  // configuration and status
  wire                             cfg_req_enable;
  wire                             cfg_cpl_enable;
  wire [`OLV_MTL_BLOCK_ADDR_W-1:0] cfg_aperture_base;
  wire [`OLV_MTL_BLOCK_ADDR_W-1:0] cfg_aperture_limit;
  wire [      `OLV_MTL_TICK_W-1:0] cfg_tick;
  wire [     `OLV_MTL_LIMIT_W-1:0] cfg_limit;
  wire [ `OLV_MTL_PACK_WAIT_W-1:0] cfg_pack_wait;
  wire                             req_busy;
  wire                             cpl_busy;
  wire                             cpl_mem_ready;
  wire [     `OLV_MTL_NUM_CNT-1:0] events;
  wire [      `OLV_MTL_NUM_VC-1:0] malformed;

  // requester to packer, VC 0
  wire                             req_msg_valid;
  wire                             req_msg_ready;
  wire [               SLOT_W-1:0] req_msg_header;
  wire [                LANES-1:0] req_msg_lanes;
  wire                             req_msg_masked;
  wire [               MASK_W-1:0] req_msg_mask;
  wire [               DATA_W-1:0] req_msg_data;

  // completer to packer, VC 1
  wire                             cpl_msg_valid;
  wire                             cpl_msg_ready;
  wire [               SLOT_W-1:0] cpl_msg_header;
  wire [                LANES-1:0] cpl_msg_lanes;
  wire [               DATA_W-1:0] cpl_msg_data;

  // receive to completer, VC 0
  wire                             rx_req_valid;
  wire                             rx_req_ready;
  wire [               SLOT_W-1:0] rx_req_header;
  wire [               DATA_W-1:0] rx_req_data;
  wire [               MASK_W-1:0] rx_req_mask;

  // receive to requester, VC 1
  wire                             rx_rsp_valid;
  wire                             rx_rsp_ready;
  wire                             rx_rsp_room;
  wire [               SLOT_W-1:0] rx_rsp_header;
  wire [               DATA_W-1:0] rx_rsp_data;

  // completer and hazard table
  wire [     `OLV_MTL_MATCH_W-1:0] next_match;
  wire [                LANES-1:0] next_lines;
  wire                             next_write;
  wire                             next_ordered;
  wire                             stage_load;
  wire                             stage_clear;
  wire                             free_valid;
  wire [                CPL_W-1:0] free_index;
  wire                             issue;
  wire [        `OLV_MTL_OP_W-1:0] issue_op;
  wire [  `OLV_MTL_WIRE_TAG_W-1:0] issue_tag;
  wire                             retire;
  wire [                CPL_W-1:0] retire_index;
  wire                             retire_live;
  wire                             retire_orphan;
  wire [        `OLV_MTL_OP_W-1:0] retire_op;
  wire [  `OLV_MTL_WIRE_TAG_W-1:0] retire_tag;
  wire [                      1:0] retire_first_line;
  wire [                      1:0] retire_line_count;

  olv_mtl_regs #(
      .NUM_TAGS (NUM_TAGS),
      .ID_W     (ID_W),
      .CPL_DEPTH(CPL_DEPTH)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pready      (s_apb_pready),
      .s_apb_pslverr     (s_apb_pslverr),
      .irq               (irq),
      .cfg_req_enable    (cfg_req_enable),
      .cfg_cpl_enable    (cfg_cpl_enable),
      .cfg_aperture_base (cfg_aperture_base),
      .cfg_aperture_limit(cfg_aperture_limit),
      .cfg_tick          (cfg_tick),
      .cfg_limit         (cfg_limit),
      .cfg_pack_wait     (cfg_pack_wait),
      .tl_up             (tl_up),
      .req_busy          (req_busy),
      .cpl_busy          (cpl_busy),
      .cpl_mem_ready     (cpl_mem_ready),
      .events            (events),
      .malformed         (malformed)
  );

  olv_mtl_req #(
      .NUM_TAGS(NUM_TAGS),
      .ID_W    (ID_W)
  ) u_req (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_req_valid    (s_req_valid),
      .s_req_ready    (s_req_ready),
      .s_req_op       (s_req_op),
      .s_req_id       (s_req_id),
      .s_req_addr     (s_req_addr),
      .s_req_lines    (s_req_lines),
      .s_req_ordered  (s_req_ordered),
      .s_req_mask     (s_req_mask),
      .s_req_data     (s_req_data),
      .s_req_amo_op   (s_req_amo_op),
      .s_req_amo_size (s_req_amo_size),
      .m_rsp_valid    (m_rsp_valid),
      .m_rsp_ready    (m_rsp_ready),
      .m_rsp_id       (m_rsp_id),
      .m_rsp_status   (m_rsp_status),
      .m_rsp_data     (m_rsp_data),
      .tl_up          (tl_up),
      .tl_flushed     (tl_flushed),
      .cfg_enable     (cfg_req_enable),
      .cfg_tick       (cfg_tick),
      .cfg_limit      (cfg_limit),
      .msg_valid      (req_msg_valid),
      .msg_ready      (req_msg_ready),
      .msg_header     (req_msg_header),
      .msg_lanes      (req_msg_lanes),
      .msg_masked     (req_msg_masked),
      .msg_mask       (req_msg_mask),
      .msg_data       (req_msg_data),
      .rsp_valid      (rx_rsp_valid),
      .rsp_ready      (rx_rsp_ready),
      .rsp_room       (rx_rsp_room),
      .rsp_header     (rx_rsp_header),
      .rsp_data       (rx_rsp_data),
      .busy           (req_busy),
      .ev_bad_request (events[`OLV_MTL_E_BAD_REQUEST]),
      .ev_link_down   (events[`OLV_MTL_E_LINK_DOWN]),
      .ev_timeout     (events[`OLV_MTL_E_TIMEOUT]),
      .ev_late        (events[`OLV_MTL_E_LATE_RESPONSE]),
      .ev_bad_response(events[`OLV_MTL_E_BAD_RESPONSE]),
      .ev_request     (events[`OLV_MTL_E_REQUEST]),
      .ev_response    (events[`OLV_MTL_E_RESPONSE])
  );

  olv_mtl_tx u_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (tl_flushed),
      .cfg_pack_wait(cfg_pack_wait),
      .req_valid    (req_msg_valid),
      .req_ready    (req_msg_ready),
      .req_header   (req_msg_header),
      .req_lanes    (req_msg_lanes),
      .req_masked   (req_msg_masked),
      .req_mask     (req_msg_mask),
      .req_data     (req_msg_data),
      .cpl_valid    (cpl_msg_valid),
      .cpl_ready    (cpl_msg_ready),
      .cpl_header   (cpl_msg_header),
      .cpl_lanes    (cpl_msg_lanes),
      .cpl_data     (cpl_msg_data),
      .s_tx_valid   (s_tx_valid),
      .s_tx_ready   (s_tx_ready),
      .s_tx_vc      (s_tx_vc),
      .s_tx_data    (s_tx_data),
      .tx_credit    (tx_credit),
      .tx_credit_two(tx_credit_two)
  );

  olv_mtl_rx #(
      .NUM_TAGS(NUM_TAGS)
  ) u_rx (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (tl_flushed),
      .m_rx_valid(m_rx_valid),
      .m_rx_ready(m_rx_ready),
      .m_rx_vc   (m_rx_vc),
      .m_rx_data (m_rx_data),
      .req_valid (rx_req_valid),
      .req_ready (rx_req_ready),
      .req_header(rx_req_header),
      .req_data  (rx_req_data),
      .req_mask  (rx_req_mask),
      .rsp_valid (rx_rsp_valid),
      .rsp_ready (rx_rsp_ready),
      .rsp_room  (rx_rsp_room),
      .rsp_header(rx_rsp_header),
      .rsp_data  (rx_rsp_data),
      .malformed (malformed)
  );

  olv_mtl_hazard #(
      .CPL_DEPTH(CPL_DEPTH)
  ) u_hazard (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (tl_flushed),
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
      .busy             (cpl_busy)
  );

  olv_mtl_cpl #(
      .CPL_DEPTH(CPL_DEPTH)
  ) u_cpl (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (tl_flushed),
      .cfg_enable        (cfg_cpl_enable),
      .cfg_aperture_base (cfg_aperture_base),
      .cfg_aperture_limit(cfg_aperture_limit),
      .mem_idle          (mem_idle),
      .mem_ready         (cpl_mem_ready),
      .req_valid         (rx_req_valid),
      .req_ready         (rx_req_ready),
      .req_header        (rx_req_header),
      .req_data          (rx_req_data),
      .req_mask          (rx_req_mask),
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
      .msg_valid         (cpl_msg_valid),
      .msg_ready         (cpl_msg_ready),
      .msg_header        (cpl_msg_header),
      .msg_lanes         (cpl_msg_lanes),
      .msg_data          (cpl_msg_data),
      .ev_address_error  (events[`OLV_MTL_E_ADDRESS_ERROR]),
      .ev_memory_error   (events[`OLV_MTL_E_MEMORY_ERROR]),
      .ev_completion     (events[`OLV_MTL_E_COMPLETION])
  );

  assign events[`OLV_MTL_E_MALFORMED] = malformed[0] | malformed[1];
  assign events[`OLV_MTL_E_FLUSH] = tl_flushed;

endmodule
