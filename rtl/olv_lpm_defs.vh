// Olivares-LPM shared constants

`ifndef OLV_LPM_DEFS_VH
`define OLV_LPM_DEFS_VH

// lanes and widths
`define OLV_NUM_LANES 8
`define OLV_WIDTH_NONE 2'd0
`define OLV_WIDTH_X2 2'd1
`define OLV_WIDTH_X4 2'd2
`define OLV_WIDTH_X8 2'd3

// link states
`define OLV_LINK_DISABLED 3'd0
`define OLV_LINK_TRAINING 3'd1
`define OLV_LINK_L0 3'd2
`define OLV_LINK_L1_ENTRY 3'd3
`define OLV_LINK_L1 3'd4
`define OLV_LINK_DOWN 3'd5

// transmit L0s substates
`define OLV_TXS_L0 2'd0
`define OLV_TXS_ENTRY 2'd1
`define OLV_TXS_L0S 2'd2
`define OLV_TXS_EXIT 2'd3

// PHY power states
`define OLV_PS_P0 2'd0
`define OLV_PS_P0S 2'd1
`define OLV_PS_P1 2'd2
`define OLV_PS_OFF 2'd3

// control block type codes, extended Hamming (8,4) words, distance 4
`define OLV_BT_IDLE 8'h87
`define OLV_BT_TRAIN 8'h99
`define OLV_BT_FTS 8'h1E
`define OLV_BT_CFG 8'hAA
`define OLV_BT_WREQ 8'h2D
`define OLV_BT_WACK 8'h33
`define OLV_BT_WNAK 8'hB4
`define OLV_BT_MARKER 8'h4B
`define OLV_BT_L1REQ 8'hCC
`define OLV_BT_L1ACK 8'hD2
`define OLV_BT_L1NAK 8'h55
`define OLV_BT_EIDLE 8'hE1

// control block layout in the low 40 bits of a lane word
`define OLV_BLK_W 40
`define OLV_MSG_W 32
`define OLV_F_TYPE 7:0
`define OLV_F_SLOT 10:8
`define OLV_F_CRC 39:32
`define OLV_F_LANE 13:11
`define OLV_F_TRAIN_FOUND 15:14
`define OLV_F_WIDTH 12:11
`define OLV_F_TAG 14:13
`define OLV_F_REASON 17:15
`define OLV_F_CFG_ACK 13
`define OLV_F_CFG_CAP_L0S 14
`define OLV_F_CFG_CAP_X2 15
`define OLV_F_TIE 16
`define OLV_F_TRAIN_EPOCH 16
`define OLV_F_CFG_EPOCH 17
`define OLV_F_CFG_ECHO 18
`define OLV_F_EIDLE_L1 11

// CRC-8, x^8 + x^2 + x + 1, preset to all ones
`define OLV_CRC_POLY 8'h07
`define OLV_CRC_INIT 8'hFF

// width negotiation refusal reasons
`define OLV_NAK_NONE 3'd0
`define OLV_NAK_UNSUPPORTED 3'd1
`define OLV_NAK_BUSY 3'd2
`define OLV_NAK_L1 3'd3
`define OLV_NAK_LOCK 3'd4
`define OLV_NAK_SKEW 3'd5
`define OLV_NAK_STATE 3'd6

// L1 refusal reasons
`define OLV_L1NAK_DISABLED 3'd1
`define OLV_L1NAK_WIDTH 3'd2
`define OLV_L1NAK_QUIESCE 3'd3
`define OLV_L1NAK_STATE 3'd4

// last width-change result codes
`define OLV_WRES_NONE 4'd0
`define OLV_WRES_DONE 4'd1
`define OLV_WRES_NAK 4'd2
`define OLV_WRES_TIMEOUT 4'd3
`define OLV_WRES_ABORT 4'd4
`define OLV_WRES_REFUSED 4'd5

// injector request sources, highest priority first
`define OLV_SRC_MARKER 0
`define OLV_SRC_TRAIN 1
`define OLV_SRC_WRESP 2
`define OLV_SRC_PRESP 3
`define OLV_SRC_PREQ 4
`define OLV_SRC_WREQ 5
`define OLV_NUM_SRC 6

// guard period of a lane taken out of use
`define OLV_GUARD_CYCLES 4'd8

`endif
