// bcf_ing_sched focused testbench
//
// We play bcf_voq_ctl (credit and eligibility), bcf_ing_buf (packet queues served as rows) and
// bcf_spray (backpressure and ready_vec), and check every cell against a packing model built from
// the rows handed to the scheduler.
module tb_ing_sched;
  import bcf_pkg::*;

  timeunit 1ns; timeprecision 100ps;

`ifdef TB_CFG_PNR
  localparam bcf_cfg_t CFG = BCF_CFG_PNR;
`else
  localparam bcf_cfg_t CFG = BCF_CFG_FULL;
`endif
  localparam int unsigned VOQS = CFG.voqs;
  localparam int unsigned NODE_SLOTS = VOQS / 128;
  localparam logic [NODE_W-1:0] OWN_NODE = 6'd21;
  localparam logic [INC_W-1:0] OWN_INC = 2'd1;
  localparam logic [15:0] COUNTER_BASE = 16'h0030;

  // Buffer model: rows read but not yet taken, and jobs accepted
  localparam int unsigned ROW_SLOTS = 4;
  localparam int unsigned JOB_SLOTS = 8;

  // Cells that may still reach spray after ready_vec[d] falls: the 6 cells the packer may hold,
  // one cell for the open cell of the job being packed, and the exposure limit of the issue stage.
  localparam int unsigned K_BOUND = 6 + 1 + 10;

  localparam real CLOCK_GHZ = 0.45;
  localparam real TARGET_GBPS = 400.0;
  localparam int unsigned WATCHDOG = 4000;

  logic                                       clk = 1'b0;
  logic                                       rst_n;
  bcf_csr_t                                   csr;
  logic                                       elig_valid;
  logic                                       elig_ready;
  bcf_elig_t                                  elig;
  logic            [    NODES-1:0]            ready_vec;
  logic                                       job_valid;
  logic                                       job_ready;
  bcf_job_t                                   job;
  logic                                       job_stop;
  logic                                       row_valid;
  logic                                       row_ready;
  bcf_row_t                                   row;
  logic                                       job_report_valid;
  bcf_job_report_t                            job_report;
  logic                                       data_cell_valid;
  logic                                       data_cell_ready;
  bcf_cell_t                                  data_cell;
  logic                                       restart_valid;
  bcf_restart_t                               restart;
  logic                                       restart_done_valid;
  bcf_restart_t                               restart_done;
  logic            [    NODES-1:0][INC_W-1:0] peer_inc;
  logic            [  CLASSES-1:0]            mcast_full;
  logic                                       mcast_job_valid;
  bcf_mcast_job_t                             mcast_job;
  logic                                       mcast_flush_done;
  logic                                       tbl_req_valid;
  bcf_tbl_req_t                               tbl_req;
  logic                                       tbl_rsp_valid;
  bcf_tbl_rsp_t                               tbl_rsp;
  logic            [IRQ_COUNT-1:0]            irq_event;

  bcf_ing_sched #(
      .CFG(CFG)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr             (csr),
      .elig_valid      (elig_valid),
      .elig_ready      (elig_ready),
      .elig            (elig),
      .ready_vec       (ready_vec),
      .peer_known      ('1),
      .job_valid       (job_valid),
      .job_ready       (job_ready),
      .job             (job),
      .job_stop        (job_stop),
      .mcast_enq_valid  (1'b0),
      .mcast_enq        ('0),
      .mcast_full       (mcast_full),
      .mcast_job_valid  (mcast_job_valid),
      .mcast_job_ready  (1'b0),
      .mcast_job        (mcast_job),
      .mcast_flush_valid(1'b0),
      .mcast_flush      ('0),
      .mcast_flush_done (mcast_flush_done),
      .row_valid       (row_valid),
      .row_ready       (row_ready),
      .row             (row),
      .job_report_valid(job_report_valid),
      .job_report      (job_report),
      .release_valid   (),
      .release_ready   (1'b1),
      .release_voq     (),
      .data_cell_valid (data_cell_valid),
      .data_cell_ready (data_cell_ready),
      .data_cell       (data_cell),
      .restart_valid   (restart_valid),
      .restart         (restart),
      .peer_inc        (peer_inc),
      .restart_done_valid(restart_done_valid),
      .restart_done    (restart_done),
      .tbl_req_valid   (tbl_req_valid),
      .tbl_req         (tbl_req),
      .tbl_rsp_valid   (tbl_rsp_valid),
      .tbl_rsp         (tbl_rsp),
      .irq_event       (irq_event),
      .init_done       ()
  );

  // The clock stops after a pass, so the run ends on the PASS line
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

  // Traffic knobs
  int active_voqs                  [$];
  int enq_percent = 30;
  int grant_percent = 20;
  int noise_percent = 3;
  int gap_percent = 5;
  int job_stall_percent = 5;
  int cell_stall_percent = 5;
  int ready_fall_per_million = 400;
  int restart_per_million = 40;
  int settle_delay_max = 8;
  int regrant_cells = 0;
  int grant_max = 16;
  int backlog_cap = 40000;
  bit traffic_on = 1'b0;
  int restart_request = -1;
  bit credit_unlimited = 1'b0;

  // Packet store shared by the buffer model and the packing model
  typedef struct {
    int serial;
    int len;
    int dp;
  } packet_t;

  function automatic logic [7:0] packet_byte(int serial, int index);
    int unsigned mix;
    mix = serial * 2654435761 + index * 40503 + (index >> 7) * 97;
    return mix[23:16] ^ mix[7:0];
  endfunction

  function automatic int align4(int value);
    return (value + 3) & ~3;
  endfunction

  function automatic int voq_node(int voq);
    return voq >> LOCAL_VOQ_W;
  endfunction

  packet_t stored            [VOQS] [$];
  int      head_offset       [VOQS];
  longint  emptied_at        [VOQS];
  longint  last_activity     [VOQS];
  int      backlog_bytes     [VOQS];
  int      balance           [VOQS];
  bit      pick_stopped      [VOQS];
  int      packet_serial = 0;

  function automatic int allowance_of(int voq);
    int cells;
    if (balance[voq] <= 0 || backlog_bytes[voq] == 0) return 0;
    cells = (backlog_bytes[voq] + PAYLOAD_MAX - 1) / PAYLOAD_MAX;
    if (cells > balance[voq]) cells = balance[voq];
    if (cells > 255) cells = 255;
    return cells;
  endfunction

  // Credit from the egress. After a restart of its node we count what the new incarnation granted,
  // so that no cell under that incarnation can go out without it.
  bit grants_held   [NODES];
  bit fresh_counting[NODES];
  int fresh_credit  [ VOQS];
  int fresh_cells   [ VOQS];

  function automatic void grant(int voq, int cells);
    balance[voq] += cells;
    if (fresh_counting[voq_node(voq)]) fresh_credit[voq] += cells;
  endfunction

  // Eligibility events to the DUT, in order, each released at its time
  typedef struct {
    bcf_elig_t event_data;
    longint    release_at;
  } pending_event_t;

  pending_event_t event_fifo       [$];
  longint         last_release = 0;

  function automatic void send_event(int voq, bit settle, int delay);
    pending_event_t item;
    item.event_data.voq = VOQ_W'(voq);
    item.event_data.allowance = CELLS_W'(allowance_of(voq));
    item.event_data.settle = settle;
    item.release_at = cycle + delay;
    if (item.release_at < last_release) item.release_at = last_release;
    last_release = item.release_at;
    event_fifo.push_back(item);
  endfunction

  function automatic void enqueue_packet(int voq, int len);
    packet_t packet;
    packet.serial = packet_serial++;
    packet.len = len;
    packet.dp = $urandom_range(0, 3);
    stored[voq].push_back(packet);
    backlog_bytes[voq] += SEG_HDR_BYTES + align4(len);
  endfunction

  // Buffer model state
  typedef struct {
    bcf_row_t data;
    longint   ready_at;
  } pending_row_t;

  pending_row_t row_fifo            [$];
  bcf_job_t     buf_jobs            [$];
  int           job_used_bytes = 0;
  bit           stop_latched = 1'b0;

  function automatic int next_row_cost(int voq);
    int len;
    int offset;
    int bytes;
    if (stored[voq].size() == 0) return 0;
    len = stored[voq][0].len;
    offset = head_offset[voq];
    bytes = len - offset > BEAT_BYTES ? BEAT_BYTES : len - offset;
    return align4(bytes) + (offset == 0 ? SEG_HDR_BYTES : 0);
  endfunction

  // Read one row for the job at the head, the budget being 240 bytes of stream a cell
  function automatic void read_row();
    bcf_job_t     current;
    bcf_row_t     out;
    int           voq;
    int           bytes;
    int           offset;
    int           cost;
    packet_t      packet;
    pending_row_t item;
    current = buf_jobs[0];
    voq = int'(current.queue[VOQ_W-1:0]);
    out = '0;
    out.queue = current.queue;
    if (current.cells == 0 || pick_stopped[voq] || stored[voq].size() == 0) begin
      out.job_last = 1'b1;
      out.queue_empty = stored[voq].size() == 0;
    end else begin
      packet = stored[voq][0];
      offset = head_offset[voq];
      bytes  = packet.len - offset > BEAT_BYTES ? BEAT_BYTES : packet.len - offset;
      cost   = align4(bytes) + (offset == 0 ? SEG_HDR_BYTES : 0);
      job_used_bytes += cost;
      if (job_used_bytes > PAYLOAD_MAX * int'(current.cells)) fail("buffer model broke its budget");
      for (int index = 0; index < bytes; index++) begin
        out.data[index*8+:8] = packet_byte(packet.serial, offset + index);
      end
      for (int index = bytes; index < BEAT_BYTES; index++) begin
        out.data[index*8+:8] = 8'($urandom);
      end
      out.bytes = 8'(bytes);
      out.pkt_first = offset == 0;
      out.pkt_last = offset + bytes == packet.len;
      out.pkt_len = LEN_W'(packet.len);
      out.pkt_dp = DP_W'(packet.dp);
      if (offset + bytes == packet.len) begin
        void'(stored[voq].pop_front());
        head_offset[voq] = 0;
        backlog_bytes[voq] -= SEG_HDR_BYTES + align4(packet.len);
        if (stored[voq].size() == 0) emptied_at[voq] = cycle;
      end else begin
        head_offset[voq] = offset + bytes;
      end
      out.queue_empty = stored[voq].size() == 0;
      out.job_last = out.queue_empty || stop_latched ||
          job_used_bytes + next_row_cost(voq) > PAYLOAD_MAX * int'(current.cells);
      if (stop_latched && out.job_last && !current.last) pick_stopped[voq] = 1'b1;
    end
    stop_latched = 1'b0;
    if (out.job_last) begin
      void'(buf_jobs.pop_front());
      job_used_bytes = 0;
      if (current.last) pick_stopped[voq] = 1'b0;
    end
    item.data = out;
    item.ready_at = cycle + 1;
    row_fifo.push_back(item);
  endfunction

  // Packing model
  typedef struct {
    int         voq;
    int         len;
    int         first_seg;
    int         data_bytes;
    bit         job_first;
    logic [7:0] payload[PAYLOAD_MAX];
  } expected_cell_t;

  typedef struct {
    bcf_job_t job_data;
    bit       pick_first;
  } monitor_job_t;

  expected_cell_t  expected_cells         [$];
  bcf_job_report_t expected_reports       [$];
  monitor_job_t    monitor_jobs           [$];
  bit              monitor_in_pick = 1'b0;
  expected_cell_t  open_cell;
  int              open_fill = 0;
  int              job_cells = 0;
  int              pick_cells = 0;
  int              pick_bytes = 0;
  bit              job_started = 1'b0;

  function automatic void close_cell(int voq);
    open_cell.voq = voq;
    open_cell.len = open_fill;
    open_cell.job_first = job_cells == 0;
    expected_cells.push_back(open_cell);
    open_fill = 0;
    open_cell.first_seg = SEG_NONE;
    open_cell.data_bytes = 0;
    job_cells++;
    pick_cells++;
  endfunction

  function automatic void put_byte(int voq, logic [7:0] value, bit header_start, bit is_data);
    if (header_start && open_cell.first_seg == SEG_NONE) open_cell.first_seg = open_fill;
    open_cell.payload[open_fill] = value;
    open_fill++;
    if (is_data) open_cell.data_bytes++;
    if (open_fill == PAYLOAD_MAX) close_cell(voq);
  endfunction

  function automatic void pack_row(bcf_row_t taken);
    monitor_job_t current;
    int           voq;
    int           padded;
    bcf_seg_hdr_t header;
    if (monitor_jobs.size() == 0) begin
      fail("row with no job");
      return;
    end
    current = monitor_jobs[0];
    voq = int'(taken.queue[VOQ_W-1:0]);
    if (taken.queue != current.job_data.queue) fail("row for the wrong queue");
    if (!job_started) begin
      job_started = 1'b1;
      job_cells = 0;
      open_fill = 0;
      open_cell.first_seg = SEG_NONE;
      open_cell.data_bytes = 0;
      if (current.pick_first) begin
        pick_cells = 0;
        pick_bytes = 0;
      end
    end
    if (taken.pkt_first) begin
      header.mark = SEG_MARK;
      header.rsvd = '0;
      header.dp   = taken.pkt_dp;
      header.len  = taken.pkt_len;
      for (int index = 0; index < SEG_HDR_BYTES; index++) begin
        put_byte(voq, header[index*8+:8], index == 0, 1'b0);
      end
    end
    for (int index = 0; index < int'(taken.bytes); index++) begin
      put_byte(voq, taken.data[index*8+:8], 1'b0, 1'b1);
    end
    padded = align4(int'(taken.bytes)) - int'(taken.bytes);
    for (int index = 0; index < padded; index++) begin
      put_byte(voq, 8'h00, 1'b0, 1'b0);
    end
    pick_bytes += int'(taken.bytes) + (taken.pkt_first ? SEG_HDR_BYTES : 0);
    if (taken.job_last) begin
      if (open_fill != 0) close_cell(voq);
      if (job_cells > int'(current.job_data.cells)) fail("job used more cells than its budget");
      job_started = 1'b0;
      void'(monitor_jobs.pop_front());
      if (current.job_data.last) begin
        bcf_job_report_t report;
        report.voq   = VOQ_W'(voq);
        report.cells = CELLS_W'(pick_cells);
        report.bytes = 23'(pick_bytes);
        report.last  = taken.queue_empty;
        expected_reports.push_back(report);
      end
    end
  endfunction

  // Cell checks
  int     expected_seq         [NODES];
  int     current_inc          [NODES];
  bit     restart_due          [NODES];
  int     restart_inc          [NODES];
  int     peer_state           [NODES];
  longint restart_at           [NODES];
  int     vcount_next          [ VOQS];
  bit     counting             [NODES];
  int     after_fall           [NODES];
  int     worst_after_fall = 0;
  longint cells_seen = 0;
  longint data_bytes_seen = 0;
  longint rows_taken = 0;
  longint jobs_seen = 0;
  longint picks_seen = 0;
  longint cancels_seen = 0;
  longint stops_seen = 0;
  longint restarts_seen = 0;
  longint since_reset          [    6];

  longint stale_cells = 0;

  function automatic void count_fresh_cell(int voq);
    if (!fresh_counting[voq_node(voq)]) return;
    fresh_cells[voq]++;
    if (fresh_cells[voq] > fresh_credit[voq]) begin
      fail($sformatf("voq %0d sent %0d cells to the restarted peer, which granted %0d", voq,
                     fresh_cells[voq], fresh_credit[voq]));
    end
  endfunction

  function automatic void check_cell(bcf_cell_t taken);
    expected_cell_t expected;
    bcf_cell_hdr_t  header;
    int             dst;
    int             words;
    header = bcf_cell_hdr_t'(taken.data[WORD_W-1:0]);
    if (expected_cells.size() == 0) begin
      fail("cell with none expected");
      return;
    end
    expected = expected_cells.pop_front();
    dst = voq_node(expected.voq);
    if (header.kind != KIND_DATA || header.mcast || header.rsvd0 || header.rsvd1
        || header.rsvd2 != '0 || header.crc != '0) begin
      fail($sformatf("cell header constants wrong: %h", header));
    end
    if (header.src != OWN_NODE || header.src_inc != OWN_INC) fail("cell source fields wrong");
    if (int'(header.dst) != dst) fail($sformatf("cell dst %0d, expected %0d", header.dst, dst));
    if (int'({header.port, header.tc}) != (expected.voq & 8'h7f)) fail("cell port or class wrong");
    if (int'(header.len) != expected.len) begin
      fail($sformatf("cell len %0d, expected %0d", header.len, expected.len));
    end
    if (int'(header.first_seg) != expected.first_seg) begin
      fail($sformatf(
           "cell first_seg %0d, expected %0d (len %0d)",
           header.first_seg,
           expected.first_seg,
           expected.len
           ));
    end
    words = 1 + (expected.len + WORD_BYTES - 1) / WORD_BYTES;
    if (int'(taken.words) != words) fail("cell words wrong");
    if (int'(header.vcount) != (vcount_next[expected.voq] & 8'hff)) begin
      fail($sformatf(
           "voq %0d vcount %0d, expected %0d",
           expected.voq,
           header.vcount,
           vcount_next[expected.voq] & 8'hff
           ));
    end
    vcount_next[expected.voq]++;
    for (int index = 0; index < PAYLOAD_MAX; index++) begin
      logic [7:0] want;
      want = index < expected.len ? expected.payload[index] : 8'h00;
      if (taken.data[WORD_W+index*8+:8] !== want) begin
        fail($sformatf(
             "voq %0d payload byte %0d is %h, expected %h",
             expected.voq,
             index,
             taken.data[WORD_W+index*8+:8],
             want
             ));
        break;
      end
    end

    // Sequence and incarnation, with a restart taking effect at the first cell of a later job. A
    // cell of a pick cut by the restart carries an incarnation two on from the new one, which the
    // peer drops, and it takes no sequence number.
    if (restart_due[dst] && int'(header.dst_inc) == (restart_inc[dst] + 2) % 4) begin
      stale_cells++;
    end else if (restart_due[dst] && header.seq == '0 && int'(header.dst_inc) == restart_inc[dst])
    begin
      if (!expected.job_first) fail($sformatf("dst %0d: restart taken inside a job", dst));
      restart_due[dst]  = 1'b0;
      current_inc[dst]  = restart_inc[dst];
      expected_seq[dst] = 1;
      count_fresh_cell(expected.voq);
    end else begin
      if (int'(header.seq) != expected_seq[dst]) begin
        fail($sformatf("dst %0d seq %0d, expected %0d", dst, header.seq, expected_seq[dst]));
      end
      if (int'(header.dst_inc) != current_inc[dst]) fail("cell dst_inc wrong");
      expected_seq[dst] = (expected_seq[dst] + 1) % (1 << SEQ_W);
      if (!restart_due[dst]) count_fresh_cell(expected.voq);
    end

    if (counting[dst]) begin
      after_fall[dst]++;
      if (after_fall[dst] > worst_after_fall) worst_after_fall = after_fall[dst];
      if (after_fall[dst] > K_BOUND) begin
        fail($sformatf("dst %0d took %0d cells after ready fell", dst, after_fall[dst]));
      end
    end
    cells_seen++;
    since_reset[0]++;
    data_bytes_seen += expected.data_bytes;
  endfunction

  // Readiness, backpressure and what the last cycle looked like
  logic [NODES-1:0] ready_state;
  int               ready_hold            [NODES];
  int               cell_hold = 0;
  logic             last_pending = 1'b0;
  logic [NODES-1:0] last_ready = '0;
  bit               last_row_stops = 1'b0;
  bit               row_gap;
  bit               restart_roll;
  bit               done_sent;
  int               size_class;

  // bcf_voq_ctl's side of a peer restart. The balances toward the peer are cleared a few cycles
  // after the notice, once the reports of picks ended before it are in, grants to the peer wait,
  // and restart done follows the last event queued before the clear.
  longint       clear_at           [NODES];
  longint       done_after         [NODES];
  longint       events_popped = 0;

  function automatic void clear_peer(int node);
    for (int index = 0; index < 128; index++) begin
      int voq;
      voq = node * 128 + index;
      if (voq < VOQS) begin
        balance[voq] = 0;
        fresh_credit[voq] = 0;
        fresh_cells[voq] = 0;
      end
    end
    fresh_counting[node] = 1'b1;
    done_after[node] = events_popped + event_fifo.size();
  endfunction

  function automatic void reset_models();
    event_fifo.delete();
    last_release = 0;
    row_fifo.delete();
    buf_jobs.delete();
    monitor_jobs.delete();
    expected_cells.delete();
    expected_reports.delete();
    job_used_bytes = 0;
    stop_latched = 1'b0;
    monitor_in_pick = 1'b0;
    job_started = 1'b0;
    open_fill = 0;
    for (int voq = 0; voq < VOQS; voq++) begin
      stored[voq].delete();
      head_offset[voq] = 0;
      backlog_bytes[voq] = 0;
      balance[voq] = 0;
      pick_stopped[voq] = 1'b0;
      vcount_next[voq] = 0;
      fresh_credit[voq] = 0;
      fresh_cells[voq] = 0;
    end
    for (int node = 0; node < NODES; node++) begin
      grants_held[node] = 1'b0;
      fresh_counting[node] = 1'b0;
      clear_at[node] = -1;
      done_after[node] = -1;
      expected_seq[node] = 0;
      current_inc[node] = peer_state[node];
      restart_due[node] = 1'b0;
      counting[node] = 1'b0;
      after_fall[node] = 0;
    end
    last_pending   = 1'b0;
    last_row_stops = 1'b0;
    foreach (since_reset[index]) since_reset[index] = 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_models();
      elig_valid      <= 1'b0;
      elig            <= '0;
      job_ready       <= 1'b0;
      row_valid       <= 1'b0;
      row             <= '0;
      restart_valid   <= 1'b0;
      restart         <= '0;
      restart_done_valid <= 1'b0;
      restart_done    <= '0;
      data_cell_ready <= 1'b0;
      ready_vec       <= '0;
      for (int node = 0; node < NODES; node++) peer_inc[node] <= INC_W'(peer_state[node]);
    end else begin
      cycle++;

      if (irq_event != '0) fail("interrupt cause raised");

      // Eligibility handshake
      if (elig_valid && elig_ready) begin
        void'(event_fifo.pop_front());
        events_popped++;
      end

      // Restart steps of the model
      restart_done_valid <= 1'b0;
      done_sent = 1'b0;
      for (int node = 0; node < NODES; node++) begin
        if (clear_at[node] == cycle) begin
          clear_at[node] = -1;
          clear_peer(node);
        end
        if (done_after[node] >= 0 && events_popped >= done_after[node] && !done_sent) begin
          done_sent = 1'b1;
          done_after[node] = -1;
          grants_held[node] = 1'b0;
          restart_done_valid <= 1'b1;
          restart_done.node <= NODE_W'(node);
          restart_done.incarnation <= '0;
          if (credit_unlimited) begin
            foreach (active_voqs[index]) begin
              if (voq_node(active_voqs[index]) == node) begin
                grant(active_voqs[index], 1 << 20);
                send_event(active_voqs[index], 1'b0, 0);
              end
            end
          end
        end
      end

      // Jobs: readiness at issue, then the buffer model takes them
      if (job_valid && !last_pending && job.cells != 0
          && !last_ready[job.queue[VOQ_W-1-:NODE_W]]) begin
        fail($sformatf("job for queue %0d issued while its destination was not ready", job.queue));
      end
      if (job_valid && job_ready) begin
        monitor_job_t item;
        item.job_data   = job;
        item.pick_first = !monitor_in_pick;
        monitor_in_pick = !job.last;
        monitor_jobs.push_back(item);
        buf_jobs.push_back(job);
        jobs_seen++;
        since_reset[2]++;
        if (item.pick_first) begin
          picks_seen++;
          since_reset[1]++;
        end
        if (item.pick_first && job.cells == 0) begin
          cancels_seen++;
          since_reset[4]++;
        end
        if (job.queue[VOQ_W]) fail("multicast job");
      end
      last_pending = job_valid && !job_ready;

      // A stop must follow a row, not the last of its job, whose destination was not ready or
      // has restarted
      if (job_stop && !last_row_stops) fail("job_stop without an unready row before it");
      last_row_stops = row_valid && row_ready && !row.job_last
                     && (!ready_vec[row.queue[VOQ_W-1-:NODE_W]]
                     || restart_due[row.queue[VOQ_W-1-:NODE_W]]);

      // Rows
      if (row_valid && row_ready) begin
        pack_row(row);
        void'(row_fifo.pop_front());
        rows_taken++;
      end

      // Ready falls are counted from the first cycle ready_vec is low
      for (int node = 0; node < NODES; node++) begin
        if (!ready_vec[node] && last_ready[node]) begin
          counting[node]   = 1'b1;
          after_fall[node] = 0;
        end else if (ready_vec[node]) begin
          counting[node] = 1'b0;
        end
      end
      last_ready = ready_vec;

      // Cells
      if (data_cell_valid && data_cell_ready) begin
        check_cell(data_cell);
        last_progress = cycle;
      end

      // Reports settle the VOQ after a delay, as bcf_voq_ctl would
      if (job_report_valid) begin
        bcf_job_report_t expected;
        int voq;
        since_reset[5]++;
        if (expected_reports.size() == 0) begin
          fail("report with none expected");
        end else begin
          expected = expected_reports.pop_front();
          // A pick cut by a restart of its node reports no cells, because its credit was cleared
          if (restart_due[voq_node(int'(job_report.voq))] && job_report.cells == '0) begin
            expected.cells = '0;
          end
          if (job_report !== expected) begin
            fail($sformatf("report %p, expected %p", job_report, expected));
          end
        end
        voq = int'(job_report.voq);
        last_activity[voq] = cycle;
        if (!credit_unlimited) begin
          balance[voq] -= int'(job_report.cells);
          if (balance[voq] < 0) fail($sformatf("voq %0d spent credit it did not have", voq));
          if (backlog_bytes[voq] != 0 && !grants_held[voq_node(voq)]) grant(voq, regrant_cells);
        end
        send_event(voq, 1'b1, $urandom_range(0, settle_delay_max));
      end

      // Buffer model reads one row a cycle
      if (job_stop) begin
        stop_latched = 1'b1;
        stops_seen++;
        since_reset[3]++;
      end
      row_gap = $urandom_range(0, 99) < gap_percent;
      if (row_fifo.size() < ROW_SLOTS && buf_jobs.size() != 0 && !row_gap) read_row();

      // Traffic and credit
      if (traffic_on && active_voqs.size() != 0) begin
        if ($urandom_range(0, 99) < enq_percent) begin
          int voq;
          int len;
          voq = active_voqs[$urandom_range(0, active_voqs.size()-1)];
          if (backlog_bytes[voq] < backlog_cap) begin
            size_class = $urandom_range(0, 9);
            case (size_class)
              0, 1, 2, 3: len = $urandom_range(PKT_MIN, PKT_MIN + 64);
              4, 5: len = $urandom_range(PKT_MIN, 1500);
              6: len = 236 + 240 * $urandom_range(0, 3);
              7: len = PKT_MAX;
              default: len = $urandom_range(PKT_MIN, PKT_MAX);
            endcase
            if (len > PKT_MAX) len = PKT_MAX;
            if (len < PKT_MIN) len = PKT_MIN;
            enqueue_packet(voq, len);
            send_event(voq, 1'b0, $urandom_range(0, 6));
          end
        end
        if ($urandom_range(0, 99) < grant_percent) begin
          int voq;
          voq = active_voqs[$urandom_range(0, active_voqs.size()-1)];
          if (balance[voq] < 400 && !grants_held[voq_node(voq)]) begin
            grant(voq, $urandom_range(1, grant_max));
          end
          send_event(voq, 1'b0, $urandom_range(0, 6));
        end
        if ($urandom_range(0, 99) < noise_percent) begin
          int voq;
          pending_event_t item;
          voq = active_voqs[$urandom_range(0, active_voqs.size()-1)];
          item.event_data.voq = VOQ_W'(voq);
          item.event_data.allowance = $urandom_range(0, 1) ? '0 : CELLS_W'(allowance_of(voq));
          item.event_data.settle = 1'b0;
          item.release_at = cycle > last_release ? cycle : last_release;
          last_release = item.release_at;
          event_fifo.push_back(item);
        end
      end

      // Readiness per destination
      for (int node = 0; node < NODES; node++) begin
        if (ready_hold[node] > 0) begin
          ready_hold[node]--;
          if (ready_hold[node] == 0) ready_state[node] = 1'b1;
        end else if ($urandom_range(0, 999999) < ready_fall_per_million) begin
          ready_state[node] = 1'b0;
          ready_hold[node]  = $urandom_range(1, 300);
        end
      end

      // Peer restarts, far apart for one node
      restart_valid <= 1'b0;
      restart_roll = $urandom_range(0, 999999) < restart_per_million;
      if (restart_request >= 0 || restart_roll && active_voqs.size() != 0) begin
        int node;
        node = restart_request >= 0 ? restart_request :
            voq_node(active_voqs[$urandom_range(0, active_voqs.size()-1)]);
        restart_request = -1;
        if (cycle - restart_at[node] > 5000 && !restart_due[node]) begin
          restart_at[node]  = cycle;
          restart_due[node] = 1'b1;
          restart_inc[node] = (peer_state[node] + 1) % 4;
          peer_state[node]  = restart_inc[node];
          peer_inc[node] <= INC_W'(restart_inc[node]);
          restart_valid  <= 1'b1;
          restarts_seen++;
          clear_at[node]    = cycle + 3;
          grants_held[node] = 1'b1;
          restart.node        <= NODE_W'(node);
          restart.incarnation <= INC_W'(restart_inc[node]);
        end
      end

      // Drive the next cycle
      if (event_fifo.size() != 0 && event_fifo[0].release_at <= cycle) begin
        elig_valid <= 1'b1;
        elig       <= event_fifo[0].event_data;
      end else begin
        elig_valid <= 1'b0;
      end
      job_ready <= buf_jobs.size() < JOB_SLOTS && $urandom_range(0, 99) >= job_stall_percent;
      if (row_fifo.size() != 0 && row_fifo[0].ready_at <= cycle) begin
        row_valid <= 1'b1;
        row       <= row_fifo[0].data;
      end else begin
        row_valid <= 1'b0;
      end
      if (cell_hold > 0) begin
        cell_hold--;
        data_cell_ready <= 1'b0;
      end else if ($urandom_range(0, 999) < cell_stall_percent) begin
        cell_hold = $urandom_range(1, 40);
        data_cell_ready <= 1'b0;
      end else begin
        data_cell_ready <= $urandom_range(0, 99) >= cell_stall_percent;
      end
      ready_vec <= ready_state;

      // Watchdog: cells are owed but none came
      if (expected_cells.size() != 0 && cycle - last_progress > WATCHDOG) begin
        $fatal(1, "FAIL watchdog: %0d cells owed, none for %0d cycles", expected_cells.size(),
               WATCHDOG);
      end
      if (expected_cells.size() == 0) last_progress = cycle;
    end
  end

  // Counter reads, served by the process that drives the reset
  logic [63:0] table_data;
  bit          table_error;
  int          table_request = -1;
  bit          table_done = 1'b0;

  task automatic read_counter(input int index);
    table_done = 1'b0;
    table_request = index;
    wait (table_done);
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_init();
    while (!elig_ready) @(posedge clk);
  endtask

  // Gives every VOQ with data enough credit and waits until all of it has left
  task automatic drain(input string name);
    longint started;
    traffic_on = 1'b0;
    ready_fall_per_million = 0;
    restart_per_million = 0;
    noise_percent = 0;
    for (int node = 0; node < NODES; node++) begin
      ready_hold[node]  = 0;
      ready_state[node] = 1'b1;
    end
    wait_cycles(400);
    started = cycle;
    forever begin
      int owed = 0;
      for (int voq = 0; voq < VOQS; voq++) begin
        if (stored[voq].size() != 0) begin
          owed++;
          if (cycle - last_activity[voq] > 2000) begin
            if (allowance_of(voq) == 0 && !grants_held[voq_node(voq)]) grant(voq, 64);
            send_event(voq, 1'b0, 0);
            last_activity[voq] = cycle;
          end
        end
      end
      if (owed == 0 && expected_cells.size() == 0 && expected_reports.size() == 0
          && buf_jobs.size() == 0 && monitor_jobs.size() == 0 && row_fifo.size() == 0) begin
        break;
      end
      if (cycle - started > 400000) begin
        $fatal(1, "FAIL %s drain stuck: %0d VOQs hold data, %0d cells owed", name, owed,
               expected_cells.size());
      end
      @(posedge clk);
    end
    wait_cycles(50);
  endtask

  task automatic choose_voqs(input int count);
    active_voqs.delete();
    while (active_voqs.size() < count) begin
      int node;
      int voq;
      bit seen;
      node = $urandom_range(0, NODE_SLOTS - 1);
      voq  = node * 128 + $urandom_range(0, 127);
      seen = 1'b0;
      foreach (active_voqs[index]) seen |= active_voqs[index] == voq;
      if (!seen) active_voqs.push_back(voq);
      if (active_voqs.size() < count && $urandom_range(0, 1)) begin
        voq  = node * 128 + $urandom_range(0, 127);
        seen = 1'b0;
        foreach (active_voqs[index]) seen |= active_voqs[index] == voq;
        if (!seen) active_voqs.push_back(voq);
      end
    end
  endtask

  // One VOQ kept full of packets of one size, with unlimited credit
  task automatic stream(input int len, input int measure, output real gbps, output real rows);
    int     voq;
    longint bytes_before;
    longint rows_before;
    longint start;
    voq = active_voqs[0];
    credit_unlimited = 1'b1;
    gap_percent = 0;
    job_stall_percent = 0;
    cell_stall_percent = 0;
    settle_delay_max = 0;
    balance[voq] = 1 << 20;
    for (int step = 0; step < 2000 + measure; step++) begin
      if (step == 2000) begin
        bytes_before = data_bytes_seen;
        rows_before = rows_taken;
        start = cycle;
      end
      if (backlog_bytes[voq] < 300 * PAYLOAD_MAX) begin
        while (backlog_bytes[voq] < 400 * PAYLOAD_MAX) enqueue_packet(voq, len);
        send_event(voq, 1'b0, 0);
      end
      if (step % 6000 == 3000) restart_request = voq_node(voq);
      @(posedge clk);
    end
    gbps = real'(data_bytes_seen - bytes_before) * 8.0 * CLOCK_GHZ / real'(cycle - start);
    rows = real'(rows_taken - rows_before) / real'(cycle - start);
    drain($sformatf("stream %0d", len));
    credit_unlimited = 1'b0;
    balance[voq] = 0;
  endtask

  // Every VOQ in the list gets packets and just enough credit, all at once. With several packets
  // of one size each, round robin must empty them all within a short spread of each other.
  task automatic burst(input int voqs[$], input int packets, input int len, input string name,
                       output real rows);
    longint rows_before;
    longint start;
    longint first_empty;
    longint last_empty;
    foreach (voqs[index]) begin
      for (int count = 0; count < packets; count++) begin
        enqueue_packet(voqs[index], len > 0 ? len : $urandom_range(PKT_MIN, 2 * PKT_MIN));
      end
      balance[voqs[index]] = 0;
      grant(voqs[index], regrant_cells);
      send_event(voqs[index], 1'b0, 0);
    end
    rows_before = rows_taken;
    start = cycle;
    drain(name);
    rows = real'(rows_taken - rows_before) / real'(cycle - start);
    if (packets > 1) begin
      first_empty = cycle;
      last_empty  = start;
      foreach (voqs[index]) begin
        if (emptied_at[voqs[index]] < first_empty) first_empty = emptied_at[voqs[index]];
        if (emptied_at[voqs[index]] > last_empty) last_empty = emptied_at[voqs[index]];
      end
      if ((last_empty - first_empty) * 4 > cycle - start) begin
        fail($sformatf(
             "%s: VOQs emptied over %0d of %0d cycles, round robin is unfair",
             name,
             last_empty - first_empty,
             cycle - start
             ));
      end
    end
  endtask

  task automatic quiet_traffic();
    gap_percent = 0;
    job_stall_percent = 0;
    cell_stall_percent = 0;
    noise_percent = 0;
    settle_delay_max = 4;
  endtask

  task automatic check_counters();
    longint counters[6];
    for (int index = 0; index < 6; index++) begin
      read_counter(index);
      counters[index] = longint'(table_data);
      if (table_error) fail("counter read answered with an error");
      if (counters[index] != since_reset[index]) begin
        fail($sformatf(
             "counter %0d reads %0d, testbench saw %0d", index, counters[index], since_reset[index]
             ));
      end
    end
  endtask

  // A peer restarts while we hold allowances toward it and while a long pick toward it is held up by
  // spray. Nothing may reach the new incarnation beyond what it granted, and the picks of the old
  // credit must report no cells once that credit is cleared.
  task automatic restart_case();
    localparam int PEER = 3;
    int     voqs[$];
    int     long_voq;
    longint notice_at;
    quiet_traffic();
    ready_fall_per_million = 0;
    restart_per_million = 0;
    for (int index = 0; index < 4; index++) voqs.push_back(PEER * 128 + index * 9);
    long_voq = PEER * 128 + 77;

    // Allowances offered while the peer is not ready, then its restart
    ready_hold[PEER]  = 0;
    ready_state[PEER] = 1'b0;
    wait_cycles(20);
    foreach (voqs[index]) begin
      for (int count = 0; count < 6; count++) enqueue_packet(voqs[index], 1000);
      grant(voqs[index], 12);
      send_event(voqs[index], 1'b0, 0);
    end
    wait_cycles(50);

    // The old allowances again, as events still on their way when the notice comes
    foreach (voqs[index]) send_event(voqs[index], 1'b0, 6);
    restart_request = PEER;
    wait_cycles(10);
    while (grants_held[PEER]) @(posedge clk);
    ready_state[PEER] = 1'b1;
    wait_cycles(300);
    grant(voqs[0], 4);
    send_event(voqs[0], 1'b0, 0);
    wait_cycles(5000);

    // A pick of 200 cells held up by spray a few cells in
    for (int count = 0; count < 8; count++) enqueue_packet(long_voq, PKT_MAX);
    grant(long_voq, 200);
    send_event(long_voq, 1'b0, 0);
    while (vcount_next[long_voq] < 3) @(posedge clk);
    cell_hold = 400;
    wait_cycles(100);
    restart_request = PEER;
    notice_at = cycle;
    wait_cycles(10);
    if (restarts_seen != 2) fail("the second restart was not made");
    drain("restart");
    $display("restart case: %0d cells of cut picks, restart made at cycle %0d", stale_cells,
             notice_at);
    check_counters();
  endtask

  // Test sequence
  string only_test = "";

  initial begin
    real gbps_large;
    real rows_large;
    real gbps_small;
    real rows_small;
    real rows_all;
    real rows_hotspot;
    real rows_lost;
    int every_voq[$];
    int one_node[$];
    int four_nodes[$];
    real rows_four;

    csr = '0;
    csr.node = OWN_NODE;
    csr.incarnation = OWN_INC;
    csr.enable = 1'b1;
    ready_state = '0;
    for (int node = 0; node < NODES; node++) begin
      peer_state[node] = $urandom_range(0, 3);
      restart_at[node] = -100000;
      ready_hold[node] = 0;
    end
    for (int node = 0; node < NODE_SLOTS; node++) ready_state[node] = 1'b1;

    wait (rst_n);
    void'($value$plusargs("test=%s", only_test));
    if (only_test == "restart") begin
      wait_init();
      restart_case();
      wait (copy_test_done);
      if (errors == 0) begin
        $display("PASS");
        clock_on = 1'b0;
      end else begin
        $fatal(1, "FAIL %0d errors, the first is reported above", errors);
      end
    end else if (only_test != "") begin
      $fatal(1, "FAIL unknown test %s", only_test);
    end else begin
      // Random traffic over many VOQs, with stalls, ready falls and restarts
      choose_voqs(48);
      traffic_on = 1'b1;
      wait_init();
      wait_cycles(150000);

      // Reset under traffic, at an odd time within the cycle
      reset_at = cycle + 1;
      wait_cycles(4);
      if (elig_ready) fail("events accepted before the buffer sweep finished");
      wait_init();
      $display("[%0d] reset under traffic done", cycle);

      // Small grants and fast ready changes, so picks are short and often stopped or cancelled
      choose_voqs(32);
      grant_max = 3;
      noise_percent = 8;
      ready_fall_per_million = 3000;
      restart_per_million = 100;
      traffic_on = 1'b1;
      wait_cycles(150000);
      drain("random");
      check_counters();

      // Every VOQ turns on at once with one cell of credit
      quiet_traffic();
      grant_max = 16;
      regrant_cells = 1;
      for (int voq = 0; voq < VOQS; voq++) every_voq.push_back(voq);
      burst(every_voq, 1, 0, "every VOQ", rows_all);

      // One destination, all of its VOQs, one cell a pick
      for (int index = 0; index < 128; index++) one_node.push_back(5 * 128 % VOQS + index);
      burst(one_node, 12, 2 * PKT_MIN, "hotspot", rows_hotspot);

      // Four destinations with 32 VOQs each
      for (int node = 0; node < 4; node++) begin
        for (int index = 0; index < 32; index++) begin
          four_nodes.push_back((node * 3 + 1) * 128 % VOQS + index * 4);
        end
      end
      burst(four_nodes, 8, 2 * PKT_MIN, "four destinations", rows_four);

      // Reset in the middle of a burst, then a burst again
      reset_at = cycle + VOQS / 3;
      burst(every_voq, 1, 0, "every VOQ, reset", rows_lost);
      wait_init();
      burst(one_node, 12, 2 * PKT_MIN, "hotspot after reset", rows_hotspot);
      check_counters();
      regrant_cells = 0;

      // Single-VOQ throughput
      choose_voqs(1);
      stream(PKT_MAX, 40000, gbps_large, rows_large);
      stream(PKT_MIN, 40000, gbps_small, rows_small);

      $display("single VOQ, %0d-byte packets: %0.1f Gb/s, %0.3f rows a cycle", PKT_MAX, gbps_large,
               rows_large);
      $display("single VOQ, %0d-byte packets: %0.1f Gb/s, %0.3f rows a cycle", PKT_MIN, gbps_small,
               rows_small);
      $display("every VOQ at once, one cell each: %0.3f rows a cycle", rows_all);
      $display("128 VOQs of one destination, one cell a pick: %0.3f rows a cycle", rows_hotspot);
      $display("32 VOQs each of four destinations, one cell a pick: %0.3f rows a cycle", rows_four);
      $display("cells %0d, jobs %0d, picks %0d, cancels %0d, stops %0d, restarts %0d", cells_seen,
               jobs_seen, picks_seen, cancels_seen, stops_seen, restarts_seen);
      $display("cells of picks cut by a restart: %0d", stale_cells);
      $display("worst cells to one destination after its ready fell: %0d (bound %0d)",
               worst_after_fall, K_BOUND);
      if (gbps_large < TARGET_GBPS) fail("single VOQ with large packets below 400 Gb/s");
      if (rows_small < 0.95) fail("single VOQ with small packets below 0.95 rows a cycle");
      if (stops_seen == 0 || cancels_seen == 0 || restarts_seen == 0) begin
        fail("no stop, cancel or restart was exercised");
      end

      wait (copy_test_done);
      if (errors == 0) begin
        $display("PASS");
        clock_on = 1'b0;
      end else begin
        $fatal(1, "FAIL %0d errors, the first is reported above", errors);
      end
    end
  end

  // Multicast copies through a packer of their own
  // We play the dequeue engine and the replication engine for a second packer and check every cell
  // of every copy: one packet per copy, the destination's sequence numbers, vcounts counted from
  // the copy's own, and a copy cut short a few rows after its node's ready bit fell.
  localparam int unsigned COPIES = 400;

  typedef struct {
    int serial;
    int len;
    int dp;
    int node;
    int port;
    int tc;
    int vcount;
    int cells;
  } copy_plan_t;

  typedef struct {
    bcf_cell_hdr_t header;
    logic [PAYLOAD_MAX*8-1:0] payload;
  } copy_cell_t;

  logic                               copy_rst_n = 1'b0;
  logic                               copy_row_valid = 1'b0;
  logic                               copy_row_ready;
  bcf_row_t                           copy_row;
  logic                               copy_valid;
  bcf_mcast_copy_t                    copy;
  logic            [    NODES-1:0]    copy_ready_vec = '1;
  logic                               copy_stop;
  logic                               copy_cell_valid;
  logic                               copy_cell_ready = 1'b0;
  bcf_cell_t                          copy_cell;
  logic                               copy_init_done;
  logic                               copy_track_ready;
  logic                               copy_close_valid;
  logic            [  QUEUE_W-1:0]    copy_close_queue;
  logic                               copy_report_valid;
  bcf_job_report_t                    copy_report;
  logic            [    NODES-1:0][INC_W-1:0] copy_peer_inc;

  bcf_ing_pack #(
      .CFG(CFG)
  ) u_copy_pack (
      .clk             (clk),
      .rst_n           (copy_rst_n),
      .node            (OWN_NODE),
      .incarnation     (OWN_INC),
      .init_done       (copy_init_done),
      .row_valid       (copy_row_valid),
      .row_ready       (copy_row_ready),
      .row             (copy_row),
      .track_valid     (1'b0),
      .track_ready     (copy_track_ready),
      .track_queue     ('0),
      .track_cells     ('0),
      .track_first     (1'b0),
      .track_last      (1'b0),
      .copy_valid      (copy_valid),
      .copy            (copy),
      .ready_vec       (copy_ready_vec),
      .job_stop        (copy_stop),
      .close_valid     (copy_close_valid),
      .close_queue     (copy_close_queue),
      .job_report_valid(copy_report_valid),
      .job_report      (copy_report),
      .data_cell_valid (copy_cell_valid),
      .data_cell_ready (copy_cell_ready),
      .data_cell       (copy_cell),
      .restart_valid   (1'b0),
      .restart         ('0),
      .peer_inc        (copy_peer_inc)
  );

  copy_plan_t copy_port[$];
  copy_plan_t copy_rows[$];
  copy_cell_t copy_expected[$];
  bcf_cell_t  copy_seen[$];
  copy_plan_t copy_current;
  bit         copy_active = 1'b0;
  bit         copy_cut = 1'b0;
  bit         copy_row_taken = 1'b0;
  int         copy_offset = 0;
  int         copy_serial = 1000000;
  int         copy_seq[NODES];
  int         copy_cells_seen = 0;
  int         copy_cuts = 0;
  bit         copy_test_done = 1'b0;

  function automatic int copy_cells_of(input int len);
    return (SEG_HDR_BYTES + (len + 3) / 4 * 4 + PAYLOAD_MAX - 1) / PAYLOAD_MAX;
  endfunction

  // The cells a copy must make from the bytes its rows delivered
  function automatic void expect_copy(input copy_plan_t plan, input int delivered);
    int stream;
    int cells;
    bcf_seg_hdr_t seg;
    logic [7:0] bytes[$];
    seg = '{mark: SEG_MARK, rsvd: '0, dp: DP_W'(plan.dp), len: LEN_W'(plan.len)};
    for (int index = 0; index < SEG_HDR_BYTES; index++) bytes.push_back(seg[8*index+:8]);
    for (int index = 0; index < delivered; index++) bytes.push_back(packet_byte(plan.serial, index));
    while (bytes.size() % 4 != 0) bytes.push_back(8'h00);
    stream = bytes.size();
    cells = (stream + PAYLOAD_MAX - 1) / PAYLOAD_MAX;
    if (delivered == plan.len && cells != plan.cells) fail("copy part count differs from its plan");
    for (int part = 0; part < cells; part++) begin
      copy_cell_t next;
      int len;
      len = stream - part * PAYLOAD_MAX > PAYLOAD_MAX ? PAYLOAD_MAX : stream - part * PAYLOAD_MAX;
      next.header = '0;
      next.header.kind = KIND_DATA;
      next.header.mcast = 1'b1;
      next.header.src = OWN_NODE;
      next.header.dst = NODE_W'(plan.node);
      next.header.src_inc = OWN_INC;
      next.header.dst_inc = copy_peer_inc[plan.node];
      next.header.seq = SEQ_W'(copy_seq[plan.node]);
      next.header.port = PORT_W'(plan.port);
      next.header.tc = CLASS_W'(plan.tc);
      next.header.vcount = VCOUNT_W'(plan.vcount + part);
      next.header.first_seg = part == 0 ? '0 : SEG_NONE;
      next.header.len = PAYLOAD_W'(len);
      next.payload = '0;
      for (int index = 0; index < len; index++) begin
        next.payload[8*index+:8] = bytes[part*PAYLOAD_MAX+index];
      end
      copy_seq[plan.node]++;
      copy_expected.push_back(next);
    end
  endfunction

  // Replication engine: the copy port shows the oldest copy whose first row has not been taken
  assign copy_valid = copy_port.size() != 0;
  assign copy = copy_port.size() != 0 ? bcf_mcast_copy_t'{
          node: NODE_W'(copy_port[0].node),
          port: PORT_W'(copy_port[0].port),
          tc: CLASS_W'(copy_port[0].tc),
          vcount: VCOUNT_W'(copy_port[0].vcount),
          cells: COPY_CELLS_W'(copy_port[0].cells)
      } : '0;

  // Dequeue engine: rows of one copy after another, a stop ending the copy at the next row
  always @(negedge clk) begin
    if (copy_rst_n && (!copy_row_valid || copy_row_taken)) begin
      copy_row_valid <= 1'b0;
      if (!copy_active && copy_rows.size() != 0) begin
        copy_current = copy_rows.pop_front();
        copy_active = 1'b1;
        copy_cut = 1'b0;
        copy_offset = 0;
      end
      if (copy_active && $urandom_range(99) >= 10) begin
        int left;
        int bytes;
        bcf_row_t next;
        left = copy_current.len - copy_offset;
        bytes = left > BEAT_BYTES ? BEAT_BYTES : left;
        next = '0;
        for (int index = 0; index < bytes; index++) begin
          next.data[8*index+:8] = packet_byte(copy_current.serial, copy_offset + index);
        end
        next.bytes = 8'(bytes);
        next.pkt_first = copy_offset == 0;
        next.pkt_last = left <= BEAT_BYTES;
        next.pkt_len = LEN_W'(left);
        next.pkt_dp = DP_W'(copy_current.dp);
        next.job_last = left <= BEAT_BYTES || copy_cut;
        next.queue = QUEUE_W'(MCAST_QUEUE_BASE + copy_current.tc);
        copy_row <= next;
        copy_row_valid <= 1'b1;
        copy_offset += bytes;
        if (next.job_last) begin
          if (copy_cut && left > BEAT_BYTES) copy_cuts++;
          expect_copy(copy_current, copy_offset);
          copy_active = 1'b0;
        end
      end
    end
    copy_cell_ready <= $urandom_range(99) < 75;
    if (copy_active && $urandom_range(999) < 8) begin
      copy_ready_vec[copy_current.node] <= 1'b0;
    end else if ($urandom_range(999) < 10) begin
      int node;
      node = $urandom_range(NODES - 1);
      copy_ready_vec[node] <= !copy_ready_vec[node];
    end else if ($urandom_range(99) < 5) begin
      copy_ready_vec <= '1;
    end
  end

  always @(posedge clk) begin
    copy_row_taken <= copy_row_valid && copy_row_ready;
    if (copy_row_valid && copy_row_ready && copy_row.pkt_first) begin
      if (copy_port.size() == 0) fail("copy row without a copy");
      else void'(copy_port.pop_front());
    end
    if (copy_stop && copy_active) copy_cut = 1'b1;
    if (copy_close_valid || copy_report_valid || copy_track_ready) begin
      fail("a copy row closed a pick or reported a job");
    end
    // A copy's cells can leave before its last row settles what they should be, so cells wait
    // here for their expectation
    if (copy_cell_valid && copy_cell_ready) begin
      copy_seen.push_back(copy_cell);
      copy_cells_seen++;
    end
    while (copy_seen.size() != 0 && copy_expected.size() != 0) begin
      bcf_cell_t got;
      bcf_cell_hdr_t header;
      copy_cell_t want;
      got = copy_seen.pop_front();
      header = bcf_cell_hdr_t'(got.data[127:0]);
      want = copy_expected.pop_front();
      if (header != want.header) begin
        fail($sformatf("copy cell header %h, expected %h", header, want.header));
      end
      for (int index = 0; index < int'(want.header.len); index++) begin
        if (got.data[128+8*index+:8] != want.payload[8*index+:8]) begin
          fail($sformatf("copy cell to node %0d byte %0d differs", header.dst, index));
          break;
        end
      end
      if (int'(got.words) != 1 + (int'(want.header.len) + 15) / 16) fail("copy cell word count");
    end
  end

  initial begin
    for (int node = 0; node < NODES; node++) begin
      copy_seq[node] = 0;
      copy_peer_inc[node] = INC_W'($urandom_range(3));
    end
    repeat (4) @(posedge clk);
    #0.5 copy_rst_n = 1'b1;
    wait (copy_init_done);
    for (int index = 0; index < COPIES; index++) begin
      copy_plan_t plan;
      plan.serial = copy_serial++;
      case ($urandom_range(3))
        0: plan.len = $urandom_range(PKT_MIN, 2 * BEAT_BYTES);
        1: plan.len = PKT_MAX - $urandom_range(3);
        default: plan.len = $urandom_range(PKT_MIN, PKT_MAX);
      endcase
      plan.dp = $urandom_range(3);
      plan.node = $urandom_range(NODES - 1);
      plan.port = $urandom_range(15);
      plan.tc = $urandom_range(7);
      plan.vcount = $urandom_range(255);
      plan.cells = copy_cells_of(plan.len);
      copy_port.push_back(plan);
      copy_rows.push_back(plan);
      while (copy_rows.size() > 2) @(negedge clk);
    end
    while (copy_rows.size() != 0 || copy_active || copy_expected.size() != 0) @(negedge clk);
    repeat (20) @(negedge clk);
    if (copy_seen.size() != 0) fail("copy cells beyond the copies");
    if (copy_port.size() != 0) fail("copies left on the port");
    if (copy_cuts == 0) fail("no copy was cut short by a ready bit");
    $display("copies: %0d copies, %0d cells, %0d cut short", COPIES, copy_cells_seen, copy_cuts);
    copy_test_done = 1'b1;
  end

  // Resets, asserted and released between clock edges, each followed by a counter read in the
  // first cycle out of reset
  longint reset_at = -1;

  task automatic table_read(input int index);
    tbl_req_valid    <= 1'b1;
    tbl_req          <= '0;
    tbl_req.table_id <= TABLE_ING_COUNTERS;
    tbl_req.index    <= COUNTER_BASE + 16'(index);
    @(posedge clk);
    tbl_req_valid <= 1'b0;
    for (int wait_cycles = 0; wait_cycles < 16; wait_cycles++) begin
      @(posedge clk);
      if (tbl_rsp_valid) begin
        table_data  = tbl_rsp.rdata;
        table_error = tbl_rsp.error;
        return;
      end
    end
    fail("no table answer within 16 cycles");
  endtask

  task automatic read_after_reset();
    table_read(0);
    if (table_data != '0 || table_error) fail("counter read in the first cycle after reset");
  endtask

  initial begin
    rst_n = 1'b0;
    tbl_req_valid <= 1'b0;
    tbl_req <= '0;
    #7.3;
    rst_n = 1'b1;
    read_after_reset();
    forever begin
      @(posedge clk);
      if (cycle == reset_at) begin
        #0.7;
        rst_n = 1'b0;
        #2.3;
        rst_n = 1'b1;
        read_after_reset();
      end else if (table_request >= 0) begin
        table_read(table_request);
        table_request = -1;
        table_done = 1'b1;
      end
    end
  end

  // Cycle watchdog
  initial begin
    repeat (1000) begin
      #5000;
      if (!clock_on) break;
    end
    if (clock_on) $fatal(1, "FAIL watchdog: the test ran past its cycle limit");
  end

endmodule
