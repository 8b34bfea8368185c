// Assertions on the Olivares-MTL receive unit

`include "olv_mtl_defs.vh"

module olv_mtl_rx_checker (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // replay layer
    input logic                          m_rx_valid,
    input logic [   `OLV_MTL_NUM_VC-1:0] m_rx_ready,
    input logic [     `OLV_MTL_VC_W-1:0] m_rx_vc,
    input logic [`OLV_MTL_PAYLOAD_W-1:0] m_rx_data,

    // consumers
    input logic                       req_valid,
    input logic                       req_ready,
    input logic [`OLV_MTL_SLOT_W-1:0] req_header,
    input logic [`OLV_MTL_DATA_W-1:0] req_data,
    input logic [`OLV_MTL_MASK_W-1:0] req_mask,
    input logic                       rsp_valid,
    input logic                       rsp_ready,
    input logic [`OLV_MTL_SLOT_W-1:0] rsp_header,
    input logic [`OLV_MTL_DATA_W-1:0] rsp_data,
    input logic [`OLV_MTL_NUM_VC-1:0] malformed
);

  localparam int NUM_VC = `OLV_MTL_NUM_VC;
  localparam int SLOT_W = `OLV_MTL_SLOT_W;

  default clocking cb @(posedge clk);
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

  // messages of a payload: slot 0, then every slot that is not EMPTY,
  // unless a WRITE_MASKED in slot 0 owns the flit
  function automatic logic [2:0] message_count(logic [`OLV_MTL_PAYLOAD_W-1:0] payload);
    logic [2:0] count = 3'd1;
    if (payload[`OLV_MTL_H_TYPE] == `OLV_MTL_T_WRITE_MASKED) begin
      return count;
    end
    for (int slot = 1; slot < `OLV_MTL_NUM_SLOTS; slot++) begin
      if (payload[slot*SLOT_W+:`OLV_MTL_TYPE_W] != `OLV_MTL_T_EMPTY) begin
        count++;
      end
    end
    return count;
  endfunction

  // per VC: transfers, messages leaving, and our own count of messages held
  logic [NUM_VC-1:0] transfer;
  logic [NUM_VC-1:0] delivered;
  logic [NUM_VC-1:0] leaving;
  logic [NUM_VC-1:0] presented;
  logic [2:0] held[NUM_VC];

  always_comb begin
    for (int v = 0; v < NUM_VC; v++) begin
      transfer[v] = m_rx_valid && m_rx_ready[v] && int'(m_rx_vc) == v;
    end
    delivered = {rsp_valid && rsp_ready, req_valid && req_ready};
    leaving   = delivered | malformed;
    presented = {rsp_valid, req_valid};
  end

  always_ff @(posedge clk) begin
    for (int v = 0; v < NUM_VC; v++) begin
      if (!rst_n) begin
        held[v] <= '0;
      end else if (transfer[v]) begin
        held[v] <= message_count(m_rx_data);
      end else if (flush) begin
        held[v] <= '0;
      end else if (leaving[v] && held[v] != '0) begin
        held[v] <= held[v] - 1'b1;
      end
    end
  end

  // verilog_format: off

  // reset
  reset_not_ready :
  assert property (disable iff (1'b0) !rst_n |-> m_rx_ready == '0);

  outputs_known :
  assert property (!$isunknown({m_rx_ready, req_valid, rsp_valid, malformed}));

  // Consumer rule of the replay layer: once high, a ready stays high until
  // a payload of its VC transfers, a flush or a reset.
  for (genvar v = 0; v < NUM_VC; v++) begin : g_vc
    ready_kept :
    assert property (rst_n && m_rx_ready[v] && !transfer[v] |=> !rst_n || flush || m_rx_ready[v]);

    // Ready only with room: empty, or the last message leaving now. Nothing
    // leaves in a flush cycle, which empties the register anyway.
    ready_with_room :
    assert property (rst_n && m_rx_ready[v] && !flush |->
        held[v] == 0 || (held[v] == 1 && leaving[v]));

    ready_when_empty :
    assert property (rst_n && held[v] == 0 |-> m_rx_ready[v]);

    nothing_left_nothing_leaves :
    assert property (held[v] == 0 |-> !leaving[v]);

    messages_leave :
    assert property (held[v] != 0 && !flush |-> presented[v] || malformed[v]);

    empty_after_flush :
    assert property (flush && !transfer[v] |=> m_rx_ready[v] && held[v] == 0);

    // covers
    back_to_back :
    cover property (transfer[v] ##1 transfer[v] ##1 transfer[v]);

    four_messages :
    cover property (transfer[v] && message_count(m_rx_data) == 3'd4);

    dropped :
    cover property (malformed[v]);

    taken_as_last_leaves :
    cover property (transfer[v] && held[v] == 1 && leaving[v]);

    flushed_full :
    cover property (flush && held[v] > 1);
  end

  // one message per cycle per VC
  one_request :
  assert property (!(req_valid && malformed[0]));

  one_response :
  assert property (!(rsp_valid && malformed[1]));

  // nothing leaves in a flush cycle
  quiet_flush :
  assert property (flush |-> !req_valid && !rsp_valid && malformed == '0);

  // handshakes: held until taken, unless a flush empties the register
  request_held :
  assert property (req_valid && !req_ready |=> flush || !rst_n ||
      (req_valid && $stable(req_header) && $stable(req_data) && $stable(req_mask)));

  response_held :
  assert property (rsp_valid && !rsp_ready |=> flush || !rst_n ||
      (rsp_valid && $stable(rsp_header) && $stable(rsp_data)));

  // message types by VC
  request_type :
  assert property (req_valid |-> req_header[`OLV_MTL_H_TYPE] inside
      {`OLV_MTL_T_READ, `OLV_MTL_T_WRITE, `OLV_MTL_T_WRITE_MASKED, `OLV_MTL_T_ATOMIC});

  response_type :
  assert property (rsp_valid |-> rsp_header[`OLV_MTL_H_TYPE] inside
      {`OLV_MTL_T_READ_DATA, `OLV_MTL_T_WRITE_DONE, `OLV_MTL_T_ATOMIC_DONE});

  both_dropped :
  cover property (malformed == 2'b11);

  // verilog_format: on

endmodule

bind olv_mtl_rx olv_mtl_rx_checker u_olv_mtl_rx_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .m_rx_valid(m_rx_valid),
    .m_rx_ready(m_rx_ready),
    .m_rx_vc   (m_rx_vc),
    .m_rx_data (m_rx_data),
    .req_valid (req_valid),
    .req_ready (req_ready),
    .req_header(req_header),
    .req_data  (req_data),
    .req_mask  (req_mask),
    .rsp_valid (rsp_valid),
    .rsp_ready (rsp_ready),
    .rsp_header(rsp_header),
    .rsp_data  (rsp_data),
    .malformed (malformed)
);
