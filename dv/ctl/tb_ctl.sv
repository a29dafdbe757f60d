// bcf_ctl focused testbench
module tb_ctl;
  import bcf_pkg::*;

  localparam int unsigned CYCLES = 60000;
  localparam logic [NODE_W-1:0] OWN_NODE = 6'd9;
  localparam logic [INC_W-1:0] OWN_INC = 2'd2;
  // A message leaves within the age limit, its cell's emission and the stalls of the spray model
  localparam int unsigned AGE_LIMIT = 512;
  localparam int unsigned SEND_BOUND = AGE_LIMIT + 200;

  `include "tb_ctl_dut.svh"

  // Transmit model: grants and other messages each in order per node, some dropped while unreachable or
  // aged. A cell carries its grants first.
  typedef struct {
    logic [MSG_W-1:0] msg;
    int unsigned      taken;
  } queued_t;

  // Kind 0 and 2 are the two lanes of other messages, kind 1 the grants
  queued_t sent_queue[3][NODES][$];
  int unsigned oldest_sent = 0;
  int unsigned first_wait[NODES];
  int unsigned offered = 0;
  int unsigned delivered = 0;
  int unsigned dropped = 0;
  int unsigned tx_cells = 0;
  int unsigned answer_cells = 0;
  int unsigned latest_cell = 0;
  // A filler may follow the end of our announcing toward a node, as the last message of a cell
  bit filler_allowed[NODES];
  int unsigned filler_cells[NODES];
  int unsigned fillers = 0;
  int unsigned fillers_placed = 0;
  // Messages of the transmit side discarded at restart notices, fillers included
  int unsigned tx_discards = 0;

  function automatic logic [MSG_W-1:0] random_grant();
    bcf_msg_grant_t message;
    message = '0;
    message.kind = MSG_GRANT;
    message.port = PORT_W'($urandom);
    message.tc = CLASS_W'($urandom);
    message.cells_m1 = 4'($urandom);
    return message;
  endfunction

  // A status of 3 is malformed, so random statuses are folded onto 0 to 2 and only the bad status
  // case sends it
  function automatic logic [MSG_W-1:0] random_vector();
    bcf_msg_vector_t vector;
    vector = bcf_msg_vector_t'($urandom);
    vector.vector = 1'b1;
    vector.odd.status = bcf_status_e'(vector.odd.status % 3);
    vector.even.status = bcf_status_e'(vector.even.status % 3);
    return vector;
  endfunction

  function automatic logic [MSG_W-1:0] random_credit();
    bcf_msg_status_t message;
    if ($urandom_range(3) == 0) begin
      return random_vector();
    end
    message = bcf_msg_status_t'($urandom);
    message.vector = 1'b0;
    message.kind = $urandom_range(1) ? MSG_STATUS : MSG_RETURN;
    if (message.kind == MSG_STATUS) message.status = bcf_status_e'(message.status % 3);
    return message;
  endfunction

  // Drive inputs on the falling edge, sample on the rising edge
  logic phase_unreachable;
  logic stimulus_on;
  // Every message to one node when set
  int stimulus_node = -1;
  int unsigned last_reach[NODES];
  logic status_taken = 1'b0;
  logic lane_status_taken = 1'b0;
  logic grant_taken = 1'b0;
  // Reserved bits of an outgoing grant carry a serial number, so that a dropped grant is never taken for a
  // later one of the same content
  logic [16:0] grant_serial = '0;

  always @(posedge clk) begin
    status_taken <= status_msg_valid && status_msg_ready;
    lane_status_taken <= lane_status_valid && lane_status_ready;
    grant_taken  <= grant_msg_valid && grant_msg_ready;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (!status_msg_valid || status_taken) begin
        status_msg_valid <= stimulus_on && $urandom_range(3) == 0;
        status_msg.node  <= NODE_W'(stimulus_node >= 0 ? stimulus_node : $urandom_range(7));
        status_msg.msg   <= random_credit() & ~MSG_W'(1);
      end
      // Bit 0 tells the lane of a message that is not a grant
      if (!lane_status_valid || lane_status_taken) begin
        lane_status_valid <= stimulus_on && $urandom_range(3) == 0;
        lane_status_msg.node <= NODE_W'(stimulus_node >= 0 ? stimulus_node : $urandom_range(7));
        lane_status_msg.msg <= random_credit() | MSG_W'(1);
      end
      if (!grant_msg_valid || grant_taken) begin
        grant_msg_valid <= stimulus_on && $urandom_range(3) == 0;
        grant_msg.node  <= NODE_W'(stimulus_node >= 0 ? stimulus_node : $urandom_range(7));
        grant_msg.msg   <= random_grant() | MSG_W'(grant_serial);
        grant_serial    <= grant_serial + 1;
      end
      // Long stalls now and then, so that the next cell is built while one waits
      ctl_cell_ready <= cycle % 300 < 240 ? $urandom_range(3) != 0 : 1'b0;
      foreach (last_reach[node]) if (reach_vec[node]) last_reach[node] = cycle;
      if (cycle % 2000 == 0) begin
        reach_vec <= phase_unreachable ? {{(NODES - 8) {1'b1}}, 8'($urandom)} : '1;
      end
    end
  end

  // Expected cell check
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      fillers_placed += $countones(dut.u_tx.filler);
      tx_discards += int'(dut.u_tx.msg_discarded);
      foreach (first_wait[node]) begin
        if (dut.u_tx.filler[node]) first_wait[node] = cycle;
        if (!phase_unreachable && dut.u_tx.count[node] != 0 && cycle - first_wait[node] > 600) begin
          fail($sformatf("node %0d waited past the gather bound", node));
          first_wait[node] = cycle;
        end
      end
      if (status_msg_valid && status_msg_ready) begin
        offered++;
        if (dut.u_tx.count[status_msg.node] == 0) first_wait[status_msg.node] = cycle;
        sent_queue[0][status_msg.node].push_back('{status_msg.msg, cycle});
      end
      if (lane_status_valid && lane_status_ready) begin
        offered++;
        if (dut.u_tx.count[lane_status_msg.node] == 0) first_wait[lane_status_msg.node] = cycle;
        sent_queue[2][lane_status_msg.node].push_back('{lane_status_msg.msg, cycle});
      end
      if (grant_msg_valid && grant_msg_ready) begin
        offered++;
        if (dut.u_tx.count[grant_msg.node] == 0) first_wait[grant_msg.node] = cycle;
        sent_queue[1][grant_msg.node].push_back('{grant_msg.msg, cycle});
      end
      if (ctl_cell_valid && ctl_cell_ready) begin
        check_tx_cell(ctl_cell);
      end
      if (watch_on && (status_msg_valid && status_msg_ready && status_msg.node == watch_node
          || lane_status_valid && lane_status_ready && lane_status_msg.node == watch_node
          || grant_msg_valid && grant_msg_ready && grant_msg.node == watch_node)
          && restart_seen_cycle != 0 && cycle > restart_seen_cycle) begin
        watch_later++;
      end
    end
  end

  // A peer's restart notice: no message taken for it before the notice may leave under its new
  // incarnation
  bit watch_on = 1'b0;
  logic [NODE_W-1:0] watch_node;
  logic [INC_W-1:0] watch_inc;
  int unsigned restart_seen_cycle = 0;
  int unsigned watch_later = 0;
  int unsigned watch_cells = 0;

  task automatic check_tx_cell(input bcf_cell_t sent);
    bcf_cell_hdr_t header;
    int unsigned   messages;
    int unsigned   last_place;
    header   = sent.data[WORD_W-1:0];
    messages = header.len / 4;
    tx_cells++;
    latest_cell = cycle;
    if (header.kind != KIND_CONTROL || header.src != OWN_NODE || header.src_inc != OWN_INC
        || header.seq != '0 || header.port != '0 || header.tc != '0 || header.vcount != '0
        || header.first_seg != '0 || header.mcast || header.rsvd0 != '0 || header.rsvd1 != '0
        || header.rsvd2 != '0 || header.len % 4 != 0 || messages == 0
        || messages > MSGS_PER_CELL || sent.words != 1 + (header.len + 15) / 16) begin
      fail($sformatf("bad control cell header %h words %0d", header, sent.words));
      return;
    end
    if (header.answer) answer_cells++;
    if (watch_on && header.dst == watch_node && restart_seen_cycle != 0) begin
      if (header.dst_inc == watch_inc && watch_later == 0) begin
        fail($sformatf("node %0d cell of %0d messages taken before its restart left with the new dst_inc %0d",
                       header.dst, messages, header.dst_inc));
      end
      watch_cells++;
    end
    // A cell built in the last cycles of our announcing still carries announce
    if (header.announce && !model_announcing[header.dst]
        && cycle - model_announce_end[header.dst] <= 4) begin
      header.announce = 1'b0;
    end
    if (header.announce != model_announcing[header.dst] || header.answer != model_answering[header.dst]) begin
      fail($sformatf("node %0d cell announce %0d answer %0d, expected %0d %0d", header.dst,
                     header.announce, header.answer, model_announcing[header.dst],
                     model_answering[header.dst]));
    end
    // The node was reachable when the cell was chosen, a few cycles back
    if (cycle - last_reach[header.dst] > 8)
      fail($sformatf("cell sent to unreachable node %0d", header.dst));
    last_place = 0;
    for (int index = 0; index < int'(messages); index++) begin
      logic           [MSG_W-1:0] seen;
      bcf_msg_grant_t             as_grant;
      int unsigned                kind;
      int unsigned                place;
      seen = sent.data[WORD_W+MSG_W*index+:MSG_W];
      if (seen == '0 && index == int'(messages) - 1 && filler_allowed[header.dst] && !header.announce) begin
        filler_allowed[header.dst] = 1'b0;
        filler_cells[header.dst]++;
        fillers++;
        break;
      end
      as_grant = seen;
      kind = !as_grant.vector && as_grant.kind == MSG_GRANT ? 1 : seen[0] ? 2 : 0;
      // A cell carries its grants, then lane 0's messages, then lane 1's
      place = kind == 1 ? 0 : kind == 0 ? 1 : 2;
      if (place < last_place)
        fail($sformatf("node %0d message %h out of its place in the cell", header.dst, seen));
      last_place = place;
      // Messages lost to an unreachable full node are skipped in the expected order
      while (sent_queue[kind][header.dst].size() != 0 && sent_queue[kind][header.dst][0].msg != seen) begin
        void'(sent_queue[kind][header.dst].pop_front());
        dropped++;
      end
      if (sent_queue[kind][header.dst].size() == 0) begin
        fail($sformatf("node %0d message %h not expected", header.dst, seen));
        return;
      end
      if (cycle - sent_queue[kind][header.dst][0].taken > oldest_sent) begin
        oldest_sent = cycle - sent_queue[kind][header.dst][0].taken;
      end
      if (cycle - sent_queue[kind][header.dst][0].taken > SEND_BOUND) begin
        fail($sformatf(
             "node %0d message sent %0d cycles after it was taken",
             header.dst,
             cycle - sent_queue[kind][header.dst][0].taken
             ));
      end
      void'(sent_queue[kind][header.dst].pop_front());
      delivered++;
    end
    first_wait[header.dst] = cycle;
    for (
        int index = WORD_W + MSG_W * int'(messages); index < WORD_W * int'(sent.words); index++
    ) begin
      if (sent.data[index] !== 1'b0) begin
        fail("pad bytes not zero");
        break;
      end
    end
  endtask

  // Receive side: control cells built by the testbench
  // A message of a cell taken before its source's restart notice is stale from the notice on
  typedef struct {
    logic [MSG_W-1:0]  msg;
    logic [NODE_W-1:0] node;
    logic [INC_W-1:0]  inc;
    int unsigned       cell_index;
    bit                stale;
  } expected_t;

  expected_t expect_grants[$];
  expected_t expect_credit[$];
  // Incarnation rules per source: recorded value, answering, the cycle the hold started, and whether we
  // still announce toward it
  logic [INC_W-1:0] model_inc[NODES];
  bit model_known[NODES];
  bit model_answering[NODES];
  bit model_announcing[NODES] = '{default: 1'b1};
  int unsigned model_hold_start[NODES];
  // An answer was taken, and our announcing ends CONTROL_BOUND cycles after it
  bit model_answered[NODES];
  int unsigned model_answer_cycle[NODES];
  int unsigned model_announce_end[NODES];
  int unsigned restarts_expected = 0;
  int unsigned restarts_seen = 0;
  int unsigned stale_expected = 0;
  int unsigned rx_cells = 0;
  // Message kinds of a cell: random, grants and others in pairs, grants only, or 8 grants and then
  // vector messages
  int unsigned rx_pattern = 0;
  logic rx_finished = 1'b0;

  task automatic send_rx_cell(input int link, input logic [NODE_W-1:0] source,
                              input logic [INC_W-1:0] inc, input int unsigned messages,
                              input int unsigned flaw, input bit announce = 1'b0,
                              input bit answer = 1'b1);
    bcf_cell_hdr_t header;
    bcf_cell_t built;
    logic [MSG_W-1:0] message;
    logic [MSG_W-1:0] content[$];
    bit grant_kinds[$];
    bit holding;
    bit current;
    bit renew;
    bit keep;
    bit late;
    bit accept;
    bit learn;
    bit unanswered;
    bit grant_kind;
    int unsigned take_cycle;
    header = '0;
    header.kind = KIND_CONTROL;
    header.src = source;
    header.dst = flaw == 1 ? OWN_NODE + 1'b1 : OWN_NODE;
    header.src_inc = inc;
    header.dst_inc = flaw == 2 ? OWN_INC + 1'b1 : OWN_INC;
    header.announce = announce;
    header.answer = answer;
    // Fields a control cell does not use are ignored on receive
    header.seq = SEQ_W'($urandom);
    header.vcount = VCOUNT_W'($urandom);
    header.first_seg = PAYLOAD_W'($urandom);
    header.len = PAYLOAD_W'(messages * 4);
    built = '0;
    built.words = WORDS_W'(1 + (messages * 4 + 15) / 16);
    for (int index = 0; index < int'(messages); index++) begin
      grant_kind = rx_pattern == 1 ? index % 4 < 2 : rx_pattern == 2 ? 1'b1
          : rx_pattern == 3 ? index < 8 : 1'($urandom_range(1));
      message = grant_kind ? random_grant() : random_credit();
      if (rx_pattern == 3 && !grant_kind) begin
        message = random_vector();
      end
      if (flaw == 3 && index == 0) begin
        message = '0;
      end
      built.data[WORD_W+MSG_W*index+:MSG_W] = message;
      content.push_back(message);
      grant_kinds.push_back(grant_kind);
    end
    built.data[WORD_W-1:0] = header;
    offer_cell(link, built);
    take_cycle = cycle;

    // A wrong dst_inc still teaches the sender's incarnation; a first contact is no restart. The hold
    // covers the CONTROL_BOUND cycles after the take that started it.
    current = model_known[source] && inc == model_inc[source];
    holding = model_known[source] && take_cycle - model_hold_start[source] <= int'(csr.control_bound);
    renew = model_known[source] && !holding && (!current || announce && !model_answering[source]);
    late = current && announce && !model_answering[source] && holding;
    keep = current && (!announce || model_answering[source] || late);
    learn = flaw != 1 && (!model_known[source] || renew || keep);
    // While we announce, a cell without answer may be meant for an earlier incarnation of ours
    unanswered = model_announcing[source] && !answer;
    accept = learn && flaw != 2 && !unanswered;
    if (flaw != 1 && !learn) stale_expected++;
    if (learn && renew) restarts_expected++;
    if (learn) begin
      if (!keep || model_answering[source] && !announce) model_hold_start[source] = take_cycle;
      if (answer && flaw != 2 && model_announcing[source] && !model_answered[source]) begin
        model_answered[source] = 1'b1;
        model_answer_cycle[source] = take_cycle;
        model_hold_start[source] = take_cycle;
      end
      model_known[source] = 1'b1;
      model_inc[source] = inc;
      if (!late) model_answering[source] = announce;
    end
    foreach (content[index]) begin
      if (accept && content[index] != '0) begin
        if (grant_kinds[index]) expect_grants.push_back('{content[index], source, inc, rx_cells, 1'b0});
        else expect_credit.push_back('{content[index], source, inc, rx_cells, 1'b0});
      end
    end
    finish_cell(link);
  endtask

  // Called on a falling edge, returns half a cycle before the edge that takes the cell
  task automatic offer_cell(input int link, input bcf_cell_t built);
    rx_ctl[link] = built;
    rx_ctl_valid[link] = 1'b1;
    // Ready is sampled away from the clock edge to avoid racing the DUT's flops
    #0.5;
    while (!rx_ctl_ready[link]) begin
      @(negedge clk);
      #0.5;
    end
  endtask

  task automatic finish_cell(input int link);
    @(negedge clk);
    rx_ctl_valid[link] = 1'b0;
    rx_cells++;
  endtask

  // A peer's control cell that answers us, holding the given messages
  function automatic bcf_cell_t peer_cell(input logic [NODE_W-1:0] source,
                                          input logic [INC_W-1:0] inc,
                                          input logic [MSG_W-1:0] messages[$]);
    bcf_cell_hdr_t header;
    bcf_cell_t     built;
    header = '0;
    header.kind = KIND_CONTROL;
    header.src = source;
    header.dst = OWN_NODE;
    header.src_inc = inc;
    header.dst_inc = OWN_INC;
    header.answer = 1'b1;
    header.len = PAYLOAD_W'(messages.size() * 4);
    built = '0;
    built.words = WORDS_W'(1 + (messages.size() * 4 + 15) / 16);
    built.data[WORD_W-1:0] = header;
    foreach (messages[index]) built.data[WORD_W+MSG_W*index+:MSG_W] = messages[index];
    return built;
  endfunction

  // Called on a falling edge, returns on the falling edge after the take
  task automatic present_cell(input int link, input bcf_cell_t built);
    offer_cell(link, built);
    finish_cell(link);
  endtask

  always @(posedge clk) begin
    foreach (model_answered[node]) begin
      if (model_answered[node] && cycle - model_answer_cycle[node] > int'(csr.control_bound)) begin
        model_answered[node] = 1'b0;
        model_announcing[node] = 1'b0;
        model_announce_end[node] = cycle;
        filler_allowed[node] = 1'b1;
      end
    end
  end


  // Consumers take two thirds of the cycles, or nothing while held
  logic consumers_held = 1'b0;

  always @(negedge clk) begin
    if (rst_n) begin
      grant_ready <= !consumers_held && $urandom_range(2) != 0;
      lane_grant_ready <= !consumers_held && $urandom_range(2) != 0;
      credit_msg_ready <= !consumers_held && $urandom_range(2) != 0;
      lane_credit_ready <= !consumers_held && $urandom_range(2) != 0;
    end
  end

  // Order is kept within a lane but not between the two, so each message is matched with the first
  // waiting one of the same content
  int unsigned rx_handed = 0;
  int unsigned rx_handed_stale = 0;
  int unsigned rx_unexpected = 0;

  // Reserved message bits are ignored on receive, so they take no part in the match
  function automatic logic [MSG_W-1:0] defined_fields(input logic [MSG_W-1:0] message);
    bcf_msg_grant_t  as_grant;
    bcf_msg_return_t as_return;
    bcf_msg_vector_t as_vector;
    as_grant  = message;
    as_return = message;
    as_vector = message;
    if (as_vector.vector) begin
      as_vector.rsvd = '0;
      return as_vector;
    end
    if (as_grant.kind == MSG_GRANT) begin
      as_grant.rsvd = '0;
      return as_grant;
    end
    if (as_return.kind == MSG_RETURN) begin
      as_return.rsvd = '0;
      return as_return;
    end
    return message;
  endfunction

  task automatic take_expected(ref expected_t queue[$], input bcf_msg_t seen, input string kind);
    int               stale_match;
    logic [MSG_W-1:0] wanted;
    stale_match = -1;
    wanted = defined_fields(seen.msg);
    foreach (queue[index]) begin
      if (defined_fields(queue[index].msg) == wanted && queue[index].node == seen.node) begin
        if (!queue[index].stale) begin
          queue.delete(index);
          rx_handed++;
          return;
        end
        if (stale_match < 0) stale_match = index;
      end
    end
    if (stale_match >= 0) begin
      fail($sformatf(
           "%s %h from %0d handed on after its source's restart notice", kind, seen.msg, seen.node
           ));
      queue.delete(stale_match);
      rx_handed_stale++;
      return;
    end
    fail($sformatf("unexpected %s %h from %0d", kind, seen.msg, seen.node));
    rx_unexpected++;
  endtask

  // The restart cell itself and the cells taken after it keep their messages
  task automatic mark_stale(ref expected_t queue[$], input bcf_restart_t notice);
    foreach (queue[index]) begin
      if (queue[index].node == notice.node && queue[index].inc != notice.incarnation
          && queue[index].cell_index < rx_cells) begin
        queue[index].stale = 1'b1;
      end
    end
  endtask

  function automatic int unsigned count_stale(ref expected_t queue[$]);
    int unsigned total;
    total = 0;
    foreach (queue[index]) total += int'(queue[index].stale);
    return total;
  endfunction

  int unsigned grant_pairs = 0;
  int unsigned credit_pairs = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (restart_valid) begin
        mark_stale(expect_grants, restart);
        mark_stale(expect_credit, restart);
      end
      if (grant_valid && grant_ready) take_expected(expect_grants, grant, "grant");
      if (lane_grant_valid && lane_grant_ready) take_expected(expect_grants, lane_grant, "grant");
      if (credit_msg_valid && credit_msg_ready) take_expected(expect_credit, credit_msg, "message");
      if (lane_credit_valid && lane_credit_ready) begin
        take_expected(expect_credit, lane_credit_msg, "message");
      end
      if (restart_valid) restarts_seen++;
      if (dut.u_rx.placed[0] == 2'b11) grant_pairs++;
      if (dut.u_rx.placed[1] == 2'b11) credit_pairs++;
    end
  end

  // +case=<name> runs one directed case alone, with no random traffic
  string only_case = "";

  // One link at a time keeps the expected order simple; links change between cells
  initial begin : rx_stimulus
    wait (rst_n);
    repeat (20) @(negedge clk);
    for (int round = 0; round < (only_case == "" ? 1500 : 0); round++) begin
      int unsigned source;
      int unsigned choice;
      logic [INC_W-1:0] inc;
      source = $urandom_range(5);
      choice = $urandom_range(19);
      inc = model_known[source] ? model_inc[source] : INC_W'($urandom);
      if (choice == 0) inc = inc + 1'b1;
      else if (choice == 1) inc = inc - 1'b1;
      else if (choice == 2) inc = inc + 2'd2;
      send_rx_cell($urandom_range(LINKS - 1), NODE_W'(source), inc, $urandom_range(1, MSGS_PER_CELL
                   ), choice == 3 ? 1 : choice == 4 ? 2 : choice == 5 ? 3 : 0, 1'b0,
                   choice != 6);
      repeat ($urandom_range(3)) @(negedge clk);
    end
    rx_finished = 1'b1;
  end

  logic table_error;

  task automatic read_counter(input int unsigned index, output logic [63:0] value);
    tbl_req_valid <= 1'b1;
    tbl_req.table_id <= TABLE_CTL_COUNTERS;
    tbl_req.index <= 16'(index);
    tbl_req.write <= 1'b0;
    @(negedge clk);
    tbl_req_valid <= 1'b0;
    #0.5;
    while (!tbl_rsp_valid) begin
      @(negedge clk);
      #0.5;
    end
    value = tbl_rsp.rdata;
    table_error = tbl_rsp.error;
  endtask

  logic [63:0] counter_value;
  logic [63:0] discarded;
  int unsigned lost;
  int unsigned stale_lost;
  int unsigned rx_restart_drops = 0;
  logic [63:0] aged;
  logic [63:0] rx_full;
  logic [63:0] rx_aged;
  expected_t saved_grants[$];
  expected_t saved_credit[$];

  task automatic read_rx_drops(output logic [63:0] full, output logic [63:0] old);
    read_counter('h11, full);
    read_counter('h12, old);
  endtask

  // A cell for a known peer sent while the consumers take nothing for 100 cycles, then released
  task automatic held_cell(input int unsigned pattern, input int unsigned messages,
                           input int unsigned full_expected, input int unsigned aged_expected,
                           input int unsigned handed_expected);
    logic [63:0] full_before;
    logic [63:0] aged_before;
    int unsigned handed_before;
    read_rx_drops(full_before, aged_before);
    handed_before = rx_handed;
    consumers_held = 1'b1;
    repeat (2) @(negedge clk);
    rx_pattern = pattern;
    send_rx_cell(0, NODE_W'(3), model_known[3] ? model_inc[3] : '0, messages, 0);
    rx_pattern = 0;
    saved_grants = expect_grants;
    saved_credit = expect_credit;
    repeat (100) @(negedge clk);
    read_rx_drops(rx_full, rx_aged);
    consumers_held = 1'b0;
    repeat (20) @(negedge clk);
    $display("rx: held cell of %0d messages, %0d dropped full, %0d aged, %0d handed on", messages,
             rx_full - full_before, rx_aged - aged_before, rx_handed - handed_before);
    if (rx_full - full_before != 64'(full_expected) || rx_aged - aged_before != 64'(aged_expected)
        || rx_handed - handed_before != handed_expected) begin
      fail($sformatf("held cell: expected %0d dropped full, %0d aged, %0d handed on", full_expected,
                     aged_expected, handed_expected));
    end
    // The lane outputs held the first message of each lane, so the later ones are the ones lost
    if (expect_grants.size() + expect_credit.size() != full_expected + aged_expected
        || expect_grants.size() != 0 && expect_grants[0] != saved_grants[saved_grants.size() - expect_grants.size()]
        || expect_credit.size() != 0 && expect_credit[0] != saved_credit[saved_credit.size() - expect_credit.size()]) begin
      fail("held cell: other messages lost than the ones past the first of each lane");
    end
    expect_grants.delete();
    expect_credit.delete();
  endtask

  // A status of class 5 and a grant of class 6 with classes8 0 are handed on like any other, because
  // the class count only concerns the ingress
  task automatic high_classes_in_four_class_mode();
    bcf_msg_grant_t              high_grant;
    bcf_msg_status_t             high_status;
    logic            [     63:0] malformed_before;
    logic            [     63:0] grants_before;
    logic            [     63:0] statuses_before;
    logic            [     63:0] value;
    int unsigned                 handed_before;
    logic            [INC_W-1:0] inc;
    logic            [MSG_W-1:0] messages         [$];
    csr.classes8 = 1'b0;
    read_counter('hB, malformed_before);
    read_counter('h3, grants_before);
    read_counter('h5, statuses_before);
    handed_before = rx_handed;
    inc = model_known[3] ? model_inc[3] : '0;
    if (!model_known[3]) model_hold_start[3] = cycle;
    if (model_announcing[3] && !model_answered[3]) begin
      model_answered[3] = 1'b1;
      model_hold_start[3] = cycle;
    end
    model_known[3] = 1'b1;
    model_inc[3] = inc;
    high_grant = '0;
    high_grant.kind = MSG_GRANT;
    high_grant.port = PORT_W'(11);
    high_grant.tc = CLASS_W'(6);
    high_grant.cells_m1 = 4'd3;
    high_status = '0;
    high_status.kind = MSG_STATUS;
    high_status.port = PORT_W'(14);
    high_status.tc = CLASS_W'(5);
    high_status.status = STATUS_NORMAL;
    high_status.received = GCOUNT_W'(21);
    high_status.backlog = BACKLOG_W'(40);
    expect_grants.push_back('{high_grant, NODE_W'(3), inc, rx_cells, 1'b0});
    expect_credit.push_back('{high_status, NODE_W'(3), inc, rx_cells, 1'b0});
    messages.push_back(high_status);
    messages.push_back(high_grant);
    @(negedge clk);
    present_cell(5, peer_cell(NODE_W'(3), inc, messages));
    repeat (20) @(negedge clk);
    read_counter('hB, value);
    if (value != malformed_before)
      fail($sformatf("classes8 0: %0d messages malformed", value - malformed_before));
    read_counter('h3, value);
    if (value != grants_before + 1)
      fail("classes8 0: the class 6 grant was not counted as a grant");
    read_counter('h5, value);
    if (value != statuses_before + 1)
      fail("classes8 0: the class 5 status was not counted as a status");
    $display("rx: classes8 0, a class 5 status and a class 6 grant, %0d of 2 handed on",
             rx_handed - handed_before);
    if (rx_handed - handed_before != 2 || expect_grants.size() != 0 || expect_credit.size() != 0) begin
      fail("classes8 0: the class 5 status and the class 6 grant were not both handed on");
    end
    expect_grants.delete();
    expect_credit.delete();
    csr.classes8 = 1'b1;
  endtask

  // Source 4 sends 8 grants and 16 vector messages and then restarts, while the consumers take nothing
  // until 4 cycles after the restart notice. Every message of the old cell sits in a lane at the
  // notice, within the age limit, so all 24 must be dropped and counted in CTL:000E, and the restart
  // cell's own messages handed on.
  task automatic restart_behind_held_lanes();
    logic [63:0] discarded_before;
    logic [63:0] full_before;
    logic [63:0] aged_before;
    logic [63:0] value;
    int unsigned handed_before;
    int unsigned stale_before;
    int unsigned new_messages;
    int unsigned stale_left;
    int unsigned tx_before;
    logic [INC_W-1:0] inc;
    inc = model_known[4] ? model_inc[4] : '0;
    send_rx_cell(2, NODE_W'(4), inc, 4, 0);
    repeat (30) @(negedge clk);
    expect_grants.delete();
    expect_credit.delete();
    read_counter('hE, discarded_before);
    read_rx_drops(full_before, aged_before);
    tx_before      = tx_discards;
    handed_before  = rx_handed;
    stale_before   = rx_handed_stale;
    consumers_held = 1'b1;
    repeat (2) @(negedge clk);
    rx_pattern = 3;
    send_rx_cell(7, NODE_W'(4), inc, 24, 0);
    rx_pattern   = 1;
    new_messages = 4;
    while (cycle - model_hold_start[4] <= int'(csr.control_bound)) @(negedge clk);
    send_rx_cell(8, NODE_W'(4), inc + 1'b1, new_messages, 0);
    rx_pattern = 0;
    wait (restart_valid);
    repeat (5) @(negedge clk);
    consumers_held = 1'b0;
    repeat (40) @(negedge clk);
    read_counter('hE, value);
    read_rx_drops(rx_full, rx_aged);
    $display(
        "rx: restart behind held lanes, %0d old messages handed on after the notice, %0d dropped at the restart, %0d new handed on",
        rx_handed_stale - stale_before, value - discarded_before, rx_handed - handed_before);
    // A filler still waiting for the peer is discarded with the rest
    if (value - discarded_before != 64'(24 + tx_discards - tx_before) || rx_full != full_before
        || rx_aged != aged_before) begin
      fail($sformatf(
           "restart behind held lanes: %0d counted at the restart, %0d full, %0d aged, expected %0d, 0, 0",
           value - discarded_before,
           rx_full - full_before,
           rx_aged - aged_before,
           24 + tx_discards - tx_before
           ));
    end
    stale_left = count_stale(expect_grants) + count_stale(expect_credit);
    if (rx_handed - handed_before != new_messages || expect_grants.size() + expect_credit.size() != 24
        || stale_left != 24) begin
      fail("restart behind held lanes: the restart cell's messages not all handed on");
    end
    rx_restart_drops += 24;
    expect_grants.delete();
    expect_credit.delete();
  endtask

  // Restart handshake with one peer, cells spaced past or inside the hold
  localparam logic [NODE_W-1:0] RESTART_PEER = 6'd7;
  localparam int unsigned RESTART_BOUND = 400;

  // Messages to one peer gather into a long cell, and the peer's restart notice arrives while that
  // cell's rows are read, four messages from each of the three rings per cycle
  localparam logic [NODE_W-1:0] CUT_PEER = 6'd5;
  localparam int unsigned CUT_ROWS = 4;

  task automatic restart_during_cell();
    logic [63:0] discarded_before;
    logic [63:0] value;
    logic [INC_W-1:0] inc;
    int unsigned waited;
    int unsigned start_cycle;
    bit stimulus_before;
    csr.control_bound = 16'(RESTART_BOUND);
    inc = model_known[CUT_PEER] ? model_inc[CUT_PEER] : 2'd1;
    repeat (4) @(negedge clk);
    send_rx_cell(3, CUT_PEER, inc, 4, 0);
    repeat (RESTART_BOUND + 20) @(negedge clk);
    read_counter('hE, discarded_before);
    stimulus_before = stimulus_on;
    stimulus_node = int'(CUT_PEER);
    stimulus_on = 1'b1;
    waited = 0;
    while (!(dut.u_tx.start && dut.u_tx.start_node == CUT_PEER
             && int'(dut.u_tx.start_rows_max) >= CUT_ROWS)) begin
      @(negedge clk);
      waited++;
      if (waited > 2000) begin
        fail("restart during a cell: no long cell started for the peer");
        break;
      end
    end
    start_cycle = cycle;
    stimulus_on = 1'b0;
    watch_on = 1'b1;
    watch_node = CUT_PEER;
    watch_inc = inc + 1'b1;
    watch_later = 0;
    watch_cells = 0;
    restart_seen_cycle = 0;
    fork
      send_rx_cell(4, CUT_PEER, inc + 1'b1, 4, 0);
      begin
        wait (restart_valid && restart.node == CUT_PEER);
        restart_seen_cycle = cycle;
        if (!(dut.u_tx.read_active && dut.u_tx.read_node == CUT_PEER
              || dut.u_tx.data_valid && dut.u_tx.data_node == CUT_PEER)) begin
          fail("restart during a cell: the notice missed the cell's rows");
        end
      end
    join
    repeat (400) @(negedge clk);
    read_counter('hE, value);
    $display("restart during a cell: notice %0d cycles after the start, %0d cells to the peer after it, %0d messages discarded, %0d taken after the notice",
             restart_seen_cycle - start_cycle, watch_cells, value - discarded_before,
             watch_later);
    if (value == discarded_before) fail("restart during a cell: nothing was discarded");
    watch_on = 1'b0;
    stimulus_node = -1;
    stimulus_on = stimulus_before;
    expect_grants.delete();
    expect_credit.delete();
  endtask

  task automatic handshake_cell(input logic [INC_W-1:0] inc, input bit announce, input bit answer,
                                input bit restart_expected, input int unsigned gap);
    int unsigned restarts_before;
    restarts_before = restarts_expected;
    // Cells start on a falling edge, since a table read ends half a cycle later
    repeat (gap + 1) @(negedge clk);
    send_rx_cell(0, RESTART_PEER, inc, 4, 0, announce, answer);
    if (restarts_expected - restarts_before != int'(restart_expected)) begin
      fail($sformatf("restart model disagrees with the case: incarnation %0d announce %0d", inc,
                     announce));
    end
    repeat (4) @(negedge clk);
    if (restarts_seen != restarts_expected) begin
      fail($sformatf("incarnation %0d announce %0d: %0d restarts seen, expected %0d", inc, announce,
                     restarts_seen, restarts_expected));
      restarts_seen = restarts_expected;
    end
  endtask

  task automatic check_handshake_gauge(input logic [NODE_W-1:0] peer = RESTART_PEER);
    read_counter('h100 + int'(peer), counter_value);
    if (counter_value[4:0] != {1'(model_answering[peer]), 1'(model_announcing[peer]),
                               1'(model_known[peer]), model_inc[peer]}) begin
      fail($sformatf("peer %0d gauge %h, model answering %0d announcing %0d incarnation %0d",
                     peer, counter_value[4:0], model_answering[peer],
                     model_announcing[peer], model_inc[peer]));
    end
  endtask

  // Messages of a peer that has not answered our announce yet
  localparam logic [NODE_W-1:0] UNANSWERED_PEER = 6'd9;

  task automatic unanswered_cases();
    logic [63:0] wrong_before;
    logic [63:0] wrong_after;
    csr.control_bound = 16'(RESTART_BOUND);
    read_counter('h8, wrong_before);

    // First contact and a repeat, both without answer
    repeat (10) @(negedge clk);
    send_rx_cell(1, UNANSWERED_PEER, 2'd2, 6, 0, 1'b1, 1'b0);
    repeat (10) @(negedge clk);
    send_rx_cell(2, UNANSWERED_PEER, 2'd2, 6, 0, 1'b1, 1'b0);
    if (!awaiting_answer[UNANSWERED_PEER]) fail("unanswered: its data cells are taken before its answer");

    // Its answer is taken, and a cell without answer that it overtook is still dropped in the hold
    repeat (10) @(negedge clk);
    send_rx_cell(3, UNANSWERED_PEER, 2'd2, 6, 0, 1'b1, 1'b1);
    repeat (50) @(negedge clk);
    send_rx_cell(4, UNANSWERED_PEER, 2'd2, 6, 0, 1'b1, 1'b0);
    check_handshake_gauge(UNANSWERED_PEER);
    if (!model_announcing[UNANSWERED_PEER]) fail("unanswered: the model ended announcing in the hold");
    if (awaiting_answer[UNANSWERED_PEER]) fail("unanswered: its data cells still wait after its answer");

    // Past the hold our announcing has ended, and answer is not needed
    repeat (RESTART_BOUND) @(negedge clk);
    send_rx_cell(5, UNANSWERED_PEER, 2'd2, 6, 0, 1'b0, 1'b0);
    check_handshake_gauge(UNANSWERED_PEER);
    if (model_announcing[UNANSWERED_PEER]) fail("unanswered: the model still announces");

    repeat (100) @(negedge clk);
    read_counter('h8, wrong_after);
    $display("unanswered: %0d cells counted as wrong incarnation", wrong_after - wrong_before);
    if (wrong_after - wrong_before != 64'd3) begin
      fail($sformatf("unanswered: %0d cells counted as wrong incarnation, expected 3",
                     wrong_after - wrong_before));
    end
    if (expect_grants.size() != 0 || expect_credit.size() != 0) begin
      fail($sformatf("unanswered: %0d grants and %0d credit messages not handed on",
                     expect_grants.size(), expect_credit.size()));
    end
  endtask

  // An announcing cell of grants that the peer's first cell without announce overtook arrives in the
  // hold that this cell started. Its grants must be handed on, and nothing else changes.
  localparam logic [NODE_W-1:0] LATE_PEER = 6'd11;

  task automatic late_announce_case();
    logic [63:0] stale_before;
    logic [63:0] stale_after;
    logic [63:0] grants_before;
    logic [63:0] grants_after;
    int unsigned restarts_before;
    int unsigned handed_before;
    csr.control_bound = 16'(RESTART_BOUND);
    read_counter('h7, stale_before);
    restarts_before = restarts_expected;

    // First contact with an announcing peer that has taken our announce, past its hold
    repeat (10) @(negedge clk);
    send_rx_cell(1, LATE_PEER, 2'd1, 4, 0, 1'b1, 1'b1);
    repeat (RESTART_BOUND + 50) @(negedge clk);
    expect_grants.delete();
    expect_credit.delete();

    // Its first cell without announce ends our answer, and the overtaken one follows
    send_rx_cell(2, LATE_PEER, 2'd1, 4, 0, 1'b0, 1'b0);
    repeat (20) @(negedge clk);
    expect_grants.delete();
    expect_credit.delete();
    read_counter('h3, grants_before);
    handed_before = rx_handed;
    @(negedge clk);
    rx_pattern = 2;
    send_rx_cell(3, LATE_PEER, 2'd1, 8, 0, 1'b1, 1'b0);
    rx_pattern = 0;
    repeat (50) @(negedge clk);
    check_handshake_gauge(LATE_PEER);
    read_counter('h7, stale_after);
    read_counter('h3, grants_after);
    $display("late announce: %0d of 8 grants handed on, %0d counted, %0d cells stale",
             rx_handed - handed_before, grants_after - grants_before, stale_after - stale_before);
    if (rx_handed - handed_before != 8 || expect_grants.size() != 0 || grants_after - grants_before != 64'd8) begin
      fail("late announce: the grants of the overtaken announcing cell were not all handed on");
    end
    if (stale_after != stale_before)
      fail("late announce: a cell of the current incarnation counted stale");
    if (model_answering[LATE_PEER]) fail("late announce: the model answers again");
    if (restarts_expected != restarts_before || restarts_seen != restarts_expected) begin
      fail("late announce: a restart was taken");
    end
  endtask

  // Our announcing toward a peer ends with no message for it, and a cell without announce must still
  // reach the peer, carrying one filler. The peer then does the same and goes quiet. Its restart four
  // times over, back at the value we hold, is taken once our hold is over.
  localparam logic [NODE_W-1:0] QUIET_PEER = 6'd12;

  task automatic quiet_end_case();
    logic [63:0] sent_before;
    logic [63:0] sent_after;
    logic [63:0] malformed_before;
    logic [63:0] malformed_after;
    int unsigned answer_cycle;
    int unsigned cells_before;
    int unsigned restarts_before;
    int unsigned fillers_before;
    csr.control_bound = 16'(RESTART_BOUND);
    read_counter('h1, sent_before);
    read_counter('hB, malformed_before);
    restarts_before = restarts_expected;
    fillers_before  = fillers;

    // The peer restarted and has taken our announce. Its cell is our first answer.
    repeat (10) @(negedge clk);
    cells_before = filler_cells[QUIET_PEER];
    send_rx_cell(4, QUIET_PEER, 2'd3, 2, 0, 1'b1, 1'b1);
    answer_cycle = cycle;
    while (filler_cells[QUIET_PEER] == cells_before
           && cycle - answer_cycle < RESTART_BOUND + int'(csr.gather_wait) + 50) begin
      @(negedge clk);
    end
    $display("quiet end: filler cell %0s, %0d cycles after the answer, hold %0d, gather wait %0d",
             filler_cells[QUIET_PEER] == cells_before ? "not sent" : "sent", cycle - answer_cycle,
             RESTART_BOUND, csr.gather_wait);
    if (filler_cells[QUIET_PEER] == cells_before) begin
      fail("quiet end: no cell without announce followed the end of our announcing");
    end

    // The peer's own filler ends our answer, and then it is quiet
    send_rx_cell(5, QUIET_PEER, 2'd3, 1, 3, 1'b0, 1'b0);
    if (model_answering[QUIET_PEER]) fail("quiet end: the model still answers");
    repeat (2300) @(negedge clk);

    // Four restarts later it announces at the same value
    send_rx_cell(6, QUIET_PEER, 2'd3, 4, 0, 1'b1, 1'b0);
    repeat (50) @(negedge clk);
    check_handshake_gauge(QUIET_PEER);
    read_counter('h1, sent_after);
    read_counter('hB, malformed_after);
    if (sent_after - sent_before != 64'(fillers - fillers_before)) begin
      fail($sformatf(
           "quiet end: %0d messages sent, expected the %0d fillers",
           sent_after - sent_before,
           fillers - fillers_before
           ));
    end
    if (malformed_after != malformed_before)
      fail("quiet end: the peer's filler counted as malformed");
    if (restarts_expected - restarts_before != 1 || restarts_seen != restarts_expected) begin
      fail($sformatf("quiet end: %0d restarts seen, expected 1", restarts_seen - restarts_before));
    end
    if (expect_grants.size() != 0 || expect_credit.size() != 0) begin
      fail("quiet end: the restart cell's messages were not handed on");
    end
  endtask

  // The peer stops announcing soon after our first answer reached it, which starts our hold again.
  // Our own announcing must still end CONTROL_BOUND cycles after we took that answer, with a filler.
  localparam logic [NODE_W-1:0] EARLY_PEER = 6'd13;

  task automatic announce_end_case();
    int unsigned answer_cycle;
    int unsigned cells_before;
    csr.control_bound = 16'(RESTART_BOUND);

    // First contact, and the peer has already taken our announce
    repeat (10) @(negedge clk);
    cells_before = filler_cells[EARLY_PEER];
    send_rx_cell(4, EARLY_PEER, 2'd2, 2, 0, 1'b1, 1'b1);
    answer_cycle = cycle;

    // Half a hold later it stops announcing, which ends our answer
    repeat (RESTART_BOUND / 2) @(negedge clk);
    send_rx_cell(5, EARLY_PEER, 2'd2, 1, 3, 1'b0, 1'b1);
    if (model_answering[EARLY_PEER]) fail("announce end: the model still answers");

    while (filler_cells[EARLY_PEER] == cells_before
           && cycle - answer_cycle < RESTART_BOUND + int'(csr.gather_wait) + 50) begin
      @(negedge clk);
    end
    $display("announce end: filler cell %0s, %0d cycles after the answer, hold %0d, gather wait %0d",
             filler_cells[EARLY_PEER] == cells_before ? "not sent" : "sent", cycle - answer_cycle,
             RESTART_BOUND, csr.gather_wait);
    if (filler_cells[EARLY_PEER] == cells_before) begin
      fail("announce end: our announcing outlasted CONTROL_BOUND after the answer");
    end
    check_handshake_gauge(EARLY_PEER);
    if (expect_grants.size() != 0 || expect_credit.size() != 0) begin
      fail("announce end: the peer's messages were not handed on");
    end
  endtask

  // A status of 3 is malformed, both in a status message and in either entry of a vector message.
  // After a settled handshake the peer sends a bad status alone, then a cell with a bad even entry, a
  // bad odd entry, a good vector and a good status among fillers. Only the two good ones may be handed
  // on, and each bad message is counted in CTL:000B.
  localparam logic [NODE_W-1:0] STATUS_PEER = 6'd14;
  localparam logic [INC_W-1:0] STATUS_PEER_INC = 2'd1;

  int unsigned drop_events = 0;

  always @(posedge clk) begin
    if (rst_n && irq_event[IRQ_DROP]) drop_events++;
  end

  // First contact answering our announce, then its first cell without announce, each past its hold
  task automatic settle_peer(input logic [NODE_W-1:0] peer, input logic [INC_W-1:0] inc,
                             input string label);
    csr.control_bound = 16'(RESTART_BOUND);
    repeat (10) @(negedge clk);
    send_rx_cell(6, peer, inc, 2, 0, 1'b1, 1'b1);
    repeat (RESTART_BOUND + 50) @(negedge clk);
    send_rx_cell(7, peer, inc, 2, 0, 1'b0, 1'b1);
    repeat (RESTART_BOUND + 50) @(negedge clk);
    check_handshake_gauge(peer);
    if (model_announcing[peer] || model_answering[peer]) begin
      fail($sformatf("%s: the handshake with the peer did not settle", label));
    end
    if (expect_grants.size() != 0 || expect_credit.size() != 0) begin
      fail($sformatf("%s: the handshake cells' messages were not handed on", label));
    end
    expect_grants.delete();
    expect_credit.delete();
  endtask

  task automatic bad_status_case();
    bcf_msg_status_t             bad_status;
    bcf_msg_status_t             good_status;
    bcf_msg_vector_t             bad_even;
    bcf_msg_vector_t             bad_odd;
    bcf_msg_vector_t             good_vector;
    logic            [MSG_W-1:0] alone             [$];
    logic            [MSG_W-1:0] mixed             [$];
    logic            [     63:0] malformed_before;
    logic            [     63:0] statuses_before;
    logic            [     63:0] vectors_before;
    logic            [     63:0] malformed_after;
    logic            [     63:0] statuses_after;
    logic            [     63:0] vectors_after;
    int unsigned                 handed_before;
    int unsigned                 unexpected_before;
    int unsigned                 drops_before;
    settle_peer(STATUS_PEER, STATUS_PEER_INC, "bad status");

    bad_status = '0;
    bad_status.kind = MSG_STATUS;
    bad_status.port = PORT_W'(6);
    bad_status.tc = CLASS_W'(2);
    bad_status.status = bcf_status_e'(2'd3);
    bad_status.received = GCOUNT_W'(17);
    bad_status.backlog = BACKLOG_W'(9);
    good_status = bad_status;
    good_status.status = STATUS_SLOW;
    good_vector = '0;
    good_vector.vector = 1'b1;
    good_vector.index = 6'd20;
    good_vector.odd.status = STATUS_NORMAL;
    good_vector.odd.received = GCOUNT_W'(5);
    good_vector.even.status = STATUS_OFF;
    good_vector.even.received = GCOUNT_W'(300);
    bad_even = good_vector;
    bad_even.index = 6'd21;
    bad_even.even.status = bcf_status_e'(2'd3);
    bad_odd = good_vector;
    bad_odd.index = 6'd22;
    bad_odd.odd.status = bcf_status_e'(2'd3);
    alone.push_back(bad_status);
    mixed.push_back(good_vector);
    mixed.push_back('0);
    mixed.push_back(bad_even);
    mixed.push_back(good_status);
    mixed.push_back('0);
    mixed.push_back(bad_odd);
    mixed.push_back('0);

    read_counter('hB, malformed_before);
    read_counter('h5, statuses_before);
    read_counter('h6, vectors_before);
    handed_before = rx_handed;
    unexpected_before = rx_unexpected;
    drops_before = drop_events;
    expect_credit.push_back('{good_vector, STATUS_PEER, STATUS_PEER_INC, rx_cells + 1, 1'b0});
    expect_credit.push_back('{good_status, STATUS_PEER, STATUS_PEER_INC, rx_cells + 1, 1'b0});
    @(negedge clk);
    present_cell(8, peer_cell(STATUS_PEER, STATUS_PEER_INC, alone));
    repeat (2) @(negedge clk);
    present_cell(9, peer_cell(STATUS_PEER, STATUS_PEER_INC, mixed));
    repeat (40) @(negedge clk);
    read_counter('hB, malformed_after);
    read_counter('h5, statuses_after);
    read_counter('h6, vectors_after);
    $display(
        "bad status: %0d of 3 counted malformed, %0d of 2 good and %0d bad handed on, %0d statuses and %0d vectors counted, %0d drop events",
        malformed_after - malformed_before, rx_handed - handed_before,
        rx_unexpected - unexpected_before, statuses_after - statuses_before,
        vectors_after - vectors_before, drop_events - drops_before);
    if (malformed_after - malformed_before != 64'd3) begin
      fail($sformatf(
           "bad status: %0d messages counted malformed, expected 3",
           malformed_after - malformed_before
           ));
    end
    if (rx_unexpected != unexpected_before) begin
      fail($sformatf("bad status: %0d bad messages handed on", rx_unexpected - unexpected_before));
    end
    if (rx_handed - handed_before != 2 || expect_credit.size() != 0 || expect_grants.size() != 0) begin
      fail("bad status: the good vector and the good status were not both handed on");
    end
    if (drop_events == drops_before) fail("bad status: IRQ_DROP did not rise");
    expect_grants.delete();
    expect_credit.delete();
  endtask

  // Reserved fields are ignored on receive. A settled peer sends a cell with every reserved header
  // bit set, holding two grants, a return and a vector message with reserved bits set and a status,
  // with malformed words in the bytes past len. Each message must be handed on and counted as its
  // form with zeros there would be, none counted malformed and IRQ_DROP left alone.
  localparam logic [NODE_W-1:0] RESERVED_PEER = 6'd15;
  localparam logic [INC_W-1:0] RESERVED_PEER_INC = 2'd3;
  localparam int unsigned RESERVED_MSGS = 5;

  task automatic reserved_bits_case();
    bcf_msg_grant_t              grant_zero;
    bcf_msg_grant_t              grant_set;
    bcf_msg_grant_t              second_zero;
    bcf_msg_grant_t              second_set;
    bcf_msg_return_t             return_zero;
    bcf_msg_return_t             return_set;
    bcf_msg_status_t             status_message;
    bcf_msg_vector_t             vector_zero;
    bcf_msg_vector_t             vector_set;
    bcf_cell_hdr_t               header;
    bcf_cell_t                   built;
    logic            [MSG_W-1:0] messages          [$];
    logic            [MSG_W-1:0] past_len          [3];
    int unsigned                 counters          [5];
    logic            [     63:0] start_count       [5];
    logic            [     63:0] end_count         [5];
    int unsigned                 expected          [5];
    int unsigned                 handed_before;
    int unsigned                 unexpected_before;
    int unsigned                 drops_before;
    settle_peer(RESERVED_PEER, RESERVED_PEER_INC, "reserved bits");

    // Messages as sent, and the forms with zeros that set the expectation
    grant_zero = '0;
    grant_zero.kind = MSG_GRANT;
    grant_zero.port = PORT_W'(3);
    grant_zero.tc = CLASS_W'(4);
    grant_zero.cells_m1 = 4'd7;
    grant_set = grant_zero;
    grant_set.rsvd = '1;
    second_zero = grant_zero;
    second_zero.port = PORT_W'(12);
    second_zero.tc = CLASS_W'(1);
    second_zero.cells_m1 = 4'd15;
    second_set = second_zero;
    second_set.rsvd = 17'h10000;
    return_zero = '0;
    return_zero.kind = MSG_RETURN;
    return_zero.port = PORT_W'(8);
    return_zero.tc = CLASS_W'(6);
    return_zero.cells = RETURN_W'(37);
    return_zero.total = RETURN_TOTAL_W'(901);
    return_set = return_zero;
    return_set.rsvd = 2'b11;
    status_message = '0;
    status_message.kind = MSG_STATUS;
    status_message.port = PORT_W'(10);
    status_message.tc = CLASS_W'(5);
    status_message.status = STATUS_NORMAL;
    status_message.received = GCOUNT_W'(640);
    status_message.backlog = BACKLOG_W'(33);
    vector_zero = '0;
    vector_zero.vector = 1'b1;
    vector_zero.index = 6'd41;
    vector_zero.odd.status = STATUS_SLOW;
    vector_zero.odd.received = GCOUNT_W'(77);
    vector_zero.even.status = STATUS_NORMAL;
    vector_zero.even.received = GCOUNT_W'(1000);
    vector_set = vector_zero;
    vector_set.rsvd = 1'b1;
    messages.push_back(grant_set);
    messages.push_back(return_set);
    messages.push_back(status_message);
    messages.push_back(vector_set);
    messages.push_back(second_set);

    // A vector with a status of 3, kind 5 and a non-zero kind 0 word, each malformed if it were read
    past_len = '{32'hffff_ffff, 32'h5000_0000, 32'h0000_0001};
    built = peer_cell(RESERVED_PEER, RESERVED_PEER_INC, messages);
    foreach (past_len[index]) begin
      built.data[WORD_W+MSG_W*(RESERVED_MSGS+index)+:MSG_W] = past_len[index];
    end
    header = built.data[WORD_W-1:0];
    header.rsvd0 = 1'b1;
    header.rsvd1 = 1'b1;
    header.rsvd2 = '1;
    built.data[WORD_W-1:0] = header;

    // Grants, returns, statuses, vectors and malformed messages
    counters = '{'h3, 'h4, 'h5, 'h6, 'hB};
    expected = '{2, 1, 1, 1, 0};
    foreach (counters[index]) read_counter(counters[index], start_count[index]);
    handed_before = rx_handed;
    unexpected_before = rx_unexpected;
    drops_before = drop_events;
    expect_grants.push_back('{grant_zero, RESERVED_PEER, RESERVED_PEER_INC, rx_cells, 1'b0});
    expect_grants.push_back('{second_zero, RESERVED_PEER, RESERVED_PEER_INC, rx_cells, 1'b0});
    expect_credit.push_back('{return_zero, RESERVED_PEER, RESERVED_PEER_INC, rx_cells, 1'b0});
    expect_credit.push_back('{status_message, RESERVED_PEER, RESERVED_PEER_INC, rx_cells, 1'b0});
    expect_credit.push_back('{vector_zero, RESERVED_PEER, RESERVED_PEER_INC, rx_cells, 1'b0});
    @(negedge clk);
    present_cell(10, built);
    repeat (40) @(negedge clk);
    foreach (counters[index]) read_counter(counters[index], end_count[index]);
    $display(
        "reserved bits: %0d of %0d handed on, %0d grants, %0d returns, %0d statuses, %0d vectors and %0d malformed counted, %0d drop events",
        rx_handed - handed_before, RESERVED_MSGS, end_count[0] - start_count[0],
        end_count[1] - start_count[1], end_count[2] - start_count[2],
        end_count[3] - start_count[3], end_count[4] - start_count[4], drop_events - drops_before);
    foreach (counters[index]) begin
      if (end_count[index] - start_count[index] != 64'(expected[index])) begin
        fail($sformatf(
             "reserved bits: CTL:%04h moved by %0d, expected %0d",
             counters[index],
             end_count[index] - start_count[index],
             expected[index]
             ));
      end
    end
    if (rx_unexpected != unexpected_before) begin
      fail($sformatf(
           "reserved bits: %0d messages handed on unexpected", rx_unexpected - unexpected_before));
    end
    if (rx_handed - handed_before != RESERVED_MSGS || expect_credit.size() != 0
        || expect_grants.size() != 0) begin
      fail("reserved bits: not every message was handed on");
    end
    if (drop_events != drops_before) fail("reserved bits: IRQ_DROP rose");
    expect_grants.delete();
    expect_credit.delete();
  endtask

  task automatic restart_cases();
    int unsigned restarts_before;
    int unsigned stale_before;
    logic [63:0] stale_count;
    csr.control_bound = 16'(RESTART_BOUND);
    restarts_before = restarts_expected;
    stale_before = stale_expected;
    read_counter('h7, stale_count);
    // First contact, then two ahead
    handshake_cell(2'd1, 1'b0, 1'b0, 1'b0, 0);
    handshake_cell(2'd3, 1'b1, 1'b0, 1'b1, RESTART_BOUND + 50);
    check_handshake_gauge();
    // Our cells toward an announcing peer answer it
    stimulus_on = 1'b1;
    repeat (400) @(negedge clk);
    stimulus_on = 1'b0;
    repeat (1500) @(negedge clk);
    if (answer_cells == 0) fail("handshake: no cell toward the announcing peer answered it");
    // Its answer ends our announcing, and its first cell without announce our answer
    handshake_cell(2'd3, 1'b0, 1'b1, 1'b0, 0);
    check_handshake_gauge();
    // Three ahead, repeated while its answer is lost, then four restarts back to the same value
    handshake_cell(2'd2, 1'b1, 1'b0, 1'b1, RESTART_BOUND + 50);
    handshake_cell(2'd2, 1'b1, 1'b0, 1'b0, RESTART_BOUND + 50);
    handshake_cell(2'd2, 1'b0, 1'b0, 1'b0, 0);
    handshake_cell(2'd2, 1'b1, 1'b0, 1'b1, RESTART_BOUND + 50);
    handshake_cell(2'd2, 1'b0, 1'b0, 1'b0, 0);
    // An announcing cell overtaken by the first one without announce is kept in the hold
    handshake_cell(2'd2, 1'b1, 1'b0, 1'b0, 50);
    // Cells of earlier incarnations delayed across a restart declare none
    handshake_cell(2'd3, 1'b1, 1'b0, 1'b1, RESTART_BOUND + 50);
    handshake_cell(2'd0, 1'b1, 1'b0, 1'b0, 50);
    handshake_cell(2'd2, 1'b0, 1'b0, 1'b0, 50);
    handshake_cell(2'd1, 1'b1, 1'b0, 1'b0, RESTART_BOUND - 200);
    check_handshake_gauge();
    repeat (200) @(negedge clk);
    read_counter('h7, counter_value);
    $display("handshake: %0d restarts, %0d cells dropped as stale", restarts_expected - restarts_before,
             counter_value - stale_count);
    if (restarts_expected - restarts_before != 4 || stale_expected - stale_before != 3
        || counter_value - stale_count != 64'(stale_expected - stale_before)) begin
      fail($sformatf("handshake: expected 4 restarts and 3 stale cells, counted %0d stale",
                     counter_value - stale_count));
    end
    if (expect_grants.size() != 0 || expect_credit.size() != 0) begin
      fail($sformatf("handshake: %0d grants and %0d credit messages not handed on", expect_grants.size(),
                     expect_credit.size()));
    end
  endtask

  // Run
  initial begin
    csr = '0;
    csr.node = OWN_NODE;
    csr.incarnation = OWN_INC;
    csr.classes8 = 1'b1;
    csr.enable = 1'b1;
    csr.gather_wait = 12'd200;
    status_msg_valid = 1'b0;
    lane_status_valid = 1'b0;
    grant_msg_valid = 1'b0;
    status_msg = '0;
    lane_status_msg = '0;
    grant_msg = '0;
    reach_vec = '1;
    ctl_cell_ready = 1'b1;
    rx_ctl_valid = '0;
    rx_ctl = '0;
    grant_ready = 1'b1;
    credit_msg_ready = 1'b1;
    lane_grant_ready = 1'b1;
    lane_credit_ready = 1'b1;
    tbl_req_valid = 1'b0;
    tbl_req = '0;
    phase_unreachable = 1'b0;
    void'($value$plusargs("case=%s", only_case));
    stimulus_on = only_case == "";
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    if (only_case != "") begin
      repeat (20) @(negedge clk);
      case (only_case)
        "four_classes": high_classes_in_four_class_mode();
        "restart_lanes": restart_behind_held_lanes();
        "unanswered": unanswered_cases();
        "late_announce": late_announce_case();
        "quiet_end": quiet_end_case();
        "announce_end": announce_end_case();
        "restart_cell": restart_during_cell();
        "bad_status": bad_status_case();
        "reserved_bits": reserved_bits_case();
        default: fail($sformatf("no case %s", only_case));
      endcase
      finish_run();
    end
    repeat (CYCLES / 2) @(negedge clk);
    phase_unreachable = 1'b1;
    repeat (CYCLES / 2) @(negedge clk);
    stimulus_on = 1'b0;
    phase_unreachable = 1'b0;
    reach_vec = '1;
    foreach (first_wait[node]) first_wait[node] = cycle;
    repeat (2000) @(negedge clk);

    // Received messages lost in the random phase are the ones counted
    wait (rx_finished);
    repeat (200) @(negedge clk);
    // What is lost beyond the full and aged counts can only be stale messages dropped at a restart,
    // which CTL:000E counts beside the transmit discards
    read_rx_drops(rx_full, rx_aged);
    lost = expect_grants.size() + expect_credit.size();
    stale_lost = count_stale(expect_grants) + count_stale(expect_credit);
    $display(
        "rx: %0d messages handed on, %0d dropped full, %0d aged, %0d of %0d lost stale in the random phase",
        rx_handed, rx_full, rx_aged, stale_lost, lost);
    if (rx_full + rx_aged > 64'(lost) || 64'(lost - stale_lost) > rx_full + rx_aged) begin
      fail($sformatf(
           "%0d received messages lost, %0d of them stale, %0d counted full or aged",
           lost,
           stale_lost,
           rx_full + rx_aged
           ));
    end else begin
      rx_restart_drops += lost - int'(rx_full + rx_aged);
    end
    expect_grants.delete();
    expect_credit.delete();

    // Age limit: the second grant and message of each lane wait behind the held outputs and age
    held_cell(1, 8, 0, 4, 4);
    // Full queues: 20 grants a lane, one held at the output and 8 queued, 11 dropped, the queued aged
    held_cell(2, 40, 22, 16, 2);

    high_classes_in_four_class_mode();
    restart_behind_held_lanes();
    restart_cases();
    unanswered_cases();
    late_announce_case();
    quiet_end_case();
    restart_during_cell();
    bad_status_case();
    reserved_bits_case();

    // Messages dropped after the last delivery to their node are still queued in the model
    foreach (first_wait[node]) begin
      if (dut.u_tx.count[node] != 0) fail($sformatf("node %0d kept messages", node));
      dropped += sent_queue[0][node].size() + sent_queue[1][node].size() + sent_queue[2][node].size();
    end
    // Gauge of a peer heard from, and an index past every entry
    read_counter('h100 + 2, counter_value);
    if (counter_value[2:0] != {1'(model_known[2]), model_inc[2]}) fail("peer gauge disagrees");
    read_counter('h20, counter_value);
    if (!table_error) fail("index past the counters answered without error");
    read_counter(1, counter_value);
    if (counter_value != delivered + fillers)
      fail($sformatf(
           "sent counter %0d, delivered %0d and %0d fillers", counter_value, delivered, fillers));
    read_counter('hC, counter_value);
    discarded = counter_value;
    read_counter('hE, counter_value);
    discarded += counter_value;
    read_counter('h10, counter_value);
    discarded += counter_value;
    aged = counter_value;
    // Fillers that never left were aged or discarded like any message
    if (discarded != 64'(dropped + rx_restart_drops + fillers_placed - fillers)) begin
      fail($sformatf(
           "drop and discard counters %0d, model %0d sent, %0d received and %0d fillers",
           discarded,
           dropped,
           rx_restart_drops,
           fillers_placed - fillers
           ));
    end
    if (expect_grants.size() != 0 || expect_credit.size() != 0) begin
      fail($sformatf(
           "%0d grants and %0d credit messages not delivered",
           expect_grants.size(),
           expect_credit.size()
           ));
    end
    if (restarts_seen != restarts_expected) begin
      fail($sformatf("%0d restarts, expected %0d", restarts_seen, restarts_expected));
    end
    if (dropped == 0 || delivered < offered / 2) fail("unreachable phase did not exercise drops");
    if (aged == 0) fail("no message aged out while its node was unreachable");
    $display(
        "tx: %0d messages offered, %0d delivered, %0d dropped while unreachable (%0d aged), %0d cells",
        offered, delivered, dropped, aged, tx_cells);
    $display("tx: oldest message sent %0d cycles after it was taken, bound %0d", oldest_sent,
             SEND_BOUND);
    if (grant_pairs == 0 || credit_pairs == 0) fail("no cycle handed on two grants or two messages");
    $display("rx: %0d cells, %0d restarts, %0d cycles with two grants, %0d with two other messages",
             rx_cells, restarts_seen, grant_pairs, credit_pairs);
    finish_run();
  end

  task automatic finish_run();
    if (errors == 0) $display("PASS");
    else begin
      $display("FAIL %0d errors", errors);
      $fatal(1);
    end
    $finish;
  endtask

  // Cycle watchdog
  initial begin
    #(4 * CYCLES + 200000);
    $display("FAIL watchdog");
    $fatal(1);
  end

endmodule
