// Olivares-MTL shared constants

`ifndef OLV_MTL_DEFS_VH
`define OLV_MTL_DEFS_VH

// flit payload: four header slots, then four data lanes
`define OLV_MTL_PAYLOAD_W 2464
`define OLV_MTL_SLOT_W 104
`define OLV_MTL_NUM_SLOTS 4
`define OLV_MTL_SLOTS_W 416
`define OLV_MTL_LANE_W 512
`define OLV_MTL_NUM_LANES 4
`define OLV_MTL_DATA_W 2048
`define OLV_MTL_DATA_LO 416
`define OLV_MTL_MASK_W 256
`define OLV_MTL_MASK_LO 104

// virtual channels of the replay layer
`define OLV_MTL_VC_W 2
`define OLV_MTL_NUM_VC 2
`define OLV_MTL_VC_REQ 2'd0
`define OLV_MTL_VC_RSP 2'd1

// addresses: 57-bit byte address, 64-byte lines, 256-byte blocks
`define OLV_MTL_ADDR_W 57
`define OLV_MTL_LINE_ADDR_W 51
`define OLV_MTL_BLOCK_ADDR_W 49
`define OLV_MTL_LINE_SEL 7:6
`define OLV_MTL_WIRE_TAG_W 11
`define OLV_MTL_MATCH_W 12

// message types
`define OLV_MTL_TYPE_W 4
`define OLV_MTL_T_EMPTY 4'd0
`define OLV_MTL_T_READ 4'd1
`define OLV_MTL_T_WRITE 4'd2
`define OLV_MTL_T_WRITE_MASKED 4'd3
`define OLV_MTL_T_ATOMIC 4'd4
`define OLV_MTL_T_READ_DATA 4'd8
`define OLV_MTL_T_WRITE_DONE 4'd9
`define OLV_MTL_T_ATOMIC_DONE 4'd10

// header fields of every message
`define OLV_MTL_H_TYPE 3:0
`define OLV_MTL_H_TAG 14:4

// header fields of requests
`define OLV_MTL_H_ORDERED 15
`define OLV_MTL_H_LINE_ADDR 66:16
`define OLV_MTL_H_FIRST_LINE 17:16
`define OLV_MTL_H_LINE_COUNT 68:67
`define OLV_MTL_H_ADDR 72:16
`define OLV_MTL_H_AMO_OP 76:73
`define OLV_MTL_H_AMO_SIZE 77

// header fields of responses
`define OLV_MTL_H_STATUS 17:15
`define OLV_MTL_H_RSP_FIRST_LINE 19:18
`define OLV_MTL_H_RSP_LINE_COUNT 21:20
`define OLV_MTL_H_OLD_VALUE 81:18

// local request operations
`define OLV_MTL_OP_W 2
`define OLV_MTL_OP_READ 2'd0
`define OLV_MTL_OP_WRITE 2'd1
`define OLV_MTL_OP_ATOMIC 2'd2

// atomic operations and sizes
`define OLV_MTL_AMO_W 4
`define OLV_MTL_AMO_ADD 4'd0
`define OLV_MTL_AMO_SWAP 4'd1
`define OLV_MTL_AMO_CAS 4'd2
`define OLV_MTL_AMO_AND 4'd3
`define OLV_MTL_AMO_OR 4'd4
`define OLV_MTL_AMO_XOR 4'd5
`define OLV_MTL_AMO_SMIN 4'd6
`define OLV_MTL_AMO_SMAX 4'd7
`define OLV_MTL_AMO_UMIN 4'd8
`define OLV_MTL_AMO_UMAX 4'd9
`define OLV_MTL_AMO_LAST 4'd9
`define OLV_MTL_SIZE_32 1'b0
`define OLV_MTL_SIZE_64 1'b1

// response statuses
`define OLV_MTL_STATUS_W 3
`define OLV_MTL_ST_OK 3'd0
`define OLV_MTL_ST_BAD_REQUEST 3'd1
`define OLV_MTL_ST_LINK_DOWN 3'd2
`define OLV_MTL_ST_TIMEOUT 3'd3
`define OLV_MTL_ST_LINK_RESET 3'd4
`define OLV_MTL_ST_ADDRESS_ERROR 3'd5
`define OLV_MTL_ST_MEMORY_ERROR 3'd6

// per-tag state of the requester
`define OLV_MTL_TAG_STATE_W 2
`define OLV_MTL_TAG_FREE 2'd0
`define OLV_MTL_TAG_OUTSTANDING 2'd1
`define OLV_MTL_TAG_QUARANTINED 2'd2

// register offsets
`define OLV_MTL_A_ID 12'h000
`define OLV_MTL_A_CAP 12'h004
`define OLV_MTL_A_CTRL 12'h008
`define OLV_MTL_A_STATUS 12'h010
`define OLV_MTL_A_IRQ_STATUS 12'h014
`define OLV_MTL_A_IRQ_ENABLE 12'h018
`define OLV_MTL_A_APERTURE_BASE_LO 12'h020
`define OLV_MTL_A_APERTURE_BASE_HI 12'h024
`define OLV_MTL_A_APERTURE_LIMIT_LO 12'h028
`define OLV_MTL_A_APERTURE_LIMIT_HI 12'h02C
`define OLV_MTL_A_TIMEOUT 12'h030
`define OLV_MTL_A_PACK_WAIT 12'h034
`define OLV_MTL_A_CNT_BAD_REQUEST 12'h080
`define OLV_MTL_A_CNT_LINK_DOWN 12'h084
`define OLV_MTL_A_CNT_TIMEOUT 12'h088
`define OLV_MTL_A_CNT_LATE_RESPONSE 12'h08C
`define OLV_MTL_A_CNT_BAD_RESPONSE 12'h090
`define OLV_MTL_A_CNT_ADDRESS_ERROR 12'h094
`define OLV_MTL_A_CNT_MEMORY_ERROR 12'h098
`define OLV_MTL_A_CNT_MALFORMED 12'h09C
`define OLV_MTL_A_CNT_FLUSH 12'h0A0
`define OLV_MTL_A_CNT_REQUEST 12'h0A4
`define OLV_MTL_A_CNT_RESPONSE 12'h0A8
`define OLV_MTL_A_CNT_COMPLETION 12'h0AC

`define OLV_MTL_ID_VALUE 32'h4D54_0001

// configuration fields
`define OLV_MTL_TICK_W 16
`define OLV_MTL_LIMIT_W 3
`define OLV_MTL_PACK_WAIT_W 4
`define OLV_MTL_PACK_WAIT_RESET 4'd4
`define OLV_MTL_TICK_RESET 16'd1024
`define OLV_MTL_LIMIT_RESET 3'd7

// interrupt causes, bits of IRQ_STATUS
`define OLV_MTL_IRQ_W 4
`define OLV_MTL_IRQ_TIMEOUT 0
`define OLV_MTL_IRQ_BAD_RESPONSE 1
`define OLV_MTL_IRQ_MALFORMED 2
`define OLV_MTL_IRQ_FLUSH 3

// event counters, in register order
`define OLV_MTL_NUM_CNT 12
`define OLV_MTL_CNT_W 16
`define OLV_MTL_E_BAD_REQUEST 0
`define OLV_MTL_E_LINK_DOWN 1
`define OLV_MTL_E_TIMEOUT 2
`define OLV_MTL_E_LATE_RESPONSE 3
`define OLV_MTL_E_BAD_RESPONSE 4
`define OLV_MTL_E_ADDRESS_ERROR 5
`define OLV_MTL_E_MEMORY_ERROR 6
`define OLV_MTL_E_MALFORMED 7
`define OLV_MTL_E_FLUSH 8
`define OLV_MTL_E_REQUEST 9
`define OLV_MTL_E_RESPONSE 10
`define OLV_MTL_E_COMPLETION 11

`endif
