// Control message gathering per destination node
//
// Grants and the two message lanes of bcf_voq_ctl gather in three rings per node, one for each
// input, so that all three are taken in the same cycle and every lane RAM sees one write at most.
// A node is due when its rings together hold a cell's worth of messages or its oldest message has
// waited csr.gather_wait cycles, and only reachable nodes are served. A message waits for a full
// node for at most FULL_WAIT cycles. The emitter reads the due
// node's rows from the three rings in step and starts the next node as it reads the last row, so
// cells leave back to back. A node whose oldest message has waited AGE_LIMIT cycles unsent loses
// its waiting messages, which are counted. When our announcing toward an idle node ends, a filler
// message is counted in for it, so that a cell without announce goes out. A cell whose node restarts
// while it is read was gathered for the old incarnation and is dropped.
module bcf_ctl_tx
  import bcf_pkg::*;
#(
    parameter int unsigned COUNT_W = 6,
    parameter int unsigned AGE_LIMIT = 512,
    parameter int unsigned FULL_WAIT = 64,
    parameter type msg_t = bcf_msg_t,
    parameter type cell_t = bcf_cell_t
) (
    input logic     clk,
    input logic     rst_n,
    input bcf_csr_t csr,

    // Messages from bcf_voq_ctl and bcf_egr_credit
    input  logic [MSG_LANES-1:0] status_msg_valid,
    output logic [MSG_LANES-1:0] status_msg_ready,
    input  msg_t [MSG_LANES-1:0] status_msg,
    input  logic                 grant_msg_valid,
    output logic                 grant_msg_ready,
    input  msg_t                 grant_msg,

    input logic [NODES-1:0] reach_vec,

    // A restarted peer's waiting messages are discarded
    input logic                         restart_valid,
    input logic [NODE_W-1:0]            restart_node,
    input logic [ NODES-1:0][INC_W-1:0] peer_inc,

    // Restart handshake flags per peer, from bcf_ctl_rx
    input logic [NODES-1:0] announcing,
    input logic [NODES-1:0] answering,

    // Control cells to bcf_spray
    output logic  ctl_cell_valid,
    input  logic  ctl_cell_ready,
    output cell_t ctl_cell,

    // Count events
    output logic               cell_sent,
    output logic [COUNT_W-1:0] msg_sent,
    output logic [        1:0] msg_dropped,
    output logic [  COUNT_W:0] msg_discarded,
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

  // Message sources, one ring each, in the order they take a node's last free places
  localparam int unsigned SOURCES = 1 + MSG_LANES;
  localparam int unsigned SOURCE_GRANT = 0;

  // Per-node state, the total over the rings in count
  logic [SOURCES-1:0][  NODES-1:0][COUNT_W-1:0] ring_count;
  logic [SOURCES-1:0][  NODES-1:0][  ROW_W-1:0] ring_head;
  logic [  NODES-1:0][COUNT_W-1:0]              count;
  logic [  NODES-1:0][  AGE_W-1:0]              stamp;
  logic [  NODES-1:0]                           expired;
  logic [  NODES-1:0]                           padded;
  logic [  AGE_W-1:0]                           now;

  // Intake, one message per source and cycle
  logic                                         running;
  msg_t [SOURCES-1:0]                           in_msg;
  logic [SOURCES-1:0]                           in_valid;
  logic [SOURCES-1:0][ NODE_W-1:0]              in_node;
  logic [SOURCES-1:0]                           in_full;
  logic [SOURCES-1:0]                           in_drop;
  logic [SOURCES-1:0]                           in_write;
  logic [SOURCES-1:0]                           discard;

  assign in_msg[SOURCE_GRANT]   = grant_msg;
  assign in_valid[SOURCE_GRANT] = running && grant_msg_valid;

  for (genvar lane = 0; lane < MSG_LANES; lane++) begin : g_lane_in
    assign in_msg[SOURCE_GRANT+1+lane]   = status_msg[lane];
    assign in_valid[SOURCE_GRANT+1+lane] = running && status_msg_valid[lane];
  end

  // The reach vector is registered at the port, because it feeds the pick and the intake of all
  // 64 nodes and arrives late from spray. A cell started on the old bit is dropped in spray.
  logic [NODES-1:0] reach;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reach <= '0;
    end else begin
      reach <= reach_vec;
    end
  end

  // Cycles each input's message has waited for a full node
  localparam int unsigned WAIT_W = $clog2(FULL_WAIT + 1);

  logic [SOURCES-1:0][WAIT_W-1:0] in_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_wait <= '0;
    end else begin
      for (int source = 0; source < SOURCES; source++) begin
        if (!in_valid[source] || in_write[source] || in_drop[source]) begin
          in_wait[source] <= '0;
        end else if (32'(in_wait[source]) < FULL_WAIT) begin
          in_wait[source] <= in_wait[source] + 1'b1;
        end
      end
    end
  end

  for (genvar source = 0; source < SOURCES; source++) begin : g_intake
    // Places taken in the same cycle by the sources ahead, so the grant is placed first
    logic [COUNT_W-1:0] ahead;

    always_comb begin
      ahead = '0;
      for (int other = 0; other < source; other++) begin
        ahead += COUNT_W'(in_write[other] && in_node[other] == in_node[source]);
      end
    end

    assign in_write[source] = in_valid[source] && !discard[source]
        && count[in_node[source]] + ahead < FULL_COUNT;
    assign in_node[source] = in_msg[source].node;
    assign in_full[source] = count[in_node[source]] == FULL_COUNT;
    assign discard[source] = restart_valid && restart_node == in_node[source];
    // A full unreachable node would stall every other node behind it, so its message is dropped,
    // and so is one that a reachable full node has kept waiting for FULL_WAIT cycles
    assign in_drop[source] = in_valid[source] && (discard[source] || in_full[source]
        && (!reach[in_node[source]] || 32'(in_wait[source]) >= FULL_WAIT));
  end

  assign grant_msg_ready = in_write[SOURCE_GRANT] || in_drop[SOURCE_GRANT];

  for (genvar lane = 0; lane < MSG_LANES; lane++) begin : g_lane_ready
    assign status_msg_ready[lane] = in_write[SOURCE_GRANT+1+lane] || in_drop[SOURCE_GRANT+1+lane];
  end

  // Nothing is taken in reset or in the first cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Filler at the end of announcing
  // The filler has no ring entry. It only adds one to the node's count, and the cell builder pads
  // the slot past the ring messages with zeros. A node that already holds or takes a message needs
  // none, since that message's cell is built after the end.
  logic [NODES-1:0] announced;
  logic [NODES-1:0] written;
  logic [NODES-1:0] filler;
  logic [NODES-1:0] filler_discard;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      announced <= '1;
    end else begin
      announced <= announcing;
    end
  end

  always_comb begin
    written = '0;
    for (int source = 0; source < SOURCES; source++) begin
      written |= in_write[source] ? NODES'(1) << in_node[source] : '0;
    end
  end

  for (genvar node = 0; node < NODES; node++) begin : g_filler
    logic ended;

    assign ended = announced[node] && !announcing[node] && count[node] == 0 && !written[node];
    assign filler_discard[node] = ended && restart_valid && restart_node == NODE_W'(node);
    assign filler[node] = ended && !filler_discard[node];
  end

  // Emission start
  logic                            start;
  logic [ NODE_W-1:0]              start_node;
  logic [SOURCES-1:0][COUNT_W-1:0] start_count;
  logic [SOURCES-1:0][  ROW_W-1:0] start_head;
  logic [SOURCES-1:0][  ROW_W-1:0] start_rows;
  logic [  ROW_W-1:0]              start_rows_max;

  for (genvar source = 0; source < SOURCES; source++) begin : g_start
    assign start_count[source] = ring_count[source][start_node];
    assign start_head[source]  = ring_head[source][start_node];
    assign start_rows[source]  = ROW_W'((start_count[source] + COUNT_W'(LANES - 1)) >> 2);
  end

  always_comb begin
    start_rows_max = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (start_rows[source] > start_rows_max) begin
        start_rows_max = start_rows[source];
      end
    end
  end

  // Aged node, one a cycle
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

  // The registered pick is checked again, since the node may have been served or restarted since.
  // A drop goes ahead of a start, because starts can follow each other every cycle.
  assign drop = drop_valid && aged[drop_node] && !(restart_valid && restart_node == drop_node);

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

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      total_next[source] = write_restart[source] ? '0 : count[in_node[source]];
      for (int other = 0; other < SOURCES; other++) begin
        total_next[source] += COUNT_W'(in_write[other] && in_node[other] == in_node[source]);
      end
    end
  end

  // Ring state update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_count <= '0;
      ring_head <= '0;
      count <= '0;
      stamp <= '0;
      expired <= '0;
      padded <= '0;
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
        padded[clear_node]  <= 1'b0;
      end
      if (restart_valid) begin
        for (int source = 0; source < SOURCES; source++) begin
          ring_count[source][restart_node] <= '0;
        end
        count[restart_node]   <= '0;
        expired[restart_node] <= 1'b0;
        padded[restart_node]  <= 1'b0;
      end
      for (int node = 0; node < NODES; node++) begin
        if (filler[node]) begin
          count[node]   <= COUNT_W'(1);
          stamp[node]   <= now;
          expired[node] <= 1'b0;
          padded[node]  <= 1'b1;
        end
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
    assign due[node] = count[node] != 0 && reach[node] && (count[node] == FULL_COUNT || expired[node]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= '0;
    end else begin
      due_q <= due & ~(start ? NODES'(1) << start_node : '0);
    end
  end

  // Emitter
  // A cell is counted from its start until it leaves the output queue. Up to OUT_CELLS are in
  // flight, enough to start a one-row cell every cycle while spray takes one every cycle.
  localparam int unsigned OUT_CELLS = 4;
  localparam int unsigned OUT_W = $clog2(OUT_CELLS + 1);

  logic                             read_active;
  logic                             read_last;
  logic  [ NODE_W-1:0]              read_node;
  logic  [SOURCES-1:0][  ROW_W-1:0] read_head;
  logic  [SOURCES-1:0][COUNT_W-1:0] read_count;
  logic  [COUNT_W-1:0]              read_total;
  logic  [  ROW_W-1:0]              read_rows;
  logic  [  ROW_W-1:0]              read_row;
  logic  [  OUT_W-1:0]              in_flight;
  logic                             out_push;
  logic                             out_ready;
  logic                             out_pop;
  logic                             read_notice;
  logic                             read_cut;
  logic                             data_cut;
  logic                             cell_cut;
  cell_t                            out_cell;
  logic  [  NODES-1:0]              grant;
  logic  [ NODE_W-1:0]              grant_node;

  // The pick is registered a cycle ahead of the start, to keep the arbiter out of the path from
  // the start to the ring RAM addresses. A pick whose node was cleared or fell unreachable
  // meanwhile is given up.
  logic                             pick_valid;
  logic                             pick_stale;
  logic                             pick_take;

  bcf_rr_arb #(
      .N(NODES)
  ) u_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (due_q & reach & ~(pick_valid ? NODES'(1) << start_node : '0)),
      .advance(pick_take),
      .grant  (grant)
  );

  always_comb begin
    grant_node = '0;
    for (int node = 0; node < NODES; node++) begin
      if (grant[node]) begin
        grant_node = NODE_W'(node);
      end
    end
  end

  assign pick_stale = pick_valid && (count[start_node] == 0 || !reach[start_node]);
  assign pick_take  = |grant && (!pick_valid || start || pick_stale);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      start_node <= '0;
    end else if (pick_take) begin
      pick_valid <= 1'b1;
      start_node <= grant_node;
    end else if (start || pick_stale) begin
      pick_valid <= 1'b0;
    end
  end

  assign read_last = read_active && read_row + 1'b1 == read_rows;
  assign start = (!read_active || read_last) && 32'(in_flight) < OUT_CELLS && pick_valid
      && !pick_stale && !drop && csr.enable && !(restart_valid && restart_node == start_node);
  assign read_enable = read_active;

  for (genvar source = 0; source < SOURCES; source++) begin : g_read
    assign read_addr[source] = {read_node, read_head[source] + read_row};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active <= 1'b0;
      read_node   <= '0;
      read_head   <= '0;
      read_count  <= '0;
      read_total  <= '0;
      read_rows   <= '0;
      read_row    <= '0;
      in_flight   <= '0;
    end else begin
      in_flight <= in_flight + OUT_W'(start) - OUT_W'(out_pop) - OUT_W'(cell_cut);
      if (start) begin
        read_active <= 1'b1;
        read_node   <= start_node;
        read_head   <= start_head;
        read_count  <= start_count;
        read_total  <= count[start_node];
        // A filler alone still takes one row
        read_rows   <= start_rows_max == '0 ? ROW_W'(1) : start_rows_max;
        read_row    <= '0;
      end else if (read_last) begin
        read_active <= 1'b0;
      end else if (read_active) begin
        read_row <= read_row + 1'b1;
      end
    end
  end

  // Restart notices during a cell
  assign read_notice = read_active && restart_valid && restart_node == read_node;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_cut <= 1'b0;
    end else if (start) begin
      read_cut <= 1'b0;
    end else if (read_notice) begin
      read_cut <= 1'b1;
    end
  end

  // Read data stage
  logic                            data_valid;
  logic                            data_last;
  logic [  ROW_W-1:0]              data_row;
  logic [ NODE_W-1:0]              data_node;
  logic [SOURCES-1:0][COUNT_W-1:0] data_count;
  logic [SOURCES-1:0][COUNT_W-1:0] data_offset;
  logic [SOURCES-1:0][COUNT_W-1:0] read_offset;
  logic [COUNT_W-1:0]              data_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid <= 1'b0;
      data_last  <= 1'b0;
      data_cut   <= 1'b0;
    end else begin
      data_valid <= read_active;
      data_last  <= read_last;
      if (read_active) begin
        data_cut <= read_cut || read_notice;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_active) begin
      data_row <= read_row;
      data_node <= read_node;
      data_count <= read_count;
      data_total <= read_total;
      data_offset <= read_offset;
    end
  end

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      read_offset[source] = '0;
      for (int other = 0; other < source; other++) begin
        read_offset[source] += read_count[other];
      end
    end
  end

  // Cell words: grants from slot 0, then each lane's messages, slots past the total zeroed
  localparam int unsigned SLOTS = (CELL_W - WORD_W) / MSG_W;

  logic [CELL_W-WORD_W-1:0] build;
  logic [CELL_W-WORD_W-1:0] build_next;

  always_comb begin
    build_next = data_row == '0 ? '0 : build;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int source = 0; source < SOURCES; source++) begin
        logic [SLOT_W:0] index;
        index = (SLOT_W + 1)'(slot) - (SLOT_W + 1)'(data_offset[source]);
        if (slot >= int'(data_offset[source]) && index < (SLOT_W + 1)'(data_count[source])
            && index[SLOT_W:2] == (SLOT_W - 1)'(data_row)) begin
          build_next[MSG_W*slot+:MSG_W] = lane_rdata[source][index[1:0]];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      build <= build_next;
    end
  end

  // Header, then the output queue
  bcf_cell_hdr_t header;
  cell_t         built;

  always_comb begin
    header = '0;
    header.kind = KIND_CONTROL;
    header.src = csr.node;
    header.dst = data_node;
    header.src_inc = csr.incarnation;
    header.dst_inc = peer_inc[data_node];
    header.announce = announcing[data_node];
    header.answer = answering[data_node];
    header.len = PAYLOAD_W'({data_total, 2'b00});
    built = '0;
    built.data = {build_next, header};
    built.words = WORDS_W'((data_total + COUNT_W'(LANES - 1)) >> 2) + 1'b1;
  end

  assign cell_cut = data_valid && data_last
      && (data_cut || restart_valid && restart_node == data_node);
  assign out_push = data_valid && data_last && !cell_cut;

  bcf_fifo #(
      .data_t(cell_t),
      .DEPTH (OUT_CELLS)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (out_push),
      .in_ready   (out_ready),
      .in         (built),
      .out_valid  (ctl_cell_valid),
      .out_ready  (ctl_cell_ready),
      .out        (out_cell),
      .count      (),
      .almost_full()
  );

  assign ctl_cell  = out_cell;
  assign out_pop   = ctl_cell_valid && ctl_cell_ready;
  assign cell_sent = out_pop;

  bcf_cell_hdr_t sent_header;

  assign sent_header = ctl_cell.data[WORD_W-1:0];
  assign msg_sent = cell_sent ? COUNT_W'(sent_header.len >> 2) : '0;

  always_comb begin
    msg_dropped   = '0;
    msg_discarded = '0;
    if (restart_valid) begin
      msg_discarded = (COUNT_W + 1)'(count[restart_node]) + (COUNT_W + 1)'(|filler_discard);
    end
    if (cell_cut) begin
      msg_discarded += (COUNT_W + 1)'(data_total);
    end
    for (int source = 0; source < SOURCES; source++) begin
      msg_dropped += 2'(in_drop[source] && !discard[source]);
      msg_discarded += (COUNT_W + 1)'(in_drop[source] && discard[source]);
    end
  end

  assign msg_aged = drop ? clear_count : '0;

  // Assertions
`ifndef SYNTHESIS
  // Aged nodes are dropped one a cycle
  for (genvar node = 0; node < NODES; node++) begin : g_age_check
    age_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
      count[node] != 0 |-> now - stamp[node] < AGE_W'(AGE_LIMIT + 2 * NODES));
  end
  for (genvar node = 0; node < NODES; node++) begin : g_count_check
    logic [COUNT_W-1:0] ring_total;

    always_comb begin
      ring_total = '0;
      for (int source = 0; source < SOURCES; source++) begin
        ring_total += ring_count[source][node];
      end
    end

    count_is_total :
    assert property (@(posedge clk) disable iff (!rst_n)
      count[node] <= FULL_COUNT && count[node] == ring_total + COUNT_W'(padded[node]));
    filler_after_announcing :
    assert property (@(posedge clk) disable iff (!rst_n) padded[node] |-> !announcing[node]);
  end
  for (genvar source = 0; source < SOURCES; source++) begin : g_wait_check
    wait_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
      in_valid[source] |-> 32'(in_wait[source]) <= FULL_WAIT);
  end
  start_has_messages :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> count[start_node] != 0);
  out_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_ready);
  no_cell_across_notice :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_push |-> !(restart_valid && restart_node == data_node));
  in_flight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(in_flight) <= OUT_CELLS);
  cell_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_cell_valid && !ctl_cell_ready |=> ctl_cell_valid && $stable(
      ctl_cell
  ));
  for (genvar lane = 0; lane < MSG_LANES; lane++) begin : g_lane_check
    // bcf_voq_ctl withdraws a message toward a peer at the peer's restart notice
    status_stable :
    assume property (@(posedge clk) disable iff (!rst_n)
      status_msg_valid[lane] && !status_msg_ready[lane] |=> status_msg_valid[lane] && $stable(
        status_msg[lane]
    ) || restart_valid && restart_node == $past(
        status_msg[lane].node
    ));
  end
  grant_stable :
  assume property (@(posedge clk) disable iff (!rst_n)
    grant_msg_valid && !grant_msg_ready |=> grant_msg_valid && $stable(
      grant_msg
  ));
`endif

endmodule
