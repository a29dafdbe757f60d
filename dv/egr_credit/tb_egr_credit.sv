// Unit testbench of bcf_egr_credit: source VOQs, lossy control and data paths, reassembly and port
// transmitters around the DUT, checked against the credit rules of the specification
module tb_egr_credit;

  // Model arithmetic mixes int and longint freely
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  import bcf_pkg::*;

  localparam bcf_cfg_t CFG = BCF_CFG_FULL;
  localparam int FLOWS = CFG.flows;
  localparam int SOURCES = FLOWS / (PORTS * CLASSES);
  localparam int RING = 65536;
  localparam int RELEASE_DELAY = 8;
  localparam int WINDOW = 200;
  localparam int RESERVE = PKT_MAX_CELLS;
  localparam longint MAX_CYCLES = 3_000_000;
  localparam int EGR_GRANTS = 'h200;
  localparam int EGR_LOST = 'h201;
  localparam int EGR_BACKSTOP = 'h202;
  localparam int EGR_EXCESS = 'h204;
  localparam int EGR_RESYNC = 'h206;
  localparam int EGR_STALE = 'h207;
  localparam int EGR_COUNTERS = 8;
  localparam int SNAPSHOT = 'h8000;
  localparam int CELL_CHARGE_UNITS = (PAYLOAD_MAX << 16) / BEAT_BYTES;
  // bcf_ctl receive: control cells of up to 60 messages, lane queues of 8 plus an output register,
  // and the age at which a message is dropped
  localparam int CELL_MESSAGES = 60;
  localparam int GATHER_WAIT = 64;
  localparam int LANE_SLOTS = MSG_LANES * (8 + 1);
  localparam int LANE_AGE = 32;
  // The DUT applies a message within this many cycles of taking it
  localparam int APPLY_LIMIT = 64;
  // Grants that the DUT may still hold for a peer at its restart: its grant queue and the picks
  // on their way to it
  localparam int RESTART_UNSEEN = 16;

  typedef enum int {
    UP_STATUS,
    UP_VECTOR,
    UP_RETURN
  } up_kind_e;

  typedef struct {
    int flow;
    int cells;
    int gen;
  } grant_flight_t;

  typedef struct {
    int          node;
    logic [31:0] msg;
    up_kind_e    kind;
    int flow;
    int          cells;
    int          gen;
    longint      sent;
  } up_t;

  typedef struct {
    int flow;
    int seq;
    int gen;
  } cell_t;

  typedef struct {
    int flow;
    bit open;
  } packet_t;

  typedef struct {
    longint t;
    int     status;
    int     backlog;
    bit     known;
  } seen_t;

  typedef struct {
    bcf_table_e table_id;
    int         index;
    bit         write;
  } table_t;

  // A source VOQ toward the DUT, what the DUT should know of it, and its reassembly
  class flow_c;
    int id;
    int src;
    int port;
    int tc;

    int pkts[$];
    int head_sent;
    int balance;
    int received;
    int reported;
    int reported_u;
    int accepted;
    int grants;
    int slow_grants;
    int to_make;
    int queue_limit;
    int sizes[$];
    int size_at;
    int size_lo;
    int size_hi;
    int lose[$];
    int lose_grants;
    int data_extra;
    int extra_from;
    int late_cells;
    longint first_grant;
    longint closed_at;
    longint last_active;
    int ret_total;
    int dut_ret;
    bit ret_repeat;
    int lose_returns;
    int ret_delays[$];
    int ret_unapplied;
    int ret_written;
    int ret_dead;
    bit ret_unknown;
    longint excess;
    longint stale;
    int stale_recent;
    longint stale_at;
    longint stale_doubt;
    int grant_delays[$];

    longint issued;
    longint consumed;
    longint returned;
    longint lost;
    longint dlost;
    longint ep_issued;
    longint ep_consumed;
    longint ep_returned;
    longint ep_lost;
    bit restarted;
    int dut_status;
    int dut_backlog;
    bit dut_known;
    bit covered;
    bit cover_unsure;
    bit maybe_unknown;
    bit omit_off;
    bit pair_return;
    seen_t seen[$];
    longint last_grant;
    longint grant_flight;
    longint data_flight;

    int seq_sent;
    int seq_release;
    int cell_size[int];
    int cell_idx[int];
    longint cell_arrival[int];
    bit cell_lost[int];
    bit open;
    int open_cells;
    longint open_since;
    int made;
    int delivered;
    longint req_since;

    function new(int flow);
      id = flow;
      src = flow / (PORTS * CLASSES);
      port = (flow / CLASSES) % PORTS;
      tc = flow % CLASSES;
      req_since = -1;
      last_grant = -1;
      first_grant = -1;
      closed_at = -1;
      extra_from = 1;
    endfunction
  endclass

  // Clock, reset and DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  bcf_csr_t                       csr;
  logic                           tbl_req_valid;
  bcf_tbl_req_t                   tbl_req;
  logic                           tbl_rsp_valid;
  bcf_tbl_rsp_t                   tbl_rsp;
  logic           [IRQ_COUNT-1:0] irq_event;
  logic           [MSG_LANES-1:0] credit_msg_valid;
  logic           [MSG_LANES-1:0] credit_msg_ready;
  bcf_msg_t       [MSG_LANES-1:0] credit_msg;
  logic                           consume_valid;
  bcf_consume_t                   consume;
  logic                           free_valid;
  bcf_cell_free_t                 free;
  logic                           pkt_event_valid;
  bcf_pkt_event_t                 pkt_event;
  logic                           restart_valid;
  bcf_restart_t                   restart;
  logic                           grant_msg_valid;
  logic                           grant_msg_ready;
  bcf_msg_t                       grant_msg;
  logic           [    FLOWS-1:0] flow_waiting;
  logic                           init_done;

  bcf_egr_credit #(
      .CFG(CFG)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr             (csr),
      .tbl_req_valid   (tbl_req_valid),
      .tbl_req         (tbl_req),
      .tbl_rsp_valid   (tbl_rsp_valid),
      .tbl_rsp         (tbl_rsp),
      .irq_event       (irq_event),
      .credit_msg_valid(credit_msg_valid),
      .credit_msg_ready(credit_msg_ready),
      .credit_msg      (credit_msg),
      .consume_valid   (consume_valid),
      .consume         (consume),
      .free_valid      (free_valid),
      .free            (free),
      .pkt_event_valid (pkt_event_valid),
      .pkt_event       (pkt_event),
      .restart_valid   (restart_valid),
      .restart         (restart),
      .grant_msg_valid (grant_msg_valid),
      .grant_msg_ready (grant_msg_ready),
      .grant_msg       (grant_msg),
      .flow_waiting    (flow_waiting),
      .init_done       (init_done)
  );

  longint cycle = 0;
  string  test_name = "start";
  string  only;
  bit     quick;
  longint max_cycles = MAX_CYCLES;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic void fail(string why);
    $display("FAIL %s, cycle %0d: %s", test_name, cycle, why);
    $fatal(1, "FAIL %s", why);
  endfunction

  // Test knobs
  int            credit_cells;
  int            slow_threshold;
  int            ctl_min;
  int            ctl_max;
  int            data_min;
  int            data_max;
  int            grant_loss_pm;
  int            status_loss_pm;
  int            return_loss_pm;
  longint        expect_resyncs;
  longint        msg_taken;
  longint        two_taken;
  int            ready_pm;
  int            refresh;
  int            tx_gap           [PORTS];
  int            max_open_allowed;
  // Longest run of cycles that the intake may hold a waiting message after a restart notice
  int            stall_limit;

  // Model state
  flow_c         flows            [int];
  int            active           [    $];
  int            node_gen         [NODES];
  longint        node_restart     [NODES];
  grant_flight_t grant_ring       [ RING] [$];
  up_t           up_ring          [ RING] [$];
  cell_t         data_ring        [ RING] [$];
  up_t           up_fifo          [    $];
  cell_t         arrive_fifo      [    $];
  packet_t       packet_fifo      [    $];
  int            free_fifo        [    $];
  int            used             [PORTS];
  longint        live             [PORTS];
  longint        returning        [PORTS];
  longint        applied_at       [    $];
  int            applied_port     [    $];
  int            applied_cells    [    $];
  int            to_free          [PORTS];
  longint        tx_next          [PORTS];
  table_t        table_queue      [    $];
  bcf_tbl_rsp_t  table_answers    [    $];
  bit            table_busy;
  int            send_at;
  int            make_at;
  int            up_delays        [    $];
  int            restart_request;
  longint        notice_cycle     [NODES];
  bit            heard_since      [NODES];
  bit            traffic_on;

  // Messages in control cells, walked two a cycle into the lanes, when lane_cells is set
  bit            lane_cells;
  up_t           gather           [    $];
  up_t           cell_fifo        [    $];
  int            cell_sizes       [    $];
  int            walk_left;
  longint        walk_taken;
  longint        up_taken         [    $];
  longint        lane_age_max;
  longint        report_pairs;

  // Statistics of one test
  longint        last_grant_any;
  longint        msg_stalls;
  longint        msg_offered;
  longint        stall_run;
  longint        stall_run_max;
  longint        restarts_seen;
  longint        max_up;
  longint        grants_seen;
  longint        grant_cells;
  longint        lost_cells;
  longint        lost_events_irq;
  longint        peak_live;
  longint        max_open;
  longint        max_wait;
  longint        waits;
  longint        extra_seen;
  longint        cut_seen;
  int            size_counts      [int];

  function automatic int backlog_of(flow_c fl);
    int b;
    b = -fl.head_sent;
    foreach (fl.pkts[i]) b += fl.pkts[i];
    return b;
  endfunction

  function automatic bit delayed_loss(int per_mille);
    return $urandom_range(999) < per_mille;
  endfunction

  function automatic void send_up(up_t m, bit may_lose);
    int delay;
    if (may_lose && delayed_loss(status_loss_pm)) begin
      return;
    end
    delay = up_delays.size() > 0 ? up_delays.pop_front() : $urandom_range(ctl_max, ctl_min);
    up_ring[(cycle+delay)%RING].push_back(m);
  endfunction

  function automatic logic [31:0] status_word(flow_c fl, int status, int u);
    bcf_msg_status_t m;
    m          = '0;
    m.kind     = MSG_STATUS;
    m.port     = PORT_W'(fl.port);
    m.tc       = CLASS_W'(fl.tc);
    m.status   = bcf_status_e'(status);
    m.received = GCOUNT_W'(fl.received);
    m.backlog  = BACKLOG_W'(u > 511 ? 511 : u);
    return m;
  endfunction

  // A repeat of the flow's latest return goes just ahead of its status, so that the two reach the
  // DUT together and are taken on the two lanes in one cycle
  function automatic void send_pair(flow_c fl, up_t m);
    bcf_msg_return_t r;
    int              slot;
    r       = '0;
    r.kind  = MSG_RETURN;
    r.port  = PORT_W'(fl.port);
    r.tc    = CLASS_W'(fl.tc);
    r.total = RETURN_TOTAL_W'(fl.ret_total);
    slot    = int'((cycle + $urandom_range(ctl_max, ctl_min)) % RING);
    up_ring[slot].push_back('{fl.src, r, UP_RETURN, fl.id, 0, node_gen[fl.src], cycle});
    up_ring[slot].push_back(m);
  endfunction

  // Source rules: status on a change, on every change of u while slow, and once a normal VOQ has
  // accepted grants that cover the backlog it last reported. An empty VOQ gives its balance back.
  function automatic void source_update(flow_c fl);
    int  b;
    int  u;
    int  status;
    int  cells;
    up_t m;
    b = backlog_of(fl);
    if (b == 0 && fl.balance > 0) begin
      live[fl.port] -= fl.balance;
      cells = fl.balance;
      fl.balance = 0;
      while (cells > 0) begin
        bcf_msg_return_t r;
        r       = '0;
        r.kind  = MSG_RETURN;
        r.port  = PORT_W'(fl.port);
        r.tc    = CLASS_W'(fl.tc);
        r.cells = RETURN_W'(cells > 511 ? 511 : cells);
        fl.ret_total = (fl.ret_total + int'(r.cells)) % 1024;
        fl.ret_repeat = 1'b1;
        r.total = RETURN_TOTAL_W'(fl.ret_total);
        m       = '{fl.src, r, UP_RETURN, fl.id, int'(r.cells), node_gen[fl.src], cycle};
        returning[fl.port] += int'(r.cells);
        fl.ret_unapplied += int'(r.cells);
        if (fl.lose_returns > 0 || delayed_loss(return_loss_pm)) begin
          if (fl.lose_returns > 0) fl.lose_returns--;
        end else if (fl.ret_delays.size() > 0) begin
          up_ring[(cycle+fl.ret_delays.pop_front())%RING].push_back(m);
        end else begin
          send_up(m, 1'b0);
        end
        cells -= int'(r.cells);
      end
    end
    u = b > fl.balance ? b - fl.balance : 0;
    status = u == 0 ? 0 : u < slow_threshold ? 1 : 2;
    if (status != fl.reported || status == 1 && u != fl.reported_u
        || status == 2 && fl.accepted >= (fl.reported_u > 511 ? 511 : fl.reported_u)) begin
      bit omit;
      // A slow VOQ that a grant turned off may leave the off message out
      omit = fl.omit_off && status == 0 && fl.reported == 1;
      fl.reported = status;
      fl.reported_u = u;
      fl.accepted = 0;
      m = '{fl.src, status_word(fl, status, u), UP_STATUS, fl.id, 0, node_gen[fl.src], cycle};
      if (!omit && fl.pair_return) begin
        send_pair(fl, m);
      end else if (!omit) begin
        send_up(m, 1'b1);
      end
    end
  endfunction

  function automatic flow_c add_flow(int src, int port, int tc, int packets, int queue_limit);
    flow_c fl;
    int    f;
    f = src * PORTS * CLASSES + port * CLASSES + tc;
    if (flows.exists(f)) begin
      fl = flows[f];
    end else begin
      fl = new(f);
      flows[f] = fl;
      active.push_back(f);
    end
    fl.to_make = packets;
    fl.queue_limit = queue_limit;
    fl.size_lo = 1;
    fl.size_hi = 1;
    return fl;
  endfunction

  function automatic void vectors_for(int node);
    for (int index = 0; index < 64; index++) begin
      bcf_msg_vector_t v;
      int              even;
      v = '0;
      v.vector = 1'b1;
      v.index = 6'(index);
      even = node * PORTS * CLASSES + 2 * index;
      if (flows.exists(even)) begin
        v.even.status   = bcf_status_e'(flows[even].reported);
        v.even.received = GCOUNT_W'(flows[even].received);
      end
      if (flows.exists(even + 1)) begin
        v.odd.status   = bcf_status_e'(flows[even+1].reported);
        v.odd.received = GCOUNT_W'(flows[even+1].received);
      end
      send_up('{node, v, UP_VECTOR, even, 0, node_gen[node], cycle}, 1'b1);
    end
    // The latest return of every VOQ that returned credit since the last vector is repeated
    for (int f = node * PORTS * CLASSES; f < (node + 1) * PORTS * CLASSES; f++) begin
      if (flows.exists(f) && flows[f].ret_repeat) begin
        bcf_msg_return_t r;
        r       = '0;
        r.kind  = MSG_RETURN;
        r.port  = PORT_W'(flows[f].port);
        r.tc    = CLASS_W'(flows[f].tc);
        r.total = RETURN_TOTAL_W'(flows[f].ret_total);
        flows[f].ret_repeat = 1'b0;
        send_up('{node, r, UP_RETURN, f, 0, node_gen[node], cycle}, 1'b0);
      end
    end
  endfunction

  // What the DUT holds for a flow, by the status rules, and when requests start for the bound
  function automatic longint out_upper(flow_c fl);
    return fl.ep_issued - fl.ep_consumed - fl.ep_returned;
  endfunction

  function automatic longint out_lower(flow_c fl);
    return fl.ep_issued - fl.ep_consumed - fl.ep_returned - fl.ep_lost - fl.dlost - fl.ret_written
        - fl.ret_dead;
  endfunction

  function automatic void note_request(flow_c fl);
    if (fl.req_since < 0 && fl.dut_status == 1 && out_upper(fl) == 0) begin
      fl.req_since = cycle;
    end
  endfunction

  // A slow flow whose grant equals its backlog (1 when known only from a vector) is covered, and
  // the DUT turns it off once nothing is outstanding
  function automatic void uncover(flow_c fl);
    if (fl.covered && out_upper(fl) == 0) begin
      fl.covered = 1'b0;
      fl.dut_status = 0;
      fl.dut_backlog = 0;
      fl.dut_known = 1'b1;
      fl.req_since = -1;
      fl.seen.push_back('{cycle, 0, 0, 1'b1});
    end
  endfunction

  function automatic void seen_status(flow_c fl, int status, int backlog, bit vector);
    // A covered flow whose lost grants the DUT may already have written off may be off there, and
    // then a vector that reports it slow leaves its backlog unknown
    if (vector && (fl.covered || fl.cover_unsure) && out_lower(fl) <= 0) begin
      fl.maybe_unknown = 1'b1;
    end else if (!vector) begin
      fl.maybe_unknown = 1'b0;
    end
    fl.covered = 1'b0;
    fl.cover_unsure = 1'b0;
    if (vector) begin
      if (status != fl.dut_status) begin
        fl.dut_known = 1'b0;
      end
      fl.dut_status = status;
    end else begin
      fl.dut_status  = status;
      fl.dut_backlog = status == 0 ? 0 : backlog;
      fl.dut_known   = 1'b1;
    end
    fl.seen.push_back('{cycle, fl.dut_status, fl.dut_backlog, fl.dut_known});
    while (fl.seen.size() > 2 && fl.seen[1].t < cycle - 4 * WINDOW) begin
      void'(fl.seen.pop_front());
    end
    if (fl.dut_status != 1) begin
      fl.req_since = -1;
    end
    note_request(fl);
  endfunction

  // A grant that draws on the port reserve is cut to what the open packet still needs. The DUT
  // also counts picks on their way and returns not yet applied, hence the slack.
  function automatic bit in_reserve(int port);
    longint lost;
    lost = 0;
    foreach (active[i]) begin
      if (flows[active[i]].port == port) lost += flows[active[i]].lost + flows[active[i]].dlost;
    end
    return longint'(used[port]) + live[port] + returning[port] + lost + RESERVE + 48 + 12 * credit_cells
        > longint'(csr.port_share[port]);
  endfunction

  function automatic int expected_size(seen_t s);
    if (s.status == 2) return credit_cells;
    if (!s.known || s.backlog == 0) return 1;
    return s.backlog < credit_cells ? s.backlog : credit_cells;
  endfunction

  // A message taken by the DUT from the head of the queue or the one behind it
  function automatic void on_accept(int at);
    up_t m;
    m = up_fifo[at];
    up_fifo.delete(at);
    msg_taken++;
    heard_since[m.node] = 1'b1;
    if (lane_cells) begin
      longint age;
      age = cycle - up_taken[at];
      up_taken.delete(at);
      if (age > lane_age_max) lane_age_max = age;
      if (age >= LANE_AGE) begin
        fail($sformatf("a message waited %0d cycles after its cell was taken, past the lane age (%0d of %0d cycles stalled)",
                       age, msg_stalls, msg_offered));
      end
    end
    // Lost-grant detection relies on reports being no later than this
    if (cycle - m.sent + ctl_max + 64 > longint'(csr.control_bound)) begin
      fail($sformatf(
           "a report took %0d cycles, the test overloads the control path (%0d queued, %0d of %0d stalled)",
           cycle - m.sent,
           up_fifo.size(),
           msg_stalls,
           msg_offered
           ));
    end
    if (m.kind == UP_RETURN) begin
      flow_c           fl;
      bcf_msg_return_t r;
      int              d;
      int              over;
      fl = flows[m.flow];
      r = m.msg;
      // New credit when the total is ahead by 1 to 511, a repeat when equal, stale otherwise.
      // Cells the backstop already wrote off come back as excess.
      d = (int'(r.total) - fl.dut_ret + 1024) % 1024;
      // A stale return that a later return of its flow meets in the DUT's event queue is combined
      // with it, and then it is not counted
      if (fl.stale_recent > 0 && cycle - fl.stale_at <= APPLY_LIMIT) begin
        fl.stale_doubt += fl.stale_recent;
      end
      fl.stale_recent = 0;
      // After a backstop write-off the next return takes only its own cells and sets the count
      if (fl.ret_unknown) begin
        fl.ret_unknown = 1'b0;
        fl.ret_dead += fl.ret_written;
        fl.ret_written = 0;
        d = int'(r.cells);
        fl.dut_ret = int'(r.total);
        fl.ret_unapplied -= d;
        fl.returned += d;
        fl.ep_returned += d;
        applied_at.push_back(cycle);
        applied_port.push_back(fl.port);
        applied_cells.push_back(d);
        uncover(fl);
        note_request(fl);
      end else if (d >= 512) begin
        fl.stale++;
        fl.stale_recent++;
        fl.stale_at = cycle;
      end else if (d > 0) begin
        fl.dut_ret = int'(r.total);
        over = d < fl.ret_written ? d : fl.ret_written;
        fl.ret_written -= over;
        fl.excess += over;
        fl.ret_unapplied -= d;
        fl.returned += d - over;
        fl.ep_returned += d - over;
        applied_at.push_back(cycle);
        applied_port.push_back(fl.port);
        applied_cells.push_back(d);
        uncover(fl);
        note_request(fl);
      end
    end else if (m.kind == UP_STATUS) begin
      bcf_msg_status_t s;
      s = m.msg;
      seen_status(flows[m.flow], int'(s.status), int'(s.backlog), 1'b0);
    end else begin
      bcf_msg_vector_t v;
      v = m.msg;
      if (flows.exists(m.flow)) begin
        seen_status(flows[m.flow], int'(v.even.status), 0, 1'b1);
      end
      if (flows.exists(m.flow + 1)) begin
        seen_status(flows[m.flow+1], int'(v.odd.status), 0, 1'b1);
      end
    end
  endfunction

  // A grant message from the DUT: format, size by status, limits, and the slow-flow timeout
  function automatic void on_grant(bcf_msg_t m);
    bcf_msg_grant_t g;
    flow_c          fl;
    int             f;
    int             n;
    bit             size_ok;
    bit             could_be_normal;
    longint         lower;
    g = m.msg;
    f = int'(m.node) * PORTS * CLASSES + int'(g.port) * CLASSES + int'(g.tc);
    n = int'(g.cells_m1) + 1;
    grants_seen++;
    last_grant_any = cycle;
    grant_cells += n;
    size_counts[n] = size_counts.exists(n) ? size_counts[n] + 1 : 1;
    if (g.vector || g.kind != MSG_GRANT || g.rsvd != '0) fail("malformed grant");
    if (!flows.exists(f)) fail($sformatf("grant to flow %0d that never reported", f));
    fl = flows[f];
    fl.issued += n;
    fl.grants++;
    if (fl.dut_status == 1) fl.slow_grants++;

    // bcf_ctl drops only the grant offered in the notice cycle, so a later grant to the peer
    // before the DUT has taken any message of its new incarnation was made for the old one
    if (cycle > notice_cycle[fl.src] && !heard_since[fl.src]) begin
      fail($sformatf("grant of %0d cells to flow %0d left %0d cycles after its source's restart notice",
                     n, f, cycle - notice_cycle[fl.src]));
    end

    // Grants still on their way out when the source restarted went to the old incarnation
    if (cycle < node_restart[fl.src] + ctl_min) begin
      return;
    end
    fl.ep_issued += n;

    size_ok = 1'b0;
    could_be_normal = 1'b0;
    for (int i = fl.seen.size() - 1; i >= 0; i--) begin
      if (fl.seen[i].status != 0 && expected_size(fl.seen[i]) == n) size_ok = 1'b1;
      if (fl.seen[i].status != 0 && n < expected_size(fl.seen[i]) && in_reserve(fl.port)) begin
        size_ok = 1'b1;
        cut_seen++;
      end
      if (fl.seen[i].status == 2) could_be_normal = 1'b1;
      if (fl.seen[i].t < cycle - WINDOW) break;
    end
    if (fl.maybe_unknown && fl.dut_status == 1 && n == 1) size_ok = 1'b1;
    if (!size_ok) begin
      foreach (fl.seen[i]) begin
        $display("  seen at %0d: status %0d backlog %0d known %0d", fl.seen[i].t,
                 fl.seen[i].status, fl.seen[i].backlog, fl.seen[i].known);
      end
      fail($sformatf(
           "flow %0d granted %0d cells, status %0d backlog %0d known %0d",
           f,
           n,
           fl.dut_status,
           fl.dut_backlog,
           fl.dut_known
           ));
    end

    lower = out_lower(fl) - n;
    if (could_be_normal && n == credit_cells && lower + n > longint'(csr.flow_limit)) begin
      fail($sformatf("flow %0d over FLOW_LIMIT: at least %0d outstanding", f, lower + n));
    end
    if (!could_be_normal && lower > 0) begin
      extra_seen++;
      if (fl.last_grant >= 0 && cycle - fl.last_grant < longint'(csr.reorder_timeout) - WINDOW) begin
        fail($sformatf(
             "slow flow %0d granted again after %0d cycles with %0d outstanding",
             f,
             cycle - fl.last_grant,
             lower
             ));
      end
    end
    fl.last_grant = cycle;
    fl.last_active = cycle;
    if (fl.first_grant < 0) fl.first_grant = cycle;
    // A status taken in the last few cycles may reach the row of a flow that was already slow
    // after this grant, and then it clears the cover. Either order can happen, so then the cover
    // is only possible.
    fl.cover_unsure = 1'b0;
    if (fl.dut_status == 1 && n == (fl.dut_known && fl.dut_backlog > 0 ? fl.dut_backlog : 1)) begin
      if (fl.seen.size() > 1 && fl.seen[fl.seen.size()-1].t > cycle - 40
          && fl.seen[fl.seen.size()-2].status == 1) begin
        fl.cover_unsure = 1'b1;
      end else begin
        fl.covered = 1'b1;
      end
    end

    if (fl.req_since >= 0) begin
      longint wait_cycles;
      wait_cycles = cycle - fl.req_since;
      waits++;
      if (wait_cycles > max_wait) max_wait = wait_cycles;
      fl.req_since = -1;
    end

    if (fl.lose_grants > 0 || delayed_loss(grant_loss_pm)) begin
      if (fl.lose_grants > 0) fl.lose_grants--;
      fl.lost += n;
      fl.ep_lost += n;
      lost_cells += n;
    end else begin
      grant_flight_t flight;
      flight = '{f, n, node_gen[fl.src]};
      fl.grant_flight += n;
      live[fl.port] += n;
      grant_ring[(cycle+(fl.grant_delays.size() > 0 ? fl.grant_delays.pop_front() :
          $urandom_range(ctl_max, ctl_min)))%RING].push_back(flight);
    end
  endfunction

  // Reassembly: in-order release, open and close events, complete packets to the transmitter
  function automatic void complete(flow_c fl, int cells);
    to_free[fl.port] += cells;
    fl.delivered++;
  endfunction

  function automatic void release_cells(flow_c fl);
    int s;
    int size;
    int idx;
    forever begin
      s = fl.seq_release;
      if (s >= fl.seq_sent) break;
      if (fl.cell_lost.exists(s)) begin
        if (!fl.cell_arrival.exists(s + 1)) break;
        if (cycle < fl.cell_arrival[s+1] + longint'(csr.reorder_timeout)) break;
        fl.cell_lost.delete(s);
        fl.cell_size.delete(s);
        fl.cell_idx.delete(s);
        fl.seq_release++;
        continue;
      end
      if (!fl.cell_arrival.exists(s) || cycle < fl.cell_arrival[s] + RELEASE_DELAY) break;
      size = fl.cell_size[s];
      idx  = fl.cell_idx[s];
      if (size == 1) begin
        complete(fl, 1);
      end else if (idx == 0) begin
        packet_fifo.push_back('{fl.id, 1'b1});
        fl.open = 1'b1;
        fl.open_cells = 1;
        fl.open_since = cycle;
      end else if (idx < size - 1) begin
        fl.open_cells++;
      end else begin
        packet_fifo.push_back('{fl.id, 1'b0});
        fl.open = 1'b0;
        fl.open_cells = 0;
        fl.closed_at = cycle;
        if (cycle - fl.open_since > max_open) max_open = cycle - fl.open_since;
        complete(fl, size);
      end
      fl.cell_size.delete(s);
      fl.cell_idx.delete(s);
      fl.cell_arrival.delete(s);
      fl.seq_release++;
    end
    if (fl.open && cycle - fl.open_since > max_open_allowed) begin
      fail($sformatf("flow %0d holds an open packet for %0d cycles", fl.id, cycle - fl.open_since));
    end
  endfunction

  // One cycle of the world around the DUT
  function automatic void step();
    int slot;
    slot = int'(cycle % RING);

    foreach (grant_ring[slot][i]) begin
      grant_flight_t g;
      flow_c         fl;
      g  = grant_ring[slot][i];
      fl = flows[g.flow];
      if (g.gen == node_gen[fl.src]) begin
        fl.grant_flight -= g.cells;
        fl.balance += g.cells;
        fl.accepted += g.cells;
        fl.received = (fl.received + g.cells) % 1024;
        source_update(fl);
      end
    end
    grant_ring[slot].delete();

    foreach (up_ring[slot][i]) begin
      if (up_ring[slot][i].gen == node_gen[up_ring[slot][i].node]) begin
        if (lane_cells) begin
          gather.push_back(up_ring[slot][i]);
        end else begin
          up_fifo.push_back(up_ring[slot][i]);
        end
      end else if (up_ring[slot][i].kind == UP_RETURN) begin
        returning[flows[up_ring[slot][i].flow].port] -= up_ring[slot][i].cells;
      end
    end
    up_ring[slot].delete();

    foreach (data_ring[slot][i]) begin
      cell_t c;
      c = data_ring[slot][i];
      if (c.gen == node_gen[flows[c.flow].src]) begin
        arrive_fifo.push_back(c);
      end
    end
    data_ring[slot].delete();

    if (traffic_on) begin
      // One packet a cycle reaches the sources, flows in turn
      for (int k = 0; k < active.size(); k++) begin
        flow_c fl;
        fl = flows[active[(make_at+k)%active.size()]];
        if (fl.to_make > 0 && fl.pkts.size() < fl.queue_limit) begin
          int size;
          if (fl.sizes.size() > 0) begin
            size = fl.sizes[fl.size_at%fl.sizes.size()];
            fl.size_at++;
          end else begin
            size = $urandom_range(fl.size_hi, fl.size_lo);
          end
          fl.pkts.push_back(size);
          fl.to_make--;
          fl.made++;
          source_update(fl);
          make_at = (make_at + k + 1) % active.size();
          break;
        end
      end

      // One data cell a cycle leaves the sources, flows in turn
      for (int k = 0; k < active.size(); k++) begin
        flow_c fl;
        int    seq;
        fl = flows[active[(send_at+k)%active.size()]];
        if (fl.balance > 0 && fl.pkts.size() > 0) begin
          seq = fl.seq_sent++;
          fl.cell_size[seq] = fl.pkts[0];
          fl.cell_idx[seq] = fl.head_sent;
          fl.head_sent++;
          if (fl.head_sent == fl.pkts[0]) begin
            void'(fl.pkts.pop_front());
            fl.head_sent = 0;
          end
          fl.balance--;
          if (fl.lose.size() > 0 && fl.lose[0] == seq) begin
            void'(fl.lose.pop_front());
            fl.cell_lost[seq] = 1'b1;
            fl.dlost++;
            live[fl.port]--;
          end else begin
            cell_t  sent_cell;
            longint due;
            sent_cell = '{fl.id, seq, node_gen[fl.src]};
            due = cycle + $urandom_range(data_max, data_min) +
                (seq >= fl.extra_from ? fl.data_extra : 0);
            if (due - cycle >= RING) fail("data delay beyond the model's ring");
            fl.data_flight++;
            data_ring[due%RING].push_back(sent_cell);
          end
          source_update(fl);
          send_at = (send_at + k + 1) % active.size();
          break;
        end
      end
    end

    // Each source sends its vectors at its own point of the refresh period
    if (refresh > 0) begin
      bit sent[NODES];
      foreach (active[i]) begin
        int node;
        node = flows[active[i]].src;
        if (!sent[node] && cycle % refresh == node * (refresh / NODES)) begin
          sent[node] = 1'b1;
          vectors_for(node);
        end
      end
    end

    // Control cells: 60 messages, or what has gathered every GATHER_WAIT cycles. A cell is taken
    // once the walk of the previous one is done, and its messages enter the lanes two a cycle.
    if (lane_cells) begin
      while (gather.size() >= CELL_MESSAGES || gather.size() > 0 && cycle % GATHER_WAIT == 0) begin
        int n;
        n = gather.size() < CELL_MESSAGES ? gather.size() : CELL_MESSAGES;
        for (int i = 0; i < n; i++) cell_fifo.push_back(gather.pop_front());
        cell_sizes.push_back(n);
      end
      if (walk_left == 0 && cell_sizes.size() > 0) begin
        walk_left  = cell_sizes.pop_front();
        walk_taken = cycle;
      end
      for (int k = 0; k < MSG_LANES && walk_left > 0; k++) begin
        if (up_fifo.size() >= LANE_SLOTS) fail("a message found both lanes full");
        up_fifo.push_back(cell_fifo.pop_front());
        up_taken.push_back(walk_taken);
        walk_left--;
      end
    end

    // A return counts as on its way until the DUT has surely applied it
    while (applied_at.size() > 0 && applied_at[0] < cycle - 40) begin
      void'(applied_at.pop_front());
      returning[applied_port.pop_front()] -= applied_cells.pop_front();
    end

    foreach (active[i]) begin
      release_cells(flows[active[i]]);
    end
    for (int p = 0; p < PORTS; p++) begin
      if (to_free[p] > 0 && cycle >= tx_next[p]) begin
        free_fifo.push_back(p);
        to_free[p]--;
        tx_next[p] = cycle + tx_gap[p];
      end
    end

    // Inputs for the coming edge
    credit_msg = '0;
    for (int l = 0; l < MSG_LANES; l++) begin
      credit_msg_valid[l] = rst_n && up_fifo.size() > l;
      if (up_fifo.size() > l) begin
        credit_msg[l].node = NODE_W'(up_fifo[l].node);
        credit_msg[l].msg  = up_fifo[l].msg;
      end
    end

    consume_valid = 1'b0;
    consume = '0;
    if (rst_n && init_done && arrive_fifo.size() > 0) begin
      cell_t c;
      flow_c fl;
      c = arrive_fifo.pop_front();
      fl = flows[c.flow];
      consume_valid = 1'b1;
      consume.flow.src = NODE_W'(fl.src);
      consume.flow.port = PORT_W'(fl.port);
      consume.flow.tc = CLASS_W'(fl.tc);
      consume.stored = 1'b1;
      fl.consumed++;
      fl.ep_consumed++;
      fl.data_flight--;
      used[fl.port]++;
      live[fl.port]--;
      fl.cell_arrival[c.seq] = cycle;
      fl.last_active = cycle;
      uncover(fl);
      note_request(fl);
    end

    pkt_event_valid = 1'b0;
    pkt_event = '0;
    if (rst_n && init_done && packet_fifo.size() > 0) begin
      packet_t e;
      flow_c   fl;
      e = packet_fifo.pop_front();
      fl = flows[e.flow];
      pkt_event_valid = 1'b1;
      pkt_event.flow.src = NODE_W'(fl.src);
      pkt_event.flow.port = PORT_W'(fl.port);
      pkt_event.flow.tc = CLASS_W'(fl.tc);
      pkt_event.open = e.open;
    end

    free_valid = 1'b0;
    free = '0;
    if (rst_n && init_done && free_fifo.size() > 0) begin
      int p;
      p = free_fifo.pop_front();
      free_valid = 1'b1;
      free.port = PORT_W'(p);
      free.slot = STORE_W'($urandom);
      used[p]--;
      if (used[p] < 0) fail("freed more cells than were stored");
    end

    restart_valid = 1'b0;
    restart = '0;
    if (restart_request >= 0) begin
      restart_valid = 1'b1;
      restart.node = NODE_W'(restart_request);
      restart_request = -1;
    end

    // bcf_ctl drops a grant toward the peer that it is offered in the notice cycle
    grant_msg_ready = rst_n && $urandom_range(999) < ready_pm
        || restart_valid && grant_msg_valid && grant_msg.node == restart.node;

    tbl_req_valid = 1'b0;
    tbl_req = '0;
    if (rst_n && !table_busy && table_queue.size() > 0) begin
      table_t t;
      t = table_queue.pop_front();
      tbl_req_valid = 1'b1;
      tbl_req.table_id = t.table_id;
      tbl_req.index = 16'(t.index);
      tbl_req.write = t.write;
      table_busy = 1'b1;
    end

    // The store never holds more than a port's share, nor the store more than its unicast part
    begin
      longint total;
      longint port_live;
      total = 0;
      port_live = 0;
      for (int p = 0; p < PORTS; p++) begin
        if (longint'(used[p]) + live[p] > longint'(csr.port_share[p])) begin
          fail($sformatf(
               "port %0d: %0d used and %0d live credit over a share of %0d",
               p,
               used[p],
               live[p],
               csr.port_share[p]
               ));
        end
        total += longint'(used[p]) + live[p];
        port_live += live[p];
      end
      if (total > longint'(CFG.store_cells) - longint'(csr.mcast_share)) begin
        fail($sformatf("store committed %0d cells", total));
      end
      if (port_live > peak_live) peak_live = port_live;
    end
  endfunction

  always @(negedge clk) begin
    step();
    if (cycle > max_cycles) fail("watchdog");
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (grant_msg_valid && grant_msg_ready) on_grant(grant_msg);
      // Lane 0 carries the older message, and the DUT takes lane 1 as the newer
      if (credit_msg_valid[1] && credit_msg_ready[1] && credit_msg_valid[0] && credit_msg_ready[0])
        two_taken++;
      if (credit_msg_valid[0] && credit_msg_ready[0] && credit_msg_valid[1] && credit_msg_ready[1]
          && up_fifo[0].kind == UP_RETURN && up_fifo[1].kind == UP_STATUS
          && up_fifo[0].flow == up_fifo[1].flow) begin
        report_pairs++;
      end
      if (credit_msg_valid[0] && credit_msg_ready[0]) begin
        on_accept(0);
        if (credit_msg_valid[1] && credit_msg_ready[1]) on_accept(0);
      end else if (credit_msg_valid[1] && credit_msg_ready[1]) begin
        on_accept(1);
      end
      if (credit_msg_valid[0] && !credit_msg_ready[0]) begin
        msg_stalls++;
        stall_run++;
      end else begin
        stall_run = 0;
      end
      if (stall_run > stall_run_max) stall_run_max = stall_run;
      if (stall_limit > 0 && stall_run > stall_limit) begin
        fail($sformatf("the intake held a waiting message for %0d cycles in a row, limit %0d",
                       stall_run, stall_limit));
      end
      if (restart_valid) begin
        notice_cycle[restart.node] = cycle;
        heard_since[restart.node] = 1'b0;
        restarts_seen++;
      end
      if (credit_msg_valid[0]) msg_offered++;
      if (up_fifo.size() > max_up) max_up = up_fifo.size();
      if (tbl_rsp_valid) begin
        table_answers.push_back(tbl_rsp);
        table_busy = 1'b0;
      end
      if (irq_event[IRQ_CREDIT_LOST]) lost_events_irq++;
      if (irq_event != '0 && irq_event != (IRQ_COUNT'(1) << IRQ_CREDIT_LOST)) begin
        fail("interrupt cause other than IRQ_CREDIT_LOST");
      end
    end else if (cycle > 1) begin
      if (grant_msg_valid || credit_msg_ready != '0 || tbl_rsp_valid || irq_event != '0) begin
        fail("output active in reset");
      end
    end
  end

  // Table access
  task automatic table_access(bcf_table_e id, int index, bit write, output logic error,
                              output logic [63:0] data);
    int waited;
    table_queue.push_back('{id, index, write});
    waited = 0;
    while (table_answers.size() == 0) begin
      @(negedge clk);
      waited++;
      if (waited > 40) fail($sformatf("no answer from table %0d index %0h", id, index));
    end
    {error, data} = table_answers.pop_front();
  endtask

  task automatic table_read(bcf_table_e id, int index, output logic [63:0] data);
    logic error;
    table_access(id, index, 1'b0, error, data);
    if (error) fail($sformatf("table %0d index %0h answered an error", id, index));
  endtask

  task automatic expect_error(bcf_table_e id, int index, bit write);
    logic        error;
    logic [63:0] data;
    table_access(id, index, write, error, data);
    if (!error || data != '0)
      fail($sformatf("table %0d index %0h write %0d took", id, index, write));
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Knobs, settings and a clean model
  function automatic void default_settings();
    csr = '0;
    csr.mode = MODE_FABRIC;
    csr.enable = 1'b1;
    csr.link_mask = '1;
    csr.classes8 = 1'b1;
    csr.credit = CREDIT_2K;
    csr.reorder_timeout = 16'd2048;
    csr.refresh_period = 16'd16384;
    csr.slow_threshold = 9'd16;
    csr.age_limit = 20'd65536;
    csr.writeoff_limit = 20'd524288;
    csr.control_bound = 16'd2048;
    csr.flow_limit = 10'd1023;
    csr.idle_limit = 20'd131072;
    for (int p = 0; p < PORTS; p++) begin
      csr.port_rate[p] = 16'hffff;
      csr.port_share[p] = 13'd2048;
      tx_gap[p] = 2;
    end
    for (int c = 0; c < CLASSES; c++) begin
      csr.class_weight[c] = 8'd1;
    end
    csr.mcast_share = 13'd1024;
    slow_threshold = 16;
    ctl_min = 120;
    ctl_max = 400;
    data_min = 30;
    data_max = 200;
    grant_loss_pm = 0;
    status_loss_pm = 0;
    return_loss_pm = 0;
    ready_pm = 1000;
    refresh = 4096;
    max_open_allowed = 60000;
    lane_cells = 1'b0;
    stall_limit = 0;
  endfunction

  function automatic void clear_model();
    foreach (flows[f]) flows[f] = null;
    flows.delete();
    active.delete();
    for (int i = 0; i < RING; i++) begin
      grant_ring[i].delete();
      up_ring[i].delete();
      data_ring[i].delete();
    end
    up_fifo.delete();
    gather.delete();
    cell_fifo.delete();
    cell_sizes.delete();
    up_taken.delete();
    walk_left = 0;
    lane_age_max = 0;
    report_pairs = 0;
    applied_at.delete();
    applied_port.delete();
    applied_cells.delete();
    arrive_fifo.delete();
    packet_fifo.delete();
    free_fifo.delete();
    for (int p = 0; p < PORTS; p++) begin
      used[p] = 0;
      live[p] = 0;
      returning[p] = 0;
      to_free[p] = 0;
      tx_next[p] = 0;
    end
    for (int n = 0; n < NODES; n++) begin
      node_gen[n]++;
      node_restart[n] = -100000;
      notice_cycle[n] = -100000;
      heard_since[n] = 1'b1;
    end
    send_at = 0;
    make_at = 0;
    up_delays.delete();
    restart_request = -1;
    grants_seen = 0;
    grant_cells = 0;
    lost_cells = 0;
    lost_events_irq = 0;
    peak_live = 0;
    max_open = 0;
    max_wait = 0;
    waits = 0;
    extra_seen = 0;
    cut_seen = 0;
    msg_stalls = 0;
    msg_offered = 0;
    stall_run = 0;
    stall_run_max = 0;
    restarts_seen = 0;
    msg_taken = 0;
    expect_resyncs = 0;
    two_taken = 0;
    max_up = 0;
    size_counts.delete();
  endfunction

  function automatic void sync_credit();
    case (csr.credit)
      CREDIT_1K: credit_cells = 4;
      CREDIT_4K: credit_cells = 16;
      default:   credit_cells = 8;
    endcase
  endfunction

  // A reset of the DUT: everything it held is gone, and the sources see a new incarnation
  task automatic pulse_reset(int low_cycles, bit check_first_access);
    logic        error;
    logic [63:0] data;
    @(negedge clk);
    rst_n = 1'b0;
    traffic_on = 1'b0;
    table_busy = 1'b0;
    table_queue.delete();
    table_answers.delete();
    wait_cycles(low_cycles);
    clear_model();
    rst_n = 1'b1;
    if (check_first_access) begin
      table_access(TABLE_PORT_CREDIT, 0, 1'b0, error, data);
      if (error || data != '0) fail("first table access after reset");
    end
    while (!init_done) begin
      if (credit_msg_ready != '0) fail("message taken before init");
      @(negedge clk);
    end
  endtask

  task automatic begin_test(string name);
    test_name = name;
    sync_credit();
    pulse_reset(4, 1'b1);
    traffic_on = 1'b1;
  endtask

  function automatic bit traffic_done();
    foreach (active[i]) begin
      flow_c fl;
      fl = flows[active[i]];
      if (fl.to_make > 0 || fl.pkts.size() > 0 || fl.balance > 0 || fl.grant_flight > 0
          || fl.data_flight > 0 || fl.seq_release < fl.seq_sent || fl.open) begin
        return 1'b0;
      end
    end
    if (up_fifo.size() > 0 || gather.size() > 0 || cell_sizes.size() > 0 || walk_left > 0
        || arrive_fifo.size() > 0 || packet_fifo.size() > 0
        || free_fifo.size() > 0 || grant_msg_valid) begin
      return 1'b0;
    end
    for (int p = 0; p < PORTS; p++) begin
      if (to_free[p] > 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic run_until_done(longint limit);
    longint start;
    start = cycle;
    while (!traffic_done()) begin
      wait_cycles(64);
      if (cycle - start > limit) begin
        foreach (active[i]) begin
          flow_c fl;
          fl = flows[active[i]];
          if (fl.pkts.size() > 0 || fl.balance > 0 || fl.seq_release < fl.seq_sent || fl.open) begin
            $display(
                "  flow %0d: %0d packets queued, balance %0d, status %0d, out %0d..%0d, open %0d",
                fl.id, fl.pkts.size(), fl.balance, fl.dut_status, out_lower(fl), out_upper(fl),
                fl.open);
          end
        end
        fail("traffic did not finish");
      end
    end
  endtask

  // Quiet: traffic done, statuses repaired by a vector, and no grant for a while
  task automatic settle(longint limit, int extra);
    longint start;
    start = cycle;
    run_until_done(limit);
    wait_cycles(extra + refresh + 2 * ctl_max);
    forever begin
      run_until_done(limit);
      if (cycle - last_grant_any > 1000) break;
      wait_cycles(256);
      if (cycle - start > limit + extra + 20 * refresh) fail("grants never stop");
    end
  endtask

  // End state: per-port counters from one snapshot, and every flow's row
  task automatic check_end(bit losses_written);
    logic   [63:0] data;
    logic          error;
    longint        value          [PORTS] [8];
    longint        expect_issued  [PORTS];
    longint        expect_consumed[PORTS];
    longint        expect_returned[PORTS];
    longint        expect_lost    [PORTS];
    longint        expect_late    [PORTS];
    bit            port_restarted [PORTS];
    longint        egr            [EGR_COUNTERS];
    longint        expect_excess;
    longint        late_total;
    longint        expect_stale;
    longint        stale_doubt;
    longint        unseen_cells;

    unseen_cells = 0;
    table_access(TABLE_PORT_CREDIT, 'hffff, 1'b1, error, data);
    if (error) fail("snapshot write refused");
    for (int p = 0; p < PORTS; p++) begin
      for (int k = 0; k < 8; k++) begin
        table_read(TABLE_PORT_CREDIT, SNAPSHOT + p * 8 + k, data);
        value[p][k] = longint'(data[31:0]);
      end
      expect_issued[p] = 0;
      expect_consumed[p] = 0;
      expect_returned[p] = 0;
      expect_lost[p] = 0;
      expect_late[p] = 0;
      port_restarted[p] = 1'b0;
    end
    for (int i = 0; i < EGR_COUNTERS; i++) begin
      table_read(TABLE_EGR_COUNTERS, EGR_GRANTS + i, data);
      egr[i] = longint'(data[31:0]);
    end
    expect_excess = 0;
    expect_stale = 0;
    stale_doubt = 0;

    foreach (active[i]) begin
      flow_c  fl;
      longint written;
      longint outstanding;
      fl = flows[active[i]];
      expect_issued[fl.port] += fl.issued;
      expect_consumed[fl.port] += fl.consumed;
      expect_returned[fl.port] += fl.returned;
      expect_lost[fl.port] += fl.lost + fl.dlost + fl.late_cells + fl.excess + fl.ret_written
          + fl.ret_dead;
      expect_excess += fl.excess;
      expect_stale += fl.stale;
      stale_doubt += fl.stale_doubt;
      expect_late[fl.port] += fl.late_cells;
      port_restarted[fl.port] |= fl.restarted;
      table_read(TABLE_FLOW_STATE, fl.id, data);
      outstanding = longint'(data[31:22]);
      written = fl.ep_issued - fl.ep_consumed - fl.ep_returned - outstanding;
      if (written < 0 || written > fl.ep_lost + fl.dlost + fl.excess + fl.ret_written + fl.ret_dead) begin
        fail($sformatf(
             "flow %0d wrote off %0d cells with %0d lost", fl.id, written, fl.ep_lost + fl.dlost));
      end
      if (losses_written && outstanding != 0) begin
        fail($sformatf("flow %0d still has %0d cells outstanding", fl.id, outstanding));
      end
      // Only the lost-grant rule takes cells off the grant count, the backstop does not
      if ((fl.ep_issued - longint'(data[21:12])) % 1024 > written) begin
        fail($sformatf(
             "flow %0d grant count %0d, issued %0d, written off %0d",
             fl.id,
             data[21:12],
             fl.ep_issued,
             written
             ));
      end
      if (int'(data[1:0]) != fl.dut_status) begin
        fail($sformatf("flow %0d status %0d, last reported %0d", fl.id, data[1:0], fl.dut_status));
      end
      if (data[32]) fail($sformatf("flow %0d left open", fl.id));
      if (flow_waiting[fl.id] != (outstanding != 0 || data[1:0] == 2'd0)) begin
        fail($sformatf("flow %0d waiting flag %0d", fl.id, flow_waiting[fl.id]));
      end
      if (fl.delivered != fl.made && !fl.restarted && fl.dlost == 0) begin
        fail($sformatf("flow %0d delivered %0d of %0d packets", fl.id, fl.delivered, fl.made));
      end
    end

    for (int p = 0; p < PORTS; p++) begin
      if (value[p][0] != (value[p][1] + value[p][2] + value[p][3] + value[p][4]) % (64'd1 << 32)) begin
        fail($sformatf("port %0d snapshot breaks conservation", p));
      end
      // Grants that the DUT still held for a restarted peer are issued and written off unseen
      if (value[p][0] < expect_issued[p] || !port_restarted[p] && value[p][0] != expect_issued[p]) begin
        fail($sformatf("port %0d issued %0d, grants carried %0d", p, value[p][0], expect_issued[p]
             ));
      end
      unseen_cells += value[p][0] - expect_issued[p];
      if (value[p][1] + value[p][5] != expect_consumed[p]) begin
        fail($sformatf(
             "port %0d consumed %0d and late %0d, cells %0d",
             p,
             value[p][1],
             value[p][5],
             expect_consumed[p]
             ));
      end
      if (value[p][5] != expect_late[p]) begin
        fail($sformatf(
             "port %0d counted %0d late cells, expected %0d", p, value[p][5], expect_late[p]));
      end
      if (value[p][2] != expect_returned[p]) begin
        fail($sformatf("port %0d returned %0d of %0d", p, value[p][2], expect_returned[p]));
      end
      if (losses_written && !port_restarted[p]
          && value[p][3] != expect_lost[p]) begin
        fail($sformatf("port %0d wrote off %0d, lost %0d", p, value[p][3], expect_lost[p]));
      end
      if (value[p][3] > expect_lost[p] && !port_restarted[p]) begin
        fail($sformatf("port %0d wrote off %0d, only %0d lost", p, value[p][3], expect_lost[p]));
      end
      if (value[p][6] != longint'(used[p])) begin
        fail($sformatf("port %0d used %0d, model %0d", p, value[p][6], used[p]));
      end
      if (losses_written && value[p][4] != 0) begin
        fail($sformatf("port %0d outstanding %0d", p, value[p][4]));
      end
      if (losses_written && value[p][7] != RESERVE) begin
        fail($sformatf("port %0d reserve %0d", p, value[p][7]));
      end
    end
    if (egr[0] < grants_seen || egr[0] - grants_seen > restarts_seen * RESTART_UNSEEN
        || unseen_cells > restarts_seen * RESTART_UNSEEN * 16) begin
      fail($sformatf("EGR grants %0d, seen %0d, %0d cells unseen after %0d restarts", egr[0],
                     grants_seen, unseen_cells, restarts_seen));
    end
    if (egr[4] != expect_excess) fail($sformatf("EGR excess returns %0d, expected %0d", egr[4],
                                                expect_excess));
    if (egr[7] > expect_stale || egr[7] + stale_doubt < expect_stale) begin
      fail($sformatf("EGR stale returns %0d, expected %0d with %0d perhaps combined", egr[7],
                     expect_stale, stale_doubt));
    end
    if (egr[6] != expect_resyncs) fail($sformatf("EGR resynchronizations %0d, expected %0d", egr[6],
                                                 expect_resyncs));
    if (lost_cells > 0 && losses_written && egr[1] + egr[2] == 0) fail("lost grants not counted");
    late_total = 0;
    for (int p = 0; p < PORTS; p++) late_total += expect_late[p];
    if (egr[1] + egr[2] + expect_excess + late_total > 0 && lost_events_irq == 0) begin
      fail("no IRQ_CREDIT_LOST");
    end
    $display("  %-8s messages offered %0d cycles, stalled %0d, %0d taken, %0d cycles with two, deepest queue %0d",
             test_name, msg_offered, msg_stalls, msg_taken, two_taken, max_up);
    $display(
        "  %-8s %7d cycles, %6d grants, %7d cells, lost %0d/%0d events, backstop %0d, extra %0d",
        test_name, cycle, grants_seen, grant_cells, lost_cells, egr[1], egr[2], egr[3]);
  endtask

  // Directed: sizes by status, vector rules, table errors
  task automatic test_basic();
    flow_c fl[4];
    default_settings();
    csr.credit = CREDIT_4K;
    begin_test("basic");
    fl[0] = add_flow(1, 0, 0, 3, 3);
    fl[0].sizes = '{20};
    fl[1] = add_flow(1, 0, 1, 4, 1);
    fl[1].sizes = '{3};
    fl[2] = add_flow(2, 5, 7, 4, 1);
    fl[2].sizes = '{1};
    fl[3] = add_flow(SOURCES - 1, 15, 3, 6, 6);
    fl[3].size_lo = 1;
    fl[3].size_hi = 12;
    settle(200000, 2000);
    check_end(1'b1);

    expect_error(TABLE_EGR_COUNTERS, 'h200 + EGR_COUNTERS, 1'b0);
    expect_error(TABLE_EGR_COUNTERS, 'h200, 1'b1);
    expect_error(TABLE_PORT_CREDIT, 'h80, 1'b0);
    expect_error(TABLE_PORT_CREDIT, 'h10, 1'b1);
    expect_error(TABLE_FLOW_STATE, 3, 1'b1);
    if (FLOWS < 65536) expect_error(TABLE_FLOW_STATE, FLOWS, 1'b0);
    foreach (size_counts[n]) $display("  basic: %0d grants of %0d cells", size_counts[n], n);
    if (!size_counts.exists(16) || !size_counts.exists(3) || !size_counts.exists(1)) begin
      fail("expected 16, 3 and 1-cell grants");
    end
  endtask

  // DR-10: one-packet VOQs get grants of their backlog, and reservations stay small
  task automatic test_dr10();
    default_settings();
    begin_test("DR-10");
    for (int s = 0; s < 16; s++) begin
      for (int p = 0; p < 8; p++) begin
        flow_c fl;
        fl = add_flow(s, p, s % CLASSES, 12, 1);
        fl.sizes = '{1};
      end
    end
    settle(400000, 1000);
    check_end(1'b1);
    foreach (size_counts[n]) begin
      if (n != 1) fail($sformatf("one-packet VOQs got %0d-cell grants", n));
    end
    if (peak_live > 2 * 128) fail($sformatf("peak reservation %0d cells for 128 flows", peak_live));
    $display("  DR-10: 128 one-packet VOQs, every grant 1 cell, peak live credit %0d cells",
             peak_live);
  endtask

  // DR-1: 16 flows of 9,216-byte packets on one slow port with a 512-cell share and 1 KB credit
  task automatic test_dr1();
    default_settings();
    csr.credit = CREDIT_1K;
    csr.port_share[3] = 13'd512;
    csr.port_rate[3] = 16'd14222;
    tx_gap[3] = 9;
    max_open_allowed = 40000;
    begin_test("DR-1");
    for (int s = 0; s < 16; s++) begin
      flow_c fl;
      fl = add_flow(s, 3, 0, 5, 5);
      fl.sizes = '{39};
    end
    settle(600000, 1000);
    check_end(1'b1);
    $display(
        "  DR-1: 80 packets of 39 cells delivered, longest open packet %0d cycles, %0d cut grants",
        max_open, cut_seen);
  endtask

  // SR-2: a 236-byte packet ahead of a 9,216-byte one, 4 KB credit, 512-cell share
  task automatic test_sr2();
    default_settings();
    csr.credit = CREDIT_4K;
    csr.port_share[6] = 13'd512;
    tx_gap[6] = 6;
    max_open_allowed = 40000;
    begin_test("SR-2");
    for (int s = 0; s < 24; s++) begin
      flow_c fl;
      fl = add_flow(s, 6, s % 2, 6, 6);
      fl.sizes = '{1, 39};
    end
    settle(600000, 1000);
    check_end(1'b1);
    $display("  SR-2: 144 packets on a 512-cell share, longest open packet %0d cycles", max_open);
  endtask

  // SR-3: a lost data cell of a slow flow, recovered by the extra grant and later the backstop
  task automatic test_sr3();
    flow_c         fl;
    longint        lost_at;
    logic   [63:0] data;
    default_settings();
    csr.reorder_timeout = 16'd1500;
    csr.writeoff_limit = 20'd20000;
    // An in-order control path, so that only the lost cell holds the flow back
    ctl_min = 200;
    ctl_max = 200;
    begin_test("SR-3");
    fl = add_flow(2, 9, 2, 12, 1);
    fl.sizes = '{1};
    fl.lose = '{5};
    for (int s = 0; s < 3; s++) begin
      flow_c other;
      other = add_flow(s == 2 ? 3 : s, 9, 2, 12, 1);
      other.sizes = '{1};
    end
    while (fl.seq_sent <= 5) wait_cycles(1);
    lost_at = fl.last_grant;
    while (fl.last_grant == lost_at) begin
      wait_cycles(1);
      if (cycle - lost_at > longint'(csr.reorder_timeout) + 1000) begin
        fail("slow flow not granted again within REORDER_TIMEOUT plus 1,000 cycles");
      end
    end
    $display("  SR-3: grant after the lost cell came %0d cycles after the one it replaced",
             fl.last_grant - lost_at);
    settle(400000, int'(csr.writeoff_limit) + 12000);
    check_end(1'b1);
    table_read(TABLE_EGR_COUNTERS, EGR_BACKSTOP, data);
    if (data[31:0] == '0) fail("the stuck cell was not written off by the backstop");
  endtask

  // SR-4: grants delayed and reordered within the control bound are never written off, lost
  // ones are
  task automatic test_sr4();
    default_settings();
    csr.control_bound = 16'd1536;
    ctl_min = 20;
    ctl_max = 450;
    refresh = 1500;
    ready_pm = 600;
    begin_test("SR-4");
    for (int s = 0; s < 8; s++) begin
      for (int c = 0; c < 4; c++) begin
        flow_c fl;
        fl = add_flow(s, 2 + s % 3, c, 40, 4);
        fl.size_lo = 1;
        fl.size_hi = 30;
      end
    end
    settle(600000, 4000);
    check_end(1'b1);
    if (lost_cells != 0) fail("no loss expected");
    grant_loss_pm = 30;
    test_name = "SR-4 lost";
    for (int s = 0; s < 8; s++) begin
      for (int c = 0; c < 4; c++) begin
        flow_c fl;
        fl = add_flow(s, 2 + s % 3, c, 40, 4);
      end
    end
    settle(900000, 3 * 1024 + 2 * 1500 + 2000);
    check_end(1'b1);
  endtask

  // A requesting flow gets a credit within a bound. First 32 slow flows on two ports that ask again
  // as soon as their cell has arrived, as many as the control path carries, then 16 slow flows of
  // one port and class whose grant bucket binds, so that they take turns.
  task automatic test_bound();
    int     latency_bound;
    int     turn_bound;
    int     sources;
    longint latency_wait;
    default_settings();
    ctl_min  = 40;
    ctl_max  = 40;
    data_min = 40;
    data_max = 40;
    begin_test("bound");
    sources = SOURCES < 8 ? SOURCES : 8;
    for (int s = 0; s < sources; s++) begin
      for (int p = 0; p < 16 / sources; p++) begin
        for (int c = 0; c < 2; c++) begin
          flow_c fl;
          fl = add_flow(s, p, c, 40, 1);
          fl.sizes = '{1};
        end
      end
    end
    settle(400000, 1000);
    check_end(1'b1);
    latency_wait = max_wait;
    // Pipeline latency, then every other flow of the group once, with the port and class turns
    latency_bound = 24 + 2 * (16 / sources) * 2 * sources;

    // One grant of one cell per 16 cycles on port 12
    test_name = "bound turns";
    max_wait = 0;
    waits = 0;
    csr.port_rate[12] = 16'(CELL_CHARGE_UNITS / 16);
    for (int s = 0; s < 16; s++) begin
      flow_c fl;
      fl = add_flow(s % SOURCES, 12, s / SOURCES, 40, 1);
      fl.sizes = '{1};
    end
    settle(600000, 1000);
    check_end(1'b1);
    turn_bound = latency_bound + 16 * 16 + 16 * 8;
    $display(
        "  bound: longest wait %0d cycles unpaced (bound %0d), %0d cycles for 16 flows taking turns (bound %0d)",
        latency_wait, latency_bound, max_wait, turn_bound);
    if (latency_wait > latency_bound || max_wait > turn_bound) begin
      fail("a requesting flow waited past the bound");
    end
  endtask

  // Class weights 1 and 3 share one port; a strict class takes everything while it asks
  task automatic test_classes();
    longint cells_by_class[CLASSES];
    logic [63:0] data;
    default_settings();
    csr.class_weight[1] = 8'd1;
    csr.class_weight[2] = 8'd3;
    csr.port_share[7] = 13'd6000;
    csr.port_rate[7] = 16'd20000;
    tx_gap[7] = 1;
    begin_test("classes");
    for (int s = 0; s < 4; s++) begin
      flow_c fl;
      fl = add_flow(s, 7, 1, 1000, 4);
      fl.sizes = '{30};
      fl = add_flow(s, 7, 2, 1000, 4);
      fl.sizes = '{30};
    end
    wait_cycles(10000);
    foreach (active[i]) cells_by_class[flows[active[i]].tc] -= flows[active[i]].issued;
    wait_cycles(30000);
    foreach (active[i]) cells_by_class[flows[active[i]].tc] += flows[active[i]].issued;
    $display("  classes: weight 1 got %0d cells, weight 3 got %0d", cells_by_class[1],
             cells_by_class[2]);
    if (cells_by_class[2] * 10 < 27 * cells_by_class[1] || cells_by_class[2] * 10 > 33 * cells_by_class[1]) begin
      fail("class weights not kept");
    end
    foreach (active[i]) flows[active[i]].to_make = 0;
    settle(400000, 1000);
    check_end(1'b1);
    table_read(TABLE_EGR_COUNTERS, EGR_GRANTS, data);
  endtask

  // A data cell held in the fabric until the backstop has written its credit off is late: counted
  // apart, stored, and freed like any other
  task automatic test_late_cell();
    flow_c fl;
    default_settings();
    csr.writeoff_limit = 20'd6000;
    begin_test("late cell");
    fl = add_flow(5, 13, 6, 1, 1);
    fl.sizes = '{1};
    fl.extra_from = 0;
    fl.data_extra = 30000;
    fl.late_cells = 1;
    settle(100000, 1000);
    check_end(1'b1);
  endtask

  // CM-1: a slow and then a normal status, both with received count 0. The normal one arrives after
  // the grant has reached the source and before the data cell, and finds nothing lost.
  task automatic test_cm1();
    flow_c        fl;
    logic  [63:0] data;
    default_settings();
    slow_threshold = 2;
    ctl_min = 20;
    ctl_max = 20;
    data_min = 400;
    data_max = 400;
    begin_test("CM-1");
    up_delays = '{20, 300};
    fl = add_flow(6, 4, 5, 2, 2);
    fl.sizes = '{1};
    settle(100000, 1000);
    check_end(1'b1);
    table_read(TABLE_EGR_COUNTERS, EGR_LOST, data);
    if (data[31:0] != '0) fail("a late status wrote off a grant that was only slow");
  endtask

  // A flow without an open packet waits while the share is committed to an open packet's need
  task automatic test_room();
    flow_c open_flow;
    flow_c fresh;
    default_settings();
    csr.credit = CREDIT_1K;
    csr.port_share[5] = 13'd176;
    begin_test("room");
    open_flow = add_flow(1, 5, 0, 1, 1);
    open_flow.sizes = '{39};
    open_flow.data_extra = 3000;
    while (!open_flow.open) wait_cycles(1);
    fresh = add_flow(2, 5, 1, 1, 1);
    fresh.sizes = '{39};
    settle(200000, 1000);
    check_end(1'b1);
    $display("  room: open packet closed at %0d, the fresh flow's first grant at %0d",
             open_flow.closed_at, fresh.first_grant);
    if (fresh.first_grant < open_flow.closed_at) fail("fresh flow granted into a committed share");
  endtask

  // A lost grant that the backstop writes off before the report that shows the loss arrives
  task automatic test_late_report();
    flow_c        fl;
    logic  [63:0] data;
    default_settings();
    csr.control_bound   = 16'd16000;
    csr.writeoff_limit  = 20'd6000;
    csr.reorder_timeout = 16'd1000;
    begin_test("late report");
    fl = add_flow(3, 11, 4, 4, 1);
    fl.sizes = '{3};
    fl.lose_grants = 1;
    settle(200000, 2 * 16000 + 2 * 4096);
    check_end(1'b1);
    table_read(TABLE_EGR_COUNTERS, EGR_LOST, data);
    if (data[31:0] != '0) fail("a loss already written off by the backstop was written off again");
  endtask

  // A one-cell VOQ that leaves out its off message: its grant covers the backlog it reported, and
  // the flow turns off once the cell is consumed, with no extra grant after the reorder timeout
  task automatic test_covered();
    flow_c        fl;
    logic  [63:0] data;
    default_settings();
    csr.reorder_timeout = 16'd1000;
    refresh = 0;
    begin_test("covered");
    fl = add_flow(5, 6, 3, 1, 1);
    fl.sizes = '{1};
    fl.omit_off = 1'b1;
    while (fl.delivered == 0) wait_cycles(16);
    wait_cycles(3 * int'(csr.reorder_timeout));
    table_read(TABLE_FLOW_STATE, fl.id, data);
    $display("  covered: %0d grant, flow status %0d after %0d cycles", fl.grants, data[1:0],
             3 * int'(csr.reorder_timeout));
    if (data[1:0] != 2'd0) fail("the covered flow did not turn off");
    if (fl.grants != 1) fail("the covered flow was granted again");
    settle(100000, 1000);
    check_end(1'b1);
  endtask

  // Isolation: 8 sources with deep VOQs oversubscribe a 100 Gb/s port while two other ports run
  // unpaced. The cells of each source that reach the egress in every 50,000-cycle window stay within
  // 3% of one eighth: of the port rate when the egress keeps up, and of what the port took in that
  // window when a slower egress holds the port at its share.
  task automatic isolation_run(string name, int gap, int share, bit held);
    localparam int SPAN = 50000;
    localparam int STEP = 1000;
    localparam int SAMPLES = 250;
    flow_c  hot         [8];
    longint count       [SAMPLES+1][8];
    longint given       [SAMPLES+1][8];
    real    rated;
    real    given_low;
    real    given_high;
    real    total_low;
    real    total_high;
    real    low;
    real    high;
    default_settings();
    csr.port_rate[3] = 16'd14222;
    csr.port_share[3] = 13'(share);
    tx_gap[3] = gap;
    max_open_allowed = 400000;
    begin_test(name);
    for (int s = 0; s < 8; s++) begin
      hot[s] = add_flow(s, 3, 2, 100000, 40);
      hot[s].size_lo = 1;
      hot[s].size_hi = 39;
    end
    for (int s = 8; s < 12; s++) begin
      flow_c other;
      other = add_flow(s, s % 2, 2, 100000, 12);
      other.size_lo = 1;
      other.size_hi = 39;
    end
    wait_cycles(30000);
    for (int i = 0; i <= SAMPLES; i++) begin
      for (int s = 0; s < 8; s++) begin
        count[i][s] = hot[s].consumed;
        given[i][s] = hot[s].issued;
      end
      if (i < SAMPLES) wait_cycles(STEP);
    end
    rated = real'(SPAN) * 14222.0 / 65536.0 * real'(BEAT_BYTES) / real'(PAYLOAD_MAX) / 8.0;
    low = 1.0e9;
    high = 0.0;
    given_low = 1.0e9;
    given_high = 0.0;
    total_low = 1.0e9;
    total_high = 0.0;
    for (int i = 0; i + SPAN / STEP <= SAMPLES; i++) begin
      real eighth;
      real total;
      total = 0.0;
      for (int s = 0; s < 8; s++) total += real'(count[i+SPAN/STEP][s] - count[i][s]);
      if (total < total_low) total_low = total;
      if (total > total_high) total_high = total;
      eighth = held ? total / 8.0 : rated;
      for (int s = 0; s < 8; s++) begin
        real share_of;
        share_of = real'(count[i+SPAN/STEP][s] - count[i][s]) / eighth;
        if (share_of < low) low = share_of;
        if (share_of > high) high = share_of;
        share_of = real'(given[i+SPAN/STEP][s] - given[i][s]) / eighth;
        if (share_of < given_low) given_low = share_of;
        if (share_of > given_high) given_high = share_of;
      end
    end
    $display("  %s: port took %0.0f to %0.0f cells a window, granted per source %0.3f to %0.3f of an eighth",
             name, total_low, total_high, given_low, given_high);
    $display("  %s: per source and 50,000-cycle window %0.3f to %0.3f of one eighth (%s)", name, low,
             high, held ? "of the cells the port took" : $sformatf("%0.1f cells", rated));
    for (int s = 0; s < 8; s++) begin
      $display("    source %0d: %0d cells in %0d cycles, %0d cells in %0d grants, %0d while slow", s,
               count[SAMPLES][s] - count[0][s], SAMPLES * STEP, hot[s].issued, hot[s].grants,
               hot[s].slow_grants);
    end
    if (low < 0.97 || high > 1.03) fail("a source left 3% of its eighth of the port");
    foreach (active[i]) flows[active[i]].to_make = 0;
    tx_gap[3] = 2;
    settle(600000, 1000);
    check_end(1'b1);
  endtask

  task automatic test_isolation();
    isolation_run("isolation", 8, 2048, 1'b0);
  endtask

  // The same with an egress slower than the port rate, which holds the port at its share
  task automatic test_isolation_held();
    isolation_run("isolation held", 12, 2048, 1'b1);
  endtask

  // A lost grant of a busy flow, unlimited, is found by the lost-grant rule and never written off
  // wrongly, though perhaps only once the flow is quiet.
  task automatic test_busy_loss();
    flow_c       fl;
    logic [63:0] data;
    longint      lost_at;
    longint      written_at;
    longint      issued_then;
    default_settings();
    begin_test("busy loss");
    fl = add_flow(4, 10, 5, 600, 30);
    fl.sizes = '{39};
    wait_cycles(8000);
    fl.lose_grants = 1;
    while (fl.lose_grants > 0) wait_cycles(1);
    lost_at = cycle;
    issued_then = fl.issued;
    written_at = -1;
    while (fl.to_make > 0) begin
      wait_cycles(1000);
      table_read(TABLE_EGR_COUNTERS, EGR_LOST, data);
      if (data[31:0] != '0 && written_at < 0) written_at = cycle;
    end
    $display("  busy loss: %0d cells granted per 4,096 cycles, loss written off %s",
             (fl.issued - issued_then) * 4096 / (cycle - lost_at),
             written_at < 0 ? "after the flow went quiet" : $sformatf("at %0d while it ran", written_at));
    settle(400000, 3 * 2048 + 2 * 4096);
    check_end(1'b1);
    table_read(TABLE_EGR_COUNTERS, EGR_LOST, data);
    if (data[31:0] == '0) fail("the busy flow's loss was not found once it was quiet");
    table_read(TABLE_EGR_COUNTERS, EGR_BACKSTOP, data);
    if (data[31:0] != '0) fail("the busy flow's loss was left to the backstop");
  endtask

  // A flow at its full rate under a 64-cell FLOW_LIMIT loses two grants. They should be written off
  // while it runs and the flow granted again. The rule compares a report with a copy at least
  // CONTROL_BOUND old, and a running flow has received grants issued after the copy, so it finds the
  // loss only once the flow is quiet. A known issue.
  task automatic test_full_rate_loss();
    flow_c       fl;
    logic [63:0] data;
    longint      lost_at;
    longint      written_at;
    longint      issued_then;
    default_settings();
    csr.flow_limit = 10'd64;
    begin_test("full rate loss");
    fl = add_flow(4, 10, 5, 400, 30);
    fl.sizes = '{39};
    wait_cycles(8000);
    fl.lose_grants = 2;
    while (fl.lose_grants > 0) wait_cycles(1);
    lost_at = cycle;
    written_at = -1;
    while (written_at < 0) begin
      wait_cycles(200);
      table_read(TABLE_EGR_COUNTERS, EGR_LOST, data);
      if (data[31:0] != '0) written_at = cycle;
      if (fl.to_make == 0) fail("the loss was not written off while the flow ran at full rate");
    end
    issued_then = fl.issued;
    while (fl.issued == issued_then && fl.to_make > 0) wait_cycles(1);
    if (fl.issued == issued_then) fail("the flow was not granted again after the write-off");
    $display("  busy loss: written off %0d cycles after the loss, granted again %0d cycles later",
             written_at - lost_at, cycle - written_at);
    settle(400000, 3 * 2048 + 2 * 4096);
    check_end(1'b1);
    table_read(TABLE_EGR_COUNTERS, EGR_BACKSTOP, data);
    if (data[31:0] != '0) fail("the full-rate flow's loss was left to the backstop");
  endtask

  // SR-6: a strict class takes every grant of its port while a lower class holds a partial
  // 39-cell packet. flow_waiting stays low while the packet waits for credit, so the idle time
  // that bcf_egr_reasm counts never reaches a limit far below the starvation.
  task automatic test_strict_idle();
    localparam longint STARVE = 150000;
    localparam longint LIMIT = 20000;
    flow_c  low;
    longint start;
    longint idle;
    longint longest;
    longint issued_then;
    int     seen_cells;
    // One 4-cell grant per 491 cycles, so the strict flows report before the lower flow's second
    default_settings();
    csr.credit = CREDIT_1K;
    csr.port_rate[4] = 16'd1000;
    csr.class_strict = 8'h80;
    tx_gap[4] = 8;
    max_open_allowed = 400000;
    begin_test("strict idle");
    low = add_flow(1, 4, 0, 1, 1);
    low.sizes = '{39};
    while (low.issued == 0) wait_cycles(1);
    for (int s = 2; s < 10; s++) begin
      flow_c high;
      high = add_flow(s, 4, 7, 100000, 12);
      high.sizes = '{39};
    end
    while (!low.open) wait_cycles(1);
    wait_cycles(3000);
    issued_then = low.issued;
    start = cycle;
    idle = 0;
    longest = 0;
    seen_cells = low.open_cells;
    while (cycle - start < STARVE) begin
      @(posedge clk);
      if (!low.open) fail("the lower class finished its packet, so nothing was starved");
      if (low.open_cells != seen_cells) begin
        seen_cells = low.open_cells;
        idle = 0;
      end else if (flow_waiting[low.id]) begin
        idle++;
        if (idle > longest) longest = idle;
      end
    end
    if (low.issued != issued_then) fail("the strict class did not take every grant");
    $display("  strict idle: %0d cycles starved with %0d of 39 cells, longest counted idle time %0d",
             STARVE, seen_cells, longest);
    if (longest >= LIMIT) fail("a packet waiting for credit counted idle time");
    foreach (active[i]) begin
      if (flows[active[i]].tc == 7) flows[active[i]].to_make = 0;
    end
    csr.port_rate[4] = 16'hffff;
    tx_gap[4] = 2;
    settle(600000, 1000);
    check_end(1'b1);
    if (low.delivered != 1) fail("the starved packet was not delivered");
  endtask

  // Per-port conservation from one snapshot: issued = consumed + returned + written off +
  // outstanding
  task automatic check_conservation();
    logic        error;
    logic [63:0] data;
    bit          seen_port[PORTS];
    longint      value    [5];
    table_access(TABLE_PORT_CREDIT, 'hffff, 1'b1, error, data);
    if (error) fail("snapshot write refused");
    foreach (active[i]) seen_port[flows[active[i]].port] = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      if (!seen_port[p]) continue;
      for (int k = 0; k < 5; k++) begin
        table_read(TABLE_PORT_CREDIT, SNAPSHOT + p * 8 + k, data);
        value[k] = longint'(data[31:0]);
      end
      if (value[0] != (value[1] + value[2] + value[3] + value[4]) % (64'd1 << 32)) begin
        fail($sformatf("port %0d breaks conservation: issued %0d, consumed %0d, returned %0d, written off %0d, outstanding %0d",
                       p, value[0], value[1], value[2], value[3], value[4]));
      end
    end
  endtask

  // Traffic until done with conservation checked every 500 cycles, then quiet
  task automatic run_conserving(longint limit);
    longint start;
    start = cycle;
    while (!traffic_done()) begin
      wait_cycles(500);
      check_conservation();
      if (cycle - start > limit) fail("traffic did not finish");
    end
  endtask

  task automatic read_port(int port, int k, output longint value);
    logic        error;
    logic [63:0] data;
    table_access(TABLE_PORT_CREDIT, 'hffff, 1'b1, error, data);
    table_read(TABLE_PORT_CREDIT, SNAPSHOT + port * 8 + k, data);
    value = longint'(data[31:0]);
  endtask

  task automatic read_egr(int index, output longint value);
    logic [63:0] data;
    table_read(TABLE_EGR_COUNTERS, index, data);
    value = longint'(data[31:0]);
  endtask

  // Two lanes: bursts of vector messages, first each one on both lanes in the same cycle (same
  // flows, same banks), then all different, taken at two a cycle
  task automatic test_lanes();
    longint start;
    longint taken_then;
    real    rate[2];
    default_settings();
    csr.control_bound = 16'd40000;
    refresh = 0;
    begin_test("lanes");
    for (int n = 0; n < SOURCES; n++) begin
      flow_c fl;
      fl = add_flow(n, n % PORTS, n % CLASSES, 0, 1);
    end
    for (int round = 0; round < 2; round++) begin
      wait_cycles(100);
      for (int n = 0; n < SOURCES; n++) begin
        for (int index = 0; index < 64; index++) begin
          bcf_msg_vector_t v;
          int              even;
          v = '0;
          v.vector = 1'b1;
          v.index = 6'(index);
          even = n * PORTS * CLASSES + 2 * index;
          if (flows.exists(even)) v.even.status = bcf_status_e'(flows[even].reported);
          if (flows.exists(even + 1)) v.odd.status = bcf_status_e'(flows[even+1].reported);
          for (int copy = 0; copy < (round == 0 ? 2 : 1); copy++) begin
            up_fifo.push_back('{n, v, UP_VECTOR, even, 0, node_gen[n], cycle});
          end
        end
      end
      start = cycle;
      taken_then = msg_taken;
      while (up_fifo.size() > 0) begin
        wait_cycles(1);
        if (cycle - start > 40000) fail("vector burst not taken");
      end
      rate[round] = real'(msg_taken - taken_then) / real'(cycle - start);
    end
    $display("  lanes: %0.3f messages a cycle with each message on both lanes, %0.3f all different",
             rate[0], rate[1]);
    if (rate[0] < 1.9 || rate[1] < 1.9) fail("two lanes took under 1.9 messages a cycle");
    settle(100000, 1000);
    check_end(1'b1);
  endtask

  // Control cells at a modest rate while data cells keep the banks busy: 128 flows with packets of
  // 8 to 39 cells near one consumed cell a cycle, their statuses gathered into cells, and a status
  // vector of one source (a cell of 60 and one of 4) every 400 cycles. No message may reach the
  // lane age of bcf_ctl's receive lanes.
  task automatic test_lane_age();
    localparam int SPAN = 60000;
    localparam int VECTOR_GAP = 400;
    longint start;
    longint taken_then;
    longint consumed_then;
    longint consumed;
    default_settings();
    csr.control_bound = 16'd4096;
    refresh = 0;
    lane_cells = 1'b1;
    begin_test("lane age");
    for (int i = 0; i < 128; i++) begin
      flow_c fl;
      fl = add_flow(i % 16, i / 16, i % CLASSES, 1000, 4);
      fl.size_lo = 8;
      fl.size_hi = 39;
    end
    wait_cycles(5000);
    start = cycle;
    taken_then = msg_taken;
    consumed_then = 0;
    foreach (active[i]) consumed_then += flows[active[i]].consumed;
    for (int round = 0; round < SPAN / VECTOR_GAP; round++) begin
      // Every message of the vector reaches bcf_ctl in the next cycle
      for (int k = 0; k < 2 * CELL_MESSAGES; k++) up_delays.push_back(1);
      vectors_for(round % 16);
      up_delays.delete();
      wait_cycles(VECTOR_GAP);
    end
    consumed = -consumed_then;
    foreach (active[i]) consumed += flows[active[i]].consumed;
    $display("  lane age: %0.3f messages and %0.3f consumed cells a cycle, oldest message %0d cycles after its cell, %0d of %0d cycles stalled",
             real'(msg_taken - taken_then) / real'(cycle - start),
             real'(consumed) / real'(cycle - start), lane_age_max, msg_stalls, msg_offered);
    // Refresh vectors from here on put a flow that a vector left with an unknown backlog back in
    // service
    foreach (active[i]) flows[active[i]].to_make = 0;
    refresh = 16 * VECTOR_GAP;
    settle(400000, 1000);
    check_end(1'b1);
  endtask

  // A repeat return beside every status of a normal flow, taken in the same cycle and combined in
  // the DUT. The status must still count as the flow's report, or the DUT takes the cells granted
  // before it as still in flight and stops granting. Messages keep their order, and no vector
  // repairs a lost report.
  task automatic test_report_pair();
    flow_c fl;
    default_settings();
    refresh = 0;
    ctl_min = 200;
    ctl_max = 200;
    begin_test("report pair");
    fl = add_flow(4, 9, 2, 6, 2);
    fl.sizes = '{40};
    fl.pair_return = 1'b1;
    settle(100000, 1000);
    check_end(1'b1);
    $display("  report pair: %0d statuses taken beside a return of their flow, %0d grants", report_pairs,
             fl.grants);
    if (report_pairs < 3) fail("too few statuses taken beside a return");
  endtask

  // A port whose share is exactly the reserve: its headroom stays at 0, so every cell of the
  // packets must come from the reserve through the waiting flow
  task automatic test_share_reserve();
    flow_c fl;
    default_settings();
    csr.port_share[5] = 13'(RESERVE);
    begin_test("share reserve");
    fl = add_flow(3, 5, 1, 3, 1);
    fl.sizes = '{20};
    settle(100000, 1000);
    check_end(1'b1);
    $display("  share reserve: %0d packets of 20 cells delivered on a share of %0d cells, %0d grants",
             fl.delivered, RESERVE, fl.grants);
  endtask

  // One-cell grants to one-packet VOQs spread over every source, port and class, with one
  // status message per packet and refresh vectors beside them
  task automatic test_rate();
    localparam int WARMUP = 15000;
    localparam int SPAN = 30000;
    longint grants_then;
    longint taken_then;
    real    rate;
    real    messages;
    default_settings();
    refresh = 16384;
    csr.refresh_period = 16'd16384;
    begin_test("rate");
    for (int i = 0; i < 1024; i++) begin
      flow_c fl;
      fl = add_flow(i % SOURCES, (i / SOURCES) % PORTS, (i + i / SOURCES) % CLASSES, 100000, 1);
      fl.sizes = '{1};
      fl.omit_off = 1'b1;
    end
    wait_cycles(WARMUP);
    grants_then = grants_seen;
    taken_then = msg_taken;
    wait_cycles(SPAN);
    rate = real'(grants_seen - grants_then) / real'(SPAN);
    messages = real'(msg_taken - taken_then) / real'(SPAN);
    $display("  rate: %0.3f one-cell grants a cycle to 1,024 one-packet VOQs, %0.3f messages taken a cycle",
             rate, messages);
    foreach (size_counts[n]) begin
      if (n != 1) fail($sformatf("one-packet VOQs got %0d-cell grants", n));
    end
    if (rate < 0.98) fail("one-cell grants under 0.98 a cycle");
    foreach (active[i]) flows[active[i]].to_make = 0;
    settle(400000, 1000);
    check_end(1'b1);
  endtask

  // A grant held past the control bound is written off as lost once the flow is quiet, and then
  // arrives. Its cell comes back as excess, the next report runs ahead of the grant count and
  // resynchronizes it, and the flow is granted again.
  task automatic test_resync();
    flow_c  fl;
    longint resyncs;
    longint lost;
    longint issued_then;
    default_settings();
    refresh = 2048;
    begin_test("resync");
    dut.resync_allowed = 1'b1;
    fl = add_flow(7, 12, 3, 1, 1);
    fl.sizes = '{1};
    fl.grant_delays = '{16000};
    lost = 0;
    while (lost == 0) begin
      wait_cycles(500);
      check_conservation();
      read_egr(EGR_LOST, lost);
      if (fl.grant_flight == 0) fail("the held grant arrived before it was written off");
    end
    // The held grant is now lost to the egress, and its cell will come back as excess
    fl.ep_lost += 1;
    fl.ret_written = 1;
    while (fl.grant_flight > 0) begin
      wait_cycles(500);
      check_conservation();
    end
    wait_cycles(2 * refresh + 2 * ctl_max);
    read_egr(EGR_RESYNC, resyncs);
    $display("  resync: %0d lost-grant write-off, %0d resynchronization, %0d grants so far", lost,
             resyncs, fl.grants);
    if (resyncs != 1) fail("the report ahead of the grant count was not counted once");
    expect_resyncs = 1;
    issued_then = fl.issued;
    fl.to_make = 5;
    run_conserving(400000);
    if (fl.issued == issued_then) fail("the flow was not granted after the resynchronization");
    settle(400000, 1000);
    check_end(1'b1);
    dut.resync_allowed = 1'b0;
  endtask

  // A report of a busy flow arrives more than 512 cells behind the grant count, within the control
  // bound, while few cells are outstanding. It must not pass for a report ahead of the count.
  task automatic test_behind_busy();
    flow_c  fl;
    up_t    held;
    longint held_at;
    longint held_issued;
    longint held_flight;
    longint behind;
    default_settings();
    csr.control_bound = 16'd4096;
    csr.flow_limit = 10'd64;
    ctl_min = 40;
    ctl_max = 40;
    begin_test("behind busy");
    fl = add_flow(2, 9, 6, 300, 30);
    fl.sizes = '{39};
    wait_cycles(6000);

    // A repeat of the latest status, taken now and delivered late
    held_at = cycle;
    held_issued = fl.issued;
    held_flight = ((fl.issued - fl.received) % 1024 + 1024) % 1024;
    held = '{fl.src, status_word(fl, fl.reported, fl.reported_u), UP_STATUS, fl.id, 0,
             node_gen[fl.src], cycle};
    behind = 0;
    while (behind < 600 && cycle - held_at + ctl_max + 64 < longint'(csr.control_bound)) begin
      wait_cycles(1);
      behind = fl.issued - held_issued + held_flight;
    end
    $display("  behind busy: report %0d cells behind after %0d cycles", behind, cycle - held_at);
    if (behind < 600 || behind > 960) fail("the flow did not run at the rate the case needs");
    up_ring[(cycle+1)%RING].push_back(held);

    settle(400000, 2 * 4096 + 2 * 4096);
    check_end(1'b1);
  endtask

  // A lost return, repaired by its repeat with the next vector before the backstop
  task automatic test_return_repeat();
    flow_c  fl;
    longint outstanding;
    longint backstops;
    longint start;
    default_settings();
    refresh = 8192;
    begin_test("return repeat");
    start = cycle;
    fl = add_flow(3, 7, 1, 1, 1);
    fl.sizes = '{20};
    fl.lose_returns = 1;
    while (fl.delivered == 0 || fl.ret_unapplied == 0) begin
      wait_cycles(16);
      if (cycle - start > 100000) fail("no return");
    end
    wait_cycles(20);
    read_port(7, 4, outstanding);
    $display("  return repeat: %0d cells outstanding after the lost return of %0d", outstanding,
             fl.ret_unapplied);
    if (outstanding != fl.ret_unapplied) fail("the lost return's cells should stay outstanding");
    run_conserving(100000);
    while (fl.ret_unapplied > 0) begin
      wait_cycles(500);
      check_conservation();
      if (cycle - start > 200000) fail("the lost return was never repaired");
    end
    settle(100000, 1000);
    check_end(1'b1);
    read_egr(EGR_BACKSTOP, backstops);
    if (backstops != 0) fail("the lost return was left to the backstop");
  endtask

  // A lost return whose cells the backstop writes off, then its repeat, which only sets the
  // returned count, and the next return, which is applied as usual
  task automatic test_repeat_backstop();
    flow_c  fl;
    longint backstops;
    longint excess;
    longint returned;
    longint start;
    default_settings();
    refresh = 0;
    csr.writeoff_limit = 20'd6000;
    // Control messages keep their order here. Otherwise a slow status can overtake the off message,
    // the aged slow flow draws an extra grant, and the return of that grant repairs the lost one
    // before the backstop.
    ctl_min = 200;
    ctl_max = 200;
    begin_test("repeat backstop");
    start = cycle;
    fl = add_flow(9, 2, 6, 1, 1);
    fl.sizes = '{20};
    fl.lose_returns = 1;
    backstops = 0;
    while (backstops == 0) begin
      wait_cycles(500);
      check_conservation();
      read_egr(EGR_BACKSTOP, backstops);
      // The bank has nothing else to do, so its scan laps in 1,024 cycles
      if (fl.delivered > 0
          && cycle > fl.last_active + longint'(csr.writeoff_limit) + 8191 + 1024 + 600) begin
        fail($sformatf("no backstop write-off %0d cycles after the flow's last activity",
                       cycle - fl.last_active));
      end
    end
    if (fl.ret_unapplied == 0) fail("no return was lost");
    fl.ret_written = fl.ret_unapplied;
    fl.ret_unapplied = 0;
    fl.ret_unknown = 1'b1;
    vectors_for(9);
    wait_cycles(2 * ctl_max);
    check_conservation();
    read_egr(EGR_EXCESS, excess);
    if (fl.ret_unknown) fail("the repeat did not arrive");
    fl.to_make = 1;
    run_conserving(100000);
    wait_cycles(2 * ctl_max);
    read_port(2, 2, returned);
    $display("  repeat backstop: %0d cells written off by the backstop, %0d excess after the repeat, %0d returned after the next packet",
             fl.ret_dead, excess, returned);
    if (returned != fl.returned || returned == 0) fail("the return after the repeat was not applied");
    settle(100000, 1000);
    check_end(1'b1);
  endtask

  // A return overtaken by the next one of its VOQ is stale and ignored
  task automatic test_stale_return();
    flow_c  fl;
    longint stale;
    default_settings();
    csr.control_bound = 16'd16000;
    refresh = 0;
    // Only the held return is overtaken. Other messages keep their order, since no vector would
    // repair a slow status that overtook the off message.
    ctl_min = 200;
    ctl_max = 200;
    begin_test("stale return");
    fl = add_flow(11, 14, 0, 2, 1);
    fl.sizes = '{20};
    fl.ret_delays = '{6000};
    run_conserving(100000);
    wait_cycles(8000);
    check_conservation();
    read_egr(EGR_STALE, stale);
    $display("  stale return: %0d stale, %0d cells returned", stale, fl.returned);
    if (fl.stale != 1) fail("the test did not overtake a return");
    settle(100000, 1000);
    check_end(1'b1);
  endtask

  // Stale returns of one flow that meet in its bank's event queue. Events of other flows in the same
  // bank arrive first at two a cycle, so the bank falls behind and the flow's entry waits. Five
  // returns of the flow then arrive newest first and are all combined into that entry. Each is
  // behind the flow's count of 0 and none is combined with a newer one, so all five are stale.
  task automatic test_stale_queue();
    localparam int FILLERS = 24;
    localparam int RETURNS = 5;
    flow_c  fl;
    flow_c  filler;
    longint stale;
    int     bank;
    int     slot;
    int     added;
    default_settings();
    refresh = 0;
    begin_test("stale queue");
    fl = add_flow(13, 9, 2, 0, 1);
    bank = int'(bcf_egr_credit_pkg::bank_of(FLOW_W'(fl.id)));
    slot = int'((cycle + 2) % RING);

    // Repeats with total 0 from flows of other rows in the same bank
    added = 0;
    for (int f = 0; f < FLOWS && added < FILLERS; f++) begin
      if (f / CLASSES != fl.id / CLASSES && int'(bcf_egr_credit_pkg::bank_of(FLOW_W'(f))) == bank)
      begin
        bcf_msg_return_t r;
        filler = add_flow(f / (PORTS * CLASSES), (f / CLASSES) % PORTS, f % CLASSES, 0, 1);
        r      = '0;
        r.kind = MSG_RETURN;
        r.port = PORT_W'(filler.port);
        r.tc   = CLASS_W'(filler.tc);
        up_ring[slot].push_back('{filler.src, r, UP_RETURN, filler.id, 0, node_gen[filler.src],
                                  cycle});
        added++;
      end
    end

    // Returns of one cell each, totals 1,020 down to 1,016
    for (int i = 0; i < RETURNS; i++) begin
      bcf_msg_return_t r;
      r       = '0;
      r.kind  = MSG_RETURN;
      r.port  = PORT_W'(fl.port);
      r.tc    = CLASS_W'(fl.tc);
      r.cells = RETURN_W'(1);
      r.total = RETURN_TOTAL_W'(1020 - i);
      up_ring[slot].push_back('{fl.src, r, UP_RETURN, fl.id, 0, node_gen[fl.src], cycle});
    end

    wait_cycles(200);
    read_egr(EGR_STALE, stale);
    $display("  stale queue: %0d stale returns counted of %0d", stale, RETURNS);
    if (stale != RETURNS) fail($sformatf("EGR stale returns %0d, expected %0d", stale, RETURNS));
    settle(100000, 1000);
    check_end(1'b1);
  endtask

  // Random traffic with losses, backpressure, a peer restart and a reset under traffic
  task automatic random_traffic(int flows_wanted, int packets);
    for (int i = 0; i < flows_wanted; i++) begin
      flow_c fl;
      // Every source sends 64 vector messages a refresh period, so the sources are kept few
      fl = add_flow(
          $urandom_range(
              (SOURCES < 16 ? SOURCES : 16) - 1
          ),
          $urandom_range(
              PORTS - 1
          ),
          $urandom_range(
              CLASSES - 1
          ),
          packets,
          $urandom_range(
              6, 1)
      );
      fl.size_lo = 1;
      fl.size_hi = $urandom_range(1) ? 4 : 39;
    end
  endtask

  task automatic restart_node(int node);
    // The message on the port goes first, so nothing of the old incarnation follows the restart
    while (up_fifo.size() > 0 && (up_fifo[0].node == node
           || up_fifo.size() > 1 && up_fifo[1].node == node)) wait_cycles(1);
    if (lane_cells) begin
      foreach (gather[i]) if (gather[i].node == node) fail("restart with a message of the peer in a cell");
      foreach (cell_fifo[i]) if (cell_fifo[i].node == node) fail("restart with a message of the peer in a cell");
    end
    node_gen[node]++;
    node_restart[node] = cycle;
    restart_request = node;
    for (int i = up_fifo.size() - 1; i >= 0; i--) begin
      if (up_fifo[i].node == node) begin
        if (up_fifo[i].kind == UP_RETURN)
          returning[flows[up_fifo[i].flow].port] -= up_fifo[i].cells;
        up_fifo.delete(i);
        if (lane_cells) up_taken.delete(i);
      end
    end
    for (int i = arrive_fifo.size() - 1; i >= 0; i--) begin
      if (flows[arrive_fifo[i].flow].src == node) begin
        arrive_fifo.delete(i);
      end
    end
    foreach (active[i]) begin
      flow_c fl;
      fl = flows[active[i]];
      if (fl.src == node) begin
        live[fl.port] -= fl.balance + fl.grant_flight + fl.data_flight;
        fl.balance = 0;
        fl.grant_flight = 0;
        fl.data_flight = 0;
        fl.received = 0;
        fl.reported = 0;
        fl.reported_u = 0;
        fl.accepted = 0;
        fl.pkts.delete();
        fl.head_sent = 0;
        fl.restarted = 1'b1;
        fl.ep_issued = 0;
        fl.ep_consumed = 0;
        fl.ep_returned = 0;
        fl.ep_lost = 0;
        fl.ret_total = 0;
        fl.dut_ret = 0;
        fl.ret_repeat = 1'b0;
        fl.ret_written = 0;
        fl.ret_dead = 0;
        fl.ret_unknown = 1'b0;
        fl.dut_status = 0;
        fl.dut_known = 1'b0;
        fl.seen.delete();
        fl.req_since  = -1;
        fl.last_grant = -1;
        // The egress frees what it held of the old incarnation and discards the open packet
        for (int s = fl.seq_release; s < fl.seq_sent; s++) begin
          if (fl.cell_arrival.exists(s)) to_free[fl.port]++;
        end
        if (fl.open) begin
          packet_fifo.push_back('{fl.id, 1'b0});
          to_free[fl.port] += fl.open_cells;
          fl.open = 1'b0;
          fl.open_cells = 0;
        end
        fl.cell_arrival.delete();
        fl.cell_size.delete();
        fl.cell_idx.delete();
        fl.cell_lost.delete();
        fl.seq_sent = 0;
        fl.seq_release = 0;
        fl.made = fl.delivered;
      end
    end
  endtask

  function automatic bit source_quiet(int node);
    foreach (active[i]) begin
      flow_c fl;
      fl = flows[active[i]];
      if (fl.src == node && (fl.to_make > 0 || fl.pkts.size() > 0 || fl.balance > 0
          || fl.grant_flight > 0 || fl.data_flight > 0)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A peer restarts while a control cell of other sources walks into the lanes. The intake may
  // stop in the notice cycle and one more cycle in a row while the peer's rows are cleared, and
  // the peer's new statuses are served afterwards.
  task automatic test_restart_intake();
    localparam int PEER = 9;
    longint start;
    default_settings();
    csr.control_bound = 16'd4096;
    refresh = 0;
    lane_cells = 1'b1;
    // No vector repairs a status overtaken by an older one, so control messages keep their order
    ctl_min = 200;
    ctl_max = 200;
    begin_test("restart intake");
    for (int i = 0; i < 64; i++) begin
      flow_c fl;
      fl = add_flow(i % 8, (i / 8 + 4 * (i % 2)) % PORTS, i % CLASSES, 400, 4);
      fl.size_hi = 8;
    end
    for (int p = 0; p < PORTS; p++) begin
      flow_c fl;
      fl = add_flow(PEER, p, p % CLASSES, 20, 2);
      fl.size_hi = 4;
    end

    // The peer finishes and goes quiet, so none of its messages waits in a cell at the restart
    start = cycle;
    while (!source_quiet(PEER)) begin
      wait_cycles(64);
      if (cycle - start > 100000) fail("the peer did not go quiet");
    end
    wait_cycles(ctl_max + 4 * GATHER_WAIT);
    foreach (gather[i]) if (gather[i].node == PEER) fail("peer message left in a cell");

    for (int round = 0; round < 12; round++) begin
      for (int k = 0; k < 2 * CELL_MESSAGES; k++) up_delays.push_back(1);
      vectors_for(round % 8);
      up_delays.delete();
      if (round == 4) begin
        // The cell of 60 vector messages is half walked
        wait_cycles(16);
        stall_limit = 2;
        restart_node(PEER);
        foreach (active[i]) begin
          if (flows[active[i]].src == PEER) flows[active[i]].to_make = 20;
        end
      end
      wait_cycles(200);
    end
    $display("  restart intake: longest hold %0d cycles, oldest message %0d cycles after its cell",
             stall_run_max, lane_age_max);
    stall_limit = 0;
    foreach (active[i]) flows[active[i]].to_make = 0;
    refresh = 6400;
    settle(400000, 1000);
    check_end(1'b1);
  endtask

  // The restarted peer's new statuses reach the intake while its rows are still being cleared,
  // two a cycle on different ports. Each must be applied after its row's clearing, or its flow
  // stays off at the DUT and, with no vector to repair it, never finishes.
  task automatic test_restart_order();
    localparam int PEER = 5;
    default_settings();
    refresh = 0;
    ctl_min = 200;
    ctl_max = 200;
    begin_test("restart order");
    for (int i = 0; i < 32; i++) begin
      flow_c fl;
      fl = add_flow(i % 4, i % PORTS, i % CLASSES, 60, 4);
      fl.size_hi = 39;
    end
    for (int p = 0; p < PORTS; p++) begin
      flow_c fl;
      fl = add_flow(PEER, p, (p + 3) % CLASSES, 30, 4);
      fl.size_hi = 39;
    end
    wait_cycles(4000);
    stall_limit = 2;
    restart_node(PEER);
    wait_cycles(1);
    for (int k = 0; k < PORTS; k++) up_delays.push_back(1);
    foreach (active[i]) begin
      flow_c fl;
      fl = flows[active[i]];
      if (fl.src == PEER) begin
        fl.pkts.push_back(20);
        fl.made++;
        fl.to_make = 10;
        source_update(fl);
      end
    end
    up_delays.delete();
    wait_cycles(400);
    $display("  restart order: longest hold %0d cycles", stall_run_max);
    stall_limit = 0;
    settle(400000, 1000);
    check_end(1'b1);
  endtask

  // Grants to a peer wait in the DUT's grant queue while bcf_ctl takes none, and the peer
  // restarts. bcf_ctl drops the grant offered in the notice cycle, and none of the others may
  // follow it to the peer's new incarnation.
  task automatic test_restart_grants();
    localparam int PEER = 6;
    default_settings();
    refresh = 0;
    ctl_min = 200;
    ctl_max = 200;
    begin_test("restart grants");
    for (int p = 0; p < PORTS; p++) begin
      flow_c fl;
      fl = add_flow(PEER, p, p % CLASSES, 200, 4);
      fl.size_lo = 8;
      fl.size_hi = 39;
    end
    for (int i = 0; i < 8; i++) begin
      flow_c fl;
      fl = add_flow(1, 2 * i, i, 100, 4);
      fl.size_hi = 39;
    end
    wait_cycles(3000);
    ready_pm = 0;
    wait_cycles(60);
    restart_node(PEER);
    wait_cycles(3);
    ready_pm = 1000;
    wait_cycles(400);
    if (notice_cycle[PEER] < 0) fail("no restart notice");
    settle(400000, 1000);
    check_end(1'b1);
  endtask

  task automatic test_random(int seed_round);
    logic [63:0] data;
    default_settings();
    csr.credit = bcf_credit_e'($urandom_range(2));
    csr.control_bound = 16'd2048;
    csr.reorder_timeout = 16'd1200;
    grant_loss_pm = 15;
    status_loss_pm = 15;
    return_loss_pm = 30;
    ready_pm = 700;
    refresh = 4096;
    ctl_min = 100;
    ctl_max = 450;
    for (int p = 0; p < PORTS; p++) begin
      csr.port_share[p] = 13'($urandom_range(1200, 300));
      tx_gap[p] = $urandom_range(6, 1);
    end
    csr.class_strict = 8'($urandom_range(255)) & 8'h81;
    begin_test($sformatf("random%0d", seed_round));
    random_traffic(96, 25);
    wait_cycles(20000);

    // A peer restarts under traffic
    restart_node(flows[active[0]].src);
    wait_cycles(60);
    foreach (active[i]) begin
      flow_c fl;
      fl = flows[active[i]];
      if (fl.src == flows[active[0]].src) begin
        table_read(TABLE_FLOW_STATE, fl.id, data);
        if (data[31:22] != '0 || data[21:12] != '0 || data[1:0] != '0) begin
          fail($sformatf("flow %0d kept state across its source's restart", fl.id));
        end
        fl.to_make += 5;
      end
    end
    settle(1500000, 3 * 2048 + 2 * 4096);
    check_end(1'b1);

    // Reset under traffic, then traffic again from the new state
    test_name = $sformatf("random%0d reset", seed_round);
    random_traffic(64, 1000);
    wait_cycles(15000);
    pulse_reset(3, 1'b1);
    traffic_on = 1'b1;
    random_traffic(64, 20);
    settle(1500000, 3 * 2048 + 2 * 4096);
    check_end(1'b1);
  endtask

  initial begin
    credit_msg_valid = 1'b0;
    consume_valid = 1'b0;
    free_valid = 1'b0;
    pkt_event_valid = 1'b0;
    restart_valid = 1'b0;
    grant_msg_ready = 1'b0;
    tbl_req_valid = 1'b0;
    traffic_on = 1'b0;
    restart_request = -1;
    default_settings();
    clear_model();
    wait_cycles(3);
    // +test=NAME runs one test, for debugging
    if (!$value$plusargs("test=%s", only)) only = "";
    // +quick leaves out the two long runs (isolation and strict idle), for the mutant runs
    quick = $test$plusargs("quick");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = MAX_CYCLES;
    if (only == "" || only == "basic") test_basic();
    if (only == "" || only == "dr10") test_dr10();
    if (only == "" || only == "dr1") test_dr1();
    if (only == "" || only == "sr2") test_sr2();
    if (only == "" || only == "sr3") test_sr3();
    if (only == "" || only == "sr4") test_sr4();
    if (only == "" || only == "bound") test_bound();
    if (only == "" || only == "classes") test_classes();
    if (only == "" || only == "room") test_room();
    if (only == "" || only == "late_report") test_late_report();
    if (only == "" || only == "late_cell") test_late_cell();
    if (only == "" || only == "cm1") test_cm1();
    if (only == "" || only == "covered") test_covered();
    if (only == "" && !quick || only == "isolation") test_isolation();
    if (only == "isolation_held") test_isolation_held();
    if (only == "" || only == "busy_loss") test_busy_loss();
    if (only == "full_rate_loss") test_full_rate_loss();
    if (only == "" && !quick || only == "strict_idle") test_strict_idle();
    if (only == "" || only == "lanes") test_lanes();
    if (only == "" || only == "rate") test_rate();
    if (only == "" || only == "resync") test_resync();
    if (only == "" || only == "behind_busy") test_behind_busy();
    if (only == "" || only == "return_repeat") test_return_repeat();
    if (only == "" || only == "repeat_backstop") test_repeat_backstop();
    if (only == "" || only == "stale_return") test_stale_return();
    if (only == "" || only == "stale_queue") test_stale_queue();
    if (only == "" || only == "random") test_random(0);
    if (only == "" || only == "lane_age") test_lane_age();
    if (only == "" || only == "report_pair") test_report_pair();
    if (only == "" || only == "restart_intake") test_restart_intake();
    if (only == "restart_order") test_restart_order();
    if (only == "" || only == "restart_grants") test_restart_grants();
    if (only == "share_reserve") test_share_reserve();
    $display("PASS tb_egr_credit, %0d cycles", cycle);
    $finish;
  end

endmodule
