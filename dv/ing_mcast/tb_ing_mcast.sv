// bcf_ing_mcast testbench
//
// We play bcf_ing_buf (multicast enqueues), the group table, the dequeue engine (job sink) and the
// packer (copy sink), and check every job and copy against a model written from the Multicast
// rules: masks per packet, ascending nodes, ready bits, one free per packet, stream cell counts,
// counters and class rates.
module tb_ing_mcast;
  import bcf_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam bcf_cfg_t CFG = BCF_CFG_FULL;
  localparam int unsigned DESC_DEPTH = 512;
  localparam int unsigned ADMIT_SLACK = 16;
  localparam logic [NODE_W-1:0] OWN_NODE = 6'd21;
  localparam int unsigned HISTORY = 4096;
  localparam int unsigned LAG = 256;
  localparam int unsigned WATCHDOG = 20000;
  localparam real RATE_TOLERANCE = 0.02;

  logic                          clk = 1'b0;
  logic                          rst_n;
  bcf_csr_t                      csr;
  logic                          enq_valid;
  bcf_mcast_enq_t                enq;
  logic            [CLASSES-1:0] mcast_full;
  logic            [  NODES-1:0] ready_vec;
  logic                          group_req_valid;
  logic                          group_req_ready;
  bcf_group_req_t                group_req;
  logic                          group_rsp_valid;
  bcf_group_rsp_t                group_rsp;
  logic                          job_valid;
  logic                          job_ready;
  bcf_mcast_job_t                job;
  logic                          copy_valid;
  logic                          copy_ready;
  bcf_mcast_copy_t               copy;
  logic                          flush_valid;
  bcf_voq_flush_t                flush;
  logic                          flush_done;
  logic            [       31:0] dropped_count;
  logic            [       31:0] empty_count;
  logic                          irq_drop;

  bcf_ing_mcast #(
      .CFG        (CFG),
      .DESC_DEPTH (DESC_DEPTH),
      .ADMIT_SLACK(ADMIT_SLACK)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr            (csr),
      .enq_valid      (enq_valid),
      .enq            (enq),
      .mcast_full     (mcast_full),
      .ready_vec      (ready_vec),
      .group_req_valid(group_req_valid),
      .group_req_ready(group_req_ready),
      .group_req      (group_req),
      .group_rsp_valid(group_rsp_valid),
      .group_rsp      (group_rsp),
      .job_valid      (job_valid),
      .job_ready      (job_ready),
      .job            (job),
      .copy_valid     (copy_valid),
      .copy_ready     (copy_ready),
      .copy           (copy),
      .flush_valid    (flush_valid),
      .flush          (flush),
      .flush_done     (flush_done),
      .dropped_count  (dropped_count),
      .empty_count    (empty_count),
      .irq_drop       (irq_drop)
  );

  bit clock_on = 1'b1;

  initial begin
    while (clock_on) #1 clk = !clk;
  end

  // Run control
  int unsigned errors = 0;
  longint      cycle = 0;
  longint      last_progress = 0;

  function automatic void fail(input string text);
    errors++;
    $display("[%0d] ERROR %s", cycle, text);
    if (errors > 10) $fatal(1, "FAIL too many errors, the first is reported above");
  endfunction

  // Model of the packets
  typedef struct {
    int          id;
    int          tc;
    int          port;
    int          group;
    int          len;
    logic [63:0] mask;
    logic [63:0] sent;
    int          frees;
    int          jobs;
    int          unmatched;
    longint      first_cycle;
    longint      free_cycle;
    bit          expect_static;
  } packet_t;

  packet_t                packets                 [      $];
  int                     pending                 [CLASSES] [      $];
  int                     open_packet = -1;
  int                     sends_waiting           [      $];
  int                     to_settle               [      $];
  bcf_mcast_copy_t        copies_waiting          [      $];
  int                     masks_ahead             [CLASSES];
  logic            [63:0] groups                  [   4096];
  logic            [ 7:0] stream                  [  NODES] [CLASSES];
  logic            [63:0] ready_history           [HISTORY];

  // Knobs of the current phase
  int                     enq_percent = 0;
  int                     enq_fill = 48;
  int                     job_percent = 100;
  int                     copy_percent = 100;
  int                     group_percent = 100;
  int                     group_delay_max = 0;
  int                     ready_flip_permille = 0;
  bit                     ready_static = 1'b1;
  longint                 static_since = -1000;
  int                     len_max = 9216;
  int                     len_fixed = 0;
  int                     enq_class = -1;
  int                     group_pool              [      $];
  longint                 class_bytes             [CLASSES];
  longint                 expected_drops = 0;
  longint                 expected_empty = 0;
  longint                 copies_seen = 0;
  int                     flushed_packets = 0;
  int                     late_releases = 0;
  longint                 frees_seen = 0;

  function automatic int stream_cells(input int len);
    int bytes;
    bytes = 4 + 4 * ((len + 3) / 4);
    return (bytes + PAYLOAD_MAX - 1) / PAYLOAD_MAX;
  endfunction

  function automatic int stream_bytes(input int len);
    return 4 + 4 * ((len + 3) / 4);
  endfunction

  function automatic int draw_len();
    int pick;
    pick = $urandom_range(0, 9);
    if (pick < 4) return $urandom_range(64, 256 < len_max ? 256 : len_max);
    if (pick < 8) return $urandom_range(64, 1500 < len_max ? 1500 : len_max);
    return $urandom_range(64, len_max);
  endfunction

  function automatic bit ready_within(input int node, input longint from, input longint upto,
                                      input bit value);
    for (longint at = from; at <= upto; at++) begin
      if (at >= 0 && at < cycle && cycle - at < longint'(HISTORY)
          && ready_history[12'(at)][node] == value)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Group table: requests taken when ready, answered in order after a random delay
  longint rsp_due[$];
  logic [63:0] rsp_mask[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      group_req_ready <= 1'b0;
      group_rsp_valid <= 1'b0;
      rsp_due.delete();
      rsp_mask.delete();
    end else begin
      if (group_req_valid && group_req_ready) begin
        longint due;
        due = cycle + 1 + longint'($urandom_range(0, group_delay_max));
        if (rsp_due.size() != 0 && due <= rsp_due[$]) due = rsp_due[$] + 1;
        rsp_due.push_back(due);
        rsp_mask.push_back(groups[group_req.group]);
        mask_read(int'(group_req.group), groups[group_req.group]);
      end
      group_req_ready <= $urandom_range(1, 100) <= group_percent;
      if (rsp_due.size() != 0 && rsp_due[0] <= cycle + 1) begin
        group_rsp_valid <= 1'b1;
        group_rsp.mask  <= rsp_mask.pop_front();
        void'(rsp_due.pop_front());
      end else begin
        group_rsp_valid <= 1'b0;
      end
    end
  end

  // The engine reads the packets of each class in queue order, but may read one class ahead of
  // another. Random enqueues give every class its own groups (the group number modulo the class
  // count), so a read names exactly one class.
  function automatic void mask_read(input int group, input logic [63:0] mask);
    int owner;
    owner = -1;
    for (int tc = 0; tc < CLASSES; tc++) begin
      if (masks_ahead[tc] < pending[tc].size()) begin
        int id;
        id = pending[tc][masks_ahead[tc]];
        if (packets[id].group == group && (owner < 0 || id < owner)) owner = id;
      end
    end
    if (owner < 0) begin
      fail($sformatf("group %0d read for no queued packet", group));
      return;
    end
    packets[owner].mask = mask;
    masks_ahead[packets[owner].tc]++;
  endfunction

  // Multicast enqueues
  int next_id = 0;

  packet_t inject[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      enq_valid <= 1'b0;
    end else begin
      enq_valid <= 1'b0;
      if (inject.size() != 0) begin
        enqueue(inject.pop_front());
      end else if (enq_percent != 0 && $urandom_range(1, 100) <= enq_percent) begin
        int tc;
        tc = enq_class >= 0 ? enq_class : $urandom_range(0, CLASSES - 1);
        if (pending[tc].size() < enq_fill && !mcast_full[tc] && group_pool.size() != 0) begin
          packet_t packet;
          int group;
          group = group_pool[$urandom_range(0, group_pool.size()-1)];
          group = group / CLASSES * CLASSES + tc;
          packet = '{
              id: next_id,
              tc: tc,
              port: $urandom_range(0, PORTS - 1),
              group: group,
              len: len_fixed != 0 ? len_fixed : draw_len(),
              mask: '0,
              sent: '0,
              frees: 0,
              jobs: 0,
              unmatched: 0,
              first_cycle: 0,
              free_cycle: 0,
              expect_static: 1'b0
          };
          enqueue(packet);
        end
      end
    end
  end

  task automatic enqueue(input packet_t packet);
    packet.id = next_id++;
    packets.push_back(packet);
    pending[packet.tc].push_back(packet.id);
    enq_valid <= 1'b1;
    enq.tc    <= CLASS_W'(packet.tc);
    enq.port  <= PORT_W'(packet.port);
    enq.group <= GROUP_W'(packet.group);
    enq.len   <= LEN_W'(packet.len);
  endtask

  // Ready bits, recorded every cycle
  always @(posedge clk) begin
    ready_history[12'(cycle)] <= ready_vec;
    if (!ready_static && ready_flip_permille != 0) begin
      logic [63:0] next_ready;
      next_ready = ready_vec;
      for (int node = 0; node < NODES; node++) begin
        if ($urandom_range(1, 1000) <= ready_flip_permille) next_ready[node] = !next_ready[node];
      end
      ready_vec <= next_ready;
    end
  end

  // Sinks
  always @(posedge clk) begin
    if (!rst_n) begin
      job_ready  <= 1'b0;
      copy_ready <= 1'b0;
    end else begin
      job_ready  <= $urandom_range(1, 100) <= job_percent;
      copy_ready <= $urandom_range(1, 100) <= copy_percent;
    end
  end

  // Burst bound of one class: from its first copy on, the copy bytes stay within a full bucket,
  // the rate and one packet's copies
  bit     bound_on = 1'b0;
  int     bound_tc = 0;
  int     bound_copies = 0;
  longint bound_start = -1;
  longint bound_bytes = 0;
  longint bound_margin = 0;

  always @(posedge clk) begin
    if (rst_n && bound_on && copy_valid && copy_ready && int'(copy.tc) == bound_tc) begin
      longint limit;
      if (bound_start < 0) bound_start = cycle;
      bound_bytes += longint'(stream_bytes(len_fixed));
      limit = 4096 + longint'(bound_copies * stream_bytes(len_fixed)) +
          (longint'(csr.mcast_rate[bound_tc]) * (cycle - bound_start + 1)) / 512;
      if (limit - bound_bytes < bound_margin) bound_margin = limit - bound_bytes;
    end
  end

  // Jobs
  always @(posedge clk) begin
    if (rst_n && job_valid && job_ready) begin
      last_progress = cycle;
      check_job(job);
    end
    if (rst_n && copy_valid && copy_ready) begin
      last_progress = cycle;
      copies_waiting.push_back(copy);
    end
    while (sends_waiting.size() != 0 && copies_waiting.size() != 0) begin
      check_copy(sends_waiting.pop_front(), copies_waiting.pop_front());
    end
    settle_all();
  end

  function automatic void check_job(input bcf_mcast_job_t seen);
    if (seen.first) begin
      int id;
      if (open_packet >= 0) begin
        fail($sformatf(
             "a packet of class %0d opened while packet %0d is not freed", seen.tc, open_packet));
      end
      if (pending[seen.tc].size() == 0) begin
        fail($sformatf("job opens class %0d with no packet queued", seen.tc));
        return;
      end
      id = pending[seen.tc].pop_front();
      if (masks_ahead[seen.tc] == 0) begin
        fail($sformatf("packet %0d served without a group read", id));
        return;
      end
      masks_ahead[seen.tc]--;
      packets[id].first_cycle = cycle;
      packets[id].expect_static = ready_static && cycle - static_since > longint'(LAG);
      open_packet = id;
    end else if (open_packet < 0) begin
      fail("job without first while no packet is open");
      return;
    end
    if (seen.tc != CLASS_W'(packets[open_packet].tc)) begin
      fail($sformatf(
           "job class %0d in packet %0d of class %0d", seen.tc, open_packet, packets[open_packet].tc
           ));
    end
    packets[open_packet].jobs++;
    if (!seen.send && !seen.free) fail("job that neither sends nor frees");
    if (seen.send) begin
      sends_waiting.push_back(open_packet);
      packets[open_packet].unmatched++;
    end
    if (seen.free) begin
      packet_t packet;
      packets[open_packet].frees++;
      packets[open_packet].free_cycle = cycle;
      frees_seen++;
      packet = packets[open_packet];
      if (!seen.send && packet.mask == '0) expected_empty++;
      if (!seen.send && !seen.first) late_releases++;
      to_settle.push_back(open_packet);
      open_packet = -1;
    end
  endfunction

  function automatic void check_copy(input int id, input bcf_mcast_copy_t seen);
    int node;
    int cells;
    node = int'(seen.node);
    copies_seen++;
    if (!packets[id].mask[node])
      fail($sformatf("copy of packet %0d to node %0d outside its mask", id, node));
    if (packets[id].sent[node]) fail($sformatf("second copy of packet %0d to node %0d", id, node));
    if (seen.tc != CLASS_W'(packets[id].tc) || seen.port != PORT_W'(packets[id].port)) begin
      fail($sformatf("copy of packet %0d carries class %0d port %0d", id, seen.tc, seen.port));
    end
    for (int lower = node + 1; lower < NODES; lower++) begin
      if (packets[id].sent[lower])
        fail($sformatf("copy of packet %0d to node %0d after node %0d", id, node, lower));
    end
    cells = stream_cells(packets[id].len);
    if (int'(seen.cells) != cells)
      fail($sformatf("copy of packet %0d has %0d cells, not %0d", id, seen.cells, cells));
    if (seen.vcount != stream[node][packets[id].tc]) begin
      fail($sformatf(
           "copy of packet %0d to node %0d starts at vcount %0d, not %0d",
           id,
           node,
           seen.vcount,
           stream[node][packets[id].tc]
           ));
    end
    stream[node][packets[id].tc] += 8'(cells);
    packets[id].sent[node] = 1'b1;
    packets[id].unmatched--;
    class_bytes[packets[id].tc] += longint'(stream_bytes(packets[id].len));
  endfunction

  // Closing checks of one packet, once all its copies are matched
  function automatic void settle(input int id);
    packet_t packet;
    logic [63:0] dropped;
    packet = packets[id];
    if (packet.frees != 1) fail($sformatf("packet %0d freed %0d times", id, packet.frees));
    dropped = packet.mask & ~packet.sent;
    expected_drops += $countones(dropped);
    if (packet.expect_static) begin
      logic [63:0] ready_now;
      ready_now = ready_history[12'(packet.first_cycle-1)];
      if (packet.sent != (packet.mask & ready_now)) begin
        fail($sformatf(
             "packet %0d sent to %h, expected %h", id, packet.sent, packet.mask & ready_now));
      end
      if (packet.jobs != ($countones(packet.sent) == 0 ? 1 : $countones(packet.sent))) begin
        fail($sformatf(
             "packet %0d took %0d jobs for %0d copies", id, packet.jobs, $countones(packet.sent)));
      end
    end else begin
      for (int node = 0; node < NODES; node++) begin
        if (packet.sent[node] && !ready_within(
                node, packet.first_cycle - longint'(LAG), packet.free_cycle, 1'b1
            ))
          fail($sformatf("packet %0d sent to node %0d, which was not ready", id, node));
        if (dropped[node] && !ready_within(
                node, packet.first_cycle - longint'(LAG), packet.free_cycle, 1'b0
            ))
          fail($sformatf("packet %0d dropped node %0d, which was ready", id, node));
      end
    end
  endfunction

  // Reset and cycle count
  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  task automatic wait_idle(input string phase);
    longint start;
    start = cycle;
    forever begin
      bit pending_any;
      @(posedge clk);
      pending_any = open_packet >= 0 || sends_waiting.size() != 0 || job_valid || copy_valid;
      for (int tc = 0; tc < CLASSES; tc++) pending_any |= pending[tc].size() != 0;
      if (!pending_any) break;
      if (cycle - last_progress > longint'(WATCHDOG))
        $fatal(1, "FAIL %s: no progress for %0d cycles", phase, WATCHDOG);
    end
    repeat (80) @(posedge clk);
  endtask

  int settled = 0;

  function automatic void settle_all();
    while (to_settle.size() != 0 && packets[to_settle[0]].unmatched == 0) begin
      settle(to_settle.pop_front());
      settled++;
    end
  endfunction

  task automatic check_counters(input string phase);
    settle_all();
    if (settled + flushed_packets != packets.size()) begin
      fail($sformatf(
           "%s: %0d packets never freed", phase, packets.size() - settled - flushed_packets));
    end
    if (longint'(dropped_count) != expected_drops) begin
      fail($sformatf("%s: drop counter %0d, expected %0d", phase, dropped_count, expected_drops));
    end
    if (longint'(empty_count) != expected_empty) begin
      fail($sformatf("%s: empty group counter %0d, expected %0d", phase, empty_count, expected_empty
           ));
    end
    $display("[%0d] %s: %0d packets, %0d copies, %0d drops, %0d empty groups", cycle, phase,
             packets.size(), copies_seen, expected_drops, expected_empty);
  endtask

  // Directed packets with static ready bits
  task automatic directed(input int tc, input logic [63:0] mask, input logic [63:0] ready,
                          input int len);
    packet_t packet;
    int group;
    group = 4000 + tc;
    groups[group] = mask;
    ready_vec = ready;
    // The engine is idle here, so the new bits hold for every decision of this packet
    static_since = cycle - longint'(LAG) - 1;
    packet = '{
        id: 0,
        tc: tc,
        port: 3,
        group: group,
        len: len,
        mask: '0,
        sent: '0,
        frees: 0,
        jobs: 0,
        unmatched: 0,
        first_cycle: 0,
        free_cycle: 0,
        expect_static: 1'b0
    };
    inject.push_back(packet);
    repeat (2) @(posedge clk);
    wait_idle("directed");
  endtask

  task automatic set_rates(input int rate);
    for (int tc = 0; tc < CLASSES; tc++) csr.mcast_rate[tc] = 16'(rate);
  endtask

  task automatic clear_model();
    packets.delete();
    for (int tc = 0; tc < CLASSES; tc++) pending[tc].delete();
    open_packet = -1;
    sends_waiting.delete();
    to_settle.delete();
    copies_waiting.delete();
    for (int tc = 0; tc < CLASSES; tc++) masks_ahead[tc] = 0;
    for (int node = 0; node < NODES; node++)
      for (int tc = 0; tc < CLASSES; tc++) stream[node][tc] = '0;
    settled = 0;
    next_id = 0;
    expected_drops = 0;
    expected_empty = 0;
    copies_seen = 0;
    flushed_packets = 0;
  endtask

  typedef struct {
    int rate;
    int len;
  } bound_case_t;

  bound_case_t bound_cases[2] = '{'{rate: 2333, len: 6009}, '{rate: 7072, len: 958}};
  int alone_rates[3] = '{6174, 7168, 8214};
  string pass_names[3] = '{"one-node groups", "64-node groups", "one-node groups of one class"};

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    csr = '0;
    csr.enable = 1'b1;
    csr.node = OWN_NODE;
    set_rates(65535);
    ready_vec = '1;
    enq_valid = 1'b0;
    flush_valid = 1'b0;
    flush = '0;
    for (int group = 0; group < 4096; group++) groups[group] = '0;
    clear_model();
    reset_dut();
    repeat (4) @(posedge clk);

    // Directed groups, everything ready
    directed(0, 64'h20, '1, 100);
    directed(1, '1, '1, 9216);
    directed(2, (64'h1 << OWN_NODE) | 64'h1, '1, 64);
    directed(3, '0, '1, 500);
    directed(4, 64'h8000_0000_0000_0011, ~64'h8000_0000_0000_0000, 1500);
    directed(5, 64'h0000_0000_0000_0f00, ~64'h0000_0000_0000_0f00, 200);
    directed(6, 64'h1, '0, 64);
    directed(7, 64'hffff_0000_0000_ffff, 64'h5555_5555_5555_5555, 3000);
    check_counters("directed");
    if (!packets[2].sent[OWN_NODE]) fail("no copy to the own node");

    // Descriptor queue fill line, with the engine paused
    csr.enable = 1'b0;
    for (int tc = 0; tc < CLASSES; tc++) groups[96+tc] = 64'h3;
    group_pool = '{96};
    enq_fill = DESC_DEPTH;
    enq_percent = 100;
    repeat (DESC_DEPTH * 12) @(posedge clk);
    enq_percent = 0;
    repeat (4) @(posedge clk);
    for (int tc = 0; tc < CLASSES; tc++) begin
      if (pending[tc].size() < DESC_DEPTH - ADMIT_SLACK
          || pending[tc].size() > DESC_DEPTH - ADMIT_SLACK + 1) begin
        fail($sformatf(
             "class %0d took %0d packets before the fill line, not %0d",
             tc,
             pending[tc].size(),
             DESC_DEPTH - ADMIT_SLACK
             ));
      end
      if (!mcast_full[tc]) fail($sformatf("class %0d not full at the fill line", tc));
    end
    csr.enable   = 1'b1;
    job_percent  = 60;
    copy_percent = 70;
    wait_idle("fill");
    check_counters("fill");

    // Flush of classes 4 to 7 with packets queued and some already chosen
    csr.enable = 1'b0;
    job_percent = 100;
    copy_percent = 100;
    enq_fill = 40;
    enq_percent = 100;
    repeat (600) @(posedge clk);
    enq_percent = 0;
    repeat (4) @(posedge clk);
    csr.enable = 1'b1;
    repeat (20) @(posedge clk);
    flush.classes = 8'hf0;
    flush_valid   = 1'b1;
    @(posedge clk);
    #0.5 flush_valid = 1'b0;
    begin
      longint start;
      start = cycle;
      while (!flush_done) begin
        @(posedge clk);
        if (cycle - start > longint'(WATCHDOG)) $fatal(1, "FAIL flush: no flush_done");
      end
      #0.5;
      for (int tc = 4; tc < CLASSES; tc++) begin
        flushed_packets += pending[tc].size();
        pending[tc].delete();
        masks_ahead[tc] = 0;
      end
    end
    wait_idle("flush");
    enq_percent = 100;
    enq_fill = 8;
    repeat (200) @(posedge clk);
    enq_percent = 0;
    wait_idle("after flush");
    check_counters("flush");
    if (flushed_packets == 0) fail("the flush found no queued packet");

    // Random groups, masks and ready bits, backpressure everywhere
    for (int group = 0; group < 4096; group++) begin
      int kind;
      kind = $urandom_range(0, 9);
      if (kind == 0) groups[group] = '0;
      else if (kind == 1) groups[group] = 64'h1 << $urandom_range(0, 63);
      else if (kind == 2) groups[group] = '1;
      else groups[group] = {$urandom(), $urandom()} & {$urandom(), $urandom()};
    end
    group_pool.delete();
    for (int group = 0; group < 4096; group++) group_pool.push_back(group);
    enq_fill = 24;
    enq_percent = 30;
    job_percent = 70;
    copy_percent = 60;
    group_percent = 70;
    group_delay_max = 6;
    ready_static = 1'b0;
    ready_flip_permille = 2;
    for (int round = 0; round < 8; round++) begin
      repeat (10000) @(posedge clk);
      for (int change = 0; change < 64; change++)
      groups[$urandom_range(0, 4095)] = {$urandom(), $urandom()};
      if (cycle - last_progress > longint'(WATCHDOG)) $fatal(1, "FAIL random: no progress");
    end
    enq_percent = 0;
    ready_static = 1'b1;
    static_since = cycle;
    ready_vec = '1;
    wait_idle("random");
    check_counters("random");
    if (late_releases == 0) fail("no release followed a copy that kept the buffers");
    $display("[%0d] random: %0d releases after copies that kept the buffers", cycle, late_releases);

    // Reset in mid-traffic, then the first packet after it
    enq_percent  = 30;
    ready_static = 1'b0;
    repeat (3000) @(posedge clk);
    reset_dut();
    enq_percent = 0;
    ready_static = 1'b1;
    static_since = cycle;
    ready_vec = '1;
    clear_model();
    if (job_valid || copy_valid || group_req_valid) fail("output valid right after reset");
    group_percent = 100;
    job_percent   = 100;
    copy_percent  = 100;
    // An enqueue in the first cycle after the reset ends
    groups[4002]  = 64'h6;
    static_since  = cycle - longint'(LAG) - 1;
    packets.push_back('{id: 0, tc: 2, port: 9, group: 4002, len: 64, mask: '0, sent: '0,
                      frees: 0, jobs: 0, unmatched: 0, first_cycle: 0, free_cycle: 0,
                      expect_static: 1'b0});
    pending[2].push_back(0);
    next_id = 1;
    enq_valid = 1'b1;
    enq = '{tc: 3'd2, port: 4'd9, group: 12'd4002, len: 14'd64};
    wait_idle("after reset");
    directed(2, 64'h6, '1, 64);
    check_counters("after reset");
    if (copies_seen != 4) fail($sformatf("%0d copies after the reset, not 4", copies_seen));

    // Class rates against their buckets
    clear_model();
    reset_dut();
    repeat (4) @(posedge clk);
    group_pool.delete();
    for (int group = 0; group < 64; group++) begin
      groups[group] = '0;
      for (int copies = $urandom_range(1, 4); copies > 0; copies--)
      groups[group][$urandom_range(0, 63)] = 1'b1;
      group_pool.push_back(group);
    end
    for (int tc = 0; tc < CLASSES; tc++) csr.mcast_rate[tc] = 16'(2048 + tc * 1536);
    len_max = 2048;
    enq_fill = 48;
    enq_percent = 50;
    job_percent = 80;
    copy_percent = 80;
    group_percent = 90;
    group_delay_max = 3;
    ready_static = 1'b0;
    ready_flip_permille = 1;
    repeat (20000) @(posedge clk);
    begin
      longint start_bytes [CLASSES];
      longint start_cycle;
      longint window;
      start_cycle = cycle;
      for (int tc = 0; tc < CLASSES; tc++) start_bytes[tc] = class_bytes[tc];
      repeat (1000000) @(posedge clk);
      window = cycle - start_cycle;
      for (int tc = 0; tc < CLASSES; tc++) begin
        real expected;
        real measured;
        expected = real'(csr.mcast_rate[tc]) * real'(window) / 512.0;
        measured = real'(class_bytes[tc] - start_bytes[tc]);
        $display("[%0d] class %0d rate %0d: %0.0f bytes, expected %0.0f, error %0.2f%%", cycle, tc,
                 csr.mcast_rate[tc], measured, expected, 100.0 * (measured - expected) / expected);
        if (measured < expected * (1.0 - RATE_TOLERANCE)
            || measured > expected * (1.0 + RATE_TOLERANCE))
          fail($sformatf("class %0d rate off by more than 2%%", tc));
      end
    end
    enq_percent = 0;
    ready_static = 1'b1;
    static_since = cycle;
    ready_vec = '1;
    set_rates(65535);
    wait_idle("rates");
    check_counters("rates");

    // Burst bound of one backlogged class whose bucket starts full
    foreach (bound_cases[index]) begin
      clear_model();
      reset_dut();
      groups[16] = 64'h0000_0400_0002_0010;
      group_pool = '{16};
      len_fixed = bound_cases[index].len;
      enq_class = 0;
      csr.mcast_rate[0] = 16'(bound_cases[index].rate);
      job_percent = 100;
      copy_percent = 100;
      group_percent = 100;
      group_delay_max = 0;
      ready_static = 1'b1;
      static_since = cycle;
      ready_vec = '1;
      // 4,096 bytes at the slowest rate take under 900 cycles
      repeat (2000) @(posedge clk);
      bound_on = 1'b1;
      bound_tc = 0;
      bound_copies = 3;
      bound_start = -1;
      bound_bytes = 0;
      bound_margin = 1 << 30;
      enq_fill = 48;
      enq_percent = 100;
      repeat (40000) @(posedge clk);
      enq_percent = 0;
      bound_on = 1'b0;
      set_rates(65535);
      wait_idle("bound");
      check_counters("bound");
      $display("[%0d] bound, rate %0d, %0d-byte packets to 3 nodes: %0d bytes, margin %0d", cycle,
               bound_cases[index].rate, len_fixed, bound_bytes, bound_margin);
      if (bound_margin < 0) begin
        fail($sformatf(
             "class copies went %0d bytes past the bucket, rate and one packet", -bound_margin));
      end
    end

    // Rate of one class alone with 64-byte packets to one node. The bucket starts full, so over
    // the window the copies may run a bucket and one copy ahead of the rate, or a bucket and two
    // copies behind it.
    foreach (alone_rates[index]) begin
      longint start_bytes;
      longint expected;
      longint measured;
      clear_model();
      reset_dut();
      groups[24] = 64'h1 << 37;
      group_pool = '{24};
      len_fixed = 64;
      enq_class = 0;
      csr.mcast_rate[0] = 16'(alone_rates[index]);
      job_percent = 100;
      copy_percent = 100;
      group_percent = 100;
      group_delay_max = 0;
      ready_static = 1'b1;
      static_since = cycle;
      ready_vec = '1;
      repeat (1000) @(posedge clk);
      bound_on = 1'b1;
      bound_tc = 0;
      bound_copies = 1;
      bound_start = -1;
      bound_bytes = 0;
      bound_margin = 1 << 30;
      enq_fill = 48;
      enq_percent = 100;
      start_bytes = class_bytes[0];
      repeat (30000) @(posedge clk);
      measured = class_bytes[0] - start_bytes;
      expected = longint'(alone_rates[index]) * 30000 / 512;
      enq_percent = 0;
      bound_on = 1'b0;
      set_rates(65535);
      wait_idle("alone");
      check_counters("alone");
      $display(
          "[%0d] alone, rate %0d, 64-byte packets to 1 node: %0d bytes, %0d expected, margin %0d",
          cycle, alone_rates[index], measured, expected, bound_margin);
      if (measured < expected - 4096 - 2 * stream_bytes(64)) begin
        fail($sformatf(
             "class alone sent %0d bytes, %0d short of its rate", measured, expected - measured));
      end
      if (bound_margin < 0) begin
        fail($sformatf(
             "class copies went %0d bytes past the bucket, rate and one packet", -bound_margin));
      end
    end
    len_fixed = 0;
    enq_class = -1;

    // Copy rate of the engine with every sink ready, one-node and all-node groups of 64 bytes
    clear_model();
    reset_dut();
    repeat (4) @(posedge clk);
    group_pool.delete();
    for (int group = 0; group < 64; group++) begin
      groups[group] = 64'h1 << group;
      group_pool.push_back(group);
    end
    for (int tc = 0; tc < CLASSES; tc++) groups[64+tc] = '1;
    len_max = 64;
    enq_fill = 48;
    job_percent = 100;
    copy_percent = 100;
    group_percent = 100;
    group_delay_max = 0;
    foreach (pass_names[pass]) begin
      longint start_copies;
      longint start_cycle;
      if (pass == 1) group_pool = '{64};
      if (pass == 2) begin
        group_pool.delete();
        for (int group = 0; group < 64; group++) group_pool.push_back(group);
        enq_class = 0;
      end
      enq_percent = 100;
      repeat (2000) @(posedge clk);
      start_copies = copies_seen;
      start_cycle  = cycle;
      repeat (20000) @(posedge clk);
      $display("[%0d] copy rate, %s: %0.3f copies per cycle", cycle, pass_names[pass],
               real'(copies_seen - start_copies) / real'(cycle - start_cycle));
      if (pass == 2 && copies_seen - start_copies < (cycle - start_cycle) * 99 / 100) begin
        fail("one class alone below 0.99 copies per cycle");
      end
      enq_percent = 0;
      wait_idle("copy rate");
    end
    enq_class = -1;
    check_counters("copy rate");

    if (errors != 0) $fatal(1, "FAIL %0d errors", errors);
    $display("PASS tb_ing_mcast");
    clock_on = 1'b0;
    $finish;
  end

endmodule
