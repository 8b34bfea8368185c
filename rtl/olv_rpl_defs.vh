// Olivares-RPL shared constants

`ifndef OLV_RPL_DEFS_VH
`define OLV_RPL_DEFS_VH

// flit format
`define OLV_RPL_FLIT_W 2560
`define OLV_RPL_HDR_W 64
`define OLV_RPL_PAYLOAD_W 2464
`define OLV_RPL_CRC_W 32
`define OLV_RPL_CHECKED_W 2528
`define OLV_RPL_PAYLOAD 2527:64
`define OLV_RPL_CRC 2559:2528

// field widths
`define OLV_RPL_SEQ_W 10
`define OLV_RPL_VC_W 2
`define OLV_RPL_SLOT_W 8
`define OLV_RPL_CNT_W 9
`define OLV_RPL_NAK_LEN_W 8
`define OLV_RPL_MAX_VC 4

// receive window, in sequence numbers
`define OLV_RPL_WINDOW 256

// flit types
`define OLV_RPL_TYPE_W 2
`define OLV_RPL_T_NONE 2'd0
`define OLV_RPL_T_DATA 2'd1
`define OLV_RPL_T_ACK 2'd2
`define OLV_RPL_T_INIT 2'd3

// header fields of DATA and ACK flits
`define OLV_RPL_H_TYPE 1:0
`define OLV_RPL_H_SEQ 11:2
`define OLV_RPL_H_ACK 21:12
`define OLV_RPL_H_NAK_VALID 22
`define OLV_RPL_H_NAK_SEQ 32:23
`define OLV_RPL_H_NAK_LEN 40:33
`define OLV_RPL_H_CREDIT_VALID 41
`define OLV_RPL_H_CREDIT_VC 43:42
`define OLV_RPL_H_CREDIT_COUNT 52:44
`define OLV_RPL_H_REFRESH 53
`define OLV_RPL_H_VC 55:54
`define OLV_RPL_H_SLOT 63:56

// header fields of INIT flits; the credit of VC v is at INIT_CREDIT_LO + 9 * v
`define OLV_RPL_H_INIT_SEEN 2
`define OLV_RPL_H_INIT_CREDIT_LO 3
`define OLV_RPL_H_INIT_USED 38:3

// layer states
`define OLV_RPL_STATE_W 2
`define OLV_RPL_ST_DISABLED 2'd0
`define OLV_RPL_ST_INIT 2'd1
`define OLV_RPL_ST_RUNNING 2'd2

// register offsets
`define OLV_RPL_A_ID 12'h000
`define OLV_RPL_A_CAP 12'h004
`define OLV_RPL_A_CTRL 12'h008
`define OLV_RPL_A_STATUS 12'h010
`define OLV_RPL_A_IRQ_STATUS 12'h014
`define OLV_RPL_A_IRQ_ENABLE 12'h018
`define OLV_RPL_A_CREDIT0 12'h020
`define OLV_RPL_A_CREDIT1 12'h024
`define OLV_RPL_A_CREDIT2 12'h028
`define OLV_RPL_A_CREDIT3 12'h02C
`define OLV_RPL_A_ACK_DELAY 12'h030
`define OLV_RPL_A_REPLAY_TIMEOUT 12'h034
`define OLV_RPL_A_NAK_TIMEOUT 12'h038
`define OLV_RPL_A_REFRESH_TIMEOUT 12'h03C
`define OLV_RPL_A_INIT_INTERVAL 12'h040
`define OLV_RPL_A_RETRY_LIMIT 12'h044
`define OLV_RPL_A_CNT_CRC 12'h080
`define OLV_RPL_A_CNT_DROP 12'h084
`define OLV_RPL_A_CNT_DUP 12'h088
`define OLV_RPL_A_CNT_NAK_TX 12'h08C
`define OLV_RPL_A_CNT_NAK_RX 12'h090
`define OLV_RPL_A_CNT_REPLAY 12'h094
`define OLV_RPL_A_CNT_REPLAY_TIMER 12'h098
`define OLV_RPL_A_CNT_PROTO 12'h09C
`define OLV_RPL_A_CNT_FLUSH 12'h0A0
`define OLV_RPL_A_CNT_RETRAIN 12'h0A4
`define OLV_RPL_A_CNT_NAK_TIMEOUT 12'h0A8
`define OLV_RPL_A_CNT_REFRESH 12'h0AC

// ID register: block code "RP", release 1.0
`define OLV_RPL_ID_VALUE 32'h5250_0101

// interrupt status bits
`define OLV_RPL_IRQ_W 8
`define OLV_RPL_IRQ_UP 0
`define OLV_RPL_IRQ_FLUSH 1
`define OLV_RPL_IRQ_CRC 2
`define OLV_RPL_IRQ_DROP 3
`define OLV_RPL_IRQ_PROTO 4
`define OLV_RPL_IRQ_RETRY 5
`define OLV_RPL_IRQ_SPLIT 6
`define OLV_RPL_IRQ_REPLAY_TIMER 7

// event counters, in register order from CNT_CRC
`define OLV_RPL_NUM_CNT 12
`define OLV_RPL_CNT_W16 16
`define OLV_RPL_E_CRC 0
`define OLV_RPL_E_DROP 1
`define OLV_RPL_E_DUP 2
`define OLV_RPL_E_NAK_TX 3
`define OLV_RPL_E_NAK_RX 4
`define OLV_RPL_E_REPLAY 5
`define OLV_RPL_E_REPLAY_TIMER 6
`define OLV_RPL_E_PROTO 7
`define OLV_RPL_E_FLUSH 8
`define OLV_RPL_E_RETRAIN 9
`define OLV_RPL_E_NAK_TIMEOUT 10
`define OLV_RPL_E_REFRESH 11

// timer widths
`define OLV_RPL_ACK_DELAY_W 8
`define OLV_RPL_TIMER_W 16
`define OLV_RPL_RETRY_W 4

`endif
