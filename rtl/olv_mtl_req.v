// Olivares-MTL requester

`include "olv_mtl_defs.vh"

// We check each local request at s_req and either answer it locally or give it
// the lowest free tag and hand its message to the packer in the same cycle.
// Link responses from the receive unit are matched by tag against the state,
// operation and local ID kept per tag. One response register drives m_rsp,
// loaded in turn from the link and from local answers (LINK_RESET, TIMEOUT and
// the answers to s_req), and every tag ages on the global tick.

module olv_mtl_req #(
    parameter NUM_TAGS = 256,
    parameter ID_W     = 10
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

    // link state and configuration
    input wire                        tl_up,
    input wire                        tl_flushed,
    input wire                        cfg_enable,
    input wire [ `OLV_MTL_TICK_W-1:0] cfg_tick,
    input wire [`OLV_MTL_LIMIT_W-1:0] cfg_limit,

    // request messages to the packer
    output wire                          msg_valid,
    input  wire                          msg_ready,
    output wire [   `OLV_MTL_SLOT_W-1:0] msg_header,
    output wire [`OLV_MTL_NUM_LANES-1:0] msg_lanes,
    output wire                          msg_masked,
    output wire [   `OLV_MTL_MASK_W-1:0] msg_mask,
    output wire [   `OLV_MTL_DATA_W-1:0] msg_data,

    // response messages from the receive unit
    input  wire                       rsp_valid,
    output wire                       rsp_ready,
    output wire                       rsp_room,
    input  wire [`OLV_MTL_SLOT_W-1:0] rsp_header,
    input  wire [`OLV_MTL_DATA_W-1:0] rsp_data,

    // status and events
    output wire busy,
    output wire ev_bad_request,
    output wire ev_link_down,
    output wire ev_timeout,
    output wire ev_late,
    output wire ev_bad_response,
    output wire ev_request,
    output wire ev_response
);

  localparam TAG_W = $clog2(NUM_TAGS);
  localparam WIRE_TAG_W = `OLV_MTL_WIRE_TAG_W;
  localparam SLOT_W = `OLV_MTL_SLOT_W;
  localparam DATA_W = `OLV_MTL_DATA_W;
  localparam MASK_W = `OLV_MTL_MASK_W;
  localparam LANES = `OLV_MTL_NUM_LANES;
  localparam LINE_BYTES = MASK_W / LANES;
  localparam OP_W = `OLV_MTL_OP_W;
  localparam TYPE_W = `OLV_MTL_TYPE_W;
  localparam STATUS_W = `OLV_MTL_STATUS_W;
  localparam TICK_W = `OLV_MTL_TICK_W;
  localparam LIMIT_W = `OLV_MTL_LIMIT_W;

  localparam [OP_W-1:0] OP_READ = `OLV_MTL_OP_READ;
  localparam [OP_W-1:0] OP_WRITE = `OLV_MTL_OP_WRITE;
  localparam [OP_W-1:0] OP_ATOMIC = `OLV_MTL_OP_ATOMIC;

  localparam [STATUS_W-1:0] ST_OK = `OLV_MTL_ST_OK;
  localparam [STATUS_W-1:0] ST_BAD_REQUEST = `OLV_MTL_ST_BAD_REQUEST;
  localparam [STATUS_W-1:0] ST_LINK_DOWN = `OLV_MTL_ST_LINK_DOWN;
  localparam [STATUS_W-1:0] ST_TIMEOUT = `OLV_MTL_ST_TIMEOUT;
  localparam [STATUS_W-1:0] ST_LINK_RESET = `OLV_MTL_ST_LINK_RESET;

  localparam [LIMIT_W-1:0] LIMIT_MAX = {LIMIT_W{1'b1}};

  // Lowest set bit as {any, index}, by a tree of priority encoders. A node
  // with nothing set gives index 0, so its lower index bits need no select.
  function [TAG_W:0] lowest_index;
    input [NUM_TAGS-1:0] bits;
    reg     [      NUM_TAGS-1:0] found;
    reg     [NUM_TAGS*TAG_W-1:0] index;
    reg                          low_found;
    reg                          high_found;
    reg     [         TAG_W-1:0] low_index;
    reg     [         TAG_W-1:0] high_index;
    integer                      level;
    integer                      node;
    begin
      found = bits;
      index = {(NUM_TAGS * TAG_W) {1'b0}};
      for (level = 0; level < TAG_W; level = level + 1) begin
        for (node = 0; node < (NUM_TAGS >> (level + 1)); node = node + 1) begin
          low_found = found[2*node];
          high_found = found[2*node+1];
          low_index = index[2*node*TAG_W+:TAG_W];
          high_index = index[(2*node+1)*TAG_W+:TAG_W];
          found[node] = low_found | high_found;
          index[node*TAG_W+:TAG_W] = low_index | ({TAG_W{!low_found}} & high_index);
          index[node*TAG_W+level] = !low_found && high_found;
        end
      end
      lowest_index = {found[0], index[TAG_W-1:0]};
    end
  endfunction

  // per-tag state
  reg  [        NUM_TAGS-1:0] outstanding_reg;
  reg  [        NUM_TAGS-1:0] quarantined_reg;
  reg  [        NUM_TAGS-1:0] timeout_mark_reg;
  reg  [        NUM_TAGS-1:0] reset_mark_reg;
  reg  [NUM_TAGS*LIMIT_W-1:0] age_reg;
  wire [   NUM_TAGS*OP_W-1:0] op_table;
  wire [   NUM_TAGS*ID_W-1:0] id_table;
  wire [        NUM_TAGS-1:0] outstanding_next;
  wire [        NUM_TAGS-1:0] quarantined_next;
  wire [        NUM_TAGS-1:0] timeout_mark_next;
  wire [        NUM_TAGS-1:0] reset_mark_next;
  wire [NUM_TAGS*LIMIT_W-1:0] age_next;
  wire [        NUM_TAGS-1:0] timeout_marked;
  wire [        NUM_TAGS-1:0] free_tags;
  wire [             TAG_W:0] alloc_found;
  wire [        NUM_TAGS-1:0] alloc_one_hot;
  wire [           TAG_W-1:0] alloc_tag;
  wire                        free_any;

  // tick and limit
  reg  [          TICK_W-1:0] tick_count_reg;
  reg                         tick_reg;
  wire                        tick_hit;
  wire [         LIMIT_W-1:0] limit;

  // request checks
  wire [                 1:0] first_line;
  wire [                 2:0] line_end;
  wire [           LANES-1:0] line_lanes;
  wire [           LANES-1:0] full_lines;
  wire [          MASK_W-1:0] line_bytes;
  wire                        op_read;
  wire                        op_write;
  wire                        op_atomic;
  wire                        lines_bad;
  wire                        mask_bad;
  wire                        atomic_bad;
  wire                        request_bad;
  wire                        link_down;
  wire                        wait_expired;
  wire                        answer_here;
  wire [        STATUS_W-1:0] answer_status;
  wire                        send_ok;
  wire                        accept;
  wire                        accept_answer;
  wire                        accept_send;
  reg  [         LIMIT_W-1:0] wait_count_reg;

  // request message
  reg  [          TYPE_W-1:0] msg_type;
  reg  [          SLOT_W-1:0] header;
  wire [      WIRE_TAG_W-1:0] wire_tag;

  // link response lookup
  wire [          TYPE_W-1:0] rsp_type;
  wire [           TAG_W-1:0] rsp_tag;
  wire [        NUM_TAGS-1:0] rsp_one_hot;
  wire [            OP_W-1:0] rsp_op;
  wire [            ID_W-1:0] rsp_id;
  wire                        rsp_outstanding;
  wire                        rsp_quarantined;
  wire                        rsp_reset_mark;
  wire                        rsp_type_ok;
  wire                        rsp_deliverable;
  wire                        rsp_taken;
  wire                        rsp_late;
  wire                        rsp_bad;
  wire                        rsp_atomic;

  // local answers from the tag table
  reg                         reset_any_reg;
  reg                         timeout_any_reg;
  wire                        reset_any_next;
  wire                        timeout_any_next;
  wire                        reset_any;
  wire                        timeout_any;
  wire                        tag_wait;
  wire [             TAG_W:0] reset_found;
  wire [             TAG_W:0] timeout_found;
  wire [             TAG_W:0] local_found;
  wire [        NUM_TAGS-1:0] local_one_hot;
  wire [           TAG_W-1:0] local_tag;
  wire [            ID_W-1:0] local_tag_id;

  // one answer to s_req waiting for the response register
  reg  [            ID_W-1:0] answer_id_reg;
  reg  [        STATUS_W-1:0] answer_status_reg;
  wire                        answer_valid;
  wire                        answer_leave;

  // response register and its two classes
  reg                         out_valid_reg;
  reg  [            ID_W-1:0] out_id_reg;
  reg  [        STATUS_W-1:0] out_status_reg;
  reg  [          DATA_W-1:0] out_data_reg;
  wire                        data_clk;
  reg                         prefer_local_reg;
  wire                        out_load;
  wire                        link_wait;
  wire                        local_wait;
  wire                        link_win;
  wire                        local_win;
  wire                        bypass;
  wire                        load_link;
  wire                        load_local;
  wire                        load_tag;
  wire                        load_bypass;
  reg  [            ID_W-1:0] local_id;
  reg  [        STATUS_W-1:0] local_status;

  // events
  reg                         answer_event_reg;
  wire [        STATUS_W-1:0] answer_event_status;
  reg                         ev_timeout_reg;
  reg                         ev_late_reg;
  reg                         ev_bad_response_reg;
  reg                         ev_request_reg;
  reg                         ev_response_reg;

  // tick
  assign tick_hit = ({1'b0, tick_count_reg} + 1'b1) >= {1'b0, cfg_tick};

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_count_reg <= {TICK_W{1'b0}};
      tick_reg <= 1'b0;
    end else begin
      tick_count_reg <= tick_hit ? {TICK_W{1'b0}} : tick_count_reg + 1'b1;
      tick_reg <= tick_hit;
    end
  end

  assign limit = (cfg_limit == {LIMIT_W{1'b0}}) ? {{(LIMIT_W - 1) {1'b0}}, 1'b1} : cfg_limit;

  // request checks
  assign op_read = (s_req_op == OP_READ);
  assign op_write = (s_req_op == OP_WRITE);
  assign op_atomic = (s_req_op == OP_ATOMIC);
  assign first_line = s_req_addr[`OLV_MTL_LINE_SEL];
  assign line_end = {1'b0, first_line} + s_req_lines;
  assign lines_bad = (s_req_addr[5:0] != 6'd0) || (s_req_lines == 3'd0) || (s_req_lines > 3'd4) ||
                     (line_end > 3'd4);

  assign line_lanes = ({LANES{1'b1}} << first_line) & ~({LANES{1'b1}} << line_end);

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign full_lines[lane] = &s_req_mask[lane*LINE_BYTES+:LINE_BYTES];
      assign line_bytes[lane*LINE_BYTES+:LINE_BYTES] = {LINE_BYTES{line_lanes[lane]}};
    end
  endgenerate

  assign mask_bad = |(s_req_mask & ~line_bytes);
  assign atomic_bad = (s_req_amo_op > `OLV_MTL_AMO_LAST) || (s_req_addr[1:0] != 2'd0) ||
                      (s_req_amo_size && s_req_addr[2]);
  assign request_bad = (op_read && lines_bad) || (op_write && (lines_bad || mask_bad)) ||
                       (op_atomic && atomic_bad) || (!op_read && !op_write && !op_atomic);

  // wait at s_req, counted in ticks
  always @(posedge clk) begin
    if (!rst_n) begin
      wait_count_reg <= {LIMIT_W{1'b0}};
    end else if (!s_req_valid || accept) begin
      wait_count_reg <= {LIMIT_W{1'b0}};
    end else if (tick_reg && (wait_count_reg != LIMIT_MAX)) begin
      wait_count_reg <= wait_count_reg + 1'b1;
    end
  end

  assign wait_expired = (wait_count_reg >= limit);
  assign link_down = !tl_up || !cfg_enable;
  assign answer_here = request_bad || link_down || wait_expired;
  assign answer_status = request_bad ? ST_BAD_REQUEST : (link_down ? ST_LINK_DOWN : ST_TIMEOUT);

  // A request can be sent only when a tag is free, and never in the cycle of a
  // flush because the packer takes nothing then.
  assign send_ok = free_any && !tl_flushed;

  assign msg_valid = rst_n && s_req_valid && !answer_here && send_ok;
  assign s_req_ready = rst_n && (answer_here ? (!answer_valid || answer_leave) :
                                 (send_ok && msg_ready));
  // The two kinds of acceptance are formed apart, so that a local answer
  // into the response register never waits on the packer's ready, which
  // comes late from the memory's response tag through the completer.
  assign accept_answer = rst_n && s_req_valid && answer_here && (!answer_valid || answer_leave);
  assign accept_send = rst_n && s_req_valid && !answer_here && send_ok && msg_ready;
  assign accept = accept_answer || accept_send;

  // tag free list
  assign free_tags = ~(outstanding_reg | quarantined_reg);
  assign free_any = |free_tags;
  assign alloc_found = lowest_index(free_tags);
  assign alloc_tag = alloc_found[TAG_W-1:0];
  assign alloc_one_hot = {{(NUM_TAGS - 1) {1'b0}}, alloc_found[TAG_W]} << alloc_tag;

  // request message
  always @(*) begin
    case (s_req_op)
      OP_READ:   msg_type = `OLV_MTL_T_READ;
      OP_ATOMIC: msg_type = `OLV_MTL_T_ATOMIC;
      default:   msg_type = msg_masked ? `OLV_MTL_T_WRITE_MASKED : `OLV_MTL_T_WRITE;
    endcase
  end

  assign wire_tag = {{(WIRE_TAG_W - TAG_W) {1'b0}}, alloc_tag};

  always @(*) begin
    header = {SLOT_W{1'b0}};
    header[`OLV_MTL_H_TYPE] = msg_type;
    header[`OLV_MTL_H_TAG] = wire_tag;
    header[`OLV_MTL_H_ORDERED] = s_req_ordered;
    if (op_atomic) begin
      header[`OLV_MTL_H_ADDR] = s_req_addr;
      header[`OLV_MTL_H_AMO_OP] = s_req_amo_op;
      header[`OLV_MTL_H_AMO_SIZE] = s_req_amo_size;
    end else begin
      header[`OLV_MTL_H_LINE_ADDR]  = s_req_addr[`OLV_MTL_ADDR_W-1:6];
      header[`OLV_MTL_H_LINE_COUNT] = s_req_lines[1:0] - 1'b1;
    end
  end

  assign msg_header = header;
  assign msg_lanes = op_atomic ? (4'b0001 << first_line) : (op_write ? line_lanes : {LANES{1'b0}});
  assign msg_masked = op_write && |(line_lanes & ~full_lines);
  assign msg_mask = s_req_mask;
  assign msg_data = s_req_data;

  // link response lookup
  assign rsp_type = rsp_header[`OLV_MTL_H_TYPE];
  assign rsp_tag = rsp_header[TAG_W+3:4];
  assign rsp_one_hot = {{(NUM_TAGS - 1) {1'b0}}, 1'b1} << rsp_tag;
  assign rsp_op = op_table[rsp_tag*OP_W+:OP_W];
  assign rsp_id = id_table[rsp_tag*ID_W+:ID_W];
  assign rsp_outstanding = outstanding_reg[rsp_tag];
  assign rsp_quarantined = quarantined_reg[rsp_tag];
  assign rsp_reset_mark = reset_mark_reg[rsp_tag];
  assign rsp_type_ok = ((rsp_op == OP_READ) && (rsp_type == `OLV_MTL_T_READ_DATA)) ||
                       ((rsp_op == OP_WRITE) && (rsp_type == `OLV_MTL_T_WRITE_DONE)) ||
                       ((rsp_op == OP_ATOMIC) && (rsp_type == `OLV_MTL_T_ATOMIC_DONE));
  assign rsp_deliverable = rsp_outstanding && !rsp_reset_mark && rsp_type_ok;
  assign rsp_atomic = (rsp_type == `OLV_MTL_T_ATOMIC_DONE);

  // Fields of other response types and wire tag bits above NUM_TAGS are unused.
  wire unused_header_bits = ^{rsp_header[SLOT_W-1:82], rsp_header[`OLV_MTL_H_TAG]};

  // A response that is dropped goes at once. A deliverable one waits for the
  // response register, and nothing is taken in the cycle of a flush. The
  // receive unit forms m_rx_ready from rsp_room, which never looks at the
  // message's tag, because m_rx_ready goes on to the replay layer's RAM
  // address in the same cycle. Whenever a message is presented, rsp_room
  // implies rsp_ready, and a dropped last message without room only leaves
  // the flit register empty for a cycle.
  assign rsp_ready = rst_n && !tl_flushed && (!rsp_deliverable || load_link);
  assign rsp_room = rst_n && !tl_flushed && out_load && (!local_wait || !prefer_local_reg);
  assign rsp_taken = rsp_valid && rsp_ready;
  assign rsp_late = rsp_taken && rsp_quarantined;
  assign rsp_bad = rsp_taken && !rsp_quarantined && !rsp_deliverable;

  // local answers from the tag table, lowest tag first
  // Whether any mark is set is registered, from the marks' next values, so
  // that it equals the OR of the marks in every cycle. The OR of 256 marks
  // would otherwise sit on rsp_room and so on m_rx_ready. A link load comes
  // late from the tag lookup, so for the timeout marks it only picks between
  // ORs formed ahead of it. This relies on a link load and a tag load never
  // coming in the same cycle.
  assign reset_any_next = |reset_mark_next;
  assign timeout_any_next = !tl_flushed && (load_tag ? |(timeout_marked & ~local_one_hot) :
                                            (load_link ? |(timeout_marked & ~rsp_one_hot) :
                                             |timeout_marked));
  assign reset_any = reset_any_reg;
  assign timeout_any = timeout_any_reg;
  assign tag_wait = reset_any || timeout_any;
  assign reset_found = lowest_index(reset_mark_reg);
  assign timeout_found = lowest_index(timeout_mark_reg);
  assign local_found = reset_any ? reset_found : timeout_found;
  assign local_tag = local_found[TAG_W-1:0];
  assign local_one_hot = {{(NUM_TAGS - 1) {1'b0}}, local_found[TAG_W]} << local_tag;
  assign local_tag_id = id_table[local_tag*ID_W+:ID_W];

  // response register arbitration
  // Each load that serves one class makes the other class first for the next
  // load, so the classes take turns while both wait. An answer to s_req goes
  // straight into the register only when nothing else waits for it.
  assign out_load = !out_valid_reg || m_rsp_ready;
  assign link_wait = rsp_valid && rsp_deliverable && !tl_flushed;
  assign local_wait = tag_wait || answer_valid;
  assign link_win = link_wait && (!local_wait || !prefer_local_reg);
  assign local_win = local_wait && !link_win;
  assign bypass = accept_answer && !local_wait && !link_wait;
  assign load_link = out_load && link_win;
  assign load_local = out_load && local_win;
  assign load_tag = load_local && tag_wait;
  assign load_bypass = out_load && bypass;
  assign answer_leave = load_local && !tag_wait;

  always @(*) begin
    if (reset_any) begin
      local_id = local_tag_id;
      local_status = ST_LINK_RESET;
    end else if (timeout_any) begin
      local_id = local_tag_id;
      local_status = ST_TIMEOUT;
    end else if (answer_valid) begin
      local_id = answer_id_reg;
      local_status = answer_status_reg;
    end else begin
      local_id = s_req_id;
      local_status = answer_status;
    end
  end

  // An empty slot holds ST_OK, which no local answer carries, so the status
  // also tells whether an answer waits.
  assign answer_valid = (answer_status_reg != ST_OK);

  always @(posedge clk) begin
    if (!rst_n) begin
      answer_status_reg <= ST_OK;
    end else if (accept_answer && !load_bypass) begin
      answer_status_reg <= answer_status;
    end else if (answer_leave) begin
      answer_status_reg <= ST_OK;
    end
  end

  always @(posedge clk) begin
    if (accept_answer && !load_bypass) begin
      answer_id_reg <= s_req_id;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      prefer_local_reg <= 1'b0;
    end else if (out_load) begin
      out_valid_reg <= load_link || load_local || load_bypass;
      if (load_link) begin
        prefer_local_reg <= 1'b1;
      end else if (load_local || load_bypass) begin
        prefer_local_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load_link) begin
      out_id_reg <= rsp_id;
      out_status_reg <= rsp_header[`OLV_MTL_H_STATUS];
    end else if (load_local || load_bypass) begin
      out_id_reg <= local_id;
      out_status_reg <= local_status;
    end
  end

  // Data is loaded with link responses only, since local answers carry none.
  // The register is clock-gated, which saves an enable mux on each of its bits.
  olv_mtl_clock_gate u_data_gate (
      .clk      (clk),
      .enable   (load_link),
      .gated_clk(data_clk)
  );

  always @(posedge data_clk) begin
    if (rsp_atomic) begin
      out_data_reg <= {{(DATA_W - 64) {1'b0}}, rsp_header[`OLV_MTL_H_OLD_VALUE]};
    end else begin
      out_data_reg <= rsp_data;
    end
  end

  assign m_rsp_valid = rst_n && out_valid_reg;
  assign m_rsp_id = out_id_reg;
  assign m_rsp_status = out_status_reg;
  assign m_rsp_data = out_data_reg;

  // per-tag state
  // A TIMEOUT taken in the cycle of a flush frees its tag, as the flush frees
  // every quarantined tag. No link response and no new request is taken then.
  genvar tag;
  generate
    for (tag = 0; tag < NUM_TAGS; tag = tag + 1) begin : g_tag
      wire               alloc_here;
      wire               local_here;
      wire               deliver_here;
      wire               late_here;
      wire [LIMIT_W-1:0] age;
      wire [  LIMIT_W:0] age_step;
      wire               aging;
      wire               entry_clk;
      reg  [   OP_W-1:0] op_entry_reg;
      reg  [   ID_W-1:0] id_entry_reg;

      assign alloc_here = accept_send && alloc_one_hot[tag];
      assign local_here = load_tag && local_one_hot[tag];
      assign deliver_here = load_link && rsp_one_hot[tag];
      assign late_here = rsp_late && rsp_one_hot[tag];
      assign age = age_reg[tag*LIMIT_W+:LIMIT_W];
      assign age_step = {1'b0, age} + 1'b1;
      assign aging = tick_reg && outstanding_reg[tag] && !timeout_mark_reg[tag] &&
                     !reset_mark_reg[tag];

      assign outstanding_next[tag] = alloc_here ||
                                     (outstanding_reg[tag] && !local_here && !deliver_here);
      assign quarantined_next[tag] = !tl_flushed &&
                                     ((local_here && !reset_any) ||
                                      (quarantined_reg[tag] && !late_here));
      assign timeout_marked[tag] = timeout_mark_reg[tag] || (aging && (age_step >= {1'b0, limit}));
      assign reset_mark_next[tag] = !local_here &&
                                    (reset_mark_reg[tag] || (tl_flushed && outstanding_reg[tag]));
      assign timeout_mark_next[tag] = !tl_flushed && !local_here && !deliver_here &&
                                      timeout_marked[tag];
      assign age_next[tag*LIMIT_W+:LIMIT_W] = alloc_here ? {LIMIT_W{1'b0}} :
                                              ((aging && (age != LIMIT_MAX)) ?
                                               age_step[LIMIT_W-1:0] : age);

      // each entry of the tables has its own clock gate
      olv_mtl_clock_gate u_entry_gate (
          .clk      (clk),
          .enable   (alloc_here),
          .gated_clk(entry_clk)
      );

      always @(posedge entry_clk) begin
        op_entry_reg <= s_req_op;
        id_entry_reg <= s_req_id;
      end

      assign op_table[tag*OP_W+:OP_W] = op_entry_reg;
      assign id_table[tag*ID_W+:ID_W] = id_entry_reg;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg  <= {NUM_TAGS{1'b0}};
      quarantined_reg  <= {NUM_TAGS{1'b0}};
      timeout_mark_reg <= {NUM_TAGS{1'b0}};
      reset_mark_reg   <= {NUM_TAGS{1'b0}};
      timeout_any_reg  <= 1'b0;
      reset_any_reg    <= 1'b0;
    end else begin
      outstanding_reg  <= outstanding_next;
      quarantined_reg  <= quarantined_next;
      timeout_mark_reg <= timeout_mark_next;
      reset_mark_reg   <= reset_mark_next;
      timeout_any_reg  <= timeout_any_next;
      reset_any_reg    <= reset_any_next;
    end
  end

  always @(posedge clk) begin
    age_reg <= age_next;
  end

  assign busy = ~&free_tags;

  // events
  always @(posedge clk) begin
    if (!rst_n) begin
      answer_event_reg <= 1'b0;
      ev_timeout_reg <= 1'b0;
      ev_late_reg <= 1'b0;
      ev_bad_response_reg <= 1'b0;
      ev_request_reg <= 1'b0;
      ev_response_reg <= 1'b0;
    end else begin
      answer_event_reg <= accept_answer;
      ev_timeout_reg <= (load_local || load_bypass) && (local_status == ST_TIMEOUT);
      ev_late_reg <= rsp_late;
      ev_bad_response_reg <= rsp_bad;
      ev_request_reg <= accept_send;
      ev_response_reg <= load_link;
    end
  end

  // One flop marks an answer to s_req taken in the last cycle. That answer
  // now waits in the answer slot, or went straight into the response
  // register if the slot is empty, so its status gives the event.
  assign answer_event_status = answer_valid ? answer_status_reg : out_status_reg;
  assign ev_bad_request = answer_event_reg && (answer_event_status == ST_BAD_REQUEST);
  assign ev_link_down = answer_event_reg && (answer_event_status == ST_LINK_DOWN);
  assign ev_timeout = ev_timeout_reg;
  assign ev_late = ev_late_reg;
  assign ev_bad_response = ev_bad_response_reg;
  assign ev_request = ev_request_reg;
  assign ev_response = ev_response_reg;

endmodule
