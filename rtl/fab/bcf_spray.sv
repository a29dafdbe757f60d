// Cell spray over the fabric links, with a data and a control queue per link
//
// Each path takes one cell per cycle, starts its CRC at once, picks a link in the next cycle
// and writes the cell with its CRC into that link's queue in the cycle after. Data cells go to
// the candidate with the smallest byte count and control cells rotate over theirs. A cell with
// no candidate is dropped, and so is every cell left in the queues of a link that is down.
// Data queues are sized so that the cells still on their way when ready_vec falls always find
// room, however many destinations fall together onto one link, and the input never waits. A
// control cell that has waited CTL_AGE_LIMIT cycles in its queue is withdrawn and dropped.
module bcf_spray
  import bcf_pkg::*;
  import bcf_crc_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter type cell_t = bcf_cell_t,
    parameter type state_t = bcf_link_state_t,
    parameter type tbl_req_t = bcf_tbl_req_t,
    parameter type tbl_rsp_t = bcf_tbl_rsp_t,
    parameter int unsigned DATA_CELLS = 129,
    parameter int unsigned CTL_CELLS = 4,
    parameter int unsigned CTL_AGE_LIMIT = 96,
    parameter int unsigned READY_CELLS = 2,
    parameter int unsigned FILL_CELLS = 11,
    parameter int unsigned READY_CELLS_MESH = 16,
    parameter int unsigned FILL_CELLS_MESH = 25,
    parameter int unsigned AHEAD_CELLS = 6,
    parameter int unsigned LATE_CELLS = 71
) (
    input logic     clk,
    input logic     rst_n,
    input bcf_csr_t csr,

    input  logic  data_cell_valid,
    output logic  data_cell_ready,
    input  cell_t data_cell,
    input  logic  ctl_cell_valid,
    output logic  ctl_cell_ready,
    input  cell_t ctl_cell,

    output logic [NODES-1:0] ready_vec,
    output logic [NODES-1:0] reach_vec,

    input state_t [LINKS-1:0] link_state,
    input logic   [LINKS-1:0] flush_links,

    output logic  [LINKS-1:0] tx_data_valid,
    input  logic  [LINKS-1:0] tx_data_ready,
    output cell_t [LINKS-1:0] tx_data,
    output logic  [LINKS-1:0] tx_ctl_valid,
    input  logic  [LINKS-1:0] tx_ctl_ready,
    output cell_t [LINKS-1:0] tx_ctl,
    output logic  [LINKS-1:0] tx_queues_empty,

    input  logic                     tbl_req_valid,
    input  tbl_req_t                 tbl_req,
    output logic                     tbl_rsp_valid,
    output tbl_rsp_t                 tbl_rsp,
    output logic     [IRQ_COUNT-1:0] irq_event
);

  // Queue sizing
  // The scheduler reads ready_vec as the queues stood up to three accepted cells back. Those come
  // on top of the AHEAD_CELLS that a checked cell can find ahead of it, and of the LATE_CELLS that
  // can still arrive for all the destinations whose bits fell together. The bound asks for 85
  // cells, and the 128-row register file that holds them costs the same at any depth above 32, so
  // the queue takes all its rows.
  localparam int unsigned LAG_CELLS = 3;
  localparam int unsigned DATA_COUNT_W = $clog2(DATA_CELLS + 1);
  localparam int unsigned CTL_COUNT_W = $clog2(CTL_CELLS + 1);
  localparam int unsigned BYTES_W = $clog2(CELL_WORDS * WORD_BYTES + 1);
  localparam int unsigned CRC_LSB = 96;

  if (FILL_CELLS < READY_CELLS + AHEAD_CELLS + LAG_CELLS
      || FILL_CELLS_MESH < READY_CELLS_MESH + AHEAD_CELLS + LAG_CELLS) begin : g_bad_fill
    $error("bcf_spray: the fill lines leave checked cells without room");
  end
  if (DATA_CELLS < FILL_CELLS + LATE_CELLS + LAG_CELLS
      || DATA_CELLS < FILL_CELLS_MESH + LATE_CELLS + LAG_CELLS) begin : g_bad_depth
    $error("bcf_spray: DATA_CELLS %0d leaves late cells without room", DATA_CELLS);
  end

  // Counter indices in TABLE_LINK_COUNTERS, added to link * 16 for the per-link counters and
  // to LINKS * 16 for the unit's own
  localparam logic [7:0] COUNT_UNREACHED_DATA = 8'h00;
  localparam logic [7:0] COUNT_UNREACHED_CTL = 8'h01;
  localparam logic [7:0] COUNT_DOWN_DATA = 8'h0C;
  localparam logic [7:0] COUNT_DOWN_CTL = 8'h0D;
  localparam logic [7:0] COUNT_MODE_FLUSHED = 8'h0E;
  localparam logic [7:0] COUNT_AGED_CTL = 8'h0F;

  localparam int unsigned AGE_W = 8;

  if (CTL_AGE_LIMIT >= 2 ** (AGE_W - 1)) begin : g_bad_age
    $error("bcf_spray: CTL_AGE_LIMIT %0d does not fit the stamps", CTL_AGE_LIMIT);
  end

  typedef struct packed {
    logic [AGE_W-1:0] stamp;
    cell_t            queued;
  } ctl_entry_t;

  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  assign data_cell_ready = running;
  assign ctl_cell_ready  = running;

  // Link view
  // A link counts as active two cycles after it comes up, once the pick has seen which links
  // share a destination with it, so that it starts from the right deficit. The link state and
  // the mask arrive late in the cycle, so the rest of the condition is registered as settled and
  // they only gate it.
  logic [LINKS-1:0]            active;
  logic [LINKS-1:0]            settled;
  logic [LINKS-1:0]            flushing;
  logic [LINKS-1:0]            flushing_next;
  logic [LINKS-1:0]            xoff_data;
  logic [LINKS-1:0]            xoff_ctl;
  logic [LINKS-1:0]            up;
  logic [LINKS-1:0]            up_before;
  logic [LINKS-1:0][LINKS-1:0] related;
  logic [LINKS-1:0][NODES-1:0] reach_last;
  logic [LINKS-1:0]            moved;
  logic                        mesh;

  assign mesh = csr.mode == MODE_MESH;

  always_comb begin
    for (int link = 0; link < LINKS; link++) begin
      up[link]        = link_state[link].up;
      active[link]    = csr.link_mask[link] && up[link] && settled[link];
      xoff_data[link] = link_state[link].xoff_data;
      xoff_ctl[link]  = link_state[link].xoff_ctl;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_before  <= '0;
      settled    <= '0;
      related    <= '0;
      reach_last <= '0;
      moved      <= '0;
    end else begin
      up_before  <= up;
      settled    <= up & up_before & ~flushing_next;
      for (int link = 0; link < LINKS; link++) begin
        reach_last[link] <= link_state[link].reach;
        moved[link]      <= link_state[link].reach != reach_last[link];
        for (int other = 0; other < LINKS; other++) begin
          related[link][other] <= |(link_state[link].reach & link_state[other].reach);
        end
      end
    end
  end

  // Input stage: CRC and reachability lookup
  bcf_cell_hdr_t             data_header;
  bcf_cell_hdr_t             ctl_header;
  logic                      data_accept;
  logic                      ctl_accept;
  logic          [LINKS-1:0] data_reach;
  logic          [LINKS-1:0] ctl_reach;

  assign data_header = bcf_cell_hdr_t'(data_cell.data[WORD_W-1:0]);
  assign ctl_header  = bcf_cell_hdr_t'(ctl_cell.data[WORD_W-1:0]);
  assign data_accept = data_cell_valid && data_cell_ready;
  assign ctl_accept  = ctl_cell_valid && ctl_cell_ready;

  always_comb begin
    for (int link = 0; link < LINKS; link++) begin
      data_reach[link] = link_state[link].reach[data_header.dst];
      ctl_reach[link]  = link_state[link].reach[ctl_header.dst];
    end
  end

  logic   data_crc_valid;
  crc32_t data_crc;
  logic   ctl_crc_valid;
  crc32_t ctl_crc;

  bcf_crc32_cell u_data_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (data_accept),
      .cell_data(data_cell.data),
      .words    (data_cell.words),
      .out_valid(data_crc_valid),
      .crc      (data_crc)
  );

  bcf_crc32_cell u_ctl_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ctl_accept),
      .cell_data(ctl_cell.data),
      .words    (ctl_cell.words),
      .out_valid(ctl_crc_valid),
      .crc      (ctl_crc)
  );

  // Pick stage
  logic                      data_pick_valid;
  cell_t                     data_pick_cell;
  logic          [LINKS-1:0] data_pick_reach;
  logic                      ctl_pick_valid;
  cell_t                     ctl_pick_cell;
  logic          [LINKS-1:0] ctl_pick_reach;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_pick_valid <= 1'b0;
      data_pick_reach <= '0;
      ctl_pick_valid  <= 1'b0;
      ctl_pick_reach  <= '0;
    end else begin
      data_pick_valid <= data_accept;
      data_pick_reach <= data_reach;
      ctl_pick_valid  <= ctl_accept;
      ctl_pick_reach  <= ctl_reach;
    end
  end

  always_ff @(posedge clk) begin
    if (data_accept) begin
      data_pick_cell <= data_cell;
    end
    if (ctl_accept) begin
      ctl_pick_cell <= ctl_cell;
    end
  end

  logic [LINKS-1:0][DATA_COUNT_W-1:0] data_count;
  logic [LINKS-1:0][ CTL_COUNT_W-1:0] ctl_count;
  logic [LINKS-1:0]                   data_room;
  logic [LINKS-1:0]                   data_below_fill;
  logic [LINKS-1:0]                   ctl_room;
  logic [LINKS-1:0]                   data_allowed;
  logic [LINKS-1:0]                   data_open;
  logic [LINKS-1:0]                   ctl_allowed;
  logic [LINKS-1:0]                   ctl_preferred;
  logic [LINKS-1:0]                   data_target;
  logic [LINKS-1:0]                   ctl_target;
  logic [LINKS-1:0]                   ctl_request;
  logic                               data_unreached;
  logic                               ctl_unreached;

  // A peer group in mesh mode drains slower than the buffer's row rate, so one job's burst would
  // take its ready bit down at the fabric threshold. Mesh mode uses a higher one. The mode
  // arrives late and picks between the two tests by AND-OR, which synthesis leaves unshared.
  always_comb begin
    for (int link = 0; link < LINKS; link++) begin
      data_room[link] = 32'(data_count[link]) < DATA_CELLS;
      data_below_fill[link] = mesh && 32'(data_count[link]) < FILL_CELLS_MESH
                            || !mesh && 32'(data_count[link]) < FILL_CELLS;
      ctl_room[link]  = 32'(ctl_count[link]) < CTL_CELLS;
    end
  end

  // Data candidates in three tiers: links without XOFF below the fill line, links without XOFF
  // with any room, then any link with room. Room past the fill line is kept for the cells of
  // destinations whose ready bit has fallen, and a queue under XOFF takes other destinations'
  // cells only when they have nowhere else to go.
  assign data_allowed   = data_pick_reach & active & data_room;
  assign data_open      = data_allowed & ~xoff_data & data_below_fill;
  assign ctl_allowed    = ctl_pick_reach & active & ctl_room;
  assign ctl_preferred  = ctl_allowed & ~xoff_ctl;
  assign ctl_request    = ctl_pick_valid ? (|ctl_preferred ? ctl_preferred : ctl_allowed) : '0;
  assign data_unreached = data_pick_valid && data_allowed == '0;
  assign ctl_unreached  = ctl_pick_valid && ctl_allowed == '0;

  bcf_spray_pick #(
      .N      (LINKS),
      .TIERS  (3),
      .BYTES_W(BYTES_W)
  ) u_pick (
      .clk       (clk),
      .rst_n     (rst_n),
      .mesh      (mesh),
      .active    (active),
      .related   (related),
      .moved     (moved),
      .valid     (data_pick_valid),
      .tiers     ({data_allowed, data_allowed & ~xoff_data, data_open}),
      .bytes     (BYTES_W'(data_pick_cell.words) << $clog2(WORD_BYTES)),
      .winner    (data_target),
      .ctl_target(ctl_target),
      .ctl_bytes (BYTES_W'(ctl_pick_cell.words) << $clog2(WORD_BYTES))
  );

  // Control rotation, turned by our node number modulo LINKS. Nodes that start together and send
  // the same control cells would otherwise all pick the same link toward one destination.
  logic [LINK_W-1:0] ctl_offset;
  logic [ LINKS-1:0] ctl_request_turned;
  logic [ LINKS-1:0] ctl_target_turned;

  function automatic logic [LINK_W-1:0] link_of_node(logic [NODE_W-1:0] node);
    logic [NODE_W-1:0] rest;
    rest = node;
    for (int step = 0; step < NODES / LINKS; step++) begin
      if (32'(rest) >= LINKS) begin
        rest = rest - NODE_W'(LINKS);
      end
    end
    return LINK_W'(rest);
  endfunction

  function automatic logic [LINK_W-1:0] turn(int unsigned index, logic [LINK_W-1:0] offset);
    return 32'(index) + 32'(offset) >= LINKS ? LINK_W'(32'(index) + 32'(offset) - LINKS)
                                             : LINK_W'(32'(index) + 32'(offset));
  endfunction

  function automatic logic [LINK_W-1:0] unturn(int unsigned link, logic [LINK_W-1:0] offset);
    return 32'(link) >= 32'(offset) ? LINK_W'(32'(link) - 32'(offset))
                                    : LINK_W'(32'(link) + LINKS - 32'(offset));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_offset <= '0;
    end else begin
      ctl_offset <= link_of_node(csr.node);
    end
  end

  // Each link reads its grant through the inverse turn, which maps to one mux per link where
  // writes through the turn would map to a chain
  always_comb begin
    for (int index = 0; index < LINKS; index++) begin
      ctl_request_turned[index] = ctl_request[turn(index, ctl_offset)];
      ctl_target[index] = ctl_target_turned[unturn(index, ctl_offset)];
    end
  end

  bcf_spray_turn #(
      .N(LINKS)
  ) u_ctl_turn (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ctl_request_turned),
      .advance(ctl_pick_valid),
      .grant  (ctl_target_turned)
  );

  // Write stage: the CRC goes into the header on the way into the queue
  logic              data_write_valid;
  logic  [LINKS-1:0] data_write_target;
  cell_t             data_write_cell;
  cell_t             data_queued;
  logic              ctl_write_valid;
  logic  [LINKS-1:0] ctl_write_target;
  cell_t             ctl_write_cell;
  cell_t             ctl_queued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_write_valid  <= 1'b0;
      data_write_target <= '0;
      ctl_write_valid   <= 1'b0;
      ctl_write_target  <= '0;
    end else begin
      data_write_valid  <= |data_target;
      data_write_target <= data_target;
      ctl_write_valid   <= |ctl_target;
      ctl_write_target  <= ctl_target;
    end
  end

  always_ff @(posedge clk) begin
    if (data_pick_valid) begin
      data_write_cell <= data_pick_cell;
    end
    if (ctl_pick_valid) begin
      ctl_write_cell <= ctl_pick_cell;
    end
  end

  always_comb begin
    data_queued = data_write_cell;
    data_queued.data[CRC_LSB+:32] = data_crc;
    ctl_queued = ctl_write_cell;
    ctl_queued.data[CRC_LSB+:32] = ctl_crc;
  end

  // Link queues
  // A link that is down takes nothing, so its queues are emptied one cell per cycle and the
  // cells counted as dropped. A mode change empties them the same way, with the link out of the
  // candidates and its waiting cells withdrawn from bcf_link.
  logic [LINKS-1:0]                   data_fifo_ready;
  logic [LINKS-1:0]                   data_head_valid;
  logic [LINKS-1:0]                   data_pop;
  logic [LINKS-1:0]                   data_flushed;
  logic [LINKS-1:0]                   data_down;
  logic [LINKS-1:0]                   data_purged;
  logic [LINKS-1:0][DATA_COUNT_W-1:0] data_fifo_count;
  logic [LINKS-1:0]                   ctl_fifo_ready;
  logic [LINKS-1:0]                   ctl_head_valid;
  ctl_entry_t [LINKS-1:0]             ctl_head;
  logic [LINKS-1:0]                   ctl_pop;
  logic [LINKS-1:0]                   ctl_flushed;
  logic [LINKS-1:0]                   ctl_down;
  logic [LINKS-1:0]                   ctl_purged;
  logic [LINKS-1:0]                   ctl_aged;
  logic [LINKS-1:0][ CTL_COUNT_W-1:0] ctl_fifo_count;
  logic [AGE_W-1:0]                   now;
  ctl_entry_t                         ctl_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  assign ctl_entry.stamp = now;
  assign ctl_entry.queued = ctl_queued;

  for (genvar link = 0; link < LINKS; link++) begin : g_link
    bcf_fifo #(
        .data_t (cell_t),
        .DEPTH  (DATA_CELLS),
        .USE_RAM(1'b1)
    ) u_data_fifo (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (data_write_valid && data_write_target[link]),
        .in_ready   (data_fifo_ready[link]),
        .in         (data_queued),
        .out_valid  (data_head_valid[link]),
        .out_ready  (data_pop[link]),
        .out        (tx_data[link]),
        .count      (data_fifo_count[link]),
        .almost_full()
    );

    bcf_fifo #(
        .data_t (ctl_entry_t),
        .DEPTH  (CTL_CELLS),
        .USE_RAM(1'b1)
    ) u_ctl_fifo (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (ctl_write_valid && ctl_write_target[link]),
        .in_ready   (ctl_fifo_ready[link]),
        .in         (ctl_entry),
        .out_valid  (ctl_head_valid[link]),
        .out_ready  (ctl_pop[link]),
        .out        (ctl_head[link]),
        .count      (ctl_fifo_count[link]),
        .almost_full()
    );

    assign tx_ctl[link] = ctl_head[link].queued;
    // A flush or a link that is down takes the cell first, so it is counted there
    assign ctl_aged[link] = ctl_head_valid[link] && link_state[link].up && !flushing[link]
        && now - ctl_head[link].stamp >= AGE_W'(CTL_AGE_LIMIT);

    assign tx_data_valid[link] = data_head_valid[link] && link_state[link].up && !flushing[link];
    assign tx_ctl_valid[link]  = ctl_head_valid[link] && link_state[link].up && !flushing[link]
                               && !ctl_aged[link];
    assign data_purged[link]   = data_head_valid[link] && flushing[link];
    assign ctl_purged[link]    = ctl_head_valid[link] && flushing[link];
    assign data_down[link]     = data_head_valid[link] && !link_state[link].up && !flushing[link];
    assign ctl_down[link]      = ctl_head_valid[link] && !link_state[link].up && !flushing[link];
    assign data_flushed[link]  = data_down[link] || data_purged[link];
    assign ctl_flushed[link]   = ctl_down[link] || ctl_purged[link];
    assign data_pop[link]      = tx_data_valid[link] && tx_data_ready[link] || data_flushed[link];
    assign ctl_pop[link]       = tx_ctl_valid[link] && tx_ctl_ready[link] || ctl_flushed[link]
                               || ctl_aged[link];
  end

  // Queue occupancy, counted from the pick so that a cell in the write stage holds its place
  // The targets and pops come late in the cycle, so each count and each test of the next count is
  // prepared from the registered one, and they only select the result.
  logic [LINKS-1:0][DATA_COUNT_W-1:0] data_count_next;
  logic [LINKS-1:0][ CTL_COUNT_W-1:0] ctl_count_next;
  logic [LINKS-1:0]                   data_grows;
  logic [LINKS-1:0]                   data_shrinks;
  logic [LINKS-1:0]                   ctl_grows;
  logic [LINKS-1:0]                   ctl_shrinks;
  logic [LINKS-1:0]                   queued_next;

  always_comb begin
    for (int link = 0; link < LINKS; link++) begin
      data_grows[link]      = data_target[link] && !data_pop[link];
      data_shrinks[link]    = data_pop[link] && !data_target[link];
      ctl_grows[link]       = ctl_target[link] && !ctl_pop[link];
      ctl_shrinks[link]     = ctl_pop[link] && !ctl_target[link];
      data_count_next[link] = data_grows[link] ? data_count[link] + 1'b1
                            : data_shrinks[link] ? data_count[link] - 1'b1 : data_count[link];
      ctl_count_next[link]  = ctl_grows[link] ? ctl_count[link] + 1'b1
                            : ctl_shrinks[link] ? ctl_count[link] - 1'b1 : ctl_count[link];
      queued_next[link]     = data_grows[link] || ctl_grows[link]
                            || (data_shrinks[link] ? 32'(data_count[link]) > 1
                                                   : data_count[link] != '0)
                            || (ctl_shrinks[link] ? 32'(ctl_count[link]) > 1
                                                  : ctl_count[link] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_count <= '0;
      ctl_count  <= '0;
    end else begin
      data_count <= data_count_next;
      ctl_count  <= ctl_count_next;
    end
  end

  // Empty queues for the mode sequencer's drain, which also waits for the cell a link has taken
  // to leave its port. A link sends a cell's words on the cycles after it takes the cell.
  logic [LINKS-1:0][WORDS_W:0] started_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_words <= '0;
    end else begin
      for (int link = 0; link < LINKS; link++) begin
        if (tx_data_valid[link] && tx_data_ready[link]) begin
          started_words[link] <= (WORDS_W + 1)'(tx_data[link].words) + 1'b1;
        end else if (tx_ctl_valid[link] && tx_ctl_ready[link]) begin
          started_words[link] <= (WORDS_W + 1)'(tx_ctl[link].words) + 1'b1;
        end else if (started_words[link] != '0) begin
          started_words[link] <= started_words[link] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int link = 0; link < LINKS; link++) begin
      tx_queues_empty[link] = data_count[link] == '0 && ctl_count[link] == '0
                            && started_words[link] == '0;
    end
  end

  // Mode flush, from the pulse until both queues are empty, cells in the write stage included
  assign flushing_next = flush_links | flushing & queued_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushing <= '0;
    end else begin
      flushing <= flushing_next;
    end
  end

  // Ready vector
  logic [LINKS-1:0] ready_link;

  // Selected by AND-OR, so that synthesis does not share the compares behind the late selects
  function automatic logic next_at_most(logic [DATA_COUNT_W-1:0] count, logic grows,
                                        logic shrinks, int unsigned limit);
    return grows && 32'(count) < limit || shrinks && 32'(count) <= limit + 1
        || !grows && !shrinks && 32'(count) <= limit;
  endfunction

  always_comb begin
    for (int link = 0; link < LINKS; link++) begin
      logic fabric_room;
      logic mesh_room;
      fabric_room = next_at_most(data_count[link], data_grows[link], data_shrinks[link],
                                 READY_CELLS);
      mesh_room = next_at_most(data_count[link], data_grows[link], data_shrinks[link],
                               READY_CELLS_MESH);
      ready_link[link] = active[link] && !xoff_data[link]
                       && (mesh && mesh_room || !mesh && fabric_room);
    end
  end

  logic [NODES-1:0] ready_next;

  always_comb begin
    ready_next = '0;
    for (int link = 0; link < LINKS; link++) begin
      ready_next |= ready_link[link] ? link_state[link].reach : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_vec <= '0;
    end else begin
      ready_vec <= ready_next;
    end
  end

  // Reach vector
  // Built from the same active links as the candidates, so that a control cell sent on a set bit
  // finds a link. It ignores queue fill and XOFF.
  logic [NODES-1:0] reach_next;

  always_comb begin
    reach_next = '0;
    for (int link = 0; link < LINKS; link++) begin
      reach_next |= active[link] ? link_state[link].reach : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reach_vec <= '0;
    end else begin
      reach_vec <= reach_next;
    end
  end

  // Counters
  // Events are registered ahead of the adders, so a count follows its event by one cycle.
  localparam int unsigned EVENTS_W = $clog2(2 * LINKS + 1);

  logic [EVENTS_W-1:0] down_data_events;
  logic [EVENTS_W-1:0] down_ctl_events;
  logic [EVENTS_W-1:0] aged_ctl_events;
  logic [EVENTS_W-1:0] mode_flushed_events;
  logic                unreached_data_event;
  logic                unreached_ctl_event;
  logic [        31:0] down_data_count;
  logic [        31:0] down_ctl_count;
  logic [        31:0] unreached_data_count;
  logic [        31:0] unreached_ctl_count;
  logic [        31:0] mode_flushed_count;
  logic [        31:0] aged_ctl_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_data_events     <= '0;
      down_ctl_events      <= '0;
      aged_ctl_events      <= '0;
      mode_flushed_events  <= '0;
      unreached_data_event <= 1'b0;
      unreached_ctl_event  <= 1'b0;
      down_data_count      <= '0;
      down_ctl_count       <= '0;
      unreached_data_count <= '0;
      unreached_ctl_count  <= '0;
      mode_flushed_count   <= '0;
      aged_ctl_count       <= '0;
    end else begin
      down_data_events     <= EVENTS_W'($countones(data_down));
      down_ctl_events      <= EVENTS_W'($countones(ctl_down));
      aged_ctl_events      <= EVENTS_W'($countones(ctl_aged));
      mode_flushed_events  <= EVENTS_W'($countones(data_purged))
                            + EVENTS_W'($countones(ctl_purged));
      unreached_data_event <= data_unreached;
      unreached_ctl_event  <= ctl_unreached;
      down_data_count      <= down_data_count + 32'(down_data_events);
      down_ctl_count       <= down_ctl_count + 32'(down_ctl_events);
      aged_ctl_count       <= aged_ctl_count + 32'(aged_ctl_events);
      mode_flushed_count   <= mode_flushed_count + 32'(mode_flushed_events);
      unreached_data_count <= unreached_data_count + 32'(unreached_data_event);
      unreached_ctl_count  <= unreached_ctl_count + 32'(unreached_ctl_event);
    end
  end

  // Table port at LINKS * 256 + k, answered the next cycle
  logic [7:0] index_counter;
  logic       mine;

  assign index_counter = tbl_req.index[7:0];
  assign mine = tbl_req_valid && tbl_req.table_id == TABLE_LINK_COUNTERS
              && 32'(tbl_req.index[15:8]) == LINKS
              && (index_counter == COUNT_UNREACHED_DATA || index_counter == COUNT_UNREACHED_CTL
                  || index_counter == COUNT_DOWN_DATA || index_counter == COUNT_DOWN_CTL
                  || index_counter == COUNT_MODE_FLUSHED || index_counter == COUNT_AGED_CTL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp_valid <= 1'b0;
      tbl_rsp       <= '0;
    end else begin
      tbl_rsp_valid <= mine;
      tbl_rsp.error <= tbl_req.write;
      case (index_counter)
        COUNT_UNREACHED_DATA: tbl_rsp.rdata <= 64'(unreached_data_count);
        COUNT_UNREACHED_CTL: tbl_rsp.rdata <= 64'(unreached_ctl_count);
        COUNT_DOWN_DATA: tbl_rsp.rdata <= 64'(down_data_count);
        COUNT_DOWN_CTL: tbl_rsp.rdata <= 64'(down_ctl_count);
        COUNT_MODE_FLUSHED: tbl_rsp.rdata <= 64'(mode_flushed_count);
        COUNT_AGED_CTL: tbl_rsp.rdata <= 64'(aged_ctl_count);
        default: tbl_rsp.rdata <= '0;
      endcase
    end
  end

  // Cells dropped from the queues of a link that went down are left to the link's IRQ_LINK_DOWN
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_DROP] = data_unreached || ctl_unreached || |ctl_aged;
  end

  // Assertions
`ifndef SYNTHESIS
  // Lint takes disable iff for a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  data_crc_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) data_write_valid |-> data_crc_valid);
  ctl_crc_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_write_valid |-> ctl_crc_valid);
  data_write_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((data_write_valid ? data_write_target : '0) & ~data_fifo_ready) == '0);
  ctl_write_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((ctl_write_valid ? ctl_write_target : '0) & ~ctl_fifo_ready) == '0);
  ctl_target_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) (ctl_target & ~ctl_allowed) == '0);
  ctl_target_found :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_pick_valid && |ctl_allowed |-> $onehot(
      ctl_target
  ));
  // A data cell always finds room on a link that reaches it, so a data cell is dropped only when
  // no link in the mask and up reaches its destination
  data_cell_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_pick_valid && (data_pick_reach & active) != '0 |-> data_allowed != '0);
  for (genvar link = 0; link < LINKS; link++) begin : g_check
    data_count_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
      data_count[link] == data_fifo_count[link]
                          + DATA_COUNT_W'(data_write_valid && data_write_target[link]));
    ctl_count_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
      ctl_count[link] == ctl_fifo_count[link]
                         + CTL_COUNT_W'(ctl_write_valid && ctl_write_target[link]));
    // The queue heads hold their cells by themselves, so only valid is checked here
    tx_data_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      tx_data_valid[link] && !tx_data_ready[link]
      |=> !link_state[link].up || flushing[link] || tx_data_valid[link]);
    tx_ctl_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      tx_ctl_valid[link] && !tx_ctl_ready[link]
      |=> !link_state[link].up || flushing[link] || ctl_aged[link] || tx_ctl_valid[link]);
    ctl_head_young :
    assert property (@(posedge clk) disable iff (!rst_n)
      tx_ctl_valid[link] |-> now - ctl_head[link].stamp < AGE_W'(CTL_AGE_LIMIT));
    empty_means_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      tx_queues_empty[link] |-> !tx_data_valid[link] && !tx_ctl_valid[link]);

    // A flush takes at most one cycle per data cell after the pulse
    int unsigned flush_cycles;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flush_cycles <= 0;
      end else begin
        flush_cycles <= flushing[link] ? flush_cycles + 1 : 0;
      end
    end

    flush_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) flush_cycles <= DATA_CELLS + 2);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
