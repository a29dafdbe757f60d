// Unit testbench of bcf_voq_ctl against a per-VOQ model of the credit rules
module tb_voq_ctl;

  import bcf_pkg::*;

  localparam int VOQS = 8192;
  localparam int RING = 32;
  localparam int LAP = VOQS / 8 * 4;
  localparam int MAX_CYCLES = 3_000_000;
  localparam int SMALL_WARMUP = 4000;
  localparam int SMALL_CYCLES = 100_000;
  localparam int SMALL_GRANT_DELAY = 600;
  localparam int SMALL_LIGHT_PERCENT = 45;
  localparam int SMALL_LIGHT_CYCLES = 30_000;
  localparam longint STATUS_BOUND = 8_320;
  localparam int GRANT_LANE_CYCLES = 20_000;
  localparam int MESSAGE_LANE_CYCLES = 20_000;
  localparam longint DROP_IRQ_WAIT = 4;
  localparam int COUNTER_GRANT_CELLS = 0;
  localparam int COUNTER_GRANT_DROPPED = 1;
  localparam int COUNTER_RETURN_CELLS = 2;
  localparam int COUNTER_CLEARED_CELLS = 3;
  localparam int COUNTER_GRANT_UNKNOWN = 6;
  localparam int COUNTER_EVENT_DROPPED = 7;
  localparam int COUNTER_OVERDRAW = 8;
  localparam int COUNTER_UNDERFLOW = 9;
  localparam int COUNTER_STATUS_DEFERRED = 10;
  localparam int COUNTER_ELIG_DEFERRED = 11;
  localparam int COUNTER_UNREACHED_MSG = 13;
  localparam int COUNTER_UNREACHED_CELLS = 14;
  localparam int COUNTER_RESTARTED_MSG = 15;
  localparam int COUNTERS = 16;
  localparam int COUNTER_BASE = 'h200;

  typedef enum int {
    DIRECT_ENQ,
    DIRECT_GRANT,
    DIRECT_GRANT2,
    DIRECT_REPORT
  } direct_e;

  typedef struct {
    longint  cycle;
    direct_e kind;
    int      voq;
    int      value;
  } direct_t;

  // Clock, reset and DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  bcf_csr_t                        csr;
  logic                            tbl_req_valid;
  bcf_tbl_req_t                    tbl_req;
  logic                            tbl_rsp_valid;
  bcf_tbl_rsp_t                    tbl_rsp;
  logic            [IRQ_COUNT-1:0] irq_event;
  logic                            held_query_valid;
  logic            [    VOQ_W-1:0] held_query;
  logic                            held_answer_valid;
  logic            [      BUF_W:0] held_answer;
  logic                            enq_valid;
  bcf_enq_t                        enq;
  logic                            job_report_valid;
  bcf_job_report_t                 job_report;
  logic                            release_valid;
  logic                            release_ready;
  logic            [    VOQ_W-1:0] release_voq;
  logic            [MSG_LANES-1:0] grant_valid;
  logic            [MSG_LANES-1:0] grant_ready;
  bcf_msg_t        [MSG_LANES-1:0] grant;
  logic                            restart_valid;
  bcf_restart_t                    restart;
  logic                            restart_done_valid;
  bcf_restart_t                    restart_done;
  logic                            link_down_event;
  logic            [    NODES-1:0] reach_vec;
  logic            [    NODES-1:0] peer_known;
  logic                            flush_valid;
  logic                            flush_ready;
  bcf_voq_flush_t                  flush;
  logic                            flush_done;
  logic                            elig_valid;
  logic                            elig_ready;
  bcf_elig_t                       elig;
  logic            [MSG_LANES-1:0] msg_out_valid;
  logic            [MSG_LANES-1:0] msg_out_ready;
  bcf_msg_t        [MSG_LANES-1:0] msg_out;

  bcf_voq_ctl #(
      .CFG(BCF_CFG_FULL)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr               (csr),
      .tbl_req_valid     (tbl_req_valid),
      .tbl_req           (tbl_req),
      .tbl_rsp_valid     (tbl_rsp_valid),
      .tbl_rsp           (tbl_rsp),
      .irq_event         (irq_event),
      .held_query_valid  (held_query_valid),
      .held_query        (held_query),
      .held_answer_valid (held_answer_valid),
      .held_answer       (held_answer),
      .enq_valid         (enq_valid),
      .enq               (enq),
      .job_report_valid  (job_report_valid),
      .job_report        (job_report),
      .release_valid     (release_valid),
      .release_ready     (release_ready),
      .release_voq       (release_voq),
      .grant_valid       (grant_valid),
      .grant_ready       (grant_ready),
      .grant             (grant),
      .restart_valid     (restart_valid),
      .restart           (restart),
      .restart_done_valid(restart_done_valid),
      .restart_done      (restart_done),
      .link_down_event   (link_down_event),
      .reach_vec         (reach_vec),
      .peer_known        (peer_known),
      .flush_valid       (flush_valid),
      .flush_ready       (flush_ready),
      .flush             (flush),
      .flush_done        (flush_done),
      .elig_valid        (elig_valid),
      .elig_ready        (elig_ready),
      .elig              (elig),
      .msg_out_valid     (msg_out_valid),
      .msg_out_ready     (msg_out_ready),
      .msg_out           (msg_out)
  );

  // Buffers held per VOQ, answered three cycles after each query as bcf_ing_buf does
  int held_model[VOQS];
  int held_due  [$];
  int held_value[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      held_answer_valid <= 1'b0;
      held_due.delete();
      held_value.delete();
    end else begin
      held_answer_valid <= 1'b0;
      foreach (held_due[i]) held_due[i]--;
      if (held_due.size() != 0 && held_due[0] == 0) begin
        held_answer_valid <= 1'b1;
        held_answer      <= (BUF_W + 1)'(held_value[0]);
        void'(held_due.pop_front());
        void'(held_value.pop_front());
      end
      if (held_query_valid) begin
        held_due.push_back(2);
        held_value.push_back(held_model[int'(held_query)]);
      end
    end
  end

  // Verdict
  longint cycle;
  int     errors;

  function automatic void fail(string why);
    $display("FAIL cycle %0d: %s", cycle, why);
    $fatal(1, "FAIL %s", why);
  endfunction

  // Model of each VOQ
  int backlog     [VOQS];
  int granted     [VOQS];
  int used        [VOQS];
  int returned    [VOQS];
  int cleared     [VOQS];
  int received    [VOQS];
  int ring        [VOQS] [RING];
  int ring_pos    [VOQS];
  bit flushed     [VOQS];
  bit touched     [VOQS];
  int touched_list[   $];

  function automatic int ledger(int v);
    return granted[v] - used[v] - returned[v] - cleared[v];
  endfunction

  function automatic int estimate(int bytes);
    return (bytes + PAYLOAD_MAX - 1) / PAYLOAD_MAX;
  endfunction

  function automatic bcf_status_e model_status(int v, output int uncovered);
    int u;
    u = estimate(backlog[v]) - ledger(v);
    if (u <= 0) begin
      uncovered = 0;
      return STATUS_OFF;
    end
    uncovered = u > 511 ? 511 : u;
    return u < int'(csr.slow_threshold) ? STATUS_SLOW : STATUS_NORMAL;
  endfunction

  function automatic void touch(int v);
    if (!touched[v]) begin
      touched[v] = 1'b1;
      touched_list.push_back(v);
    end
  endfunction

  function automatic void ring_push(int v, int value);
    ring[v][ring_pos[v]] = value;
    ring_pos[v] = (ring_pos[v] + 1) % RING;
  endfunction

  function automatic bit ring_has(int v, int value);
    if (received[v] == value) return 1'b1;
    for (int i = 0; i < RING; i++) begin
      if (ring[v][i] == value) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Picker: eligible set, jobs in flight and settle waits
  int     allow          [ VOQS];
  bit     busy           [ VOQS];
  bit     job_active     [ VOQS];
  longint job_end        [ VOQS];
  int     job_cells      [ VOQS];
  int     job_bytes      [ VOQS];
  int     eligible_pos   [ VOQS];
  int     eligible_list  [ VOQS];
  int     eligible_count;
  int     active_jobs    [    $];
  int     report_queue   [    $];
  int     release_queue  [    $];
  longint releases;
  int     underflows_expected;
  bit     restarting     [NODES];
  longint restarts_done;

  function automatic void eligible_set(int v, int a);
    allow[v] = a;
    if (a > 0 && eligible_pos[v] < 0) begin
      eligible_pos[v] = eligible_count;
      eligible_list[eligible_count] = v;
      eligible_count++;
    end else if (a == 0 && eligible_pos[v] >= 0) begin
      int last;
      last = eligible_list[eligible_count-1];
      eligible_list[eligible_pos[v]] = last;
      eligible_pos[last] = eligible_pos[v];
      eligible_pos[v] = -1;
      eligible_count--;
    end
  endfunction

  // Egress view of status
  bcf_status_e view_status      [VOQS];
  int          view_backlog     [VOQS];
  bit          view_vector      [VOQS];
  int          view_granted     [VOQS];
  longint      view_cycle       [VOQS];
  int          requesting_pos   [VOQS];
  int          requesting_list  [VOQS];
  int          requesting_count;

  function automatic void view_set(int v, bcf_status_e s);
    view_status[v] = s;
    if (s != STATUS_OFF && requesting_pos[v] < 0) begin
      requesting_pos[v] = requesting_count;
      requesting_list[requesting_count] = v;
      requesting_count++;
    end else if (s == STATUS_OFF && requesting_pos[v] >= 0) begin
      int last;
      last = requesting_list[requesting_count-1];
      requesting_list[requesting_pos[v]] = last;
      requesting_pos[last] = requesting_pos[v];
      requesting_pos[v] = -1;
      requesting_count--;
    end
  endfunction

  // Covered slow flows, which the egress turns off once their credit is used
  bit          view_covered     [VOQS];

  // Returned totals at the source and at the egress, and repeats owed with the next vector
  int          source_total     [VOQS];
  int          egress_total     [VOQS];
  bit          repeat_owed      [VOQS];
  int          lose_return_voq;
  int          lose_return_percent;
  longint      returns_lost;
  longint      repeats_seen;
  longint      repeat_cells_repaired;
  longint      returns_discarded;
  bit          total_ambiguous  [VOQS];
  longint      ambiguous_losses;
  longint      node_returns     [NODES];

  // Effective status at the egress, with the covering rule applied at a quiet point
  function automatic bcf_status_e view_effective(int v);
    return view_covered[v] ? STATUS_OFF : view_status[v];
  endfunction

  // The egress takes a normal vector entry as a backlog of SLOW_THRESHOLD
  function automatic int reported_backlog(int v);
    return view_vector[v] ? int'(csr.slow_threshold) : view_backlog[v];
  endfunction

  // A normal VOQ whose grants since its last report cover that report must report again
  function automatic bit owes_status(int v);
    return view_status[v] == STATUS_NORMAL && view_granted[v] > 0
        && view_granted[v] >= reported_backlog(v);
  endfunction

  // Traffic controls
  int      enq_rate;
  int      grant_rate;
  int      pick_rate;
  int      elig_ready_rate;
  int      msg_ready_rate;
  int      job_min;
  int      job_max;
  int      backlog_cap;
  int      ledger_cap;
  int      enq_min;
  int      enq_max;
  int      job_cells_max;
  int      voq_set           [      $];
  bit      block_pick_node   [  NODES];
  bit      block_pick_class  [CLASSES];
  bit      block_pick_voq    [   VOQS];
  bit      block_enq_node    [  NODES];
  bit      block_enq_class   [CLASSES];
  bit      block_grant_node  [  NODES];
  bit      block_grant_class [CLASSES];
  bit      block_grant_voq   [   VOQS];
  int      bad_grant_rate;
  int      same_lane_percent;
  longint  grants_taken;
  longint  grant_waits;
  bit      check_restart_grants;
  longint  drop_irq_since;
  direct_t direct_queue      [      $];

  // Small-packet mode: one-packet jobs on idle VOQs, each granted one cell a fixed time later
  bit      small_mode;
  int      small_grant_delay;
  longint  grant_due_cycle   [      $];
  int      grant_due_voq     [      $];
  longint  turn_on_cycle     [   VOQS];
  longint  status_delay_max;
  longint  status_delay_sum;
  longint  status_delay_count;
  longint  status_cancelled;
  longint  offers;

  // Vector collection
  bit      collect_vectors;
  int      vectors_seen;
  bit      vector_seen       [   VOQS];

  // Measurements
  longint  enq_events;
  longint  report_events;
  longint  grant_events;
  longint  elig_events;
  longint  msg_events;
  longint  settles;
  longint  ignored_eligs;
  longint  return_cells_seen;
  longint  status_seen;
  longint  vectors_total;
  longint  vectors_to        [  NODES];
  int      queue_peak;
  longint  activity_cycle;

  function automatic int node_of(int v);
    return v >> (PORT_W + CLASS_W);
  endfunction

  function automatic int class_of_voq(int v);
    return v % CLASSES;
  endfunction

  function automatic bit pick_blocked(int v);
    return block_pick_node[node_of(v)] || block_pick_class[class_of_voq(v)] || block_pick_voq[v];
  endfunction

  function automatic bit enq_blocked(int v);
    return block_enq_node[node_of(v)] || block_enq_class[class_of_voq(v)];
  endfunction

  function automatic bit grant_blocked(int v);
    return block_grant_node[node_of(v)] || block_grant_class[class_of_voq(v)]
        || block_grant_voq[v];
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Model reset, also used after a DUT reset
  function automatic void model_reset();
    drop_irq_since = -1;
    for (int v = 0; v < VOQS; v++) begin
      backlog[v]  = 0;
      granted[v]  = 0;
      used[v]     = 0;
      returned[v] = 0;
      cleared[v]  = 0;
      received[v] = 0;
      ring_pos[v] = 0;
      for (int i = 0; i < RING; i++) ring[v][i] = 0;
      flushed[v]        = 1'b0;
      touched[v]        = 1'b0;
      allow[v]          = 0;
      busy[v]           = 1'b0;
      job_active[v]     = 1'b0;
      eligible_pos[v]   = -1;
      view_status[v]    = STATUS_OFF;
      view_backlog[v]   = 0;
      view_vector[v]    = 1'b0;
      view_granted[v]   = 0;
      view_cycle[v]     = -1;
      view_covered[v]   = 1'b0;
      source_total[v]   = 0;
      egress_total[v]   = 0;
      repeat_owed[v]    = 1'b0;
      total_ambiguous[v] = 1'b0;
      requesting_pos[v] = -1;
      block_pick_voq[v] = 1'b0;
      turn_on_cycle[v]  = -1;
    end
    grant_due_cycle.delete();
    grant_due_voq.delete();
    touched_list.delete();
    active_jobs.delete();
    report_queue.delete();
    release_queue.delete();
    direct_queue.delete();
    underflows_expected = 0;
    eligible_count   = 0;
    requesting_count = 0;
    for (int n = 0; n < NODES; n++) begin
      restarting[n] = 1'b0;
    end
  endfunction

  // Event helpers, called from the agent at a clock edge
  // An enqueue carries the packet length, and the backlog counts its segment header too
  function automatic void model_enq(int v, int bytes);
    backlog[v] += bytes + SEG_HDR_BYTES;
    touch(v);
    enq_events++;
  endfunction

  function automatic void model_grant(int v, int cells);
    granted[v] += cells;
    received[v] = (received[v] + cells) % 1024;
    ring_push(v, received[v]);
    view_granted[v] += cells;
    touch(v);
    grant_events++;
    // A VOQ covered before its status left has nothing left to report
    if (turn_on_cycle[v] >= 0 && estimate(backlog[v]) <= ledger(v)) begin
      status_cancelled++;
      turn_on_cycle[v] = -1;
    end
  endfunction

  function automatic void elig_accept(int v, int a, bit settle);
    int limit;
    if (a > 255) fail($sformatf("allowance %0d above 255", a));
    // A withdrawal that finds no job is answered with a release, whatever the node's state
    if (!settle && a == 0 && !busy[v]) begin
      release_queue.push_back(v);
      releases++;
    end
    if (settle) begin
      if (!busy[v]) fail($sformatf("settle for VOQ %0d with no job", v));
      if (job_active[v]) fail($sformatf("settle for VOQ %0d before its report", v));
      busy[v] = 1'b0;
      settles++;
    end
    // Toward a restarting peer only settles count, and they leave the VOQ idle
    if (restarting[node_of(v)]) begin
      ignored_eligs++;
      return;
    end
    if (!settle && busy[v]) begin
      ignored_eligs++;
      return;
    end
    // Allowance never exceeds the credit held or the backlog in cells
    if (a > 0) begin
      if (a > ledger(v))
        fail($sformatf("VOQ %0d offered %0d cells with %0d credit", v, a, ledger(v)));
      limit = estimate(backlog[v]);
      if (a > limit) fail($sformatf("VOQ %0d offered %0d cells for %0d bytes", v, a, backlog[v]));
    end
    eligible_set(v, a);
  endfunction

  function automatic void check_received(int v, int value, string what);
    if (!ring_has(v, value)) begin
      fail($sformatf("%s for VOQ %0d reports received %0d, model %0d", what, v, value, received[v]
           ));
    end
  endfunction

  bit debug;
  int debug_voq;

  // Nodes that never become reachable, and messages that reached an unreachable node
  bit     absent           [NODES];
  longint unreachable_messages;

  function automatic void msg_accept(bcf_msg_t m);
    bcf_msg_status_t status_msg;
    bcf_msg_return_t return_msg;
    bcf_msg_vector_t vector_msg;
    int v;
    int v_even;
    int v_odd;
    status_msg = bcf_msg_status_t'(m.msg);
    return_msg = bcf_msg_return_t'(m.msg);
    vector_msg = bcf_msg_vector_t'(m.msg);
    msg_events++;
    if (absent[m.node]) fail($sformatf("message %08x sent to absent node %0d", m.msg, m.node));
    if (!reach_vec[m.node]) unreachable_messages++;
    if (vector_msg.vector) begin
      v_even = (int'(m.node) << (PORT_W + CLASS_W)) | (int'(vector_msg.index) << 1);
      v_odd  = v_even + 1;
      check_received(v_even, int'(vector_msg.even.received), "vector");
      check_received(v_odd, int'(vector_msg.odd.received), "vector");
      if (vector_msg.even.status == 2'd3 || vector_msg.odd.status == 2'd3)
        fail("bad vector status");
      view_set(v_even, vector_msg.even.status);
      view_set(v_odd, vector_msg.odd.status);
      view_vector[v_even]  = 1'b1;
      view_vector[v_odd]   = 1'b1;
      view_covered[v_even] = 1'b0;
      view_covered[v_odd]  = 1'b0;
      view_granted[v_even] = 0;
      view_granted[v_odd]  = 0;
      vectors_total++;
      vectors_to[m.node]++;
      if (collect_vectors) begin
        bcf_status_e s;
        int unc;
        for (int k = 0; k < 2; k++) begin
          int vv;
          bcf_vec_entry_t e;
          vv = k == 0 ? v_even : v_odd;
          e  = k == 0 ? vector_msg.even : vector_msg.odd;
          s  = model_status(vv, unc);
          if (e.status != s) begin
            fail($sformatf("vector status of VOQ %0d is %0d, model %0d", vv, e.status, s));
          end
          if (int'(e.received) != received[vv]) begin
            fail($sformatf(
                 "vector received of VOQ %0d is %0d, model %0d", vv, e.received, received[vv]));
          end
          if (!vector_seen[vv]) begin
            vector_seen[vv] = 1'b1;
            vectors_seen++;
          end
        end
      end
      return;
    end
    v = (int'(m.node) << (PORT_W + CLASS_W)) | (int'(status_msg.port) << CLASS_W)
        | int'(status_msg.tc);
    if (v == debug_voq) $display("%0d msg for VOQ %0d: %08x", cycle, v, m.msg);
    case (status_msg.kind)
      MSG_STATUS: begin
        status_seen++;
        case (status_msg.status)
          STATUS_OFF: if (status_msg.backlog != 0) fail("off status with a backlog");
          STATUS_SLOW: begin
            if (status_msg.backlog == 0 || int'(status_msg.backlog) >= int'(csr.slow_threshold))
              fail($sformatf("slow status of VOQ %0d with backlog %0d", v, status_msg.backlog));
          end
          STATUS_NORMAL: begin
            if (int'(status_msg.backlog) < int'(csr.slow_threshold) || status_msg.backlog == 0)
              fail($sformatf("normal status of VOQ %0d with backlog %0d", v, status_msg.backlog));
          end
          default: fail("bad status code");
        endcase
        check_received(v, int'(status_msg.received), "status");
        if (status_msg.status != STATUS_OFF && turn_on_cycle[v] >= 0) begin
          longint delay;
          delay = cycle - turn_on_cycle[v];
          status_delay_sum += delay;
          status_delay_count++;
          if (delay > status_delay_max) status_delay_max = delay;
          turn_on_cycle[v] = -1;
        end
        view_set(v, status_msg.status);
        view_covered[v] = 1'b0;
        view_backlog[v] = int'(status_msg.backlog);
        view_vector[v]  = 1'b0;
        view_granted[v] = 0;
        view_cycle[v]   = cycle;
      end
      MSG_RETURN: begin
        if (return_msg.cells == 0) begin
          // A repeat carries the current total, and only a VOQ that returned since its last
          // vector sends one
          if (!repeat_owed[v]) fail($sformatf("repeat for VOQ %0d with no return since the last vector", v));
          if (int'(return_msg.total) != source_total[v]) begin
            fail($sformatf("repeat of VOQ %0d carries total %0d, model %0d", v, return_msg.total,
                           source_total[v]));
          end
          repeat_owed[v] = 1'b0;
          repeats_seen++;
        end else begin
          returned[v] += int'(return_msg.cells);
          return_cells_seen += longint'(return_msg.cells);
          node_returns[m.node]++;
          source_total[v] = (source_total[v] + int'(return_msg.cells)) % 1024;
          repeat_owed[v] = 1'b1;
          if (int'(return_msg.total) != source_total[v]) begin
            fail($sformatf("return of %0d cells from VOQ %0d carries total %0d, model %0d",
                           return_msg.cells, v, return_msg.total, source_total[v]));
          end
          // A cell never leaves without credit: a job in flight still needs its cells
          if (ledger(v) < (job_active[v] ? job_cells[v] : 0)) begin
            fail($sformatf("VOQ %0d returned %0d cells, leaving %0d for a job of %0d", v,
                           return_msg.cells, ledger(v), job_active[v] ? job_cells[v] : 0));
          end
          if (ledger(v) < 0) fail("return beyond the balance");
        end
        egress_return(v, int'(return_msg.total), return_msg.cells != 0);
      end
      default: fail($sformatf("unexpected message %08x", m.msg));
    endcase
  endfunction

  // Egress count of returned cells: new credit when the total moved on by 1 to 511
  function automatic void egress_return(int v, int total, bit real_return);
    int d;
    if (real_return && (v == lose_return_voq || chance(lose_return_percent))) begin
      returns_lost++;
      if (v == lose_return_voq) lose_return_voq = -1;
      return;
    end
    d = (total - egress_total[v] + 1024) % 1024;
    if (d >= 1 && d <= 511) begin
      if (!real_return) repeat_cells_repaired += longint'(d);
      egress_total[v] = total;
      total_ambiguous[v] = 1'b0;
    end else if (d >= 512) begin
      // Messages of one VOQ arrive in order here, so this is a lost return followed by returns of
      // 512 cells or more, which the 10-bit total cannot tell from an old return
      if (!total_ambiguous[v]) ambiguous_losses++;
      total_ambiguous[v] = 1'b1;
    end
  endfunction

  // Agent

  always @(posedge clk) begin
    if (!rst_n) begin
      enq_valid        <= 1'b0;
      job_report_valid <= 1'b0;
      release_valid    <= 1'b0;
      grant_valid      <= '0;
      elig_ready       <= 1'b0;
      msg_out_ready    <= '0;
    end else begin
      bit enq_now;
      bit report_now;
      bit grant_now[MSG_LANES];
      int enq_voq;
      int enq_bytes;
      int grant_voq[MSG_LANES];
      int grant_cells[MSG_LANES];
      int report_voq;

      cycle++;
      enq_now    = 1'b0;
      report_now = 1'b0;
      for (int l = 0; l < MSG_LANES; l++) grant_now[l] = 1'b0;

      // Handshakes of the last cycle
      for (int l = 0; l < MSG_LANES; l++) begin
        if (grant_valid[l] && grant_ready[l]) begin
          bcf_msg_grant_t g;
          int v;
          g = bcf_msg_grant_t'(grant[l].msg);
          v = (int'(grant[l].node) << (PORT_W + CLASS_W)) | (int'(g.port) << CLASS_W) | int'(g.tc);
          if (g.kind == MSG_GRANT && !g.vector && !flushed[v]) begin
            model_grant(v, int'(g.cells_m1) + 1);
          end
          cover_grant_for_flushed_voq : cover (g.kind == MSG_GRANT && !g.vector && flushed[v]);
          if (g.kind == MSG_GRANT && !g.vector && flushed[v] && drop_irq_since < 0) begin
            drop_irq_since = cycle;
          end
          grants_taken++;
          activity_cycle = cycle;
        end
        if (debug && grant_valid[l] && grant_ready[l]) begin
          $display("%0d grant lane %0d node %0d %08x", cycle, l, grant[l].node, grant[l].msg);
        end
        if (debug && msg_out_valid[l] && msg_out_ready[l]) begin
          $display("%0d msg lane %0d node %0d %08x", cycle, l, msg_out[l].node, msg_out[l].msg);
        end
      end
      if (debug && elig_valid && elig_ready) begin
        $display("%0d elig voq %0d allowance %0d settle %0d", cycle, elig.voq, elig.allowance,
                 elig.settle);
      end
      if (debug && enq_valid) $display("%0d enq %0d bytes %0d", cycle, enq.queue, enq.bytes);
      if (debug && job_report_valid) begin
        $display("%0d report %0d cells %0d bytes %0d", cycle, job_report.voq, job_report.cells,
                 job_report.bytes);
      end
      if (restart_done_valid) begin
        if (!restarting[restart_done.node]) fail("restart done for a peer not restarting");
        restarting[restart_done.node] = 1'b0;
        restarts_done++;
      end
      if (elig_valid && elig_ready) begin
        elig_accept(int'(elig.voq), int'(elig.allowance), elig.settle);
        elig_events++;
        if (elig.allowance != 0) offers++;
        activity_cycle = cycle;
      end
      for (int l = 0; l < MSG_LANES; l++) begin
        if (msg_out_valid[l] && msg_out_ready[l]) begin
          msg_accept(msg_out[l]);
          activity_cycle = cycle;
        end
      end
      // A grant dropped for a flushed VOQ raises IRQ_DROP
      if (irq_event[IRQ_DROP]) begin
        drop_irq_since = -1;
      end else if (drop_irq_since >= 0 && cycle - drop_irq_since > DROP_IRQ_WAIT) begin
        fail($sformatf("no IRQ_DROP within %0d cycles of a grant for a flushed VOQ",
                       DROP_IRQ_WAIT));
      end

      // An enqueue reopens a flushed VOQ after any grant taken in the same cycle
      if (enq_valid) flushed[int'(enq.queue)] = 1'b0;

      // Jobs that end now queue their reports
      for (int i = active_jobs.size() - 1; i >= 0; i--) begin
        int v;
        v = active_jobs[i];
        if (job_end[v] <= cycle) begin
          report_queue.push_back(v);
          active_jobs.delete(i);
        end
      end

      // Directed events
      for (int i = direct_queue.size() - 1; i >= 0; i--) begin
        if (direct_queue[i].cycle == cycle) begin
          case (direct_queue[i].kind)
            DIRECT_ENQ: begin
              enq_now   = 1'b1;
              enq_voq   = direct_queue[i].voq;
              enq_bytes = direct_queue[i].value;
            end
            DIRECT_GRANT, DIRECT_GRANT2: begin
              int l;
              l = direct_queue[i].kind == DIRECT_GRANT2 ? 1 : 0;
              grant_now[l]   = 1'b1;
              grant_voq[l]   = direct_queue[i].voq;
              grant_cells[l] = direct_queue[i].value;
            end
            default: begin
              job_end[direct_queue[i].voq] = cycle;
            end
          endcase
          direct_queue.delete(i);
        end
      end

      // One-packet enqueue on an idle VOQ anywhere in the table
      if (!enq_now && small_mode && chance(enq_rate)) begin
        for (int attempt = 0; attempt < 16 && !enq_now; attempt++) begin
          enq_voq = $urandom_range(VOQS - 1);
          enq_now = backlog[enq_voq] == 0 && ledger(enq_voq) == 0 && !job_active[enq_voq]
              && turn_on_cycle[enq_voq] < 0 && allow[enq_voq] == 0;
        end
        if (enq_now) begin
          enq_bytes = $urandom_range(128, 64);
          turn_on_cycle[enq_voq] = cycle;
          grant_due_cycle.push_back(cycle + longint'(small_grant_delay));
          grant_due_voq.push_back(enq_voq);
        end
      end

      // Random enqueue
      if (!enq_now && !small_mode && voq_set.size() != 0 && chance(enq_rate)) begin
        enq_voq   = voq_set[$urandom_range(voq_set.size()-1)];
        enq_bytes = $urandom_range(enq_max, enq_min);
        enq_now   = !enq_blocked(enq_voq)
            && backlog[enq_voq] + enq_bytes + SEG_HDR_BYTES <= backlog_cap;
      end
      enq_valid <= enq_now;
      if (enq_now) begin
        enq.queue <= QUEUE_W'(enq_voq);
        enq.bytes <= LEN_W'(enq_bytes);
        model_enq(enq_voq, enq_bytes);
        activity_cycle = cycle;
      end

      // Job report
      report_now = 1'b0;
      for (int i = 0; i < report_queue.size(); i++) begin
        if (job_end[report_queue[i]] <= cycle) begin
          report_voq = report_queue[i];
          report_queue.delete(i);
          report_now = 1'b1;
          break;
        end
      end
      if (!report_now) begin
        for (int i = active_jobs.size() - 1; i >= 0; i--) begin
          if (job_end[active_jobs[i]] == cycle) begin
            report_voq = active_jobs[i];
            active_jobs.delete(i);
            report_now = 1'b1;
            break;
          end
        end
      end
      job_report_valid <= report_now;
      if (report_now) begin
        job_report.voq   <= VOQ_W'(report_voq);
        job_report.cells <= CELLS_W'(job_cells[report_voq]);
        job_report.bytes <= 23'(job_bytes[report_voq]);
        job_report.last  <= job_bytes[report_voq] == backlog[report_voq];
        used[report_voq] += job_cells[report_voq];
        // A job that outlives a flush removes bytes that the flush has already cleared
        if (job_bytes[report_voq] > backlog[report_voq]) begin
          backlog[report_voq] = 0;
          underflows_expected++;
        end else begin
          backlog[report_voq] -= job_bytes[report_voq];
        end
        job_active[report_voq] = 1'b0;
        report_events++;
        activity_cycle = cycle;
        if (ledger(report_voq) < 0) begin
          fail($sformatf("VOQ %0d used more cells than it was granted", report_voq));
        end
      end

      // Releases, each held until taken in a cycle without a report
      if (!release_valid || release_ready) begin
        release_valid <= release_queue.size() != 0;
        if (release_queue.size() != 0) release_voq <= VOQ_W'(release_queue.pop_front());
      end

      // Grants, one per lane, each held until taken
      for (int l = 0; l < MSG_LANES; l++) begin
        if (grant_valid[l] && !grant_ready[l]) continue;
        if (small_mode) begin
          if (!grant_now[l] && grant_due_cycle.size() != 0 && grant_due_cycle[0] <= cycle) begin
            grant_now[l]   = 1'b1;
            grant_voq[l]   = grant_due_voq.pop_front();
            grant_cells[l] = 1;
            void'(grant_due_cycle.pop_front());
          end
        end else if (!grant_now[l] && chance(grant_rate)) begin
          int v;
          v = -1;
          // The second lane often carries the first lane's VOQ or another VOQ of its bank
          if (l == 1 && grant_now[0] && chance(same_lane_percent)) begin
            v = chance(50) ? grant_voq[0] : grant_voq[0] ^ 9;
          end else if (requesting_count != 0 && chance(85)) begin
            v = requesting_list[$urandom_range(requesting_count-1)];
          end else if (voq_set.size() != 0) begin
            v = voq_set[$urandom_range(voq_set.size()-1)];
          end
          if (v >= 0 && !grant_blocked(v) && ledger(v) < ledger_cap) begin
            grant_now[l] = 1'b1;
            grant_voq[l] = v;
            if (view_status[v] == STATUS_SLOW && !view_vector[v]) begin
              grant_cells[l] = view_backlog[v] > 16 ? 16 : view_backlog[v];
              if (grant_cells[l] == 0) grant_cells[l] = 1;
            end else if (view_status[v] == STATUS_NORMAL) begin
              grant_cells[l] = 4 << $urandom_range(2);
            end else begin
              grant_cells[l] = $urandom_range(16, 1);
            end
          end
        end
        grant_valid[l] <= grant_now[l];
        if (grant_now[l]) begin
          bcf_msg_grant_t g;
          int v;
          v          = grant_voq[l];
          g          = '0;
          g.kind     = !small_mode && chance(bad_grant_rate) ? MSG_STATUS : MSG_GRANT;
          g.port     = PORT_W'(v >> CLASS_W);
          g.tc       = CLASS_W'(v);
          g.cells_m1 = 4'(grant_cells[l] - 1);
          grant[l].node <= NODE_W'(v >> (PORT_W + CLASS_W));
          grant[l].msg  <= g;
          // The egress covers a slow flow whose grant equals its backlog, taken as 1 from a vector
          if (g.kind == MSG_GRANT && view_status[v] == STATUS_SLOW
              && grant_cells[l] == (view_vector[v] ? 1 : view_backlog[v])) begin
            view_covered[v] = 1'b1;
          end
        end
      end

      // Picks
      if (eligible_count != 0 && chance(pick_rate)) begin
        int v;
        int a;
        int bytes;
        v = eligible_list[$urandom_range(eligible_count-1)];
        a = allow[v];
        if (!pick_blocked(v) && !busy[v] && a > 0) begin
          if (a > job_cells_max) a = job_cells_max;
          bytes = a * PAYLOAD_MAX - $urandom_range(100);
          if (bytes > backlog[v]) bytes = backlog[v];
          if (bytes < 1) bytes = backlog[v] < 1 ? 0 : 1;
          job_bytes[v] = bytes;
          job_cells[v] = estimate(bytes);
          if (job_cells[v] < a && chance(20)) job_cells[v]++;
          if (job_cells[v] > ledger(v)) begin
            fail($sformatf(
                 "VOQ %0d picked for %0d cells with %0d credit", v, job_cells[v], ledger(v)));
          end
          job_end[v] = cycle + longint'($urandom_range(job_max, job_min));
          job_active[v] = 1'b1;
          busy[v] = 1'b1;
          eligible_set(v, 0);
          active_jobs.push_back(v);
        end
      end

      elig_ready    <= chance(elig_ready_rate);
      for (int l = 0; l < MSG_LANES; l++) msg_out_ready[l] <= chance(msg_ready_rate);
    end
  end

  // Peers whose grants bcf_voq_ctl may hold, from the cycle after the restart notice until the
  // restart is reported done. A grant toward such a peer taken meanwhile fails the run.
  bit     restart_held[NODES];
  longint restart_notice_cycle;
  longint restart_length;

  // Longest wait of an offered grant toward a peer that is not restarting. bcf_ctl drops a
  // received message that waits RX_AGE_LIMIT cycles behind the lane output, so a longer stall
  // loses grants.
  localparam int RX_AGE_LIMIT = 32;
  int grant_stall[MSG_LANES];
  int grant_stall_longest;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int n = 0; n < NODES; n++) restart_held[n] = 1'b0;
      for (int l = 0; l < MSG_LANES; l++) grant_stall[l] = 0;
    end else begin
      if (restart_done_valid && restart_held[restart_done.node]) begin
        restart_held[restart_done.node] = 1'b0;
        restart_length = cycle - restart_notice_cycle;
      end
      for (int l = 0; l < MSG_LANES; l++) begin
        if (grant_valid[l] && grant_ready[l] && restart_held[grant[l].node]) begin
          fail($sformatf("grant toward node %0d taken before its restart was done", grant[l].node));
        end
        if (!u_dut.init_done || !grant_valid[l] || grant_ready[l] || restart_held[grant[l].node])
        begin
          grant_stall[l] = 0;
        end else begin
          grant_stall[l]++;
          if (grant_stall[l] > grant_stall_longest) grant_stall_longest = grant_stall[l];
        end
        // Lane waits for reasons other than init and a peer restart
        if (u_dut.init_done && !restart_valid && grant_valid[l] && !grant_ready[l]
            && !restart_held[grant[l].node]) begin
          grant_waits++;
        end
      end
      if (restart_valid) begin
        restart_held[restart.node] = 1'b1;
        restart_notice_cycle = cycle;
      end
    end
  end

  // Returns discarded because their node fell unreachable are credit the egress writes off
  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < 8; b++) begin
        if (u_dut.return_discard[b]) begin
          bcf_msg_return_t r;
          int v;
          r = bcf_msg_return_t'(u_dut.bank_return[b].msg);
          v = (int'(u_dut.bank_return[b].node) << (PORT_W + CLASS_W)) | (int'(r.port) << CLASS_W)
              | int'(r.tc);
          returns_discarded++;
          if (r.cells != 0) begin
            returned[v] += int'(r.cells);
            source_total[v] = (source_total[v] + int'(r.cells)) % 1024;
            repeat_owed[v] = 1'b1;
            if (int'(r.total) != source_total[v]) fail("discarded return with a wrong total");
          end else begin
            repeat_owed[v] = 1'b0;
          end
          touch(v);
        end
      end
    end
  end

  // Queue occupancy, a measurement only
  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(u_dut.g_bank[0].u_bank.count) > queue_peak)
        queue_peak = int'(u_dut.g_bank[0].u_bank.count);
      if (int'(u_dut.g_bank[1].u_bank.count) > queue_peak)
        queue_peak = int'(u_dut.g_bank[1].u_bank.count);
      if (int'(u_dut.g_bank[2].u_bank.count) > queue_peak)
        queue_peak = int'(u_dut.g_bank[2].u_bank.count);
      if (int'(u_dut.g_bank[3].u_bank.count) > queue_peak)
        queue_peak = int'(u_dut.g_bank[3].u_bank.count);
      if (int'(u_dut.g_bank[4].u_bank.count) > queue_peak)
        queue_peak = int'(u_dut.g_bank[4].u_bank.count);
      if (int'(u_dut.g_bank[5].u_bank.count) > queue_peak)
        queue_peak = int'(u_dut.g_bank[5].u_bank.count);
      if (int'(u_dut.g_bank[6].u_bank.count) > queue_peak)
        queue_peak = int'(u_dut.g_bank[6].u_bank.count);
      if (int'(u_dut.g_bank[7].u_bank.count) > queue_peak)
        queue_peak = int'(u_dut.g_bank[7].u_bank.count);
    end
  end

  always @(posedge clk) begin
    if (debug && (link_down_event || u_dut.bank_vector_valid[0])) begin
      $display(
          "%0d link_down %0d request %0d active %0d steps %0d inflight %0d queued %0d vvalid %0d",
          cycle, link_down_event, u_dut.u_walk.vector_request, u_dut.u_walk.vector_active,
          u_dut.u_walk.vector_steps, u_dut.u_walk.vector_inflight, u_dut.vector_queued,
          u_dut.bank_vector_valid);
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > longint'(MAX_CYCLES)) fail("watchdog: cycle limit");
  end

  // Every table answer belongs to a request; an answer from nowhere would be taken for the next read
  int table_requests = 0;
  int table_answers = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      table_requests = 0;
      table_answers  = 0;
    end else begin
      if (tbl_req_valid && tbl_req.table_id == TABLE_ING_COUNTERS || tbl_req_valid
          && tbl_req.table_id == TABLE_VOQ_STATE) begin
        table_requests++;
      end
      if (tbl_rsp_valid) begin
        table_answers++;
        if (table_answers > table_requests) fail("table answer without a request");
      end
    end
  end

  // Table access
  task automatic table_read(bcf_table_e table_id, int index, output logic error,
                            output logic [63:0] data);
    int waited;
    @(posedge clk);
    tbl_req_valid    <= 1'b1;
    tbl_req.table_id <= table_id;
    tbl_req.index    <= 16'(index);
    tbl_req.write    <= 1'b0;
    tbl_req.wdata    <= '0;
    @(posedge clk);
    tbl_req_valid <= 1'b0;
    waited = 0;
    while (!tbl_rsp_valid) begin
      @(posedge clk);
      waited++;
      if (waited > 16) fail("table read not answered within 16 cycles");
    end
    error = tbl_rsp.error;
    data  = tbl_rsp.rdata;
  endtask

  function automatic int counter_value(int index);
    return int'(u_dut.counter[index]);
  endfunction

  task automatic read_counter(int index, output int value);
    logic        error;
    logic [63:0] data;
    table_read(TABLE_ING_COUNTERS, COUNTER_BASE + index, error, data);
    if (error) fail($sformatf("counter %0d read failed", index));
    value = int'(data);
  endtask

  task automatic check_row(int v);
    logic               error;
    logic        [63:0] data;
    int                 row_backlog;
    int                 row_balance;
    int                 row_received;
    int                 row_reported;
    int                 unc;
    bcf_status_e        s;
    table_read(TABLE_VOQ_STATE, v, error, data);
    if (error) fail($sformatf("peek of VOQ %0d failed", v));
    row_backlog  = int'(data[23:0]);
    row_balance  = int'(data[33:24]);
    row_reported = int'(data[35:34]);
    row_received = int'(data[45:36]);
    s            = model_status(v, unc);
    if (row_backlog != backlog[v]) begin
      fail($sformatf("VOQ %0d backlog %0d, model %0d", v, row_backlog, backlog[v]));
    end
    // Credit conservation: granted = used + returned + cleared + balance
    if (row_balance != ledger(v)) begin
      fail($sformatf(
           "VOQ %0d balance %0d, but granted %0d used %0d returned %0d cleared %0d",
           v,
           row_balance,
           granted[v],
           used[v],
           returned[v],
           cleared[v]
           ));
    end
    if (row_received != received[v]) begin
      fail($sformatf("VOQ %0d received %0d, model %0d", v, row_received, received[v]));
    end
    if (row_reported != int'(s)) begin
      fail($sformatf("VOQ %0d status %0d, model %0d", v, row_reported, s));
    end
    if (int'(data[62:48]) != held_model[v] || data[46] != (held_model[v] > int'(csr.voq_cap))) begin
      fail($sformatf("VOQ %0d reads %0d buffers held and over-cap %0d, model %0d held, VOQ_CAP %0d",
                     v, data[62:48], data[46], held_model[v], csr.voq_cap));
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic set_rates(int enq_percent, int grant_percent, int pick_percent, int elig_percent,
                           int msg_percent);
    enq_rate        = enq_percent;
    grant_rate      = grant_percent;
    pick_rate       = pick_percent;
    elig_ready_rate = elig_percent;
    msg_ready_rate  = msg_percent;
  endtask

  // Quiet point: no new events, the picker drains every credited VOQ, and the walk repairs
  task automatic settle(int min_cycles);
    longint start;
    int     passes;
    set_rates(0, 0, 100, 100, 100);
    start  = cycle;
    passes = 0;
    while (1) begin
      while (cycle < start + longint'(min_cycles) || cycle < activity_cycle + 600
             || active_jobs.size() != 0 || report_queue.size() != 0 || grant_valid != '0
             || direct_queue.size() != 0 || release_queue.size() != 0 || release_valid) begin
        @(posedge clk);
      end
      if (passes == 4 || !egress_slow_grants()) break;
      passes++;
    end
  endtask

  // The egress grants a slow flow again once nothing is outstanding (the slow rows of the grant
  // table), which is how an off message that was left out before the covering grant is repaired
  function automatic bit egress_slow_grants();
    int n;
    n = 0;
    for (int i = 0; i < requesting_count; i++) begin
      int v;
      int cells;
      v = requesting_list[i];
      if (view_status[v] != STATUS_SLOW || view_covered[v] || ledger(v) != 0 || grant_blocked(v)
          || flushed[v] || restarting[node_of(v)] || absent[node_of(v)] || !reach_vec[node_of(v)])
        continue;
      cells = view_vector[v] ? 1 : view_backlog[v] > 16 ? 16 : view_backlog[v];
      direct_queue.push_back('{cycle + 2 + 2 * longint'(n), DIRECT_GRANT, v, cells});
      n++;
    end
    return n != 0;
  endfunction

  task automatic check_counters_clean();
    if (counter_value(COUNTER_EVENT_DROPPED) != 0) fail("events were dropped");
    if (counter_value(COUNTER_OVERDRAW) != 0) fail("a job report overdrew a balance");
    if (counter_value(COUNTER_UNDERFLOW) != underflows_expected) begin
      fail($sformatf("%0d job reports removed more than the backlog, %0d expected",
                     counter_value(COUNTER_UNDERFLOW), underflows_expected));
    end
  endtask

  // Checkpoint: every touched row against the model, the egress view, and optionally vectors
  task automatic checkpoint(string name, bit check_view, bit check_vectors);
    int          unc;
    bcf_status_e s;
    int          lost;
    longint      pass_start;
    settle(3 * LAP + 200);
    for (int i = 0; i < eligible_count; i++) begin
      if (!pick_blocked(eligible_list[i])) fail("picker left holding an eligible VOQ");
    end
    foreach (touched_list[i]) begin
      int v;
      v = touched_list[i];
      check_row(v);
      if (backlog[v] == 0 && ledger(v) != 0) begin
        fail($sformatf("VOQ %0d kept %0d cells with no backlog", v, ledger(v)));
      end
      if (backlog[v] > 0 && ledger(v) > 0 && !pick_blocked(v)) begin
        fail($sformatf("eligible VOQ %0d lost: %0d bytes, %0d cells", v, backlog[v], ledger(v)));
      end
    end
    if (check_view) begin
      lost = 0;
      for (int v = 0; v < VOQS; v++) begin
        s = model_status(v, unc);
        if (view_effective(v) != s) begin
          fail($sformatf("egress sees VOQ %0d as %0d, model %0d", v, view_effective(v), s));
        end
        // A slow VOQ reports every change of its uncovered backlog
        // Returns lost on the way are repaired by the repeat owed with the next vector
        if (!repeat_owed[v] && !total_ambiguous[v] && egress_total[v] != source_total[v]) begin
          fail($sformatf("egress total of VOQ %0d is %0d, source %0d, and no repeat is owed", v,
                         egress_total[v], source_total[v]));
        end
        if (s == STATUS_SLOW && !view_vector[v] && view_backlog[v] != unc) begin
          fail($sformatf(
               "egress has backlog %0d for slow VOQ %0d, model %0d", view_backlog[v], v, unc));
        end
        if (s == STATUS_NORMAL && owes_status(v)) begin
          fail($sformatf("normal VOQ %0d accepted %0d cells against a reported backlog of %0d",
                         v, view_granted[v], reported_backlog(v)));
        end
      end
    end
    if (check_vectors) begin
      for (int v = 0; v < VOQS; v++) vector_seen[v] = 1'b0;
      vectors_seen    = 0;
      collect_vectors = 1'b1;
      pass_start      = cycle;
      @(posedge clk);
      link_down_event <= 1'b1;
      @(posedge clk);
      link_down_event <= 1'b0;
      while (vectors_seen < VOQS) begin
        @(posedge clk);
        if (cycle > pass_start + 3 * LAP) begin
          fail($sformatf("vector pass covered %0d VOQs", vectors_seen));
        end
      end
      collect_vectors = 1'b0;
      settle(200);
      for (int v = 0; v < VOQS; v++) begin
        if (repeat_owed[v] || !total_ambiguous[v] && egress_total[v] != source_total[v]) begin
          fail($sformatf("after a vector pass VOQ %0d owes a repeat %0d, totals %0d at the egress and %0d at the source",
                         v, repeat_owed[v], egress_total[v], source_total[v]));
        end
      end
    end
    check_counters_clean();
    foreach (touched_list[i]) touched[touched_list[i]] = 1'b0;
    touched_list.delete();
    $display("checkpoint %s at cycle %0d passed", name, cycle);
  endtask

  // Reset, with traffic stopped and the model cleared
  task automatic apply_reset(int low_cycles);
    #0.3;
    rst_n = 1'b0;
    model_reset();
    repeat (low_cycles) @(posedge clk);
    #0.3;
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    while (!u_dut.init_done) @(posedge clk);
  endtask

  function automatic void base_csr();
    csr                = '0;
    csr.slow_threshold = 9'd8;
    csr.age_limit      = '0;
    csr.refresh_period = '0;
    csr.classes8       = 1'b1;
  endfunction

  function automatic void clear_blocks();
    for (int n = 0; n < NODES; n++) begin
      block_pick_node[n]  = 1'b0;
      block_enq_node[n]   = 1'b0;
      block_grant_node[n] = 1'b0;
    end
    for (int c = 0; c < CLASSES; c++) begin
      block_pick_class[c]  = 1'b0;
      block_enq_class[c]   = 1'b0;
      block_grant_class[c] = 1'b0;
    end
    for (int v = 0; v < VOQS; v++) begin
      block_pick_voq[v]  = 1'b0;
      block_grant_voq[v] = 1'b0;
    end
  endfunction

  function automatic void choose_voqs(int count);
    voq_set.delete();
    for (int i = 0; i < count; i++) voq_set.push_back($urandom_range(VOQS - 1));
  endfunction

  // DR-2: enqueue, grant and job report on one VOQ in one cycle or a few cycles apart
  task automatic wait_eligible(int v);
    int waited;
    waited = 0;
    while (allow[v] == 0 || busy[v]) begin
      @(posedge clk);
      waited++;
      if (waited > LAP) fail($sformatf("VOQ %0d never became eligible", v));
    end
  endtask

  task automatic start_job(int v, int cells, int bytes);
    job_bytes[v]  = bytes;
    job_cells[v]  = cells;
    job_end[v]    = cycle + 1_000_000;
    job_active[v] = 1'b1;
    busy[v]       = 1'b1;
    eligible_set(v, 0);
    active_jobs.push_back(v);
  endtask

  task automatic same_row_case(int v, int order, int gap);
    longint base;
    int     times [3];
    int     first;
    set_rates(0, 0, 0, 100, 100);
    // Enqueue, grant, then wait for the offer
    direct_queue.push_back('{cycle + 2, DIRECT_ENQ, v, 1000});
    direct_queue.push_back('{cycle + 3, DIRECT_GRANT, v, 6});
    wait_eligible(v);
    start_job(v, allow[v] > 2 ? 2 : allow[v], 300);
    base = cycle + 4;
    case (order)
      0: times = '{0, 1, 2};
      1: times = '{0, 2, 1};
      2: times = '{1, 0, 2};
      3: times = '{1, 2, 0};
      4: times = '{2, 0, 1};
      default: times = '{2, 1, 0};
    endcase
    direct_queue.push_back('{base + times[0] * gap, DIRECT_ENQ, v, 500 + gap});
    direct_queue.push_back('{base + times[1] * gap, DIRECT_GRANT, v, 1 + order});
    direct_queue.push_back('{base + times[2] * gap, DIRECT_REPORT, v, 0});
    // A neighbour in the same bank and row keeps the pipeline busy in between
    first = v ^ 8;
    direct_queue.push_back('{base + 1, DIRECT_ENQ, first, 70});
    wait_cycles(3 * gap + 40);
  endtask

  task automatic test_same_row();
    int v;
    set_rates(0, 0, 0, 100, 100);
    voq_set.delete();
    v = 137;
    for (int gap = 0; gap <= 8; gap++) begin
      for (int order = 0; order < 6; order++) begin
        same_row_case(v, order, gap);
        // Drain so each case starts from an empty VOQ
        settle(200);
        check_row(v);
        check_row(v ^ 8);
      end
    end
    checkpoint("same VOQ events", 1'b1, 1'b0);
  endtask

  // A normal VOQ reports again once its grants cover the backlog of its last status message, or
  // SLOW_THRESHOLD cells after a vector that reported it normal
  task automatic expect_report(int v, longint after, int backlog_cells, string what);
    wait_cycles(200);
    if (view_cycle[v] <= after || view_status[v] != STATUS_NORMAL
        || view_backlog[v] != backlog_cells) begin
      fail($sformatf("%s: VOQ %0d last status at %0d (%0d, backlog %0d), expected normal with %0d after %0d",
                     what, v, view_cycle[v], view_status[v], view_backlog[v], backlog_cells, after));
    end
  endtask

  task automatic expect_no_report(int v, longint after, string what);
    wait_cycles(200);
    if (view_cycle[v] > after) begin
      fail($sformatf("%s: VOQ %0d reported at %0d with backlog %0d", what, v, view_cycle[v],
                     view_backlog[v]));
    end
  endtask

  // Backlog of one packet per VOQ, 4 bytes of segment header included, with the status each reports
  task automatic test_header_bytes();
    int lengths[7] = '{237, 240, 477, 480, 717, 3597, 64};
    int cells[7] = '{2, 2, 3, 3, 4, 16, 1};
    int voqs[7];
    logic error;
    logic [63:0] data;
    bcf_csr_t saved;
    saved = csr;
    csr.slow_threshold = 9'd16;
    voq_set.delete();
    set_rates(0, 0, 0, 100, 100);
    for (int i = 0; i < 7; i++) begin
      voqs[i] = 'h1003 + i * 'h111;
      direct_queue.push_back('{cycle + 2 + longint'(i), DIRECT_ENQ, voqs[i], lengths[i]});
    end
    wait_cycles(200);
    for (int i = 0; i < 7; i++) begin
      bcf_status_e expected;
      expected = cells[i] >= 16 ? STATUS_NORMAL : STATUS_SLOW;
      table_read(TABLE_VOQ_STATE, voqs[i], error, data);
      if (error || int'(data[23:0]) != lengths[i] + SEG_HDR_BYTES) begin
        fail($sformatf("VOQ_STATE backlog after a %0d-byte packet reads %0d, expected %0d",
                       lengths[i], data[23:0], lengths[i] + SEG_HDR_BYTES));
      end
      if (view_status[voqs[i]] != expected || view_backlog[voqs[i]] != cells[i]) begin
        fail($sformatf("a %0d-byte packet reports %s with %0d cells, expected %s with %0d",
                       lengths[i], view_status[voqs[i]].name(), view_backlog[voqs[i]],
                       expected.name(), cells[i]));
      end
    end
    $display("header bytes: %0d one-packet VOQs report the packet length plus 4", 7);
    checkpoint("header bytes", 1'b1, 1'b0);
    csr = saved;
  endtask

  // VOQ_STATE carries the buffers that bcf_ing_buf counts for the VOQ, and whether they pass VOQ_CAP
  task automatic test_buffers_held();
    int held[5] = '{6, 10, 16, 17, 300};
    bcf_csr_t saved;
    saved = csr;
    csr.voq_cap = BUF_W'(16);
    for (int i = 0; i < 5; i++) begin
      int v;
      v = 'h0c41 + i * 'h209;
      held_model[v] = held[i];
      check_row(v);
      held_model[v] = 0;
    end
    $display("buffers held: VOQ_STATE [62:48] and [46] against VOQ_CAP 16 for %0d VOQs", 5);
    csr = saved;
  endtask

  task automatic test_normal_reports();
    int     v;
    longint mark;
    v = 'h0a5b;
    voq_set.delete();
    set_rates(0, 0, 0, 100, 100);
    // 30 cells, then 30 more with no status, since the VOQ stays normal
    direct_queue.push_back('{cycle + 2, DIRECT_ENQ, v, 30 * PAYLOAD_MAX - SEG_HDR_BYTES});
    expect_report(v, cycle, 30, "turn-on");
    mark = cycle;
    direct_queue.push_back('{cycle + 2, DIRECT_ENQ, v, 30 * PAYLOAD_MAX - SEG_HDR_BYTES});
    expect_no_report(v, mark, "normal VOQ growing");
    // Grants of 16 and 14 cells cover the 30 reported
    direct_queue.push_back('{cycle + 2, DIRECT_GRANT, v, 16});
    expect_no_report(v, mark, "16 of 30 cells granted");
    mark = cycle;
    direct_queue.push_back('{cycle + 2, DIRECT_GRANT, v, 14});
    expect_report(v, mark, 30, "30 of 30 cells granted");
    // A vector reports the VOQ normal, and SLOW_THRESHOLD cells later it reports again
    mark = cycle;
    @(posedge clk);
    link_down_event <= 1'b1;
    @(posedge clk);
    link_down_event <= 1'b0;
    while (!view_vector[v]) begin
      @(posedge clk);
      if (cycle > mark + 3 * LAP) fail("no vector for the normal VOQ");
    end
    mark = cycle;
    direct_queue.push_back('{cycle + 2, DIRECT_GRANT, v, int'(csr.slow_threshold) - 1});
    expect_no_report(v, mark, "vector, one cell short of SLOW_THRESHOLD");
    mark = cycle;
    direct_queue.push_back('{cycle + 2, DIRECT_GRANT, v, 1});
    expect_report(v, mark, 30 - int'(csr.slow_threshold), "vector, SLOW_THRESHOLD granted");
    // Cover the rest and let the picker drain it
    // The last grant covers the slow backlog exactly, so the VOQ leaves out its off message
    direct_queue.push_back('{cycle + 2, DIRECT_GRANT, v, 16});
    wait_cycles(100);
    if (view_status[v] != STATUS_SLOW || view_backlog[v] != 30 - int'(csr.slow_threshold) - 16)
      fail("no slow status before the covering grant");
    mark = cycle;
    direct_queue.push_back('{cycle + 2, DIRECT_GRANT, v, 30 - int'(csr.slow_threshold) - 16});
    wait_cycles(100);
    if (view_effective(v) != STATUS_OFF) fail("covered VOQ did not turn off");
    if (view_cycle[v] > mark) fail("off message sent after a covering grant");
    // A later grant finds the VOQ off, and the off message goes out after all
    direct_queue.push_back('{cycle + 2, DIRECT_GRANT, v, 2});
    wait_cycles(100);
    if (view_cycle[v] <= mark || view_status[v] != STATUS_OFF) fail("no off message after a grant past the omission");
    checkpoint("normal reports", 1'b1, 1'b0);
  endtask

  // Random traffic over a set of VOQs
  task automatic run_random(string name, int voqs, int cycles, int enq_percent, int grant_percent,
                            int pick_percent, int elig_percent, int msg_percent);
    choose_voqs(voqs);
    set_rates(enq_percent, grant_percent, pick_percent, elig_percent, msg_percent);
    wait_cycles(cycles);
    $display("%s: %0d enqueues, %0d reports, %0d grants, peak bank queue %0d", name, enq_events,
             report_events, grant_events, queue_peak);
  endtask

  // Full rate: about three events per cycle, spread over the banks
  task automatic test_full_rate();
    longint start;
    longint enq0;
    longint report0;
    longint grant0;
    longint elig0;
    int     status_deferred0;
    int     elig_deferred0;
    real    rate;
    // Deep VOQs with small jobs keep most settle events carrying a new offer, so the
    // single elig port is not what limits the report rate
    choose_voqs(2048);
    enq_min          = 200;
    enq_max          = 1500;
    job_min          = 2;
    job_max          = 12;
    job_cells_max    = 1;
    ledger_cap       = 300;
    backlog_cap      = 30000;
    start            = cycle;
    enq0             = enq_events;
    report0          = report_events;
    grant0           = grant_events;
    elig0            = elig_events;
    status_deferred0 = counter_value(COUNTER_STATUS_DEFERRED);
    elig_deferred0   = counter_value(COUNTER_ELIG_DEFERRED);
    queue_peak       = 0;
    set_rates(100, 100, 100, 100, 100);
    wait_cycles(40000);
    rate = real'(enq_events - enq0 + report_events - report0 + grant_events - grant0)
        / real'(cycle - start);
    $display(
        "full rate: %0.2f events per cycle (%0d enqueues, %0d reports, %0d grants in %0d cycles), %0d eligs, peak bank queue %0d, dropped %0d, status deferred %0d, elig deferred %0d",
        rate, enq_events - enq0, report_events - report0, grant_events - grant0, cycle - start,
        elig_events - elig0, queue_peak, counter_value(COUNTER_EVENT_DROPPED), counter_value(
        COUNTER_STATUS_DEFERRED) - status_deferred0, counter_value(COUNTER_ELIG_DEFERRED
        ) - elig_deferred0);
    if (rate < 2.7) fail($sformatf("full-rate run reached only %0.2f events per cycle", rate));
    job_cells_max = 255;
    checkpoint("full rate", 1'b1, 1'b0);
    enq_min     = 60;
    enq_max     = 2000;
    job_min     = 2;
    job_max     = 40;
    ledger_cap  = 1000;
    backlog_cap = 100000;
  endtask

  // Small packets: every job holds one packet and the picker must get one offer per cycle
  task automatic test_small_packets();
    longint start;
    longint offers0;
    longint elig0;
    longint enq0;
    longint window;
    longint enqueued;
    real    rate;
    real    elig_rate;
    voq_set.delete();
    set_rates(0, 0, 0, 100, 100);
    settle(200);
    small_mode         = 1'b1;
    small_grant_delay  = SMALL_GRANT_DELAY;
    job_min            = 2;
    job_max            = 6;
    job_cells_max      = 1;
    // Half load first, where the message path keeps up
    status_delay_max   = 0;
    status_delay_sum   = 0;
    status_delay_count = 0;
    status_cancelled   = 0;
    set_rates(SMALL_LIGHT_PERCENT, 0, 100, 100, 100);
    wait_cycles(SMALL_LIGHT_CYCLES);
    $display(
        "small packets at %0d%% load: status delay max %0d mean %0.1f over %0d turn-ons, %0d covered before their status left",
        SMALL_LIGHT_PERCENT, status_delay_max,
        status_delay_count == 0 ? 0.0 : real'(status_delay_sum) / real'(status_delay_count),
        status_delay_count, status_cancelled);
    if (status_delay_max > STATUS_BOUND) begin
      fail($sformatf("a status left %0d cycles after its VOQ turned on, bound %0d", status_delay_max,
                     STATUS_BOUND));
    end

    // Full load
    status_delay_max   = 0;
    status_delay_sum   = 0;
    status_delay_count = 0;
    status_cancelled   = 0;
    set_rates(100, 0, 100, 100, 100);
    wait_cycles(SMALL_WARMUP);
    start   = cycle;
    offers0 = offers;
    elig0   = elig_events;
    enq0    = enq_events;
    wait_cycles(SMALL_CYCLES);
    window    = cycle - start;
    enqueued  = enq_events - enq0;
    rate      = real'(offers - offers0) / real'(window);
    elig_rate = real'(elig_events - elig0) / real'(window);
    set_rates(0, 0, 100, 100, 100);
    while (grant_due_cycle.size() != 0) @(posedge clk);
    small_mode = 1'b0;
    $display(
        "small packets: %0.3f eligibilities per cycle (%0.3f elig events, %0d enqueues in %0d cycles), status delay max %0d mean %0.1f over %0d turn-ons, %0d covered before their status left",
        rate, elig_rate, enqueued, window, status_delay_max,
        status_delay_count == 0 ? 0.0 : real'(status_delay_sum) / real'(status_delay_count),
        status_delay_count, status_cancelled);
    if (rate < 0.98) fail($sformatf("small packets reached only %0.3f eligibilities per cycle", rate));
    for (int v = 0; v < VOQS; v++) begin
      if (turn_on_cycle[v] >= 0 && cycle - turn_on_cycle[v] > STATUS_BOUND) begin
        fail($sformatf("VOQ %0d turned on at cycle %0d and sent no status", v, turn_on_cycle[v]));
      end
    end
    if (status_delay_max > STATUS_BOUND) begin
      fail($sformatf("a status left %0d cycles after its VOQ turned on, bound %0d", status_delay_max,
                     STATUS_BOUND));
    end
    job_cells_max = 255;
    job_max       = 40;
    checkpoint("small packets", 1'b1, 1'b0);
  endtask

  // Restart notice for a peer, and the model cleared with it. Received counts of the peer's VOQs
  // lose their history, so a message read before the restart no longer matches.
  task automatic restart_notice(int node, logic [INC_W-1:0] incarnation, output int cleared_total,
                                output int totals_before);
    int v0;
    v0 = node << (PORT_W + CLASS_W);
    restart_valid <= 1'b1;
    restart.node <= NODE_W'(node);
    restart.incarnation <= incarnation;
    restarting[node] = 1'b1;
    cleared_total = 0;
    totals_before = 0;
    for (int i = 0; i < 128; i++) begin
      eligible_set(v0 + i, 0);
      cleared_total += ledger(v0 + i);
      cleared[v0+i] += ledger(v0 + i);
      received[v0+i] = 0;
      for (int k = 0; k < RING; k++) ring[v0+i][k] = 0;
      view_set(v0 + i, STATUS_OFF);
      view_vector[v0+i]  = 1'b0;
      view_covered[v0+i] = 1'b0;
      view_granted[v0+i] = 0;
      if (source_total[v0+i] != 0) totals_before++;
      source_total[v0+i] = 0;
      egress_total[v0+i] = 0;
      repeat_owed[v0+i]  = 1'b0;
      touch(v0 + i);
    end
  endtask

  // Quiet the peer's VOQs: no new events toward it and no job left running
  task automatic quiet_node(int node);
    int v0;
    v0 = node << (PORT_W + CLASS_W);
    block_pick_node[node]  = 1'b1;
    block_grant_node[node] = 1'b1;
    block_enq_node[node]   = 1'b1;
    msg_ready_rate         = 100;
    while (1) begin
      bit busy_node;
      busy_node = 1'b0;
      for (int i = 0; i < 128; i++) busy_node |= job_active[v0+i];
      if (!busy_node) break;
      @(posedge clk);
    end
    wait_cycles(300);
  endtask

  task automatic wait_walk_row(int row);
    longint start;
    start = cycle;
    while (int'(u_dut.u_walk.walk_row) != row) begin
      @(posedge clk);
      if (cycle > start + 2 * LAP) fail($sformatf("walk never reached row %0d", row));
    end
  endtask

  // Peer restart in the middle of a vector pass over the peer's rows, with the lanes stopped so
  // that vector messages read before the notice still wait in bcf_voq_ctl. From the notice on,
  // every message to the peer must carry the cleared counts.
  task automatic test_restart_in_vector_pass(int node);
    int v0;
    int peer_row;
    int first_port;
    int counted;
    int cleared_total;
    int totals_before;
    int restarted0;
    longint vectors0;
    longint notice;
    run_random("before a restart in a vector pass", 1024, 3000, 60, 60, 60, 90, 90);
    v0 = node << (PORT_W + CLASS_W);
    for (int i = 0; i < 128; i++) voq_set.push_back(v0 + i);
    wait_cycles(3000);
    quiet_node(node);
    counted = 0;
    first_port = -1;
    for (int i = 0; i < 128; i++) begin
      if (received[v0+i] != 0) begin
        counted++;
        if (first_port < 0) first_port = i >> CLASS_W;
      end
    end
    if (counted == 0) fail("no VOQ of the peer has a received count before its restart");

    // A pass started a few rows ahead of the peer's first row with a received count, and the
    // lanes stopped once the walk has read that row
    peer_row = node * PORTS + first_port;
    wait_walk_row(peer_row - 6);
    link_down_event <= 1'b1;
    @(posedge clk);
    link_down_event <= 1'b0;
    wait_walk_row(peer_row + 2);
    msg_ready_rate = 0;
    wait_cycles(20);
    vectors0 = vectors_to[node];
    restarted0 = counter_value(COUNTER_RESTARTED_MSG);
    @(posedge clk);
    notice = cycle;
    restart_notice(node, 2'd2, cleared_total, totals_before);
    @(posedge clk);
    restart_valid <= 1'b0;
    wait_cycles(4);
    msg_ready_rate = 100;
    block_grant_node[node] = 1'b0;
    block_pick_node[node]  = 1'b0;
    block_enq_node[node]   = 1'b0;
    while (restarting[node]) begin
      @(posedge clk);
      if (cycle > notice + 5000) fail("restart in a vector pass never completed");
    end
    wait_cycles(LAP);
    $display("restart in a vector pass: %0d VOQs of the peer had received grants, %0d vector messages to it after the notice, %0d messages discarded",
             counted, vectors_to[node] - vectors0, counter_value(COUNTER_RESTARTED_MSG) - restarted0);
    if (vectors_to[node] - vectors0 < 64) fail("the restarted peer got no full vector");
    if (counter_value(COUNTER_RESTARTED_MSG) == restarted0) begin
      fail("no message read before the restart was discarded");
    end
    // The pass above ran beside traffic, so a vector entry read just before an event can leave
    // after that event's status message, and the egress keeps the older status until its next
    // vector. One more pass with traffic stopped stands in for that vector.
    settle(200);
    link_down_event <= 1'b1;
    @(posedge clk);
    link_down_event <= 1'b0;
    wait_cycles(LAP + 200);
    checkpoint("restart in a vector pass", 1'b1, 1'b1);
  endtask

  // Peer restart: node P is quiet for a moment, then restarts while the rest keeps going
  task automatic test_restart(int node);
    int v0;
    int totals_before;
    longint returns0;
    int cleared_total;
    int cleared_count0;
    run_random("before restart", 1024, 5000, 60, 60, 60, 90, 90);
    v0 = node << (PORT_W + CLASS_W);
    for (int i = 0; i < 128; i++) voq_set.push_back(v0 + i);
    wait_cycles(3000);
    quiet_node(node);
    @(posedge clk);
    cleared_count0 = counter_value(COUNTER_CLEARED_CELLS);
    grant_stall_longest = 0;
    restart_notice(node, 2'd1, cleared_total, totals_before);
    @(posedge clk);
    restart_valid <= 1'b0;
    block_grant_node[node] = 1'b0;
    block_pick_node[node]  = 1'b0;
    block_enq_node[node]   = 1'b0;
    wait_cycles(5000);
    if (restarting[node]) begin
      fail($sformatf(
           "restart never completed, state %0d port %0d stale %x out %0d",
           u_dut.u_restart.restart_state,
           u_dut.u_restart.step_port,
           u_dut.u_restart.stale_bank,
           u_dut.u_restart.stale_out
           ));
    end
    $display("peer restart: done %0d cycles after the notice, grants toward other peers waited up to %0d cycles",
             restart_length, grant_stall_longest);
    if (check_restart_grants && grant_stall_longest >= RX_AGE_LIMIT) begin
      fail($sformatf("a grant for another peer waited %0d cycles during the restart, bcf_ctl drops it at %0d",
                     grant_stall_longest, RX_AGE_LIMIT));
    end
    if (counter_value(COUNTER_CLEARED_CELLS) - cleared_count0 != cleared_total) begin
      fail($sformatf(
           "restart cleared %0d cells, counted %0d",
           cleared_total,
           counter_value(
               COUNTER_CLEARED_CELLS
           ) - cleared_count0
           ));
    end
    // Every return checks its total, so returns after the restart show the totals cleared
    returns0 = node_returns[node];
    run_random("after restart", 1024, 4000, 60, 60, 60, 90, 90);
    $display("peer restart: %0d VOQs of the peer had a returned total, %0d returns to it after the restart",
             totals_before, node_returns[node] - returns0);
    if (totals_before == 0 || node_returns[node] == returns0) fail("restart case returned no credit");
    checkpoint("peer restart", 1'b1, 1'b1);
  endtask

  // Flush of some classes: admission closed, picks held, balances returned, later grants dropped
  task automatic test_flush(logic [CLASSES-1:0] classes);
    int dropped_before;
    int dropped_after;
    int cleared_before;
    int dropped;
    run_random("before flush", 1024, 6000, 70, 70, 60, 90, 90);
    for (int c = 0; c < CLASSES; c++) begin
      if (classes[c]) begin
        block_pick_class[c]  = 1'b1;
        block_enq_class[c]   = 1'b1;
        block_grant_class[c] = 1'b1;
      end
    end
    while (1) begin
      bit busy_class;
      busy_class = 1'b0;
      foreach (voq_set[i]) if (classes[class_of_voq(voq_set[i])]) busy_class |= job_active[voq_set[i]];
      if (!busy_class) break;
      @(posedge clk);
    end
    wait_cycles(50);
    @(posedge clk);
    flush_valid   <= 1'b1;
    flush.classes <= classes;
    @(posedge clk);
    while (!flush_ready) @(posedge clk);
    flush_valid <= 1'b0;
    while (!flush_done) @(posedge clk);
    for (int v = 0; v < VOQS; v++) begin
      if (classes[class_of_voq(v)]) begin
        backlog[v] = 0;
        flushed[v] = 1'b1;
        if (granted[v] != 0) touch(v);
      end
    end
    // Grants for flushed VOQs are dropped and counted
    dropped_before = counter_value(COUNTER_GRANT_DROPPED);
    dropped = 0;
    foreach (voq_set[i]) begin
      if (classes[class_of_voq(voq_set[i])] && dropped < 20) begin
        direct_queue.push_back('{cycle + 2 + 2 * dropped, DIRECT_GRANT, voq_set[i], 3});
        dropped++;
      end
    end
    wait_cycles(2 * dropped + 20);
    dropped_after = counter_value(COUNTER_GRANT_DROPPED);
    if (dropped_after - dropped_before != dropped) begin
      fail($sformatf(
           "%0d grants for flushed VOQs, %0d counted", dropped, dropped_after - dropped_before));
    end
    checkpoint("flush", 1'b1, 1'b0);
    for (int c = 0; c < CLASSES; c++) begin
      block_pick_class[c]  = 1'b0;
      block_enq_class[c]   = 1'b0;
      block_grant_class[c] = 1'b0;
    end
    run_random("after flush", 1024, 6000, 70, 70, 60, 90, 90);
    checkpoint("after flush", 1'b1, 1'b0);
  endtask

  // A pick that stays open through a flush or an aging withdrawal, as with ENABLE at 0, keeps the
  // cells it was offered. The balance must not come back before its report, however late that is.
  task automatic open_pick_case(int v, bit by_flush);
    int granted0;
    int returned0;
    int cells;
    set_rates(0, 0, 0, 100, 100);
    granted0  = granted[v];
    returned0 = returned[v];
    direct_queue.push_back('{cycle + 2, DIRECT_ENQ, v, 20 * PAYLOAD_MAX - SEG_HDR_BYTES});
    direct_queue.push_back('{cycle + 4, DIRECT_GRANT, v, 8});
    direct_queue.push_back('{cycle + 6, DIRECT_GRANT, v, 8});
    direct_queue.push_back('{cycle + 8, DIRECT_GRANT, v, 8});
    wait_cycles(40);
    wait_eligible(v);
    cells = allow[v];
    start_job(v, cells, cells * PAYLOAD_MAX - 100);
    block_pick_voq[v] = 1'b1;
    wait_cycles(20);

    if (by_flush) begin
      block_pick_class[class_of_voq(v)]  = 1'b1;
      block_enq_class[class_of_voq(v)]   = 1'b1;
      block_grant_class[class_of_voq(v)] = 1'b1;
      @(posedge clk);
      flush_valid   <= 1'b1;
      flush.classes <= CLASSES'(1) << class_of_voq(v);
      @(posedge clk);
      while (!flush_ready) @(posedge clk);
      flush_valid <= 1'b0;
      while (!flush_done) @(posedge clk);
      for (int u = 0; u < VOQS; u++) begin
        if (class_of_voq(u) == class_of_voq(v)) begin
          backlog[u] = 0;
          flushed[u] = 1'b1;
          if (granted[u] != 0) touch(u);
        end
      end
    end else begin
      csr.age_limit = 20'd2048;
    end

    // Long enough for a fence that lifts after two walk visits
    wait_cycles(4 * LAP);
    if (returned[v] != returned0) begin
      fail($sformatf("VOQ %0d returned %0d cells while its pick of %0d cells was open", v,
                     returned[v] - returned0, cells));
    end
    direct_queue.push_back('{cycle + 2, DIRECT_REPORT, v, 0});
    if (by_flush) begin
      settle(2 * LAP);
    end else begin
      // The rest ages again after the report
      set_rates(0, 0, 0, 100, 100);
      wait_cycles(4 * LAP);
      csr.age_limit = '0;
    end
    if (ledger(v) != 0 || returned[v] - returned0 != granted[v] - granted0 - cells) begin
      fail($sformatf("VOQ %0d granted %0d, sent %0d, returned %0d", v, granted[v] - granted0,
                     cells, returned[v] - returned0));
    end
    block_pick_voq[v] = 1'b0;
    block_pick_class[class_of_voq(v)]  = 1'b0;
    block_enq_class[class_of_voq(v)]   = 1'b0;
    block_grant_class[class_of_voq(v)] = 1'b0;
    $display("open pick through %s: VOQ %0d granted %0d, sent %0d, returned %0d",
             by_flush ? "a flush" : "aging", v, granted[v] - granted0, cells,
             returned[v] - returned0);
  endtask

  task automatic test_open_pick();
    open_pick_case('h0a06, 1'b1);
    checkpoint("open pick through a flush", 1'b1, 1'b0);
    open_pick_case('h1203, 1'b0);
    checkpoint("open pick through aging", 1'b1, 1'b0);
  endtask

  // Aging: credited VOQs that the picker leaves alone give their balance back
  task automatic test_aging();
    int held [$];
    int ret0;
    csr.age_limit = 20'd2048;
    run_random("before aging", 256, 3000, 50, 60, 60, 90, 90);
    for (int i = 0; i < 40; i++) begin
      int v;
      v = voq_set[i];
      block_pick_voq[v] = 1'b1;
      held.push_back(v);
    end
    wait_cycles(3000);
    // The egress grants a slow flow again once its credit has come back, so the held VOQs get no
    // more grants while their last balance ages out
    foreach (held[i]) block_grant_voq[held[i]] = 1'b1;
    set_rates(0, 0, 100, 100, 100);
    settle(4 * LAP);
    foreach (held[i]) begin
      int v;
      v = held[i];
      if (ledger(v) != 0) fail($sformatf("aged VOQ %0d still holds %0d cells", v, ledger(v)));
    end
    csr.age_limit = '0;
    foreach (held[i]) begin
      block_pick_voq[held[i]]  = 1'b0;
      block_grant_voq[held[i]] = 1'b0;
    end
    checkpoint("aging", 1'b1, 1'b0);
  endtask

  // Periodic vectors under traffic, then a quiet pass checked exactly
  task automatic test_refresh();
    longint vectors0;
    longint lost0;
    longint repeats0;
    csr.refresh_period = 16'd3000;
    vectors0 = vectors_total;
    lost0 = returns_lost;
    repeats0 = repeats_seen;
    lose_return_percent = 10;
    run_random("refresh", 512, 20000, 60, 60, 60, 80, 80);
    lose_return_percent = 0;
    $display("refresh: %0d returns lost, %0d repeats, %0d VOQs past the 511-cell reach of the total after a loss",
             returns_lost - lost0, repeats_seen - repeats0, ambiguous_losses);
    if (vectors_total - vectors0 < 4096) fail("periodic vectors did not cover the table");
    if (returns_lost == lost0) fail("no return was lost in the refresh case");
    csr.refresh_period = '0;
    checkpoint("refresh", 1'b0, 1'b1);
  endtask

  // Absent nodes never become reachable and get nothing. A node that falls unreachable for a while gets
  // a vector when it comes back, which corrects the statuses it missed.
  task automatic test_unreachable_nodes();
    longint vectors0;
    longint discarded0;
    longint back;
    int     node;
    int     dropped0;
    for (int n = 40; n < NODES; n++) begin
      absent[n]           = 1'b1;
      reach_vec[n]        = 1'b0;
      block_enq_node[n]   = 1'b1;
      block_grant_node[n] = 1'b1;
      block_pick_node[n]  = 1'b1;
    end
    csr.refresh_period = 16'd2000;
    vectors0 = vectors_total;
    unreachable_messages = 0;
    dropped0 = counter_value(COUNTER_UNREACHED_MSG);
    discarded0 = returns_discarded;
    run_random("absent nodes", 1024, 12000, 60, 60, 60, 80, 80);
    $display("absent nodes: %0d vector messages to the 40 reachable nodes", vectors_total - vectors0);
    if (vectors_total - vectors0 < 40 * 64) fail("refresh vectors did not reach the reachable nodes");
    // Node 7 falls unreachable while its grants still arrive, then comes back
    node = 7;
    for (int i = 0; i < 128; i++) voq_set.push_back(node * 128 + i);
    wait_cycles(2000);
    reach_vec[node]      = 1'b0;
    block_enq_node[node]  = 1'b1;
    block_pick_node[node] = 1'b1;
    wait_cycles(4000);
    set_rates(0, 0, 100, 100, 100);
    wait_cycles(2000);
    vectors0 = vectors_total;
    back = cycle;
    reach_vec[node] = 1'b1;
    block_enq_node[node]  = 1'b0;
    block_pick_node[node] = 1'b0;
    while (vectors_total - vectors0 < 64) begin
      @(posedge clk);
      if (cycle > back + 4000) fail("no vector for a node that became reachable");
    end
    $display("unreachable nodes: vector to the returning node after %0d cycles, %0d messages after a reach bit fell, %0d discarded, %0d of them returns",
             cycle - back, unreachable_messages, counter_value(COUNTER_UNREACHED_MSG) - dropped0,
             returns_discarded - discarded0);
    if (returns_discarded == discarded0) fail("no return was discarded in the unreachable case");
    if (unreachable_messages > 2) fail($sformatf("%0d messages reached an unreachable node", unreachable_messages));
    csr.refresh_period = '0;
    checkpoint("unreachable nodes", 1'b1, 1'b0);
    for (int n = 40; n < NODES; n++) begin
      absent[n]           = 1'b0;
      reach_vec[n]        = 1'b1;
      block_enq_node[n]   = 1'b0;
      block_grant_node[n] = 1'b0;
      block_pick_node[n]  = 1'b0;
    end
    settle(2 * LAP);
  endtask

  // A reachable node that becomes known gets a vector, because statuses sent before we knew its
  // incarnation were dropped there. A node known while unreachable gets nothing until it is reachable.
  task automatic test_first_contact();
    int     node;
    longint count0;
    longint other0;
    longint start;
    node = 23;
    peer_known[node] = 1'b0;
    peer_known[node+1] = 1'b0;
    reach_vec[node+1] = 1'b0;
    block_enq_node[node+1] = 1'b1;
    block_grant_node[node+1] = 1'b1;
    block_pick_node[node+1] = 1'b1;
    voq_set.delete();
    for (int i = 0; i < 128; i++) voq_set.push_back(node * 128 + i);
    run_random("before first contact", 128, 3000, 60, 0, 60, 100, 100);
    set_rates(0, 0, 100, 100, 100);
    settle(200);
    count0 = vectors_to[node];
    other0 = vectors_to[node+1];
    wait_cycles(LAP);
    if (vectors_to[node] != count0) fail("vector to a node not yet known");
    start = cycle;
    peer_known[node] = 1'b1;
    peer_known[node+1] = 1'b1;
    while (vectors_to[node] - count0 < 64) begin
      @(posedge clk);
      if (cycle > start + 4000) begin
        fail($sformatf("%0d vector messages after first contact", vectors_to[node] - count0));
      end
    end
    $display("first contact: vector to the new peer after %0d cycles", cycle - start);
    settle(200);
    if (vectors_to[node] - count0 != 64) fail("more than one vector at first contact");
    if (vectors_to[node+1] != other0) fail("vector to an unreachable node at first contact");
    reach_vec[node+1] = 1'b1;
    block_enq_node[node+1] = 1'b0;
    block_grant_node[node+1] = 1'b0;
    block_pick_node[node+1] = 1'b0;
    checkpoint("first contact", 1'b1, 1'b0);
  endtask

  // Two grants every cycle, a share of them for one VOQ or one bank in the same cycle
  task automatic test_grant_lanes();
    longint start;
    longint taken0;
    real    rate;
    voq_set.delete();
    set_rates(0, 0, 0, 100, 100);
    start = cycle;
    // Deep backlogs everywhere, so grants are used and come back as few returns
    for (int i = 0; i < 2 * VOQS; i++) begin
      direct_queue.push_back('{start + 2 + longint'(i), DIRECT_ENQ, i % VOQS, 16000});
    end
    wait_cycles(2 * VOQS + 50);
    for (int v = 0; v < VOQS; v++) voq_set.push_back(v);
    same_lane_percent = 40;
    set_rates(0, 100, 100, 100, 100);
    wait_cycles(1000);
    start  = cycle;
    taken0 = grants_taken;
    wait_cycles(GRANT_LANE_CYCLES);
    rate = real'(grants_taken - taken0) / real'(cycle - start);
    $display("grant lanes: %0.3f grants applied per cycle over %0d cycles, offered two", rate,
             cycle - start);
    if (rate < 1.95) fail($sformatf("only %0.3f grants applied per cycle", rate));
    checkpoint("grant lanes", 1'b1, 1'b0);
    voq_set.delete();
  endtask

  // Bursts of two grants a cycle, as a control cell of grants brings them, beside enqueues and job
  // reports. The eight banks serve several times this demand, so the grant lanes must never wait.
  task automatic test_grant_intake();
    longint waits0;
    longint taken0;
    longint start;
    voq_set.delete();
    for (int v = 0; v < VOQS; v += 2) voq_set.push_back(v);
    same_lane_percent = 0;
    set_rates(70, 0, 70, 100, 100);
    wait_cycles(3000);
    waits0 = grant_waits;
    taken0 = grants_taken;
    start  = cycle;
    for (int burst = 0; burst < 100; burst++) begin
      grant_rate = 100;
      wait_cycles(30);
      grant_rate = 0;
      wait_cycles(170);
    end
    $display("grant intake: %0d grants in bursts over %0d cycles, lanes waited %0d lane-cycles",
             grants_taken - taken0, cycle - start, grant_waits - waits0);
    if (grant_waits != waits0) begin
      fail($sformatf("grant lanes waited %0d lane-cycles at %0.2f grants per cycle",
                     grant_waits - waits0, real'(grants_taken - taken0) / real'(cycle - start)));
    end
    settle(2000);
    checkpoint("grant intake", 1'b1, 1'b0);
    voq_set.delete();
  endtask

  // Statuses of one-packet jobs beside a vector pass that never ends offer two messages per cycle
  task automatic test_message_lanes();
    longint start;
    longint msg0;
    longint status0;
    longint vector0;
    real    rate;
    voq_set.delete();
    set_rates(0, 0, 0, 100, 100);
    settle(200);
    small_mode         = 1'b1;
    small_grant_delay  = SMALL_GRANT_DELAY;
    job_min            = 2;
    job_max            = 6;
    job_cells_max      = 1;
    status_delay_max   = 0;
    status_delay_sum   = 0;
    status_delay_count = 0;
    csr.refresh_period = 16'(LAP / 4);
    set_rates(100, 0, 100, 100, 100);
    wait_cycles(SMALL_WARMUP);
    start   = cycle;
    msg0    = msg_events;
    status0 = status_seen;
    vector0 = vectors_total;
    wait_cycles(MESSAGE_LANE_CYCLES);
    rate = real'(msg_events - msg0) / real'(cycle - start);
    set_rates(0, 0, 100, 100, 100);
    while (grant_due_cycle.size() != 0) @(posedge clk);
    small_mode = 1'b0;
    csr.refresh_period = '0;
    $display("message lanes: %0.3f messages per cycle (%0d statuses, %0d vector messages in %0d cycles), status delay max %0d",
             rate, status_seen - status0, vectors_total - vector0, cycle - start, status_delay_max);
    if (rate < 1.9) fail($sformatf("only %0.3f messages per cycle on the two lanes", rate));
    if (status_delay_max > STATUS_BOUND) fail("status delay past the bound beside vectors");
    job_cells_max = 255;
    job_max       = 40;
    checkpoint("message lanes", 1'b1, 1'b0);
  endtask

  // A return lost on the way is repaired by the repeat that goes with the next vector
  task automatic test_lost_return();
    int     v;
    longint repaired0;
    longint start;
    v = 'h0c35;
    voq_set.delete();
    set_rates(0, 0, 0, 100, 100);
    settle(200);
    // Five cells granted to an empty VOQ come straight back
    lose_return_voq = v;
    direct_queue.push_back('{cycle + 2, DIRECT_GRANT, v, 5});
    wait_cycles(300);
    if (lose_return_voq != -1) fail("the grant to an empty VOQ was not returned");
    if (egress_total[v] == source_total[v] || !repeat_owed[v]) fail("lost return left no repeat owed");
    repaired0 = repeat_cells_repaired;
    start = cycle;
    @(posedge clk);
    link_down_event <= 1'b1;
    @(posedge clk);
    link_down_event <= 1'b0;
    while (repeat_owed[v]) begin
      @(posedge clk);
      if (cycle > start + 3 * LAP) fail("no repeat with the vector");
    end
    wait_cycles(20);
    $display("lost return: repeat with total %0d repaired %0d cells after %0d cycles",
             source_total[v], repeat_cells_repaired - repaired0, cycle - start);
    if (egress_total[v] != source_total[v] || repeat_cells_repaired - repaired0 != 5) begin
      fail("repeat did not repair the lost return");
    end
    checkpoint("lost return", 1'b1, 1'b0);
  endtask

  // Every VOQ turns on at once
  task automatic test_all_on();
    longint start;
    voq_set.delete();
    set_rates(0, 0, 0, 100, 100);
    start = cycle;
    for (int v = 0; v < VOQS; v++) begin
      direct_queue.push_back('{start + 2 + longint'(v), DIRECT_ENQ, v, 100 + (v % 7) * 300});
    end
    wait_cycles(VOQS + 50);
    cover_all_voqs_on : cover (backlog.sum() with (int'(item > 0)) == VOQS);
    for (int v = 0; v < VOQS; v++) voq_set.push_back(v);
    set_rates(0, 100, 100, 100, 100);
    ledger_cap = 40;
    wait_cycles(VOQS * 2);
    ledger_cap = 1000;
    checkpoint("all VOQs on", 1'b1, 1'b1);
  endtask

  // Reset in mid-traffic, with an enqueue in the first cycle dropped_after it
  task automatic test_reset();
    run_random("before reset", 1024, 4000, 80, 80, 80, 80, 80);
    // The ingress sends nothing during the init walk, except one enqueue right after reset
    set_rates(0, 0, 0, 100, 100);
    apply_reset(3);
    cycle = cycle;
    @(posedge clk);
    direct_queue.push_back('{cycle + 1, DIRECT_ENQ, 4321, 200});
    wait_init();
    run_random("after reset", 512, 6000, 60, 60, 60, 80, 80);
    checkpoint("reset", 1'b1, 1'b1);
  endtask

  // With four classes, grants for the upper four are dropped and counted
  task automatic test_four_classes();
    int dropped0;
    csr.classes8 = 1'b0;
    dropped0 = counter_value(COUNTER_GRANT_DROPPED);
    direct_queue.push_back('{cycle + 2, DIRECT_GRANT, 'h0a06, 5});
    direct_queue.push_back('{cycle + 4, DIRECT_GRANT, 'h0b02, 5});
    flushed['h0a06] = 1'b1;
    wait_cycles(10);
    flushed['h0a06] = 1'b0;
    csr.classes8 = 1'b1;
    if (counter_value(COUNTER_GRANT_DROPPED) - dropped0 != 1)
      fail("inactive class grant not dropped");
    checkpoint("four classes", 1'b1, 1'b0);
  endtask

  task automatic test_table();
    logic        error;
    logic [63:0] data;
    int          value;
    table_read(TABLE_ING_COUNTERS, COUNTER_BASE + COUNTERS, error, data);
    if (!error) fail("counter index beyond the table answered without error");
    table_read(TABLE_VOQ_STATE, 'h2003, error, data);
    if (error || data != 0) fail("multicast queue state is not zero");
    read_counter(COUNTER_GRANT_CELLS, value);
    if (value != counter_value(COUNTER_GRANT_CELLS)) fail("counter read differs");
    @(posedge clk);
    tbl_req_valid    <= 1'b1;
    tbl_req.table_id <= TABLE_VOQ_STATE;
    tbl_req.index    <= 16'd0;
    tbl_req.write    <= 1'b1;
    @(posedge clk);
    tbl_req_valid <= 1'b0;
    @(posedge clk);
    if (!tbl_rsp_valid || !tbl_rsp.error) fail("table write answered without error");
    bad_grant_rate = 100;
    direct_queue.push_back('{cycle + 2, DIRECT_GRANT, 77, 2});
    wait_cycles(10);
    bad_grant_rate = 0;
    if (counter_value(COUNTER_GRANT_UNKNOWN) == 0) fail("malformed grant not counted");
  endtask

  // Handshake rules at the testbench side
  for (genvar l = 0; l < MSG_LANES; l++) begin : g_lane_rules
    tb_grant_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid[l] && !grant_ready[l] |=> grant_valid[l] && $stable(
        grant[l]
    ));
    tb_msg_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      msg_out_valid[l] && !msg_out_ready[l] |=> msg_out_valid[l] && $stable(
        msg_out[l]
    ));
  end
  tb_flush_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_valid && !flush_ready |=> flush_valid && $stable(
      flush
  ));
  tb_elig_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    elig_valid && !elig_ready |=> elig_valid && $stable(
      elig
  ));
  tb_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> grant_ready == '0 && !elig_valid && msg_out_valid == '0);

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    debug = $test$plusargs("trace");
    check_restart_grants = $test$plusargs("restart_grants");
    if (!$value$plusargs("debug_voq=%d", debug_voq)) debug_voq = -1;
    void'($urandom(seed));
    cycle           = 0;
    errors          = 0;
    queue_peak      = 0;
    bad_grant_rate  = 0;
    same_lane_percent = 30;
    grants_taken    = 0;
    grant_waits     = 0;
    lose_return_voq = -1;
    lose_return_percent = 0;
    returns_lost    = 0;
    repeats_seen    = 0;
    repeat_cells_repaired = 0;
    returns_discarded = 0;
    ambiguous_losses = 0;
    for (int n = 0; n < NODES; n++) node_returns[n] = 0;
    tbl_req_valid   = 1'b0;
    tbl_req         = '0;
    flush_valid     = 1'b0;
    flush           = '0;
    restart         = '0;
    enq             = '0;
    job_report      = '0;
    release_voq     = '0;
    releases        = 0;
    grant           = '0;
    collect_vectors = 1'b0;
    small_mode      = 1'b0;
    offers          = 0;
    link_down_event = 1'b0;
    reach_vec       = '1;
    peer_known      = '1;
    for (int n = 0; n < NODES; n++) vectors_to[n] = 0;
    restart_valid   = 1'b0;
    base_csr();
    clear_blocks();
    model_reset();
    for (int n = 0; n < NODES; n++) absent[n] = 1'b0;
    unreachable_messages = 0;
    enq_min       = 60;
    enq_max       = 2000;
    job_min       = 2;
    job_max       = 40;
    job_cells_max = 255;
    backlog_cap   = 100000;
    ledger_cap    = 1000;
    set_rates(0, 0, 0, 100, 100);
    #0.1;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    wait_init();

    // Grants toward other peers during a restart, alone
    if (check_restart_grants) begin
      test_restart(5);
      $display("PASS");
      $finish;
    end

    test_header_bytes();
    test_same_row();
    test_normal_reports();
    run_random("random", 512, 30000, 50, 60, 60, 70, 70);
    checkpoint("random", 1'b1, 1'b1);
    run_random("heavy backpressure", 512, 20000, 50, 60, 60, 25, 25);
    checkpoint("heavy backpressure", 1'b1, 1'b0);
    test_full_rate();
    test_small_packets();
    test_message_lanes();
    test_lost_return();
    test_restart(5);
    test_restart_in_vector_pass(9);
    test_flush(8'b1010_0010);
    test_open_pick();
    test_aging();
    test_refresh();
    test_unreachable_nodes();
    test_first_contact();
    test_all_on();
    test_grant_lanes();
    test_grant_intake();
    test_reset();
    test_four_classes();
    test_table();
    test_buffers_held();

    $display(
        "events: %0d enqueues, %0d reports, %0d grants, %0d eligs (%0d settles, %0d ignored, %0d releases), %0d messages (%0d status, %0d vectors, %0d cells returned)",
        enq_events, report_events, grant_events, elig_events, settles, ignored_eligs, releases,
        msg_events,
        status_seen, vectors_total, return_cells_seen);
    $display("PASS");
    $finish;
  end

endmodule
