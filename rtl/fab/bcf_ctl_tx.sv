// Control message gathering per destination node
//
// Grants and bcf_voq_ctl's messages gather in two separate rings per node, so that one of each
// is taken every cycle. Each ring has 32 rows of four messages per node in its own four lane RAMs.
// A node is due when both rings together hold a cell's worth of messages or its oldest message has
// waited csr.gather_wait cycles, and only reachable nodes are served. One emitter reads the due
// node's rows from both rings in step and packs the grants first and the other messages behind
// them into a cell as long as its messages. A node whose oldest message has waited AGE_LIMIT
// cycles unsent loses its waiting messages, which are counted.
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
    output logic [        1:0] msg_dropped,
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

  // Message sources, one ring each
  localparam int unsigned SOURCES = 2;
  localparam int unsigned SOURCE_GRANT = 0;
  localparam int unsigned SOURCE_STATUS = 1;

  // Per-node state, the total over both rings in count
  logic [SOURCES-1:0][  NODES-1:0][COUNT_W-1:0] ring_count;
  logic [SOURCES-1:0][  NODES-1:0][  ROW_W-1:0] ring_head;
  logic [  NODES-1:0][COUNT_W-1:0]              count;
  logic [  NODES-1:0][  AGE_W-1:0]              stamp;
  logic [  NODES-1:0]                           expired;
  logic [  AGE_W-1:0]                           now;

  // Intake, one message per source and cycle
  logic                                         running;
  msg_t [SOURCES-1:0]                           in_msg;
  logic [SOURCES-1:0]                           in_valid;
  logic [SOURCES-1:0][ NODE_W-1:0]              in_node;
  logic [SOURCES-1:0]                           in_full;
  logic                                         in_blocked;
  logic [SOURCES-1:0]                           in_drop;
  logic [SOURCES-1:0]                           in_write;
  logic [SOURCES-1:0]                           discard;
  logic                                         same_node;

  assign in_msg[SOURCE_GRANT] = grant_msg;
  assign in_msg[SOURCE_STATUS] = status_msg;
  assign in_valid[SOURCE_GRANT] = running && grant_msg_valid;
  assign in_valid[SOURCE_STATUS] = running && status_msg_valid;

  for (genvar source = 0; source < SOURCES; source++) begin : g_intake
    assign in_node[source] = in_msg[source].node;
    assign in_full[source] = count[in_node[source]] == FULL_COUNT;
    assign discard[source] = restart_valid && restart_node == in_node[source];
    // A full unreachable node would stall every other node behind it, so its message is dropped
    assign in_drop[source] = in_valid[source]
        && (in_full[source] && !reach_vec[in_node[source]] || discard[source]);
  end

  // The grant takes the last free slot of a node when both messages go there
  assign same_node = in_node[SOURCE_GRANT] == in_node[SOURCE_STATUS];
  assign in_blocked = in_write[SOURCE_GRANT] && same_node
      && count[in_node[SOURCE_STATUS]] == FULL_COUNT - 1'b1;
  assign in_write[SOURCE_GRANT] = in_valid[SOURCE_GRANT] && !in_full[SOURCE_GRANT] && !discard[SOURCE_GRANT];
  assign in_write[SOURCE_STATUS] = in_valid[SOURCE_STATUS] && !in_full[SOURCE_STATUS]
      && !discard[SOURCE_STATUS] && !in_blocked;

  assign grant_msg_ready = in_write[SOURCE_GRANT] || in_drop[SOURCE_GRANT];
  assign status_msg_ready = in_write[SOURCE_STATUS] || in_drop[SOURCE_STATUS];

  // Nothing is taken in reset or in the first cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Emission start
  logic                            start;
  logic [ NODE_W-1:0]              start_node;
  logic [SOURCES-1:0][COUNT_W-1:0] start_count;
  logic [SOURCES-1:0][  ROW_W-1:0] start_head;
  logic [SOURCES-1:0][  ROW_W-1:0] start_rows;

  for (genvar source = 0; source < SOURCES; source++) begin : g_start
    assign start_count[source] = ring_count[source][start_node];
    assign start_head[source]  = ring_head[source][start_node];
    assign start_rows[source]  = ROW_W'((start_count[source] + COUNT_W'(LANES - 1)) >> 2);
  end

  // Aged node, one a cycle, taken when the emitter does not start in that cycle
  logic [ NODES-1:0] aged;
  logic [ NODES-1:0] aged_q;
  logic              drop_valid;
  logic [NODE_W-1:0] drop_node;
  logic              drop;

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
  logic                          clear;
  logic [ NODE_W-1:0]            clear_node;
  logic [COUNT_W-1:0]            clear_count;
  logic [SOURCES-1:0][ROW_W-1:0] clear_head;
  logic [SOURCES-1:0][ROW_W-1:0] clear_rows;

  assign clear       = start || drop;
  assign clear_node  = start ? start_node : drop_node;
  assign clear_count = count[clear_node];

  for (genvar source = 0; source < SOURCES; source++) begin : g_clear
    assign clear_head[source] = ring_head[source][clear_node];
    assign clear_rows[source] = ROW_W'((ring_count[source][clear_node] + COUNT_W'(LANES - 1)) >> 2);
  end

  // Write slots, moved past the rows leaving when the node is cleared in the same cycle
  logic [SOURCES-1:0]             write_restart;
  logic [SOURCES-1:0][SLOT_W-1:0] write_slot;
  logic [SOURCES-1:0][ ROW_W-1:0] write_row;
  logic [SOURCES-1:0][       1:0] write_lane;

  for (genvar source = 0; source < SOURCES; source++) begin : g_slot
    assign write_restart[source] = clear && clear_node == in_node[source];
    assign write_slot[source] = write_restart[source]
        ? {clear_head[source] + clear_rows[source], 2'b00}
        : {ring_head[source][in_node[source]], 2'b00} + SLOT_W'(ring_count[source][in_node[source]]);
    assign write_row[source] = write_slot[source][SLOT_W-1:2];
    assign write_lane[source] = write_slot[source][1:0];
  end

  // Node totals after this cycle's writes
  logic [SOURCES-1:0][COUNT_W-1:0] total_next;

  for (genvar source = 0; source < SOURCES; source++) begin : g_total
    assign total_next[source] = (write_restart[source] ? '0 : count[in_node[source]])
        + COUNT_W'(in_write[source]) + COUNT_W'(in_write[SOURCES-1-source] && same_node);
  end

  // Ring state update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_count <= '0;
      ring_head <= '0;
      count <= '0;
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
        for (int source = 0; source < SOURCES; source++) begin
          ring_head[source][clear_node]  <= clear_head[source] + clear_rows[source];
          ring_count[source][clear_node] <= '0;
        end
        count[clear_node]   <= '0;
        expired[clear_node] <= 1'b0;
      end
      if (restart_valid) begin
        for (int source = 0; source < SOURCES; source++) begin
          ring_count[source][restart_node] <= '0;
        end
        count[restart_node]   <= '0;
        expired[restart_node] <= 1'b0;
      end
      for (int source = 0; source < SOURCES; source++) begin
        if (in_write[source]) begin
          ring_count[source][in_node[source]] <= write_restart[source] ? COUNT_W'(1)
              : ring_count[source][in_node[source]] + 1'b1;
          count[in_node[source]] <= total_next[source];
          if (write_restart[source] || count[in_node[source]] == 0) begin
            stamp[in_node[source]]   <= now;
            expired[in_node[source]] <= 1'b0;
          end
        end
      end
    end
  end

  // Lane RAMs, one set per ring
  logic [SOURCES-1:0][     LANES-1:0][MSG_W-1:0] lane_rdata;
  logic                                          read_enable;
  logic [SOURCES-1:0][RAM_ADDR_W-1:0]            read_addr;

  for (genvar source = 0; source < SOURCES; source++) begin : g_ring
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      bcf_ram_1r1w #(
          .WIDTH(MSG_W),
          .DEPTH(RAM_DEPTH)
      ) u_ram (
          .clk  (clk),
          .we   (in_write[source] && write_lane[source] == 2'(lane)),
          .waddr({in_node[source], write_row[source]}),
          .wdata(in_msg[source].msg),
          .re   (read_enable),
          .raddr(read_addr[source]),
          .rdata(lane_rdata[source][lane])
      );
    end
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

  // Emitter: one node at a time, both rings read in step
  typedef enum logic [1:0] {
    EMIT_IDLE,
    EMIT_READ,
    EMIT_DONE
  } emit_state_e;

  emit_state_e                                  emit_state;
  logic        [       NODE_W-1:0]              emit_node;
  logic        [      SOURCES-1:0][COUNT_W-1:0] emit_count;
  logic        [      SOURCES-1:0][  ROW_W-1:0] emit_head;
  logic        [      COUNT_W-1:0]              emit_total;
  logic        [        ROW_W-1:0]              emit_rows;
  logic        [        ROW_W-1:0]              emit_row;
  logic                                         data_valid;
  logic        [        ROW_W-1:0]              data_row;
  logic        [CELL_W-WORD_W-1:0]              build;
  logic                                         out_free;
  logic        [        NODES-1:0]              grant;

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

  for (genvar source = 0; source < SOURCES; source++) begin : g_read
    assign read_addr[source] = {emit_node, emit_head[source] + emit_row};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_state <= EMIT_IDLE;
      emit_node  <= '0;
      emit_count <= '0;
      emit_head  <= '0;
      emit_total <= '0;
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
            emit_node <= start_node;
            emit_count <= start_count;
            emit_head <= start_head;
            emit_total <= count[start_node];
            emit_rows  <= start_rows[SOURCE_GRANT] > start_rows[SOURCE_STATUS]
                        ? start_rows[SOURCE_GRANT] : start_rows[SOURCE_STATUS];
            emit_row <= '0;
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

  // Cell words: grants from slot 0, the other messages right behind them, slots past the total zeroed
  localparam int unsigned SLOTS = (CELL_W - WORD_W) / MSG_W;

  logic [SLOTS-1:0]           slot_grant;
  logic [SLOTS-1:0]           slot_status;
  logic [SLOTS-1:0][     1:0] slot_status_lane;
  logic [SLOTS-1:0][SLOT_W:0] slot_status_index;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_pick
    assign slot_grant[slot] = slot / LANES == int'(data_row) && slot < int'(emit_count[SOURCE_GRANT]);
    assign slot_status_index[slot] = (SLOT_W + 1)'(slot) - (SLOT_W + 1)'(emit_count[SOURCE_GRANT]);
    assign slot_status_lane[slot] = slot_status_index[slot][1:0];
    assign slot_status[slot] = slot >= int'(emit_count[SOURCE_GRANT])
        && slot_status_index[slot][SLOT_W:2] == (SLOT_W - 1)'(data_row)
        && slot_status_index[slot] < (SLOT_W + 1)'(emit_count[SOURCE_STATUS]);
  end

  always_ff @(posedge clk) begin
    if (start) begin
      build <= '0;
    end else if (data_valid) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_grant[slot]) begin
          build[MSG_W*slot+:MSG_W] <= lane_rdata[SOURCE_GRANT][slot%LANES];
        end else if (slot_status[slot]) begin
          build[MSG_W*slot+:MSG_W] <= lane_rdata[SOURCE_STATUS][slot_status_lane[slot]];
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
    header.len = PAYLOAD_W'({emit_total, 2'b00});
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
      ctl_cell.words <= WORDS_W'((emit_total + COUNT_W'(LANES - 1)) >> 2) + 1'b1;
    end
  end

  assign cell_sent = ctl_cell_valid && ctl_cell_ready;
  bcf_cell_hdr_t sent_header;

  assign sent_header = ctl_cell.data[WORD_W-1:0];
  assign msg_sent = cell_sent ? COUNT_W'(sent_header.len >> 2) : '0;
  assign msg_dropped = 2'(in_drop[SOURCE_GRANT] && !discard[SOURCE_GRANT])
      + 2'(in_drop[SOURCE_STATUS] && !discard[SOURCE_STATUS]);
  assign msg_aged = drop ? clear_count : '0;
  assign msg_discarded = restart_valid
      ? count[restart_node] + COUNT_W'(in_drop[SOURCE_GRANT] && discard[SOURCE_GRANT])
      + COUNT_W'(in_drop[SOURCE_STATUS] && discard[SOURCE_STATUS]) : '0;

  // Assertions
`ifndef SYNTHESIS
  // Aged nodes are dropped one a cycle, each as soon as the emitter is not starting
  for (genvar node = 0; node < NODES; node++) begin : g_age_check
    age_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
      count[node] != 0 |-> now - stamp[node] < AGE_W'(AGE_LIMIT + 2 * NODES));
  end
  for (genvar node = 0; node < NODES; node++) begin : g_count_check
    count_is_total :
    assert property (@(posedge clk) disable iff (!rst_n)
      count[node] <= FULL_COUNT
      && count[node] == ring_count[SOURCE_GRANT][node] + ring_count[SOURCE_STATUS][node]);
  end
  start_has_messages :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> count[start_node] != 0);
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
