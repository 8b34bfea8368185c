// Olivares-RPL receive check

`include "olv_rpl_defs.vh"

// We check the CRC and decode the header of the flit that the LPM presents in
// the same cycle, because its receive port can't be stalled. A good DATA flit
// is classified with the window look-up of the sequence tracker and the slot
// look-up of the receive buffer, and only a new flit with a valid VC and slot
// is written. Corrupt flits and drop reports ask for a NAK, and nothing is
// handled while the layer is DISABLED.
module olv_rpl_rx #(
    parameter NUM_VC = 2
) (
    input wire clk,
    input wire rst_n,

    // flits from the LPM
    input  wire                       s_flit_valid,
    output wire                       s_flit_ready,
    input  wire [`OLV_RPL_FLIT_W-1:0] s_flit_data,
    input  wire                       ll_rx_drop,

    // layer state
    input wire [     `OLV_RPL_STATE_W-1:0] state,
    input wire                             rx_enable,
    input wire [NUM_VC*`OLV_RPL_CNT_W-1:0] local_size,

    // window and slot look-ups
    input wire seq_new,
    input wire seq_dup,
    input wire slot_busy,

    // received DATA flit
    output wire                          rx_write,
    output wire [    `OLV_RPL_SEQ_W-1:0] rx_seq,
    output wire [     `OLV_RPL_VC_W-1:0] rx_vc,
    output wire [   `OLV_RPL_SLOT_W-1:0] rx_slot,
    output wire [`OLV_RPL_PAYLOAD_W-1:0] rx_payload,

    // classification
    output wire rx_hdr_ok,
    output wire rx_ack_flit,
    output wire rx_dup,
    output wire rx_bad,

    // common fields
    output wire [    `OLV_RPL_SEQ_W-1:0] rx_ack,
    output wire                          rx_nak_valid,
    output wire [    `OLV_RPL_SEQ_W-1:0] rx_nak_seq,
    output wire [`OLV_RPL_NAK_LEN_W-1:0] rx_nak_len,
    output wire                          rx_credit_valid,
    output wire [     `OLV_RPL_VC_W-1:0] rx_credit_vc,
    output wire [    `OLV_RPL_CNT_W-1:0] rx_credit_count,
    output wire                          rx_refresh,

    // INIT flit
    output wire                             rx_init,
    output wire                             rx_init_seen,
    output wire [NUM_VC*`OLV_RPL_CNT_W-1:0] rx_init_credit,

    // events
    output wire ev_crc,
    output wire ev_drop,
    output wire ev_proto,
    output wire ev_nak_rx
);

  localparam CNT_W = `OLV_RPL_CNT_W;
  localparam VC_W = `OLV_RPL_VC_W;
  localparam TYPE_W = `OLV_RPL_TYPE_W;
  localparam CHECKED_W = `OLV_RPL_CHECKED_W;
  localparam CRC_W = `OLV_RPL_CRC_W;

  reg               s_flit_ready_reg;

  wire [ CRC_W-1:0] crc;
  wire              crc_ok;
  wire              active;
  wire              flit;
  wire [TYPE_W-1:0] flit_type;
  wire              data_type;
  wire              ack_type;
  wire              slot_ok;
  reg  [ CNT_W-1:0] vc_size;

  // classes before the CRC check
  wire              data_handled;
  wire              write_class;
  wire              dup_class;
  wire              ack_class;
  wire              proto_class;

  // ready from the second cycle after reset
  always @(posedge clk) begin
    if (!rst_n) begin
      s_flit_ready_reg <= 1'b0;
    end else begin
      s_flit_ready_reg <= 1'b1;
    end
  end

  assign s_flit_ready = s_flit_ready_reg;

  // CRC check
  olv_rpl_crc u_crc (
      .data(s_flit_data[CHECKED_W-1:0]),
      .crc (crc)
  );

  assign crc_ok = (crc == s_flit_data[`OLV_RPL_CRC]);

  // flit qualification
  assign active = (state != `OLV_RPL_ST_DISABLED);
  assign flit = s_flit_valid && s_flit_ready_reg && active;
  assign flit_type = s_flit_data[`OLV_RPL_H_TYPE];
  assign data_type = (flit_type == `OLV_RPL_T_DATA);
  assign ack_type = (flit_type == `OLV_RPL_T_ACK);

  // header fields
  assign rx_seq = s_flit_data[`OLV_RPL_H_SEQ];
  assign rx_vc = s_flit_data[`OLV_RPL_H_VC];
  assign rx_slot = s_flit_data[`OLV_RPL_H_SLOT];
  assign rx_payload = s_flit_data[`OLV_RPL_PAYLOAD];
  assign rx_ack = s_flit_data[`OLV_RPL_H_ACK];
  assign rx_nak_valid = s_flit_data[`OLV_RPL_H_NAK_VALID];
  assign rx_nak_seq = s_flit_data[`OLV_RPL_H_NAK_SEQ];
  assign rx_nak_len = s_flit_data[`OLV_RPL_H_NAK_LEN];
  assign rx_credit_valid = s_flit_data[`OLV_RPL_H_CREDIT_VALID];
  assign rx_credit_vc = s_flit_data[`OLV_RPL_H_CREDIT_VC];
  assign rx_credit_count = s_flit_data[`OLV_RPL_H_CREDIT_COUNT];
  assign rx_refresh = s_flit_data[`OLV_RPL_H_REFRESH];
  assign rx_init_seen = s_flit_data[`OLV_RPL_H_INIT_SEEN];

  genvar vc;
  generate
    for (vc = 0; vc < NUM_VC; vc = vc + 1) begin : g_init_credit
      assign rx_init_credit[vc*CNT_W+:CNT_W] =
          s_flit_data[`OLV_RPL_H_INIT_CREDIT_LO+vc*CNT_W+:CNT_W];
    end
  endgenerate

  // A VC at or above NUM_VC gets size 0, so no slot of it is valid.
  always @(*) begin : size_select
    integer index;
    vc_size = {CNT_W{1'b0}};
    for (index = 0; index < NUM_VC; index = index + 1) begin
      if (rx_vc == index[VC_W-1:0]) begin
        vc_size = local_size[index*CNT_W+:CNT_W];
      end
    end
  end

  // The window and slot look-ups come from the header bits, so they settle
  // well before the CRC tree does. Every strobe below is a class decided from
  // the header alone, ANDed with the CRC check as the last gate.
  assign slot_ok = ({1'b0, rx_slot} < vc_size);
  assign data_handled = flit && rx_enable && data_type && slot_ok;
  assign write_class = data_handled && seq_new && !slot_busy;
  assign dup_class = data_handled && seq_dup;
  assign ack_class = flit && rx_enable && ack_type;
  assign proto_class = (flit && rx_enable && data_type && !write_class && !dup_class) ||
      (flit && (flit_type == `OLV_RPL_T_NONE));

  // classes that pass the CRC check
  assign rx_write = crc_ok && write_class;
  assign rx_dup = crc_ok && dup_class;
  assign rx_ack_flit = crc_ok && ack_class;
  assign rx_hdr_ok = crc_ok && (write_class || dup_class || ack_class);
  assign rx_init = crc_ok && flit && (flit_type == `OLV_RPL_T_INIT);

  // events
  assign ev_crc = flit && !crc_ok;
  assign ev_drop = ll_rx_drop && active;
  assign rx_bad = rx_enable && (ev_crc || ev_drop);
  assign ev_proto = crc_ok && proto_class;
  assign ev_nak_rx = crc_ok && rx_nak_valid && (write_class || dup_class || ack_class);

endmodule
