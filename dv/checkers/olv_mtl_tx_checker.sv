// Assertions on the Olivares-MTL transmit packer

`include "olv_mtl_defs.vh"

module olv_mtl_tx_checker (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            flush,
    input logic [`OLV_MTL_PACK_WAIT_W-1:0] cfg_pack_wait,
    input logic                            req_valid,
    input logic                            req_ready,
    input logic [     `OLV_MTL_SLOT_W-1:0] req_header,
    input logic [  `OLV_MTL_NUM_LANES-1:0] req_lanes,
    input logic                            req_masked,
    input logic [     `OLV_MTL_MASK_W-1:0] req_mask,
    input logic [     `OLV_MTL_DATA_W-1:0] req_data,
    input logic                            cpl_valid,
    input logic                            cpl_ready,
    input logic [     `OLV_MTL_SLOT_W-1:0] cpl_header,
    input logic [  `OLV_MTL_NUM_LANES-1:0] cpl_lanes,
    input logic [     `OLV_MTL_DATA_W-1:0] cpl_data,
    input logic                            s_tx_valid,
    input logic                            s_tx_ready,
    input logic [       `OLV_MTL_VC_W-1:0] s_tx_vc,
    input logic [  `OLV_MTL_PAYLOAD_W-1:0] s_tx_data,
    input logic [     `OLV_MTL_NUM_VC-1:0] tx_credit,
    input logic [     `OLV_MTL_NUM_VC-1:0] tx_credit_two,
    input logic [                     5:0] count_reg,
    input logic [     `OLV_MTL_NUM_VC-1:0] owns_reg,
    input logic [  `OLV_MTL_NUM_LANES-1:0] lanes_reg,
    input logic [     `OLV_MTL_NUM_VC-1:0] go_now,
    input logic [     `OLV_MTL_NUM_VC-1:0] part,
    input logic [     `OLV_MTL_NUM_VC-1:0] expired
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

  localparam SLOT_W = `OLV_MTL_SLOT_W;

  logic [1:0] sent;
  logic [1:0] taken;
  logic [2:0] count      [2];
  logic [2:0] sent_count;

  assign sent = {s_tx_valid && s_tx_vc == 2'd1, s_tx_valid && s_tx_vc == 2'd0};
  assign taken = {cpl_valid && cpl_ready, req_valid && req_ready};
  assign count[0] = count_reg[2:0];
  assign count[1] = count_reg[5:3];
  assign sent_count = s_tx_vc == 2'd1 ? count[1] : count[0];

  // link side
  a_valid_with_ready :
  assert property (s_tx_valid |-> s_tx_ready);

  a_vc_range :
  assert property (s_tx_vc == 2'd0 || s_tx_vc == 2'd1);

  a_sent_credit :
  assert property (s_tx_valid |-> tx_credit[s_tx_vc[0]]);

  a_sent_not_empty :
  assert property (s_tx_valid |-> sent_count != 3'd0);

  a_no_send_in_flush :
  assert property (flush |-> !s_tx_valid);

  a_count_range :
  assert property (count[0] <= 3'd4 && count[1] <= 3'd4);

  // slot 0 is never EMPTY and every slot past the last message is
  a_slot0_typed :
  assert property (s_tx_valid |-> s_tx_data[`OLV_MTL_H_TYPE] != `OLV_MTL_T_EMPTY);

  for (genvar i = 1; i < `OLV_MTL_NUM_SLOTS; i++) begin : g_slot
    a_empty_slot :
    assert property (s_tx_valid && sent_count <= i |-> s_tx_data[i*SLOT_W+:SLOT_W] == '0);
  end

  // data field: one owner, taken only with a credit for the flit
  a_one_owner :
  assert property (!(owns_reg[0] && owns_reg[1]));

  a_owner_lanes :
  assert property ((owns_reg != 2'b00) == (lanes_reg != '0));

  a_owner_open :
  assert property (owns_reg[0] |-> count[0] != 3'd0);

  for (genvar v = 0; v < 2; v++) begin : g_vc
    a_claim_credit :
    assert property ((!owns_reg[v] || sent[v]) && !(sent[v] ? tx_credit_two[v] : tx_credit[v]) |=>
        !owns_reg[v]);

    // The replay layer drops its credits in the flush cycle, in which the
    // packer empties its flits.
    a_owner_credit :
    assert property (owns_reg[v] && !flush |-> tx_credit[v]);

    // a part-filled header-only flit passed over only for a flit that can go now
    a_yield_to_go_now :
    assert property (part[v] && sent[1-v] |-> go_now[1-v] && !expired[v] || part[1-v]);

    a_go_now_first :
    assert property (go_now[v] && !go_now[1-v] && sent[1-v] |-> expired[1-v]);

    c_expired_goes :
    cover property (sent[v] && part[v] && go_now[1-v]);
  end

  a_owner_open_vc1 :
  assert property (owns_reg[1] |-> count[1] != 3'd0);

  // producers
  a_no_take_in_flush :
  assert property (flush |-> !req_ready && !cpl_ready);

  // The packer keeps no state from a message it has not taken, so the
  // requester may withdraw or change a waiting one (a lower tag freed, a
  // timeout at s_req) and neither producer is held to the valid rule here.

  c_both_taken :
  cover property (taken == 2'b11);

  c_masked_write :
  cover property (taken[0] && req_masked);

  c_four_headers :
  cover property (s_tx_valid && sent_count == 3'd4 && owns_reg[s_tx_vc[0]] == 1'b0);

  c_both_eligible :
  cover property (s_tx_valid && go_now[0] && go_now[1]);

endmodule

bind olv_mtl_tx olv_mtl_tx_checker u_tx_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .cfg_pack_wait(cfg_pack_wait),
    .req_valid    (req_valid),
    .req_ready    (req_ready),
    .req_header   (req_header),
    .req_lanes    (req_lanes),
    .req_masked   (req_masked),
    .req_mask     (req_mask),
    .req_data     (req_data),
    .cpl_valid    (cpl_valid),
    .cpl_ready    (cpl_ready),
    .cpl_header   (cpl_header),
    .cpl_lanes    (cpl_lanes),
    .cpl_data     (cpl_data),
    .s_tx_valid   (s_tx_valid),
    .s_tx_ready   (s_tx_ready),
    .s_tx_vc      (s_tx_vc),
    .s_tx_data    (s_tx_data),
    .tx_credit    (tx_credit),
    .tx_credit_two(tx_credit_two),
    .count_reg    (count_reg),
    .owns_reg     (owns_reg),
    .lanes_reg    (lanes_reg),
    .go_now       (go_now),
    .part         (part),
    .expired      (expired)
);
