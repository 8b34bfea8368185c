// Olivares-RPL constants with an 8-bit payload, for the proofs

`include "olv_rpl_defs.vh"

`undef OLV_RPL_PAYLOAD_W
`define OLV_RPL_PAYLOAD_W 8
