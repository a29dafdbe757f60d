// Control message gathering per destination node
//
// Outgoing messages are written into a ring of 32 rows of four messages per node, spread over four lane
// RAMs so that one row (one cell word) is read per cycle. A node is due when it holds a cell's worth of
// messages or its oldest message has waited csr.gather_wait cycles, and only reachable nodes are served. One
// emitter reads the due node's rows into a cell as long as its messages, then hands it to spray. A node
// whose oldest message has waited AGE_LIMIT cycles unsent loses its waiting messages, which are counted.
module bcf_ctl_tx
  import bcf_pkg::*;
#(
    parameter int unsigned COUNT_W = 6,
    parameter int unsigned AGE_LIMIT = 512,
    parameter type msg_t = bcf_msg_t,
    parameter type cell_t = bcf_cell_t
) (
    input logic     clk,
    input logic     rst_n,
    input bcf_csr_t csr,

    // Messages from bcf_voq_ctl and bcf_egr_credit
    input  logic status_msg_valid,
    output logic status_msg_ready,
    input  msg_t status_msg,
    input  logic grant_msg_valid,
    output logic grant_msg_ready,
    input  msg_t grant_msg,

    input logic [NODES-1:0] reach_vec,

    // A restarted peer's waiting messages are discarded
    input logic                         restart_valid,
    input logic [NODE_W-1:0]            restart_node,
    input logic [ NODES-1:0][INC_W-1:0] peer_inc,

    // Control cells to bcf_spray
    output logic  ctl_cell_valid,
    input  logic  ctl_cell_ready,
    output cell_t ctl_cell,

    // Count events
    output logic               cell_sent,
    output logic [COUNT_W-1:0] msg_sent,
    output logic               msg_dropped,
    output logic [COUNT_W-1:0] msg_discarded,
    output logic [COUNT_W-1:0] msg_aged
);

  localparam int unsigned LANES = 4;
  localparam int unsigned ROWS = 32;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned SLOT_W = ROW_W + 2;

  localparam int unsigned AGE_W = 12;

  if (AGE_LIMIT >= 2 ** (AGE_W - 1)) begin : g_bad_age
    $error("bcf_ctl_tx: AGE_LIMIT %0d does not fit the stamps", AGE_LIMIT);
  end
  localparam int unsigned RAM_DEPTH = NODES * ROWS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(MSGS_PER_CELL);

  // Per-node ring state
  logic [ NODES-1:0][COUNT_W-1:0] count;
  logic [ NODES-1:0][  ROW_W-1:0] head;
  logic [ NODES-1:0][  AGE_W-1:0] stamp;
  logic [ NODES-1:0]              expired;
  logic [ AGE_W-1:0]              now;

  // Input choice, alternating when both inputs wait
  logic                           prefer_grant;
  logic                           running;
  logic                           take_grant;
  msg_t                           in_msg;
  logic                           in_valid;
  logic [NODE_W-1:0]              in_node;
  logic                           in_full;
  logic                           in_drop;
  logic                           in_write;
  logic                           discard;

  assign take_grant = grant_msg_valid && (prefer_grant || !status_msg_valid);
  assign in_valid = running && (status_msg_valid || grant_msg_valid);
  assign in_msg = take_grant ? grant_msg : status_msg;
  assign in_node = in_msg.node;
  assign in_full = count[in_node] == FULL_COUNT;
  assign discard = restart_valid && restart_node == in_node;
  // A full unreachable node would stall every other node behind it, so its message is dropped
  assign in_drop = in_valid && (in_full && !reach_vec[in_node] || discard);
  assign in_write = in_valid && !in_full && !discard;

  assign grant_msg_ready = take_grant && (in_write || in_drop);
  assign status_msg_ready = !take_grant && status_msg_valid && (in_write || in_drop);

  // Nothing is taken in reset or in the first cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_grant <= 1'b0;
    end else if (in_write || in_drop) begin
      prefer_grant <= !take_grant;
    end
  end

  // Emission start
  logic               start;
  logic [ NODE_W-1:0] start_node;
  logic [COUNT_W-1:0] start_count;
  logic [  ROW_W-1:0] start_rows;
  logic [  ROW_W-1:0] start_head;

  assign start_count = count[start_node];
  assign start_head  = head[start_node];
  assign start_rows  = ROW_W'((start_count + COUNT_W'(LANES - 1)) >> 2);

  // Aged node, one a cycle, taken when the emitter does not start in that cycle
  logic [  NODES-1:0] aged;
  logic [  NODES-1:0] aged_q;
  logic               drop_valid;
  logic [ NODE_W-1:0] drop_node;
  logic               drop;

  for (genvar node = 0; node < NODES; node++) begin : g_aged
    assign aged[node] = count[node] != 0 && now - stamp[node] >= AGE_W'(AGE_LIMIT);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aged_q <= '0;
    end else begin
      aged_q <= aged;
    end
  end

  always_comb begin
    drop_valid = 1'b0;
    drop_node  = '0;
    for (int node = NODES - 1; node >= 0; node--) begin
      if (aged_q[node]) begin
        drop_valid = 1'b1;
        drop_node  = NODE_W'(node);
      end
    end
  end

  // The registered pick is checked again, since the node may have been served or restarted since
  assign drop = drop_valid && !start && aged[drop_node]
             && !(restart_valid && restart_node == drop_node);

  // A start or a drop clears a node's waiting messages
  logic               clear;
  logic [ NODE_W-1:0] clear_node;
  logic [COUNT_W-1:0] clear_count;
  logic [  ROW_W-1:0] clear_head;
  logic [  ROW_W-1:0] clear_rows;

  assign clear       = start || drop;
  assign clear_node  = start ? start_node : drop_node;
  assign clear_count = count[clear_node];
  assign clear_head  = head[clear_node];
  assign clear_rows  = ROW_W'((clear_count + COUNT_W'(LANES - 1)) >> 2);

  // Write slot, moved past the rows leaving when the node is cleared in the same cycle
  logic              write_restart;
  logic [SLOT_W-1:0] write_slot;
  logic [ ROW_W-1:0] write_row;
  logic [       1:0] write_lane;

  assign write_restart = clear && clear_node == in_node;
  assign write_slot = write_restart ? {clear_head + clear_rows, 2'b00}
                                    : {head[in_node], 2'b00} + SLOT_W'(count[in_node]);
  assign write_row = write_slot[SLOT_W-1:2];
  assign write_lane = write_slot[1:0];

  // Ring state update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      head <= '0;
      stamp <= '0;
      expired <= '0;
      now <= '0;
    end else begin
      now <= now + 1'b1;
      for (int node = 0; node < NODES; node++) begin
        if (count[node] != 0 && now - stamp[node] >= csr.gather_wait) begin
          expired[node] <= 1'b1;
        end
      end
      if (clear) begin
        head[clear_node] <= clear_head + clear_rows;
        count[clear_node] <= '0;
        expired[clear_node] <= 1'b0;
      end
      if (restart_valid) begin
        count[restart_node]   <= '0;
        expired[restart_node] <= 1'b0;
      end
      if (in_write) begin
        count[in_node] <= write_restart ? COUNT_W'(1) : count[in_node] + 1'b1;
        if (write_restart || count[in_node] == 0) begin
          stamp[in_node]   <= now;
          expired[in_node] <= 1'b0;
        end
      end
    end
  end

  // Lane RAMs
  logic [     LANES-1:0][MSG_W-1:0] lane_rdata;
  logic                             read_enable;
  logic [RAM_ADDR_W-1:0]            read_addr;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    bcf_ram_1r1w #(
        .WIDTH(MSG_W),
        .DEPTH(RAM_DEPTH)
    ) u_ram (
        .clk  (clk),
        .we   (in_write && write_lane == 2'(lane)),
        .waddr({in_node, write_row}),
        .wdata(in_msg.msg),
        .re   (read_enable),
        .raddr(read_addr),
        .rdata(lane_rdata[lane])
    );
  end

  // Due nodes, registered
  logic [NODES-1:0] due;
  logic [NODES-1:0] due_q;

  for (genvar node = 0; node < NODES; node++) begin : g_due
    assign due[node] = count[node] != 0 && reach_vec[node] && (count[node] == FULL_COUNT || expired[node]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= '0;
    end else begin
      due_q <= due & ~(start ? NODES'(1) << start_node : '0);
    end
  end

  // Emitter: one node at a time
  typedef enum logic [1:0] {
    EMIT_IDLE,
    EMIT_READ,
    EMIT_DONE
  } emit_state_e;

  emit_state_e                     emit_state;
  logic        [       NODE_W-1:0] emit_node;
  logic        [      COUNT_W-1:0] emit_count;
  logic        [        ROW_W-1:0] emit_head;
  logic        [        ROW_W-1:0] emit_rows;
  logic        [        ROW_W-1:0] emit_row;
  logic                            data_valid;
  logic        [        ROW_W-1:0] data_row;
  logic        [CELL_W-WORD_W-1:0] build;
  logic                            out_free;
  logic        [        NODES-1:0] grant;

  bcf_rr_arb #(
      .N(NODES)
  ) u_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (due_q & reach_vec),
      .advance(start),
      .grant  (grant)
  );

  always_comb begin
    start_node = '0;
    for (int node = 0; node < NODES; node++) begin
      if (grant[node]) begin
        start_node = NODE_W'(node);
      end
    end
  end

  assign start = emit_state == EMIT_IDLE && |grant && count[start_node] != 0 && csr.enable
      && !(restart_valid && restart_node == start_node);
  assign read_enable = emit_state == EMIT_READ;
  assign read_addr = {emit_node, emit_head + emit_row};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_state <= EMIT_IDLE;
      emit_node  <= '0;
      emit_count <= '0;
      emit_head  <= '0;
      emit_rows  <= '0;
      emit_row   <= '0;
      data_valid <= 1'b0;
      data_row   <= '0;
    end else begin
      data_valid <= read_enable;
      data_row   <= emit_row;
      unique case (emit_state)
        EMIT_IDLE: begin
          if (start) begin
            emit_state <= EMIT_READ;
            emit_node  <= start_node;
            emit_count <= start_count;
            emit_head  <= start_head;
            emit_rows  <= start_rows;
            emit_row   <= '0;
          end
        end
        EMIT_READ: begin
          emit_row <= emit_row + 1'b1;
          if (emit_row + 1'b1 == emit_rows) begin
            emit_state <= EMIT_DONE;
          end
        end
        EMIT_DONE: begin
          if (!data_valid && out_free) begin
            emit_state <= EMIT_IDLE;
          end
        end
        default: emit_state <= EMIT_IDLE;
      endcase
    end
  end

  // Cell words, lanes past the message count zeroed
  always_ff @(posedge clk) begin
    if (start) begin
      build <= '0;
    end else if (data_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if ({data_row, 2'(lane)} < SLOT_W'(emit_count)) begin
          build[WORD_W*int'(data_row)+MSG_W*lane+:MSG_W] <= lane_rdata[lane];
        end
      end
    end
  end

  // Header and output register
  bcf_cell_hdr_t header;

  always_comb begin
    header = '0;
    header.kind = KIND_CONTROL;
    header.src = csr.node;
    header.dst = emit_node;
    header.src_inc = csr.incarnation;
    header.dst_inc = peer_inc[emit_node];
    header.len = PAYLOAD_W'({emit_count, 2'b00});
  end

  assign out_free = !ctl_cell_valid || ctl_cell_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_cell_valid <= 1'b0;
    end else if (emit_state == EMIT_DONE && !data_valid && out_free) begin
      ctl_cell_valid <= 1'b1;
    end else if (ctl_cell_ready) begin
      ctl_cell_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_state == EMIT_DONE && !data_valid && out_free) begin
      ctl_cell.data  <= {build, header};
      ctl_cell.words <= WORDS_W'(emit_rows) + 1'b1;
    end
  end

  assign cell_sent = ctl_cell_valid && ctl_cell_ready;
  bcf_cell_hdr_t sent_header;

  assign sent_header = ctl_cell.data[WORD_W-1:0];
  assign msg_sent = cell_sent ? COUNT_W'(sent_header.len >> 2) : '0;
  assign msg_dropped = in_drop && !discard;
  assign msg_aged = drop ? clear_count : '0;
  assign msg_discarded = restart_valid ? count[restart_node] + COUNT_W'(discard && in_valid) : '0;

  // Assertions
`ifndef SYNTHESIS
  // Aged nodes are dropped one a cycle, each as soon as the emitter is not starting
  for (genvar node = 0; node < NODES; node++) begin : g_age_check
    age_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
      count[node] != 0 |-> now - stamp[node] < AGE_W'(AGE_LIMIT + 2 * NODES));
  end
  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count[in_node] <= FULL_COUNT);
  start_has_messages :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> start_count != 0);
  cell_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_cell_valid && !ctl_cell_ready |=> ctl_cell_valid && $stable(
      ctl_cell
  ));
  status_stable :
  assume property (@(posedge clk) disable iff (!rst_n)
    status_msg_valid && !status_msg_ready |=> status_msg_valid && $stable(
      status_msg
  ));
  grant_stable :
  assume property (@(posedge clk) disable iff (!rst_n)
    grant_msg_valid && !grant_msg_ready |=> grant_msg_valid && $stable(
      grant_msg
  ));
`endif

endmodule
