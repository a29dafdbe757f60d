// bcf_spray focused test: a scheduler model that honors ready_vec, and 12 link models
module tb_spray;
  import bcf_pkg::*;

  import "DPI-C" function int unsigned bcf_zlib_crc32(
    input bit [CELL_W-1:0] data,
    input int unsigned bytes
  );

  // Scheduler bounds of the specification: a checked cell is accepted as the AHEAD-th cell after
  // its check at the latest, and LATE cells of a node can still come once its ready bit has fallen
  localparam int unsigned AHEAD = 6;
  localparam int unsigned LATE = 17;
  localparam int unsigned LATE_TOTAL = 71;
  localparam int unsigned FILL = 11;
  localparam int unsigned CELL_BYTES = CELL_WORDS * WORD_BYTES;
  localparam int unsigned BALANCE_LIMIT = 2 * CELL_BYTES;
  localparam int unsigned HOLD_CYCLES = 20000;
  localparam int unsigned WATCHDOG = 400000;

  typedef struct {
    bit                valid;
    logic [NODE_W-1:0] dst;
    bit                ctl;
    bit                checked;
    bit                may_drop;
    bit                delivered;
    logic [LINKS-1:0]  reach;
    logic [LINKS-1:0]  allowed;
    longint unsigned   made;
    bcf_cell_t         frame;
  } entry_t;

  logic clk = 1'b0;
  logic rst_n;
  bcf_csr_t csr;

  logic data_cell_valid, data_cell_ready, ctl_cell_valid, ctl_cell_ready;
  bcf_cell_t data_cell, ctl_cell;
  logic [NODES-1:0] ready_vec;
  logic [NODES-1:0] reach_vec;
  bcf_link_state_t [LINKS-1:0] link_state;
  logic [LINKS-1:0] flush_links = '0;
  logic [LINKS-1:0] tx_data_valid, tx_data_ready, tx_ctl_valid, tx_ctl_ready;
  logic [LINKS-1:0] tx_queues_empty;
  bcf_cell_t [LINKS-1:0] tx_data, tx_ctl;
  logic tbl_req_valid, tbl_rsp_valid;
  bcf_tbl_req_t tbl_req;
  bcf_tbl_rsp_t tbl_rsp;
  logic [IRQ_COUNT-1:0] irq_event;

  bcf_spray dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr            (csr),
      .data_cell_valid(data_cell_valid),
      .data_cell_ready(data_cell_ready),
      .data_cell      (data_cell),
      .ctl_cell_valid (ctl_cell_valid),
      .ctl_cell_ready (ctl_cell_ready),
      .ctl_cell       (ctl_cell),
      .ready_vec      (ready_vec),
      .reach_vec      (reach_vec),
      .link_state     (link_state),
      .flush_links    (flush_links),
      .tx_data_valid  (tx_data_valid),
      .tx_data_ready  (tx_data_ready),
      .tx_data        (tx_data),
      .tx_ctl_valid   (tx_ctl_valid),
      .tx_ctl_ready   (tx_ctl_ready),
      .tx_ctl         (tx_ctl),
      .tx_queues_empty(tx_queues_empty),
      .tbl_req_valid  (tbl_req_valid),
      .tbl_req        (tbl_req),
      .tbl_rsp_valid  (tbl_rsp_valid),
      .tbl_rsp        (tbl_rsp),
      .irq_event      (irq_event)
  );

  always #5 clk = ~clk;

  longint unsigned cycle = 0;
  int unsigned errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
    if (errors >= 10) begin
      $display("FAIL: too many errors");
      $fatal(1);
    end
  endfunction

  // Knobs
  int unsigned data_pct = 0;
  int unsigned ctl_pct = 0;
  int unsigned unchecked_pct = 0;
  int unsigned stall_pct = 0;
  logic [NODES-1:0] dst_mask = '1;
  logic [NODES-1:0] ctl_dst_mask = '1;
  logic [NODES-1:0] late_mask = '0;
  int unsigned fixed_words = 0;
  int cells_left = -1;
  logic [NODE_W-1:0] hold_node = 6'd9;
  longint unsigned other_delivered = 0;
  // A flushed link leaves the ready and reach vectors until its queues are empty
  bit flush_hold = 0;

  // Scoreboard, by cell id
  entry_t board[int];
  int unsigned next_id = 0;
  int unsigned accepted[2] = '{0, 0};
  int unsigned delivered[2] = '{0, 0};
  longint unsigned link_bytes[LINKS];
  int unsigned link_ctl_cells[LINKS];
  longint unsigned change_until = 0;
  bit checked_ready_seen = 0;

  function automatic bcf_cell_t make_cell(bit ctl, logic [NODE_W-1:0] dst, int unsigned id);
    bcf_cell_t frame;
    bcf_cell_hdr_t header;
    int unsigned words;
    words = fixed_words != 0 ? fixed_words : $urandom_range(CELL_WORDS, 2);
    for (int word = 0; word < CELL_WORDS; word++) begin
      frame.data[word*WORD_W+:WORD_W] = {$urandom, $urandom, $urandom, $urandom};
    end
    header = '0;
    header.kind = ctl ? KIND_CONTROL : KIND_DATA;
    header.dst = dst;
    header.src = NODE_W'($urandom);
    header.len = PAYLOAD_W'($urandom_range((words - 1) * WORD_BYTES, (words - 2) * WORD_BYTES + 1));
    frame.data[WORD_W-1:0] = header;
    frame.data[WORD_W+:32] = id;
    frame.words = WORDS_W'(words);
    return frame;
  endfunction

  function automatic logic [LINKS-1:0] reach_of(logic [NODE_W-1:0] dst);
    logic [LINKS-1:0] reach;
    for (int link = 0; link < LINKS; link++) reach[link] = link_state[link].reach[dst];
    return reach;
  endfunction

  function automatic logic [LINKS-1:0] active_links();
    logic [LINKS-1:0] active;
    for (int link = 0; link < LINKS; link++)
    active[link] = csr.link_mask[link] && link_state[link].up;
    return active;
  endfunction

  // Cells still inside the spray may be lost to a change of link, mask or reachability
  function automatic void topology_change();
    foreach (board[id]) begin
      if (!board[id].delivered) board[id].may_drop = 1;
    end
    change_until = cycle + longint'(AHEAD) + longint'(LATE) + 8;
  endfunction

  // Scheduler model
  // A cell checked against ready_vec is accepted AHEAD edges later, behind one cell per edge. When
  // a node in late_mask falls unready, LATE of its cells are still to come, counting those already
  // in the line, and they go ahead of new cells.
  entry_t data_line[$];
  int pick_ids[2] = '{-1, -1};
  int unsigned late_left[NODES];
  logic [NODES-1:0] ready_before;

  function automatic logic [NODE_W-1:0] ready_dst();
    logic [NODE_W-1:0] dst;
    logic [NODES-1:0] usable;
    int unsigned count;
    int unsigned choice;
    usable = dst_mask & ready_vec;
    count = $countones(usable);
    dst = '0;
    if (count == 0) return dst;
    choice = $urandom_range(count - 1);
    for (int node = 0; node < NODES; node++) begin
      if (usable[node]) begin
        if (choice == 0) return NODE_W'(node);
        choice--;
      end
    end
    return dst;
  endfunction

  always @(posedge clk) begin
    entry_t entry;
    logic [NODE_W-1:0] dst;
    bit late;
    bit make;
    if (!rst_n) begin
      data_cell_valid <= 1'b0;
      ctl_cell_valid  <= 1'b0;
      data_line.delete();
      pick_ids = '{-1, -1};
      late_left = '{default: 0};
      ready_before = '0;
    end else begin
      // Choice of the cells accepted one edge ago, with the links of that cycle
      for (int cls = 0; cls < 2; cls++) begin
        if (pick_ids[cls] >= 0) begin
          board[pick_ids[cls]].allowed = board[pick_ids[cls]].reach & active_links();
        end
      end
      pick_ids = '{-1, -1};

      // Acceptance at this edge
      if (data_cell_valid && data_cell_ready) begin
        int id;
        id = int'(data_cell.data[WORD_W+:32]);
        board[id].reach = reach_of(board[id].dst);
        accepted[0]++;
        pick_ids[0] = id;
      end else if (data_cell_valid) begin
        fail("spray held a data cell back");
      end
      if (ctl_cell_valid && ctl_cell_ready) begin
        int id;
        id = int'(ctl_cell.data[WORD_W+:32]);
        board[id].reach = reach_of(board[id].dst);
        accepted[1]++;
        pick_ids[1] = id;
      end

      // Late cells of nodes that fell unready, counting those the line already holds
      for (int node = 0; node < NODES; node++) begin
        if (late_mask[node] && ready_before[node] && !ready_vec[node]) begin
          int unsigned queued;
          queued = 0;
          foreach (data_line[index]) begin
            if (data_line[index].valid && data_line[index].dst == NODE_W'(node)) queued++;
          end
          late_left[node] = queued < LATE ? LATE - queued : 0;
        end
      end
      ready_before = ready_vec;

      // New data cell: a late one first, else one to a ready node unless told otherwise
      entry.valid = 0;
      late = 0;
      for (int node = 0; node < NODES; node++) begin
        if (!late && late_left[node] != 0) begin
          late = 1;
          late_left[node]--;
          dst = NODE_W'(node);
        end
      end
      make = late;
      if (!late && cells_left != 0 && $urandom_range(99) < data_pct) begin
        dst = NODE_W'($urandom);
        while (!dst_mask[dst]) dst = NODE_W'($urandom);
        if (ready_vec[dst] || $urandom_range(99) < unchecked_pct) begin
          make = 1;
        end else if ((dst_mask & ready_vec) != '0) begin
          dst  = ready_dst();
          make = 1;
        end
      end
      if (make) begin
        entry.dst = dst;
        entry.ctl = 0;
        entry.delivered = 0;
        entry.checked = ready_vec[dst] || late;
        entry.may_drop = !entry.checked || cycle <= change_until;
        if (entry.checked) checked_ready_seen = 1;
        entry.valid = 1;
        entry.frame = make_cell(0, dst, next_id);
        board[int'(next_id)] = entry;
        next_id++;
        if (cells_left > 0 && !late) cells_left--;
      end
      data_line.push_back(entry);
      if (data_line.size() > AHEAD - 1) begin
        entry = data_line.pop_front();
        data_cell_valid <= entry.valid;
        data_cell <= entry.frame;
      end else begin
        data_cell_valid <= 1'b0;
      end

      // Control cells, to any destination
      if (!ctl_cell_valid || ctl_cell_ready) begin
        ctl_cell_valid <= 1'b0;
        if ($urandom_range(99) < ctl_pct) begin
          dst = NODE_W'($urandom);
          while (!ctl_dst_mask[dst]) dst = NODE_W'($urandom);
          entry.dst = dst;
          entry.ctl = 1;
          entry.delivered = 0;
          entry.checked = 0;
          entry.may_drop = 1;
          entry.made = cycle;
          entry.frame = make_cell(1, dst, next_id);
          board[int'(next_id)] = entry;
          next_id++;
          ctl_cell_valid <= 1'b1;
          ctl_cell <= entry.frame;
        end
      end
    end
  end

  // Link models: take control first at a cell boundary, then stay busy for the cell's words
  int unsigned busy[LINKS];

  // A control cell is dropped exactly when it reaches the age limit at the head of its queue, which
  // the cells ahead of it reach first, one a cycle
  localparam int unsigned CTL_AGE_LIMIT = 96;
  localparam int unsigned AGE_OFFSET = 3;
  localparam int unsigned CTL_CELLS = 4;
  longint unsigned ctl_oldest = 0;
  int unsigned ctl_aged_seen = 0;
  int unsigned age_accepted;
  int unsigned age_seen;
  int unsigned empty_late;
  int unsigned age_gap;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int link = 0; link < LINKS; link++) begin
        if (dut.ctl_aged[link]) begin
          int id;
          id = int'(tx_ctl[link].data[WORD_W+:32]);
          ctl_aged_seen++;
          if (!board.exists(id) || !board[id].ctl || board[id].delivered) begin
            fail($sformatf("link %0d dropped an aged control cell %0d it never held", link, id));
          end else if (cycle - board[id].made < CTL_AGE_LIMIT + AGE_OFFSET
                       || cycle - board[id].made >= CTL_AGE_LIMIT + AGE_OFFSET + CTL_CELLS) begin
            fail($sformatf("control cell %0d dropped as aged %0d cycles after it was offered", id,
                           cycle - board[id].made));
          end
        end
      end
    end
  end

  always_comb begin
    for (int link = 0; link < LINKS; link++) begin
      tx_ctl_ready[link] = busy[link] == 0 && link_state[link].up && !link_state[link].xoff_ctl;
      tx_data_ready[link] = busy[link] == 0 && link_state[link].up && !link_state[link].xoff_data
                          && !(tx_ctl_valid[link] && !link_state[link].xoff_ctl);
    end
  end

  function automatic void deliver(int link, bcf_cell_t frame, bit ctl);
    bcf_cell_hdr_t header;
    bit [CELL_W-1:0] data;
    int id;
    header = bcf_cell_hdr_t'(frame.data[WORD_W-1:0]);
    data = CELL_W'(frame.data);
    data[127:96] = '0;
    if (header.crc != bcf_zlib_crc32(data, 16 * 32'(frame.words))) fail("bad CRC from spray");
    id = int'(frame.data[WORD_W+:32]);
    if (!board.exists(id)) begin
      fail($sformatf("link %0d sent cell %0d that was never accepted", link, id));
      return;
    end
    if (board[id].delivered) fail($sformatf("cell %0d sent twice", id));
    if (board[id].ctl != ctl) fail($sformatf("cell %0d in the wrong class", id));
    if (!board[id].allowed[link]) begin
      fail($sformatf(
           "cell %0d for node %0d on link %0d, allowed %03x",
           id,
           board[id].dst,
           link,
           board[id].allowed
           ));
    end
    data = CELL_W'(frame.data);
    data[127:96] = '0;
    for (int word = 32'(frame.words); word < CELL_WORDS; word++) data[word*WORD_W+:WORD_W] = '0;
    begin
      bit [CELL_W-1:0] want;
      want = CELL_W'(board[id].frame.data);
      for (int word = 32'(frame.words); word < CELL_WORDS; word++) want[word*WORD_W+:WORD_W] = '0;
      if (want != data || board[id].frame.words != frame.words) begin
        fail($sformatf("cell %0d changed on the way", id));
      end
    end
    board[id].delivered = 1;
    delivered[int'(ctl)]++;
    if (ctl && cycle - board[id].made > ctl_oldest) ctl_oldest = cycle - board[id].made;
    if (ctl && cycle - board[id].made >= CTL_AGE_LIMIT + AGE_OFFSET) begin
      fail($sformatf("control cell %0d sent %0d cycles after it was offered", id,
                     cycle - board[id].made));
    end

    if (!ctl && board[id].dst != hold_node) other_delivered++;
    link_bytes[link] += 16 * longint'(frame.words);
    if (ctl) link_ctl_cells[link]++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      busy <= '{default: 0};
    end else begin
      for (int link = 0; link < LINKS; link++) begin
        if (tx_ctl_valid[link] && tx_ctl_ready[link]) begin
          deliver(link, tx_ctl[link], 1);
          busy[link] <= 32'(tx_ctl[link].words) - 1 + ($urandom_range(99) < stall_pct ? 4 : 0);
        end else if (tx_data_valid[link] && tx_data_ready[link]) begin
          deliver(link, tx_data[link], 0);
          busy[link] <= 32'(tx_data[link].words) - 1 + ($urandom_range(99) < stall_pct ? 4 : 0);
        end else if (busy[link] != 0) begin
          busy[link] <= busy[link] - 1;
        end
      end
    end
  end

  // Ready vector: a ready destination has a usable link, and an empty spray offers every one
  bcf_link_state_t [LINKS-1:0] state_before;
  logic [LINKS-1:0] mask_before;
  int unsigned quiet = 0;
  int unsigned ready_checks = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int node = 0; node < NODES; node++) begin
        bit usable;
        usable = 0;
        for (int link = 0; link < LINKS; link++) begin
          usable |= mask_before[link] && state_before[link].up && !state_before[link].xoff_data
                  && state_before[link].reach[node];
        end
        if (ready_vec[node] && !usable) fail($sformatf("node %0d ready with no usable link", node));
        if (quiet > 8 && ready_vec[node] != usable) begin
          fail($sformatf("empty spray has node %0d at ready %0d", node, ready_vec[node]));
        end
      end
      if (quiet > 8) ready_checks++;
      quiet = data_cell_valid || ctl_cell_valid || tx_data_valid != '0 || tx_ctl_valid != '0
            || state_before != link_state || mask_before != csr.link_mask || flush_hold ? 0 : quiet + 1;
    end else begin
      quiet = 0;
      if (ready_vec != '0 || data_cell_ready || ctl_cell_ready) fail("spray active in reset");
    end
    state_before <= link_state;
    mask_before  <= csr.link_mask;
  end

  // Reach vector: set exactly for the nodes that a link in the mask and up reaches, whatever the
  // queues hold and whatever XOFF says. Ready bits down on a link without XOFF mean full queues. A link is counted from the second cycle after it comes up,
  // so the exact check waits for mask, up and reach to hold still for a few cycles.
  int unsigned steady = 0;
  longint unsigned reach_checks = 0;
  longint unsigned reach_unready_checks = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      logic [NODES-1:0] reached;
      logic [NODES-1:0] reached_open;
      reached = '0;
      reached_open = '0;
      for (int link = 0; link < LINKS; link++) begin
        if (mask_before[link] && state_before[link].up) begin
          reached |= state_before[link].reach;
          if (!state_before[link].xoff_data) reached_open |= state_before[link].reach;
        end
      end
      if ((reach_vec & ~reached) != '0) fail("reach bit set for a node no link in the mask reaches");
      if (steady > 4) begin
        if (reach_vec != reached) begin
          fail($sformatf("reach vector %h, expected %h on steady links", reach_vec, reached));
        end
        reach_checks++;
        reach_unready_checks += $countones(reached_open & ~ready_vec);
      end
      steady = mask_before != csr.link_mask || state_changed(state_before, link_state) || flush_hold
             ? 0 : steady + 1;
    end else begin
      steady = 0;
      if (reach_vec != '0) fail("reach vector set in reset");
    end
  end

  function automatic bit state_changed(input bcf_link_state_t [LINKS-1:0] old_state,
                                       input bcf_link_state_t [LINKS-1:0] new_state);
    for (int link = 0; link < LINKS; link++) begin
      if (old_state[link].up != new_state[link].up || old_state[link].reach != new_state[link].reach)
        return 1;
    end
    return 0;
  endfunction

  // Table reads
  task automatic read_counter(input int unsigned index, output logic [31:0] value);
    @(negedge clk);
    tbl_req_valid = 1'b1;
    tbl_req = '0;
    tbl_req.table_id = TABLE_LINK_COUNTERS;
    tbl_req.index = 16'(index);
    @(negedge clk);
    tbl_req_valid = 1'b0;
    value = 'x;
    for (int wait_cycles = 0; wait_cycles < 16; wait_cycles++) begin
      if (tbl_rsp_valid) begin
        value = tbl_rsp.rdata[31:0];
        return;
      end
      @(negedge clk);
    end
    fail($sformatf("no answer for counter index %0d", index));
  endtask

  task automatic run(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic set_links(input logic [LINKS-1:0] up, input logic [NODES-1:0] reach);
    @(negedge clk);
    for (int link = 0; link < LINKS; link++) begin
      link_state[link].up = up[link];
      link_state[link].xoff_data = 1'b0;
      link_state[link].xoff_ctl = 1'b0;
      link_state[link].reach = up[link] ? reach : '0;
    end
    topology_change();
  endtask

  // Every cell the spray took is sent or counted as dropped, and only cells that could be lost
  // were lost
  int unsigned last_lost_data;
  int unsigned mode_flushed;

  // Cycles with IRQ_DROP, against the drops that raise it (no candidate, aged), which the
  // counters give as totals since reset
  int unsigned drop_irq_cycles;
  int unsigned drop_irq_counted;

  always @(posedge clk) begin
    if (rst_n && irq_event[IRQ_DROP]) drop_irq_cycles++;
  end
  longint burst_start;

  task automatic settle(input string phase);
    logic [31:0] value;
    int unsigned dropped[2];
    int unsigned lost[2];
    int unsigned irq_cycles;
    int unsigned irq_drops;
    data_pct = 0;
    ctl_pct  = 0;
    run(200);
    for (int wait_cycles = 0; wait_cycles < 8000; wait_cycles++) begin
      if (tx_data_valid == '0 && tx_ctl_valid == '0) break;
      run(1);
    end
    dropped = '{0, 0};
    irq_cycles = drop_irq_cycles;
    irq_drops = 0;
    for (int cls = 0; cls < 2; cls++) begin
      read_counter(LINKS * 256 + cls, value);
      dropped[cls] += value;
      irq_drops += value;
      read_counter(LINKS * 256 + 'h0C + cls, value);
      dropped[cls] += value;
    end
    read_counter(LINKS * 256 + 'h0F, value);
    dropped[1] += value;
    irq_drops += value;

    // Drops at link down raise IRQ_LINK_DOWN at the link instead
    irq_drops -= drop_irq_counted;
    if (irq_drops == 0 ? irq_cycles != 0 : irq_cycles == 0 || irq_cycles > irq_drops) begin
      fail($sformatf("%s: IRQ_DROP raised in %0d cycles for %0d drops without candidate or aged",
                     phase, irq_cycles, irq_drops));
    end
    drop_irq_cycles -= irq_cycles;
    drop_irq_counted += irq_drops;
    read_counter(LINKS * 256 + 'h0E, value);
    mode_flushed = value;
    lost = '{0, 0};
    foreach (board[id]) begin
      if (!board[id].delivered) begin
        lost[int'(board[id].ctl)]++;
        if (!board[id].may_drop) begin
          fail($sformatf("%s: cell %0d to node %0d lost without cause", phase, id, board[id].dst));
        end
      end
    end
    if (lost[0] + lost[1] != dropped[0] + dropped[1] + mode_flushed) begin
      fail($sformatf("%s: %0d cells lost, %0d counted", phase, lost[0] + lost[1],
                     dropped[0] + dropped[1] + mode_flushed));
    end
    for (int cls = 0; cls < 2; cls++) begin
      if (mode_flushed == 0 && lost[cls] != dropped[cls]) begin
        fail($sformatf(
             "%s: %0d %s cells lost, %0d counted",
             phase,
             lost[cls],
             cls != 0 ? "control" : "data",
             dropped[cls]
             ));
      end
      if (accepted[cls] != delivered[cls] + lost[cls]) fail("cells accepted and sent disagree");
    end
    $display("%-12s data %0d sent %0d dropped, control %0d sent %0d dropped", phase, delivered[0],
             lost[0], delivered[1], lost[1]);
    last_lost_data = lost[0];
  endtask

  function automatic longint unsigned spread(logic [LINKS-1:0] links);
    longint unsigned low;
    longint unsigned high;
    low  = '1;
    high = 0;
    for (int link = 0; link < LINKS; link++) begin
      if (links[link]) begin
        if (link_bytes[link] < low) low = link_bytes[link];
        if (link_bytes[link] > high) high = link_bytes[link];
      end
    end
    return high - low;
  endfunction

  function automatic int unsigned ctl_spread(logic [LINKS-1:0] links);
    int unsigned low;
    int unsigned high;
    low  = '1;
    high = 0;
    for (int link = 0; link < LINKS; link++) begin
      if (links[link]) begin
        if (link_ctl_cells[link] < low) low = link_ctl_cells[link];
        if (link_ctl_cells[link] > high) high = link_ctl_cells[link];
      end
    end
    return high - low;
  endfunction

  // Control cells of each mesh group taken in turn over its links, and the group level in bytes
  task automatic check_mesh_groups(input string phase, input logic [LINKS-1:0] first_group);
    logic [LINKS-1:0] groups[2];
    groups = '{first_group, ~first_group};
    for (int group = 0; group < 2; group++) begin
      string counts;
      counts = "";
      for (int link = 0; link < LINKS; link++) begin
        if (groups[group][link]) counts = {counts, $sformatf(" %0d", link_ctl_cells[link])};
      end
      $display(
          "%s, group %03x: control cells per link%s, %0d bytes between the busiest and idlest link",
          phase, groups[group], counts, spread(groups[group]));
      if (ctl_spread(groups[group]) > 1)
        fail($sformatf("%s: control cells not rotated over group %03x", phase, groups[group]));
      if (spread(groups[group]) > longint'(BALANCE_LIMIT)) begin
        fail($sformatf("%s: group %03x is not level", phase, groups[group]));
      end
    end
  endtask

  task automatic clear_bytes();
    link_bytes = '{default: 0};
    link_ctl_cells = '{default: 0};
  endtask

  // One hold window: warm up, then count the other nodes' cells over HOLD_CYCLES
  longint unsigned hold_base;
  longint unsigned hold_xoff;
  bit hold_watch = 0;
  int unsigned shared_on_xoff = 0;
  int unsigned hold_peak = 0;
  int first_ctl_link = -1;
  bit burst_watch = 0;
  int unsigned burst_unready = 0;

  always @(posedge clk) begin
    if (burst_watch && !ready_vec[1]) burst_unready++;
  end
  int unsigned flush_start;
  int unsigned flush_queued;
  int unsigned flush_took;
  localparam logic [NODES-1:0] SHARED_LATE_NODES = NODES'(64'h0000_0000_0000_1e00);
  bit shared_late_watch = 0;
  int unsigned shared_late_peak = 0;

  always @(posedge clk) begin
    if (shared_late_watch && 32'(dut.data_count[5]) > shared_late_peak) begin
      shared_late_peak = 32'(dut.data_count[5]);
    end
  end

  // Link of the first control cell placed after a reset
  always @(posedge clk) begin
    if (rst_n && dut.ctl_write_valid && first_ctl_link < 0) begin
      for (int link = 0; link < LINKS; link++) begin
        if (dut.ctl_write_target[link]) first_ctl_link = link;
      end
    end
  end

  always @(posedge clk) begin
    bcf_cell_hdr_t header;
    header = dut.data_write_cell.data[WORD_W-1:0];
    if (rst_n && hold_watch && dut.data_write_valid && dut.data_write_target[5]
        && header.dst != hold_node) begin
      shared_on_xoff++;
    end
    if (hold_watch && 32'(dut.data_count[5]) > hold_peak) hold_peak = 32'(dut.data_count[5]);
  end

  task automatic hold_window(input bit xoff, input bit shared, output longint unsigned sent);
    longint unsigned start_count;
    string phase;
    set_links('1, '0);
    @(negedge clk);
    for (int link = 0; link < LINKS; link++) begin
      link_state[link].reach = ~(NODES'(1) << hold_node);
      if (link == 5) link_state[link].reach = shared ? '1 : NODES'(1) << hold_node;
    end
    topology_change();
    late_mask = NODES'(1) << hold_node;
    fixed_words = CELL_WORDS;
    dst_mask = '1;
    data_pct = 100;
    // Long enough for the spray's placement check to be armed when the XOFF comes
    run(5000);
    // The XOFF comes while node 9 is ready, so its late cells pile up behind it
    for (int step = 0; step < 2000 && !ready_vec[hold_node]; step++) run(1);
    @(negedge clk);
    link_state[5].xoff_data = xoff;
    run(50);
    hold_watch = xoff;
    hold_peak = 0;
    start_count = other_delivered;
    run(HOLD_CYCLES);
    sent = other_delivered - start_count;
    hold_watch = 0;
    @(negedge clk);
    link_state[5].xoff_data = 1'b0;
    late_mask = '0;
    fixed_words = 0;
    phase = {shared ? "shared " : "", xoff ? "hold xoff" : "hold"};
    settle(phase);
    if (last_lost_data != 0) fail({phase, ": data cells lost"});
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL: watchdog");
    $fatal(1);
  end

  initial begin
    longint unsigned measured;
    int unsigned low_ctl, high_ctl;
    logic [LINKS-1:0] full_reach;

    csr = '0;
    csr.node = 6'd2;
    csr.link_mask = '1;
    tbl_req_valid = 1'b0;
    tbl_req = '0;
    for (int link = 0; link < LINKS; link++) link_state[link] = '0;
    clear_bytes();

    // Reset asserts at once, before the first edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Control cells alone from reset, with half the links reaching half the nodes, so that the
    // links take uneven control loads before the first data cell
    set_links('1, '1);
    @(negedge clk);
    for (int link = 0; link < LINKS; link++) begin
      link_state[link].reach = link % 3 == 0 ? '1 : {32'h0, 32'hffff_ffff};
    end
    topology_change();
    ctl_pct = 100;
    run(6000);
    settle("control only");
    $display("Control only: %0d to %0d control cells per link", link_ctl_cells[1],
             link_ctl_cells[0]);

    // Balance, every link up and reaching every node
    set_links('1, '1);
    clear_bytes();
    data_pct = 55;
    ctl_pct  = 3;
    run(20000);
    settle("balance");
    measured = spread('1);
    low_ctl  = '1;
    high_ctl = 0;
    for (int link = 0; link < LINKS; link++) begin
      if (link_ctl_cells[link] < low_ctl) low_ctl = link_ctl_cells[link];
      if (link_ctl_cells[link] > high_ctl) high_ctl = link_ctl_cells[link];
    end
    $display("Balance: %0d bytes between the busiest and idlest link, limit %0d", measured,
             BALANCE_LIMIT);
    $display("Control rotation: %0d to %0d cells per link", low_ctl, high_ctl);
    if (measured > longint'(BALANCE_LIMIT)) fail("links not level");
    if (high_ctl - low_ctl > 2) fail("control cells not rotated");

    // Half the links reach only half the nodes: the full links stay level among themselves
    full_reach = 12'h0f3;
    @(negedge clk);
    for (int link = 0; link < LINKS; link++) begin
      link_state[link].reach = full_reach[link] ? '1 : {32'h0, 32'hffff_ffff} << (32 * (link % 2));
    end
    topology_change();
    clear_bytes();
    data_pct = 55;
    run(20000);
    settle("reach");
    measured = spread(full_reach);
    $display("Partial reach: %0d bytes between full links, %0d over all", measured, spread('1));
    if (measured > longint'(BALANCE_LIMIT)) fail("full links not level");

    // Mesh: links grouped per peer, two peers of six links each with uneven load, then three
    // peers of four. Each peer's cells stay in its group, and each group is level by itself.
    set_links('1, '0);
    @(negedge clk);
    csr.mode = MODE_MESH;
    for (int link = 0; link < LINKS; link++) link_state[link].reach = NODES'(1) << (link < 6 ? 1 : 2);
    topology_change();
    clear_bytes();
    dst_mask = NODES'(1) << 1 | NODES'(1) << 2;
    data_pct = 60;
    ctl_pct = 3;
    run(20000);
    settle("mesh");
    $display("Mesh, two peers: %0d and %0d bytes between the busiest and idlest link of each group",
             spread(12'h03f), spread(12'hfc0));
    if (spread(12'h03f) > longint'(BALANCE_LIMIT) || spread(12'hfc0) > longint'(BALANCE_LIMIT)) begin
      fail("mesh: a peer's group is not level");
    end
    @(negedge clk);
    for (int link = 0; link < LINKS; link++) link_state[link].reach = NODES'(1) << (1 + link / 4);
    topology_change();
    clear_bytes();
    dst_mask = NODES'(1) << 1 | NODES'(1) << 2 | NODES'(1) << 3;
    data_pct = 60;
    ctl_pct = 3;
    run(20000);
    settle("mesh three");
    $display("Mesh, three peers: %0d, %0d and %0d bytes between the busiest and idlest link of each group",
             spread(12'h00f), spread(12'h0f0), spread(12'hf00));
    if (spread(12'h00f) > longint'(BALANCE_LIMIT) || spread(12'h0f0) > longint'(BALANCE_LIMIT)
        || spread(12'hf00) > longint'(BALANCE_LIMIT)) begin
      fail("mesh: a peer's group is not level");
    end

    // Control cells to both peers of six links in random order beside data, then with link 5 moved
    // to the second peer. Each peer's control cells take its group's links in turn.
    @(negedge clk);
    for (int link = 0; link < LINKS; link++) begin
      link_state[link].reach = NODES'(1) << (link < 6 ? 1 : 2);
    end
    topology_change();
    clear_bytes();
    dst_mask = NODES'(1) << 1 | NODES'(1) << 2;
    ctl_dst_mask = dst_mask;
    data_pct = 60;
    ctl_pct = 3;
    run(20000);
    settle("mesh control");
    check_mesh_groups("Mesh control", 12'h03f);
    @(negedge clk);
    link_state[5].reach = NODES'(1) << 2;
    topology_change();
    run(200);
    clear_bytes();
    data_pct = 60;
    ctl_pct  = 3;
    run(20000);
    settle("mesh moved");
    check_mesh_groups("Mesh, link 5 moved", 12'h01f);
    ctl_dst_mask = '1;

    // A burst of full cells to one peer of six links at the buffer's row rate, about one cell every
    // two cycles, more than the group drains. The peer stays ready through 300 cycles of it.
    @(negedge clk);
    for (int link = 0; link < LINKS; link++) link_state[link].reach = NODES'(1) << (link < 6 ? 1 : 2);
    topology_change();
    dst_mask = NODES'(1) << 1;
    fixed_words = CELL_WORDS;
    data_pct = 0;
    ctl_pct = 0;
    run(200);
    data_pct = 53;
    burst_unready = 0;
    burst_watch = 1;
    run(300);
    burst_watch = 0;
    fixed_words = 0;
    settle("mesh burst");
    $display("Mesh burst: node 1 unready on %0d of 300 cycles", burst_unready);
    if (burst_unready != 0) fail("mesh burst: the peer fell unready under one burst");

    dst_mask = '1;
    csr.mode = MODE_FABRIC;

    // One link to a node, XOFF toggling under load: cells already on their way still get in
    set_links('1, '0);
    @(negedge clk);
    link_state[5].reach = NODES'(1) << 9;
    link_state[6].reach = NODES'(1) << 10;
    link_state[7].reach = NODES'(1) << 10;
    topology_change();
    run(10);
    dst_mask = NODES'(1) << 9 | NODES'(1) << 10;
    data_pct = 100;
    for (int step = 0; step < 200; step++) begin
      @(negedge clk);
      link_state[5].xoff_data = $urandom_range(1) == 1;
      link_state[6].xoff_data = $urandom_range(3) == 0;
      link_state[7].xoff_data = $urandom_range(3) == 0;
      run($urandom_range(60, 5));
    end
    @(negedge clk);
    for (int link = 5; link < 8; link++) link_state[link].xoff_data = 1'b0;
    dst_mask = '1;
    settle("xoff");

    // The late cells of a node whose only link is XOFF all find room in its queue
    set_links('1, '0);
    @(negedge clk);
    link_state[5].reach = NODES'(1) << 9;
    topology_change();
    run(10);
    @(negedge clk);
    link_state[5].xoff_data = 1'b1;
    dst_mask = NODES'(1) << 9;
    unchecked_pct = 100;
    data_pct = 100;
    cells_left = LATE;
    burst_start = longint'(next_id);
    for (int step = 0; step < 1000 && cells_left != 0; step++) run(1);
    run(300);
    @(negedge clk);
    link_state[5].xoff_data = 1'b0;
    cells_left = -1;
    unchecked_pct = 0;
    dst_mask = '1;
    settle("burst");
    if (last_lost_data != 0) fail("burst: cells on their way were dropped under XOFF");
    if (longint'(next_id) - burst_start != longint'(LATE)) fail("burst: the late cells were not offered");

    // A link that rejoins starts at the smallest count. Node 20 is reached by link 0 alone, whose
    // count runs ahead while link 5 is down, and then 24 cells go to the other nodes.
    set_links('1, '1);
    @(negedge clk);
    for (int link = 1; link < LINKS; link++) link_state[link].reach = ~(NODES'(1) << 20);
    link_state[5].up = 1'b0;
    link_state[5].reach = '0;
    topology_change();
    fixed_words = CELL_WORDS;
    dst_mask = NODES'(1) << 20;
    cells_left = 200;
    data_pct = 100;
    for (int step = 0; step < 20000 && cells_left != 0; step++) run(1);
    settle("rejoin lead");
    @(negedge clk);
    link_state[5].up = 1'b1;
    link_state[5].reach = ~(NODES'(1) << 20);
    topology_change();
    run(10);
    clear_bytes();
    dst_mask = ~(NODES'(1) << 20);
    cells_left = 24;
    data_pct = 100;
    for (int step = 0; step < 2000 && cells_left != 0; step++) run(1);
    settle("rejoin");
    $display("Rejoin: link 5 took %0d of 24 cells", link_bytes[5] / longint'(CELL_BYTES));
    if (link_bytes[5] < longint'(CELL_BYTES) || link_bytes[5] > 4 * longint'(CELL_BYTES)) begin
      fail("rejoin: link 5 did not start level with the others");
    end
    cells_left = -1;
    fixed_words = 0;
    dst_mask = '1;

    // Head of line: XOFF for HOLD_CYCLES on the only link toward node 9, while every other node is
    // sent full cells at full rate over the other links, against the same run without XOFF
    hold_window(0, 0, hold_base);
    hold_window(1, 0, hold_xoff);
    $display("Hold: other nodes got %0d cells in %0d cycles without XOFF and %0d with it", hold_base,
             HOLD_CYCLES, hold_xoff);
    $display("Hold: node 9's link queue held up to %0d cells", hold_peak);
    if (hold_peak < LATE) fail("hold: the late cells of node 9 did not all come");
    if (hold_xoff * 100 < hold_base * 99 || hold_xoff * 100 > hold_base * 101) begin
      fail("hold: the XOFF on node 9's link changed the other nodes' rate");
    end

    // The same with link 5 also reaching every other node: they move to the other 11 links
    hold_window(0, 1, hold_base);
    hold_window(1, 1, hold_xoff);
    $display("Shared hold: %0d cells without XOFF, %0d with it, %0d others put on the link under XOFF",
             hold_base, hold_xoff, shared_on_xoff);
    $display("Shared hold: the link under XOFF held up to %0d cells", hold_peak);
    if (hold_xoff * 12 * 100 < hold_base * 11 * 99) fail("shared hold: other nodes slowed down");
    if (shared_on_xoff != 0) fail("shared hold: other nodes' cells queued behind the XOFF");

    // Four nodes reached by link 5 alone fall unready together when it goes under XOFF, and each
    // sends its LATE cells, 68 in all, which must all find room in that one queue
    set_links('1, '0);
    @(negedge clk);
    for (int link = 0; link < LINKS; link++) link_state[link].reach = ~SHARED_LATE_NODES;
    link_state[5].reach = SHARED_LATE_NODES;
    topology_change();
    late_mask = SHARED_LATE_NODES;
    fixed_words = CELL_WORDS;
    dst_mask = '1;
    data_pct = 100;
    run(5000);
    for (int step = 0; step < 2000 && (ready_vec & SHARED_LATE_NODES) != SHARED_LATE_NODES; step++) begin
      run(1);
    end
    @(negedge clk);
    link_state[5].xoff_data = 1'b1;
    shared_late_peak = 0;
    shared_late_watch = 1;
    run(3000);
    shared_late_watch = 0;
    @(negedge clk);
    link_state[5].xoff_data = 1'b0;
    late_mask = '0;
    fixed_words = 0;
    settle("shared late");
    $display("Shared late: link 5 held up to %0d cells for %0d nodes", shared_late_peak,
             $countones(SHARED_LATE_NODES));
    if (last_lost_data != 0) fail("shared late: late cells of several nodes dropped on one link");
    if (shared_late_peak < 3 * LATE) fail("shared late: the late cells of the four nodes did not come");

    // Node 20 is reached by links 5 and 6. Link 5 stays under XOFF while link 6 goes off and on ten
    // times, and each time node 20 falls unready and sends its late cells. Link 5 must not collect
    // them round after round.
    set_links('1, '0);
    @(negedge clk);
    for (int link = 0; link < LINKS; link++) link_state[link].reach = ~(NODES'(1) << 20);
    link_state[5].reach = NODES'(1) << 20;
    link_state[6].reach = NODES'(1) << 20;
    link_state[5].xoff_data = 1'b1;
    topology_change();
    late_mask = NODES'(1) << 20;
    fixed_words = CELL_WORDS;
    dst_mask = NODES'(1) << 20;
    data_pct = 100;
    shared_late_peak = 0;
    shared_late_watch = 1;
    for (int round = 0; round < 10; round++) begin
      run(600);
      @(negedge clk);
      link_state[6].xoff_data = 1'b1;
      run(300);
      @(negedge clk);
      link_state[6].xoff_data = 1'b0;
    end
    shared_late_watch = 0;
    @(negedge clk);
    link_state[5].xoff_data = 1'b0;
    late_mask = '0;
    fixed_words = 0;
    dst_mask = '1;
    settle("repeated late");
    $display("Repeated late: link 5 held up to %0d cells after ten falls of node 20", shared_late_peak);
    if (last_lost_data != 0) fail("repeated late: late cells dropped");
    if (shared_late_peak > FILL + 3 + LATE_TOTAL) fail("repeated late: link 5 collected the late cells");

    // A mode change flushes link 5 while XOFF holds 40 cells in it: every one is counted as flushed
    // and none is sent, within one cycle per cell, and the link takes cells again afterwards
    set_links('1, '0);
    @(negedge clk);
    for (int link = 0; link < LINKS; link++) link_state[link].reach = ~(NODES'(1) << 20);
    link_state[5].reach = '1;
    topology_change();
    dst_mask = NODES'(1) << 20;
    unchecked_pct = 100;
    data_pct = 100;
    ctl_pct = 5;
    fixed_words = CELL_WORDS;
    @(negedge clk);
    link_state[5].xoff_data = 1'b1;
    link_state[5].xoff_ctl = 1'b1;
    cells_left = 40;
    for (int step = 0; step < 1000 && cells_left != 0; step++) run(1);
    run(20);
    data_pct = 0;
    ctl_pct = 0;
    topology_change();
    flush_start = delivered[0] + delivered[1];
    flush_queued = 32'(dut.data_count[5]) + 32'(dut.ctl_count[5]);
    @(negedge clk);
    flush_links[5] = 1'b1;
    flush_hold = 1;
    @(negedge clk);
    flush_links[5] = 1'b0;
    link_state[5].xoff_data = 1'b0;
    link_state[5].xoff_ctl = 1'b0;
    flush_took = 0;
    while (dut.flushing[5] && flush_took < 1000) begin
      run(1);
      flush_took++;
    end
    flush_hold = 0;
    if (delivered[0] + delivered[1] != flush_start) fail("flush: a flushed cell was sent");
    cells_left = -1;
    unchecked_pct = 0;
    settle("flush");
    $display("Flush: %0d cells of link 5 flushed in %0d cycles, %0d counted", flush_queued, flush_took,
             mode_flushed);
    if (mode_flushed != flush_queued) fail("flush: flushed cells not counted");
    if (flush_took > 129 + 2) fail("flush: took more than one cycle per cell");
    fixed_words = 0;
    dst_mask = NODES'(1) << 20;
    data_pct = 50;
    run(500);
    settle("after flush");
    if (link_bytes[5] == 0) fail("after flush: link 5 took no cell");
    dst_mask = '1;

    // Link 5 alone, under XOFF for both classes: its waiting control cells are dropped at the age
    // limit and counted, and its queues read as busy until the last data cell has left the port
    set_links('1, '0);
    @(negedge clk);
    for (int link = 0; link < LINKS; link++) link_state[link].reach = '0;
    link_state[5].reach = '1;
    topology_change();
    run(10);
    settle("before age");
    age_gap = accepted[0] - delivered[0];
    @(negedge clk);
    link_state[5].xoff_data = 1'b1;
    link_state[5].xoff_ctl = 1'b1;
    age_accepted = accepted[1];
    age_seen = ctl_aged_seen;
    unchecked_pct = 100;
    fixed_words = CELL_WORDS;
    cells_left = 10;
    data_pct = 100;
    ctl_pct = 100;
    run(3);
    ctl_pct = 0;
    for (int step = 0; step < 200; step++) begin
      run(1);
      if (tx_queues_empty[5]) fail("age: link 5 reads empty with cells waiting under XOFF");
    end
    age_accepted = accepted[1] - age_accepted;
    $display("Age: %0d control cells waited under XOFF, %0d dropped at the limit", age_accepted,
             ctl_aged_seen - age_seen);
    if (age_accepted == 0 || ctl_aged_seen - age_seen != age_accepted) begin
      fail("age: the waiting control cells were not all dropped at the age limit");
    end
    @(negedge clk);
    link_state[5].xoff_data = 1'b0;
    link_state[5].xoff_ctl = 1'b0;
    empty_late = 0;
    for (int step = 0; step < 400; step++) begin
      run(1);
      if (tx_queues_empty[5] && (accepted[0] - delivered[0] != age_gap || busy[5] != 0)) begin
        fail("age: link 5 read empty before its last cell left");
      end
      if (!tx_queues_empty[5] && accepted[0] - delivered[0] == age_gap && busy[5] == 0) empty_late++;
    end
    $display("Age: link 5 read busy for %0d cycles after its last cell left", empty_late);
    if (empty_late > 3) fail("age: link 5 stayed busy after its last cell left");
    cells_left = -1;
    unchecked_pct = 0;
    fixed_words = 0;
    settle("age");

    // Everything at once: reachability, XOFF, links and mask coming and going
    set_links('1, '1);
    data_pct = 70;
    ctl_pct = 5;
    unchecked_pct = 3;
    stall_pct = 20;
    for (int step = 0; step < 400; step++) begin
      int link;
      @(negedge clk);
      link = $urandom_range(LINKS - 1);
      case ($urandom_range(
          9
      ))
        0: begin
          link_state[link].up = !link_state[link].up;
          link_state[link].reach = '0;
          if (link_state[link].up)
            link_state[link].reach = {$urandom, $urandom} | {$urandom, $urandom};
          topology_change();
        end
        1: begin
          if (link_state[link].up)
            link_state[link].reach = {$urandom, $urandom} | {$urandom, $urandom};
          topology_change();
        end
        2: begin
          csr.link_mask[link] = !csr.link_mask[link] || $urandom_range(1) == 0;
          topology_change();
        end
        default: begin
          link_state[link].xoff_data = $urandom_range(2) == 0;
          link_state[link].xoff_ctl  = $urandom_range(4) == 0;
        end
      endcase
      run($urandom_range(100, 10));
    end
    unchecked_pct = 0;
    stall_pct = 0;
    csr.link_mask = '1;
    set_links('1, '1);
    settle("random");
    if (!checked_ready_seen) fail("no cell was sent on a ready check");

    // Mesh with links coming and going, peers moving between links and XOFF
    csr.mode = MODE_MESH;
    set_links('1, '0);
    @(negedge clk);
    for (int link = 0; link < LINKS; link++) link_state[link].reach = NODES'(1) << (1 + link % 3);
    topology_change();
    dst_mask = NODES'(1) << 1 | NODES'(1) << 2 | NODES'(1) << 3;
    data_pct = 70;
    ctl_pct = 3;
    stall_pct = 20;
    for (int step = 0; step < 300; step++) begin
      int link;
      @(negedge clk);
      link = $urandom_range(LINKS - 1);
      case ($urandom_range(5))
        0: begin
          link_state[link].up = !link_state[link].up;
          link_state[link].reach = link_state[link].up ? NODES'(1) << $urandom_range(3, 1) : '0;
          topology_change();
        end
        1: begin
          if (link_state[link].up) link_state[link].reach = NODES'(1) << $urandom_range(3, 1);
          topology_change();
        end
        default: begin
          link_state[link].xoff_data = $urandom_range(2) == 0;
          link_state[link].xoff_ctl  = $urandom_range(4) == 0;
        end
      endcase
      run($urandom_range(100, 10));
    end
    stall_pct = 0;
    set_links('1, '0);
    settle("mesh random");
    dst_mask = '1;
    csr.mode = MODE_FABRIC;
    set_links('1, '1);

    // Reset with cells inside, then traffic again, as node 17 whose control rotation starts at link 5
    data_pct = 60;
    ctl_pct  = 5;
    run(500);
    @(negedge clk);
    rst_n = 1'b0;
    drop_irq_cycles = 0;
    drop_irq_counted = 0;
    csr.node = 6'd17;
    first_ctl_link = -1;
    board.delete();
    accepted  = '{0, 0};
    delivered = '{0, 0};
    run(3);
    @(negedge clk);
    rst_n = 1'b1;
    run(3000);
    settle("reset");
    $display("Control rotation of node 17 started at link %0d", first_ctl_link);
    if (first_ctl_link != 5) fail("control rotation does not start at the node's own link");

    $display("Ready vector checked exactly on %0d quiet cycles", ready_checks);
    if (ready_checks == 0) fail("ready vector never checked on an empty spray");
    $display("Reach vector checked on %0d steady cycles, %0d times with full queues",
             reach_checks, reach_unready_checks);
    if (reach_checks == 0) fail("reach vector never checked on steady links");
    if (reach_unready_checks == 0) fail("reach vector never checked with full queues");
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
