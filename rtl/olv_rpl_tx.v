// Olivares-RPL transmit unit

`include "olv_rpl_defs.vh"

// We pick one source per cycle for the output register (INIT, then the
// presented replay flit, then a new payload, then an ACK flit), build its
// header and compute the CRC on the register's input, so a payload taken in
// one cycle is on m_flit_data in the next. The register is clock-gated by the
// load strobe and holds its flit until the LPM takes it.

module olv_rpl_tx #(
    parameter NUM_VC = 2
) (
    input wire clk,
    input wire rst_n,

    // transaction layer
    input  wire                          s_tx_valid,
    output wire                          s_tx_ready,
    input  wire [     `OLV_RPL_VC_W-1:0] s_tx_vc,
    input  wire [`OLV_RPL_PAYLOAD_W-1:0] s_tx_data,

    // Olivares-LPM
    output wire                       m_flit_valid,
    input  wire                       m_flit_ready,
    output wire [`OLV_RPL_FLIT_W-1:0] m_flit_data,

    // link control
    input wire                              running,
    input wire                              init_due,
    input wire                              init_seen,
    input wire [ NUM_VC*`OLV_RPL_CNT_W-1:0] local_size,
    input wire                              ack_due,
    input wire [                NUM_VC-1:0] tx_credit,
    input wire [NUM_VC*`OLV_RPL_SLOT_W-1:0] tx_slot,
    input wire                              hdr_credit_valid,
    input wire [         `OLV_RPL_VC_W-1:0] hdr_credit_vc,
    input wire [        `OLV_RPL_CNT_W-1:0] hdr_credit_count,
    input wire                              hdr_refresh,

    // sequence tracker
    input wire [    `OLV_RPL_SEQ_W-1:0] seq_ack,
    input wire                          nak_valid,
    input wire [    `OLV_RPL_SEQ_W-1:0] nak_seq,
    input wire [`OLV_RPL_NAK_LEN_W-1:0] nak_len,

    // replay buffer
    input  wire [    `OLV_RPL_SEQ_W-1:0] next_seq,
    input  wire                          window_open,
    input  wire                          replay_busy,
    input  wire                          rp_valid,
    input  wire [    `OLV_RPL_SEQ_W-1:0] rp_seq,
    input  wire [     `OLV_RPL_VC_W-1:0] rp_vc,
    input  wire [   `OLV_RPL_SLOT_W-1:0] rp_slot,
    input  wire [`OLV_RPL_PAYLOAD_W-1:0] rp_payload,
    output wire                          rp_take,

    // load strobes
    output wire                       tx_load,
    output wire [`OLV_RPL_TYPE_W-1:0] tx_load_type,
    output wire                       tx_data_load,
    output wire [  `OLV_RPL_VC_W-1:0] tx_data_vc,
    output wire [`OLV_RPL_SLOT_W-1:0] tx_data_slot,
    output wire                       tx_nak_sent
);

  localparam FLIT_W = `OLV_RPL_FLIT_W;
  localparam HDR_W = `OLV_RPL_HDR_W;
  localparam PAYLOAD_W = `OLV_RPL_PAYLOAD_W;
  localparam CHECKED_W = `OLV_RPL_CHECKED_W;
  localparam CRC_W = `OLV_RPL_CRC_W;
  localparam VC_W = `OLV_RPL_VC_W;
  localparam SLOT_W = `OLV_RPL_SLOT_W;
  localparam CNT_W = `OLV_RPL_CNT_W;
  localparam SEQ_W = `OLV_RPL_SEQ_W;
  localparam NAK_LEN_W = `OLV_RPL_NAK_LEN_W;
  localparam MAX_VC = `OLV_RPL_MAX_VC;
  localparam INIT_CREDIT_LO = `OLV_RPL_H_INIT_CREDIT_LO;

  integer              vc;

  // output register
  reg                  out_valid_reg;
  wire                 out_valid_next;
  reg     [FLIT_W-1:0] out_flit_reg;
  wire                 out_clk;
  wire                 can_load;

  assign can_load = !out_valid_reg || m_flit_ready;

  // credit and slot of the presented VC
  reg              vc_credit;
  reg [SLOT_W-1:0] vc_slot;

  always @(*) begin
    vc_credit = 1'b0;
    vc_slot   = {SLOT_W{1'b0}};
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin
      if (s_tx_vc == vc[VC_W-1:0]) begin
        vc_credit = tx_credit[vc];
        vc_slot   = tx_slot[vc*SLOT_W+:SLOT_W];
      end
    end
  end

  // source choice
  wire sel_init;
  wire sel_replay;
  wire sel_data;
  wire sel_ack;
  wire sel_header;

  assign s_tx_ready = running && can_load && !init_due && !replay_busy && window_open && vc_credit;

  assign sel_init = can_load && init_due;
  assign sel_replay = can_load && !init_due && rp_valid;
  assign sel_data = s_tx_valid && s_tx_ready;
  assign sel_ack = can_load && !init_due && !rp_valid && !sel_data && ack_due;
  assign sel_header = sel_replay || sel_data || sel_ack;

  // strobes to the other units
  assign tx_load = sel_init || sel_header;
  assign tx_load_type = sel_init ? `OLV_RPL_T_INIT :
                        (sel_replay || sel_data) ? `OLV_RPL_T_DATA :
                        sel_ack ? `OLV_RPL_T_ACK : `OLV_RPL_T_NONE;
  assign tx_data_load = sel_data;
  assign tx_data_vc = s_tx_vc;
  assign tx_data_slot = vc_slot;
  assign tx_nak_sent = sel_header && nak_valid;
  assign rp_take = sel_replay;

  // INIT header
  reg [HDR_W-1:0] init_header;

  always @(*) begin
    init_header = {HDR_W{1'b0}};
    init_header[`OLV_RPL_H_TYPE] = `OLV_RPL_T_INIT;
    init_header[`OLV_RPL_H_INIT_SEEN] = init_seen;
    for (vc = 0; vc < MAX_VC; vc = vc + 1) begin
      if (vc < NUM_VC) begin
        init_header[INIT_CREDIT_LO+vc*CNT_W+:CNT_W] = local_size[vc*CNT_W+:CNT_W];
      end
    end
  end

  // DATA and ACK header
  wire             is_data;
  reg  [HDR_W-1:0] common_header;

  assign is_data = sel_replay || sel_data;

  always @(*) begin
    common_header = {HDR_W{1'b0}};
    common_header[`OLV_RPL_H_TYPE] = is_data ? `OLV_RPL_T_DATA : `OLV_RPL_T_ACK;
    common_header[`OLV_RPL_H_SEQ] = sel_replay ? rp_seq : next_seq;
    common_header[`OLV_RPL_H_ACK] = seq_ack;
    common_header[`OLV_RPL_H_NAK_VALID] = nak_valid;
    common_header[`OLV_RPL_H_NAK_SEQ] = nak_valid ? nak_seq : {SEQ_W{1'b0}};
    common_header[`OLV_RPL_H_NAK_LEN] = nak_valid ? nak_len : {NAK_LEN_W{1'b0}};
    common_header[`OLV_RPL_H_CREDIT_VALID] = hdr_credit_valid;
    common_header[`OLV_RPL_H_CREDIT_VC] = hdr_credit_valid ? hdr_credit_vc : {VC_W{1'b0}};
    common_header[`OLV_RPL_H_CREDIT_COUNT] = hdr_credit_valid ? hdr_credit_count : {CNT_W{1'b0}};
    common_header[`OLV_RPL_H_REFRESH] = hdr_refresh;
    common_header[`OLV_RPL_H_VC] = sel_replay ? rp_vc : sel_data ? s_tx_vc : {VC_W{1'b0}};
    common_header[`OLV_RPL_H_SLOT] = sel_replay ? rp_slot : sel_data ? vc_slot : {SLOT_W{1'b0}};
  end

  // next flit
  wire [    HDR_W-1:0] header;
  wire [PAYLOAD_W-1:0] payload;
  wire [CHECKED_W-1:0] checked;
  wire [    CRC_W-1:0] crc;

  assign header  = sel_init ? init_header : common_header;
  assign payload = sel_replay ? rp_payload : sel_data ? s_tx_data : {PAYLOAD_W{1'b0}};
  assign checked = {payload, header};

  olv_rpl_crc u_crc (
      .data(checked),
      .crc (crc)
  );

  // output register
  assign out_valid_next = tx_load || (out_valid_reg && !m_flit_ready);

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= out_valid_next;
    end
  end

  olv_rpl_clock_gate u_gate (
      .clk      (clk),
      .enable   (tx_load),
      .gated_clk(out_clk)
  );

  always @(posedge out_clk) begin
    out_flit_reg <= {crc, checked};
  end

  assign m_flit_valid = out_valid_reg;
  assign m_flit_data  = out_flit_reg;

endmodule
