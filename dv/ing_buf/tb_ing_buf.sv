// bcf_ing_buf testbench, driven through bcf_ing_seg on the AXI port
module tb_ing_buf;
  import bcf_pkg::*;

`ifdef TB_FULL
  localparam bcf_cfg_t CFG = BCF_CFG_FULL;
`else
  localparam bcf_cfg_t CFG = BCF_CFG_PNR;
`endif

  localparam int unsigned BUFFERS = CFG.buffers;
  localparam int unsigned QUEUES = CFG.voqs + CLASSES;
  localparam int unsigned NODE_LIMIT = CFG.voqs / (CFG.ports * CFG.classes);
  localparam int unsigned ROW_BYTES = BEAT_BYTES;
  localparam int unsigned MAX_BEATS = PKT_MAX / ROW_BYTES;
  localparam int unsigned STOP_ROWS = 4;
  localparam int unsigned WATCHDOG = 3_000_000;

  // Ingress counters, TABLE_ING_COUNTERS
  localparam int unsigned SEG_PASSED = 'h0000;
  localparam int unsigned SEG_BAD_PORT = 'h0002;
  localparam int unsigned SEG_BAD_CLASS = 'h0003;
  localparam int unsigned SEG_UNREADY = 'h0004;
  localparam int unsigned SEG_CLOSED = 'h0005;
  localparam int unsigned SEG_BAD_KEEP = 'h0006;
  localparam int unsigned SEG_BAD_LENGTH = 'h0007;
  localparam int unsigned SEG_REFUSED = 'h0008;
  localparam int unsigned SEG_CUT = 'h0009;
  localparam int unsigned BUF_FLUSHED = 'h0100;
  localparam int unsigned BUF_GAUGE = 'h0101;

  // Internal counts of bcf_ing_buf, read through the hierarchy
  localparam int unsigned BUF_ENQUEUED = 0;
  localparam int unsigned BUF_REFUSED = 1;
  localparam int unsigned BUF_REFUSED_CAP = 2;
  localparam int unsigned BUF_ROWS_READ = 4;

  typedef enum int {
    FATE_ENQ,
    FATE_PORT,
    FATE_CLASS,
    FATE_UNREADY,
    FATE_CLOSED,
    FATE_KEEP,
    FATE_LENGTH,
    FATE_ABORT_KEEP,
    FATE_ABORT_LENGTH,
    FATE_REFUSED,
    FATE_CUT,
    FATES
  } fate_e;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  bcf_csr_t csr;

  // The clock starts after reset has fallen, so every flop sees an asynchronous reset
  initial begin
    #4;
    forever #1 clk = !clk;
  end

  // DUT
  logic s_axis_tvalid, s_axis_tready, s_axis_tlast;
  logic [DATA_W-1:0] s_axis_tdata;
  logic [KEEP_W-1:0] s_axis_tkeep;
  bcf_in_user_t s_axis_tuser;
  logic [NODES-1:0] ready_vec;
  logic [CLASSES-1:0] close_voq, close_mcast, mcast_full, classes_empty;
  logic mcast_enq_valid;
  bcf_mcast_enq_t mcast_enq;
  logic flush_valid, flush_ready, flush_done;
  bcf_voq_flush_t flush;
  logic mcast_job_valid, mcast_job_ready;
  bcf_mcast_job_t mcast_job;
  logic adm_req_valid, adm_rsp_valid;
  bcf_adm_req_t adm_req;
  bcf_adm_rsp_t adm_rsp;
  logic beat_valid;
  logic cut_valid;
  bcf_beat_t beat;
  logic enq_valid;
  bcf_enq_t enq;
  logic job_valid, job_ready, job_stop;
  bcf_job_t job;
  logic row_valid, row_ready;
  bcf_row_t row;
  logic tbl_req_valid, seg_rsp_valid, buf_rsp_valid;
  bcf_tbl_req_t tbl_req;
  bcf_tbl_rsp_t seg_rsp, buf_rsp;
  logic [IRQ_COUNT-1:0] seg_irq, buf_irq;
  logic held_query_valid = 1'b0;
  logic [VOQ_W-1:0] held_query = '0;
  logic held_answer_valid;
  logic [BUF_W:0] held_answer;

  bcf_ing_seg #(
      .CFG(CFG)
  ) u_seg (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr          (csr),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .ready_vec    (ready_vec),
      .close_voq    (close_voq),
      .close_mcast  (close_mcast),
      .adm_req_valid(adm_req_valid),
      .adm_req      (adm_req),
      .adm_rsp_valid(adm_rsp_valid),
      .adm_rsp      (adm_rsp),
      .beat_valid   (beat_valid),
      .beat         (beat),
      .cut_valid    (cut_valid),
      .tbl_req_valid(tbl_req_valid),
      .tbl_req      (tbl_req),
      .tbl_rsp_valid(seg_rsp_valid),
      .tbl_rsp      (seg_rsp),
      .irq_event    (seg_irq)
  );

  bcf_ing_buf #(
      .CFG(CFG)
  ) u_buf (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr           (csr),
      .adm_req_valid (adm_req_valid),
      .adm_req       (adm_req),
      .adm_rsp_valid (adm_rsp_valid),
      .adm_rsp       (adm_rsp),
      .beat_valid    (beat_valid),
      .beat          (beat),
      .enq_valid     (enq_valid),
      .enq           (enq),
      .mcast_enq_valid(mcast_enq_valid),
      .mcast_enq     (mcast_enq),
      .mcast_full    (mcast_full),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job           (job),
      .job_stop_valid(job_stop),
      .mcast_job_valid(mcast_job_valid),
      .mcast_job_ready(mcast_job_ready),
      .mcast_job     (mcast_job),
      .row_valid     (row_valid),
      .row_ready     (row_ready),
      .row           (row),
      .cut_valid     (cut_valid),
      .flush_valid   (flush_valid),
      .flush_ready   (flush_ready),
      .flush         (flush),
      .flush_done    (flush_done),
      .classes_empty (classes_empty),
      .tbl_req_valid (tbl_req_valid),
      .tbl_req       (tbl_req),
      .tbl_rsp_valid (buf_rsp_valid),
      .tbl_rsp       (buf_rsp),
      .irq_event     (buf_irq),
      .held_query_valid(held_query_valid),
      .held_query    (held_query),
      .held_answer_valid(held_answer_valid),
      .held_answer   (held_answer)
  );

  int unsigned cycle = 0;
  int unsigned errors = 0;

  task automatic fail(input string text);
    errors++;
    $display("[%0d] ERROR %s", cycle, text);
    if (errors > 20) begin
      $display("FAIL too many errors");
      $fatal(1);
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Packet bytes are a hash of the packet number and the byte offset
  function automatic logic [31:0] pkt_word(input int id, input int word);
    logic [31:0] mix;
    mix = 32'(id) * 32'h9e37_79b1 ^ 32'(word) * 32'h85eb_ca77;
    mix ^= mix >> 15;
    mix *= 32'h2c1b_3c6d;
    return mix ^ (mix >> 13);
  endfunction

  function automatic logic [7:0] pkt_byte(input int id, input int offset);
    return pkt_word(id, offset / 4) [8*(offset%4)+:8];
  endfunction

  class Packet;
    int id;
    int len;
    int beats;
    int queue;
    int tc;
    int dp;
    int keep_fault;
    fate_e fate;
    int enq_cycle;
    bcf_in_user_t user;
  endclass

  // Test knobs
  int gap_pct = 0;
  int mid_gap_pct = 0;
  int ready_pct = 100;
  int stop_pct = 0;
  int zero_close_pct = 0;
  int cancel_pct = 0;
  int job_cells_max = 16;
  int allowance_min = 1;
  int allowance_max = 40;
  int mcast_pct = 6;
  bit mcast_on = 1'b0;
  bit mcast_single = 1'b0;
  bit sched_on = 1'b1;
  int picks_ahead = 4;
  bit allowance_backlog = 1'b0;
  bit pace = 1'b1;
  int gap_fixed = 0;

  // Model state
  Packet pkts[int];
  Packet tx_list[$];
  Packet expect_enq[$];
  int q_list[QUEUES][$];
  int q_off[QUEUES];
  bit q_busy[QUEUES];
  bit q_owed[QUEUES];
  int next_id = 1;
  int fate_count[FATES];
  int seen_enq = 0;
  int rows_data = 0;
  int rows_empty = 0;
  int beats_sent = 0;
  int beats_written = 0;
  int stops = 0;

  function automatic int queue_of(input bcf_in_user_t user);
    if (user.mcast) return CFG.voqs + int'(user.tc);
    return (int'(user.node) * CFG.ports + int'(user.port)) * CFG.classes + int'(user.tc);
  endfunction

  function automatic int model_queue(input int queue_number);
    if (queue_number >= MCAST_QUEUE_BASE) return CFG.voqs + (queue_number - MCAST_QUEUE_BASE);
    return queue_number;
  endfunction

  // Fate of a packet by the intake rules: first-beat checks in order, then faults in later beats
  function automatic fate_e predict(input Packet p);
    int classes;
    classes = csr.classes8 ? 8 : 4;
    if (p.user.mcast ? int'(p.user.group) >= CFG.groups
                     : int'(p.user.node) >= NODE_LIMIT || int'(p.user.port) >= CFG.ports)
      return FATE_PORT;
    if (int'(p.user.tc) >= classes) return FATE_CLASS;
    if (!p.user.mcast && !ready_vec[p.user.node]) return FATE_UNREADY;
    if (p.user.mcast ? close_mcast[p.user.tc] : close_voq[p.user.tc]) return FATE_CLOSED;
    if (p.keep_fault == 0) return FATE_KEEP;
    if (p.beats == 1 && p.len < PKT_MIN) return FATE_LENGTH;
    if (p.user.mcast && mcast_full[p.user.tc]) return FATE_REFUSED;
    if (q_owed[queue_of(p.user)]) return FATE_REFUSED;
    for (int index = 1; index < p.beats; index++) begin
      if (index == p.keep_fault) return FATE_ABORT_KEEP;
      if (index >= int'(MAX_BEATS)) return FATE_ABORT_LENGTH;
    end
    return FATE_ENQ;
  endfunction

  function automatic bcf_in_user_t good_user(input int node, input int port, input int tc,
                                             input bit mcast);
    bcf_in_user_t user;
    user = '0;
    user.node = NODE_W'(node);
    user.port = PORT_W'(port);
    user.tc = CLASS_W'(tc);
    user.dp = DP_W'($urandom_range(3));
    user.mcast = mcast;
    user.group = GROUP_W'($urandom);
    return user;
  endfunction

  function automatic bcf_in_user_t random_user();
    int classes;
    classes = csr.classes8 ? 8 : 4;
    return good_user(
        $urandom_range(
            NODE_LIMIT - 1
        ),
        $urandom_range(
            CFG.ports - 1
        ),
        $urandom_range(
            classes - 1
        ),
        $urandom_range(
            99) < mcast_pct
    );
  endfunction

  function automatic Packet make_packet(input int len, input bcf_in_user_t user,
                                        input int keep_fault = -1);
    Packet p;
    p = new();
    p.id = next_id++;
    p.len = len;
    p.beats = (len + ROW_BYTES - 1) / ROW_BYTES;
    p.user = user;
    p.queue = queue_of(user);
    p.tc = int'(user.tc);
    p.dp = int'(user.dp);
    p.keep_fault = keep_fault;
    p.fate = predict(p);
    return p;
  endfunction

  task automatic send(input Packet p);
    tx_list.push_back(p);
  endtask

  function automatic int random_len();
    case ($urandom_range(
        5
    ))
      0: return $urandom_range(127, 64);
      1: return $urandom_range(300, 64);
      2: return PKT_MAX - $urandom_range(ROW_BYTES);
      default: return $urandom_range(PKT_MAX, PKT_MIN);
    endcase
  endfunction

  // AXI master
  Packet tx_pkt;
  int tx_beat;
  int tx_idle = 0;

  function automatic logic [KEEP_W-1:0] beat_keep(input Packet p, input int index);
    logic [KEEP_W-1:0] keep;
    int bytes;
    bytes = index == p.beats - 1 ? p.len - index * ROW_BYTES : ROW_BYTES;
    keep  = bytes == ROW_BYTES ? '1 : (KEEP_W'(1) << bytes) - 1'b1;
    // A fault leaves a hole below the top byte, a byte above a gap, or a short middle beat
    if (index == p.keep_fault) begin
      if (index < p.beats - 1 && p.id % 2 == 0) begin
        keep = (KEEP_W'(1) << $urandom_range(ROW_BYTES - 1, 1)) - 1'b1;
      end else if (bytes < int'(ROW_BYTES) - 1) begin
        keep[$urandom_range(ROW_BYTES-1, bytes+1)] = 1'b1;
      end else begin
        keep[$urandom_range(ROW_BYTES-2)] = 1'b0;
      end
    end
    return keep;
  endfunction

  function automatic logic [DATA_W-1:0] beat_data(input Packet p, input int index);
    logic [DATA_W-1:0] data;
    for (int word = 0; word < int'(ROW_BYTES) / 4; word++) begin
      data[32*word+:32] = pkt_word(p.id, index * int'(ROW_BYTES) / 4 + word);
    end
    return data;
  endfunction

  bit tx_taken;

  always @(posedge clk) tx_taken <= s_axis_tvalid && s_axis_tready;

  always @(negedge clk) begin
    if (!rst_n) begin
      s_axis_tvalid <= 1'b0;
      tx_pkt = null;
    end else if (!s_axis_tvalid || tx_taken) begin
      if (tx_pkt == null && tx_idle < gap_fixed) begin
        tx_idle++;
      end else if (tx_pkt == null && tx_list.size() != 0 && $urandom_range(
              99
          ) >= gap_pct &&
              !(pace && int'(u_buf.used_total) > int'(BUFFERS) - 3 * int'(MAX_BEATS))) begin
        tx_pkt  = tx_list.pop_front();
        tx_beat = 0;
        tx_idle = 0;
      end
      if (tx_pkt != null && (tx_beat == 0 || $urandom_range(99) >= mid_gap_pct)) begin
        s_axis_tvalid <= 1'b1;
        s_axis_tdata  <= beat_data(tx_pkt, tx_beat);
        s_axis_tkeep  <= beat_keep(tx_pkt, tx_beat);
        s_axis_tlast  <= tx_beat == tx_pkt.beats - 1;
        s_axis_tuser  <= tx_beat == 0 ? tx_pkt.user : bcf_in_user_t'($urandom);
        if (tx_beat == 0) begin
          pkts[tx_pkt.id] = tx_pkt;
          fate_count[tx_pkt.fate]++;
          if (tx_pkt.fate == FATE_ENQ) expect_enq.push_back(tx_pkt);
        end
        tx_beat++;
        if (tx_beat == tx_pkt.beats) tx_pkt = null;
      end else begin
        s_axis_tvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && s_axis_tvalid && s_axis_tready) beats_sent++;
  end

  // Enqueue events must follow the model, in stream order
  always @(posedge clk) begin
    if (rst_n && enq_valid) begin
      Packet p;
      seen_enq++;
      if (expect_enq.size() == 0) begin
        fail($sformatf("enq of queue %0h not expected", enq.queue));
      end else begin
        p = expect_enq.pop_front();
        if (int'(enq.queue) != (p.user.mcast ? MCAST_QUEUE_BASE + p.tc : p.queue)
            || int'(enq.bytes) != p.len) begin
          fail($sformatf(
               "enq %0h/%0d, packet %0d expects %0h/%0d", enq.queue, enq.bytes, p.id, p.queue, p.len
               ));
        end
        p.enq_cycle = cycle;
        q_list[p.queue].push_back(p.id);
        if (mcast_enq_valid != p.user.mcast) begin
          fail($sformatf("packet %0d: multicast descriptor %0d", p.id, mcast_enq_valid));
        end else if (mcast_enq_valid && (int'(mcast_enq.tc) != p.tc
            || mcast_enq.port != p.user.port || mcast_enq.group != p.user.group
            || int'(mcast_enq.len) != p.len)) begin
          fail($sformatf("packet %0d: multicast descriptor %0d/%0h/%0h/%0d", p.id, mcast_enq.tc,
                         mcast_enq.port, mcast_enq.group, mcast_enq.len));
        end
      end
    end else if (rst_n && mcast_enq_valid) begin
      fail("multicast descriptor without an enqueue");
    end
  end

  // Dequeue side: picks of one queue run as back-to-back jobs
  class Pick;
    int queue;
    int start_cycle;
    bit stopped;
    int stop_cycle;
    int rows_after_stop;
  endclass

  class Job;
    Pick   pick;
    int    cells;
    bit    last;
    bit    first;
    int    used;
    int    rows;
    // Multicast jobs: the packet, what the job does and how far its copy has come
    bit    mcast;
    Packet packet;
    bit    mcast_first;
    bit    send;
    bit    free;
    int    offset;
    bit    stopped;
    int    rows_after_stop;
  endclass

  Job to_issue[$];
  Job issued[$];
  Job job_shown;
  bit last_job_last = 1'b1;
  bit stop_next;
  int row_shown_cycle;
  bit row_shown;

  // Classes whose queues get no new pick, while a flush is on its way
  logic [CLASSES-1:0] hold_classes = '0;

  function automatic int class_of(input int queue);
    return queue >= int'(CFG.voqs) ? queue - int'(CFG.voqs) : queue % int'(CLASSES);
  endfunction

  function automatic int backlog_queue();
    int start;
    start = $urandom_range(QUEUES - 1);
    for (int step = 0; step < int'(QUEUES); step++) begin
      int queue;
      queue = (start + step) % QUEUES;
      if (!q_busy[queue] && q_list[queue].size() != 0 && !hold_classes[class_of(queue)]
          && !(mcast_on && queue >= int'(CFG.voqs))) begin
        return queue;
      end
    end
    return -1;
  endfunction

  // Cells of payload the queue holds, with a padded segment header at each packet start
  function automatic int backlog_cells(input int queue);
    int bytes;
    bytes = 0;
    foreach (q_list[queue][index]) begin
      Packet p;
      int left;
      p = pkts[q_list[queue][index]];
      left = index == 0 ? p.len - q_off[queue] : p.len;
      bytes += ((left + 3) / 4) * 4 + (index == 0 && q_off[queue] != 0 ? 0 : SEG_HDR_BYTES);
    end
    return (bytes + PAYLOAD_MAX - 1) / PAYLOAD_MAX;
  endfunction

  task automatic plan_pick(input int queue);
    Pick pick;
    int  allowance;
    pick = new();
    pick.queue = queue;
    q_busy[queue] = 1'b1;
    if ($urandom_range(99) < cancel_pct) begin
      Job only;
      only = new();
      only.pick = pick;
      only.cells = 0;
      only.last = 1'b1;
      only.first = 1'b1;
      to_issue.push_back(only);
      return;
    end
    allowance = $urandom_range(allowance_max, allowance_min);
    if (allowance_backlog && backlog_cells(queue) < allowance) allowance = backlog_cells(queue);
    while (allowance > 0) begin
      Job next;
      next = new();
      next.pick = pick;
      if (allowance_backlog) begin
        next.cells = job_cells_max < allowance ? job_cells_max : allowance;
      end else begin
        next.cells = $urandom_range(
            job_cells_max < allowance ? job_cells_max : allowance,
            job_cells_max < allowance ? 1 : allowance
        );
      end
      allowance -= next.cells;
      next.last = allowance == 0;
      to_issue.push_back(next);
    end
    if ($urandom_range(99) < zero_close_pct) begin
      Job close;
      close = new();
      close.pick = pick;
      close.cells = 0;
      close.last = 1'b1;
      to_issue[$].last = 1'b0;
      to_issue.push_back(close);
    end
  endtask

  // A stop closes the pick: its remaining jobs become one job of zero cells
  function automatic void close_stopped(input Pick pick);
    int index;
    bit kept;
    kept  = 1'b0;
    index = 0;
    while (index < to_issue.size()) begin
      if (to_issue[index].pick == pick) begin
        if (!kept) begin
          to_issue[index].cells = 0;
          to_issue[index].last = 1'b1;
          kept = 1'b1;
          index++;
        end else begin
          to_issue.delete(index);
        end
      end else begin
        index++;
      end
    end
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
      job_stop  <= 1'b0;
      job_shown = null;
    end else begin
      job_stop <= stop_next;
      stop_next = 1'b0;
      if (sched_on) begin
        while (to_issue.size() < picks_ahead) begin
          int queue;
          queue = backlog_queue();
          if (queue < 0) break;
          plan_pick(queue);
        end
      end
      if (job_shown == null && to_issue.size() != 0) begin
        job_shown = to_issue.pop_front();
        job_valid <= 1'b1;
        job.queue <= QUEUE_W'(job_shown.pick.queue >= int'(CFG.voqs)
                              ? MCAST_QUEUE_BASE + job_shown.pick.queue - int'(CFG.voqs)
                              : job_shown.pick.queue);
        job.cells <= 5'(job_shown.cells);
        job.last <= job_shown.last;
      end else if (job_shown == null) begin
        job_valid <= 1'b0;
      end
      row_ready <= $urandom_range(99) < ready_pct;
    end
  end

  // Number of bytes of the queue's head packet left, and cost of its next row in a cell
  function automatic int next_cost(input int queue);
    Packet p;
    int left;
    int bytes;
    p = pkts[q_list[queue][0]];
    left = p.len - q_off[queue];
    bytes = left > int'(ROW_BYTES) ? ROW_BYTES : left;
    return ((bytes + 3) / 4) * 4 + (q_off[queue] == 0 ? SEG_HDR_BYTES : 0);
  endfunction

  function automatic bit unread_before(input int queue, input int limit);
    return q_list[queue].size() != 0 && pkts[q_list[queue][0]].enq_cycle <= limit;
  endfunction

  function automatic bit unread_strictly_before(input int queue, input int limit);
    return q_list[queue].size() != 0 && pkts[q_list[queue][0]].enq_cycle < limit;
  endfunction

  // A copy delivers its packet whole, unless a stop ends it a few rows later
  int copies = 0;
  int copy_stops = 0;
  bit copy_measure = 1'b0;
  int copy_starts = 0;
  int copy_first_cycle = 0;
  int copy_last_cycle = 0;

  task automatic check_copy_row(input Job current);
    Packet p;
    int left;
    int bytes;
    p = current.packet;
    left = p.len - current.offset;
    bytes = left > int'(ROW_BYTES) ? ROW_BYTES : left;
    if (int'(row.queue) != MCAST_QUEUE_BASE + p.tc) begin
      fail($sformatf("copy row of queue %0h, packet %0d is in class %0d", row.queue, p.id, p.tc));
    end
    if (int'(row.bytes) != bytes || row.pkt_first != (current.offset == 0)
        || row.pkt_last != (left <= int'(ROW_BYTES)) || int'(row.pkt_len) != left
        || int'(row.pkt_dp) != p.dp || row.queue_empty) begin
      fail($sformatf("copy of packet %0d offset %0d: row bytes %0d first %0d last %0d len %0d",
                     p.id, current.offset, row.bytes, row.pkt_first, row.pkt_last, row.pkt_len));
    end
    for (int index = 0; index < bytes; index++) begin
      if (row.data[8*index+:8] != pkt_byte(p.id, current.offset + index)) begin
        fail($sformatf("copy of packet %0d byte %0d differs", p.id, current.offset + index));
        break;
      end
    end
    if (copy_measure && current.offset == 0) begin
      if (copy_starts == 0) copy_first_cycle = cycle;
      copy_last_cycle = cycle;
      copy_starts++;
    end
    current.offset += bytes;
    rows_data++;
    if (current.stopped) current.rows_after_stop++;
    if (current.rows_after_stop > int'(STOP_ROWS)) fail("copy rows after the stop");
    if (row.job_last) begin
      if (!current.stopped && current.offset != p.len) fail("copy ended inside its packet");
      void'(issued.pop_front());
      copies++;
    end else if (current.offset >= p.len) begin
      fail($sformatf("copy of packet %0d: last row without job_last", p.id));
    end else if (!current.stopped && $urandom_range(99) < stop_pct) begin
      stop_next = 1'b1;
      current.stopped = 1'b1;
      copy_stops++;
    end
  endtask

  task automatic check_row();
    Job  current;
    Pick pick;
    int  queue;
    if (issued.size() == 0) begin
      fail("row without a job");
      return;
    end
    current = issued[0];
    if (current.mcast) begin
      check_copy_row(current);
      return;
    end
    pick = current.pick;
    queue = pick.queue;
    if (model_queue(int'(row.queue)) != queue) begin
      fail($sformatf("row of queue %0h in a job of queue %0d", row.queue, queue));
    end
    current.rows++;
    if (row.bytes == '0) begin
      rows_empty++;
      if (!row.job_last || row.pkt_first) fail("empty row that does not end its job");
      if (current.rows != 1) fail("empty row after data rows");
      if (current.cells != 0 && !pick.stopped && unread_before(queue, pick.start_cycle)) begin
        fail($sformatf("queue %0d came back empty with data enqueued before the pick", queue));
      end
    end else begin
      Packet p;
      int left;
      int bytes;
      rows_data++;
      if (pick.stopped && cycle >= pick.stop_cycle) pick.rows_after_stop++;
      if (pick.stopped && pick.rows_after_stop > int'(STOP_ROWS)) begin
        fail($sformatf("queue %0d: %0d rows after the stop", queue, pick.rows_after_stop));
      end
      if (q_list[queue].size() == 0) begin
        fail($sformatf("row of queue %0d, which holds nothing", queue));
        return;
      end
      p = pkts[q_list[queue][0]];
      left = p.len - q_off[queue];
      bytes = left > int'(ROW_BYTES) ? ROW_BYTES : left;
      if (int'(row.bytes) != bytes || row.pkt_first != (q_off[queue] == 0)
          || row.pkt_last != (left <= int'(ROW_BYTES)) || int'(row.pkt_len) != left
          || int'(row.pkt_dp) != p.dp) begin
        fail($sformatf(
             "queue %0d packet %0d offset %0d: row bytes %0d first %0d last %0d len %0d dp %0d",
             queue,
             p.id,
             q_off[queue],
             row.bytes,
             row.pkt_first,
             row.pkt_last,
             row.pkt_len,
             row.pkt_dp
             ));
      end
      for (int index = 0; index < bytes; index++) begin
        if (row.data[8*index+:8] != pkt_byte(p.id, q_off[queue] + index)) begin
          fail($sformatf("queue %0d packet %0d byte %0d differs", queue, p.id, q_off[queue] + index
               ));
          break;
        end
      end
      current.used += ((bytes + 3) / 4) * 4 + (q_off[queue] == 0 ? SEG_HDR_BYTES : 0);
      if (current.used > current.cells * int'(PAYLOAD_MAX)) begin
        fail($sformatf(
             "queue %0d job of %0d cells took %0d bytes", queue, current.cells, current.used));
      end
      q_off[queue] += bytes;
      if (q_off[queue] == p.len) begin
        void'(q_list[queue].pop_front());
        pkts.delete(p.id);
        q_off[queue] = 0;
      end
    end
    if (row.queue_empty && unread_strictly_before(queue, row_shown_cycle)) begin
      fail($sformatf("queue %0d reported empty with data left", queue));
    end
    if (row.job_last) begin
      void'(issued.pop_front());
      if (row.bytes != '0 && !pick.stopped && unread_before(
              queue, pick.start_cycle
          ) && current.used + next_cost(
              queue
          ) <= current.cells * int'(PAYLOAD_MAX)) begin
        fail($sformatf("queue %0d job ended with room for the next row", queue));
      end
      if (current.last && !(current.first && current.cells == 0)
          && row.queue_empty != !unread_strictly_before(
              queue, row_shown_cycle
          )) begin
        fail($sformatf("queue %0d queue_empty %0d is wrong", queue, row.queue_empty));
      end
      if (current.last) q_busy[queue] = 1'b0;
    end else if (!pick.stopped && $urandom_range(99) < stop_pct) begin
      stop_next = 1'b1;
      pick.stopped = 1'b1;
      pick.stop_cycle = cycle + 1;
      stops++;
      close_stopped(pick);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (row_valid && !row_shown) row_shown_cycle = cycle;
      row_shown = row_valid && !row_ready;
      if (mcast_job_valid && mcast_job_ready) begin
        if (mcast_shown.send) issued.push_back(mcast_shown);
        mcast_shown = null;
      end
      if (job_valid && job_ready) begin
        Job taken;
        taken = job_shown;
        taken.first = last_job_last;
        if (taken.first) taken.pick.start_cycle = cycle;
        last_job_last = taken.last;
        issued.push_back(taken);
        job_shown = null;
      end
      if (row_valid && row_ready) check_row();
    end
  end

  // Replication engine stand-in: the jobs of one packet at a time, copies and releases in every
  // order that the specification allows
  Job mcast_plan[$];
  Job mcast_shown;

  function automatic Job mcast_job_of(input Packet p, input bit first, input bit send, input bit free);
    Job next;
    next = new();
    next.mcast = 1'b1;
    next.packet = p;
    next.mcast_first = first;
    next.send = send;
    next.free = free;
    next.last = 1'b1;
    return next;
  endfunction

  task automatic plan_packet();
    int start;
    start = $urandom_range(CLASSES - 1);
    for (int step = 0; step < int'(CLASSES); step++) begin
      int queue;
      queue = int'(CFG.voqs) + (start + step) % int'(CLASSES);
      if (q_list[queue].size() != 0 && !hold_classes[class_of(queue)]) begin
        Packet p;
        int copies_planned;
        p = pkts[q_list[queue].pop_front()];
        copies_planned = mcast_single ? 1 : $urandom_range(3);
        if (copies_planned == 0) begin
          mcast_plan.push_back(mcast_job_of(p, 1'b1, 1'b0, 1'b1));
        end else begin
          bit freed;
          freed = 1'b0;
          for (int copy = 0; copy < copies_planned; copy++) begin
            freed = copy == copies_planned - 1 && (mcast_single || $urandom_range(99) < 70);
            mcast_plan.push_back(mcast_job_of(p, copy == 0, 1'b1, freed));
          end
          if (!freed) mcast_plan.push_back(mcast_job_of(p, 1'b0, 1'b0, 1'b1));
        end
        return;
      end
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      mcast_job_valid <= 1'b0;
      mcast_shown = null;
      mcast_plan.delete();
    end else begin
      if (mcast_on && mcast_plan.size() == 0 && mcast_shown == null) plan_packet();
      if (mcast_shown == null && mcast_plan.size() != 0) begin
        mcast_shown = mcast_plan.pop_front();
        mcast_job_valid <= 1'b1;
        mcast_job.tc <= CLASS_W'(mcast_shown.packet.tc);
        mcast_job.first <= mcast_shown.mcast_first;
        mcast_job.send <= mcast_shown.send;
        mcast_job.free <= mcast_shown.free;
      end else if (mcast_shown == null) begin
        mcast_job_valid <= 1'b0;
      end
    end
  end

  // Buffer life: free, written, read once, freed once
  typedef enum logic [1:0] {
    BUF_IS_FREE,
    BUF_IS_WRITTEN,
    BUF_IS_READ
  } buf_state_e;

  buf_state_e buf_state[BUFFERS];
  bit buf_mcast[BUFFERS];
  int owned = 0;
  int reads = 0;
  int frees_unread = 0;
  int bank_pattern[5][5];
  int steered = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      int read_bank;
      int write_bank;
      if (owned != int'(u_buf.used_total)) begin
        fail($sformatf("%0d buffers owned, used count %0d", owned, u_buf.used_total));
      end
      if (int'(u_buf.used_total) + int'(u_buf.free_total) != int'(BUFFERS)) begin
        fail($sformatf("used %0d + free %0d is not %0d", u_buf.used_total, u_buf.free_total, BUFFERS
             ));
      end
      read_bank  = u_buf.read_valid ? int'(u_buf.read_bank) : 4;
      write_bank = u_buf.write_fire ? int'(u_buf.write_bank) : 4;
      bank_pattern[read_bank][write_bank]++;
      if (u_buf.read_valid && u_buf.write_fire && u_buf.free_avail[u_buf.read_bank]) steered++;
      if (u_buf.write_fire) begin
        beats_written++;
        if (buf_state[int'(u_buf.write_buffer)] != BUF_IS_FREE) begin
          fail($sformatf("buffer %0d written while in use", u_buf.write_buffer));
        end
        buf_state[int'(u_buf.write_buffer)] = BUF_IS_WRITTEN;
        buf_mcast[int'(u_buf.write_buffer)] = beat.queue[VOQ_W];
        owned++;
      end
      if (u_buf.read_valid) begin
        reads++;
        if (buf_state[int'(u_buf.read_buffer)] != BUF_IS_WRITTEN
            && !(buf_mcast[int'(u_buf.read_buffer)] && buf_state[int'(u_buf.read_buffer)] == BUF_IS_READ)) begin
          fail($sformatf(
               "buffer %0d read in state %0d", u_buf.read_buffer, buf_state[int'(u_buf.read_buffer)]
               ));
        end
        buf_state[int'(u_buf.read_buffer)] = BUF_IS_READ;
      end
      for (int bank = 0; bank < 4; bank++) begin
        if (u_buf.free_push[bank]) begin
          int buffer;
          buffer = int'(u_buf.free_push_row[bank]) * 4 + bank;
          if (buf_state[buffer] == BUF_IS_FREE) fail($sformatf("buffer %0d freed twice", buffer));
          if (buf_state[buffer] == BUF_IS_WRITTEN) frees_unread++;
          buf_state[buffer] = BUF_IS_FREE;
          owned--;
        end
      end
    end
  end

  // Pointer-row coverage of the enqueue and job-end meeting on one queue
  int cover_close_then_enq = 0;
  int cover_enq_then_close = 0;
  int cover_emptied_then_enq = 0;
  int cover_close_moved = 0;

  for (genvar bank = 0; bank < 8; bank++) begin : g_cover
    logic [1:0] previous_kind;
    logic previous_valid;
    logic previous_emptied;
    always @(posedge clk) begin
      if (rst_n && u_buf.g_ptr[bank].u_ptr.write_valid) begin
        if (u_buf.g_ptr[bank].u_ptr.forward_hit && previous_valid) begin
          if (previous_kind == 2'd2 && u_buf.g_ptr[bank].u_ptr.write_kind == 2'd0) begin
            cover_close_then_enq++;
            if (previous_emptied) cover_emptied_then_enq++;
          end
          if (previous_kind == 2'd0 && u_buf.g_ptr[bank].u_ptr.write_kind == 2'd2) begin
            cover_enq_then_close++;
          end
        end
        if (u_buf.g_ptr[bank].u_ptr.write_kind == 2'd2 && u_buf.g_ptr[bank].u_ptr.write_at_tail
            && u_buf.g_ptr[bank].u_ptr.current.moved) begin
          cover_close_moved++;
        end
      end
      previous_valid <= rst_n && u_buf.g_ptr[bank].u_ptr.write_valid;
      previous_kind <= u_buf.g_ptr[bank].u_ptr.write_kind;
      previous_emptied <= u_buf.g_ptr[bank].u_ptr.write_kind == 2'd2
                        && !u_buf.g_ptr[bank].u_ptr.filled_next;
    end
  end

  // Drops raise the drop interrupt and nothing else
  int drop_pulses = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if ((seg_irq | buf_irq) & ~(IRQ_COUNT'(1) << IRQ_DROP))
        fail("an interrupt other than a drop");
      if (seg_irq[IRQ_DROP] || buf_irq[IRQ_DROP]) drop_pulses++;
    end
  end

  int flushed_total = 0;

  // Model reset with the DUT
  task automatic reset_model();
    tx_list.delete();
    expect_enq.delete();
    to_issue.delete();
    issued.delete();
    foreach (q_list[queue]) begin
      q_list[queue].delete();
      q_off[queue]  = 0;
      q_busy[queue] = 1'b0;
    end
    pkts.delete();
    foreach (buf_state[buffer]) buf_state[buffer] = BUF_IS_FREE;
    foreach (fate_count[fate]) fate_count[fate] = 0;
    flushed_total = 0;
    owned = 0;
    last_job_last = 1'b1;
    stop_next = 1'b0;
    row_shown = 1'b0;
  endtask

  task automatic apply_reset(input int length);
    rst_n = 1'b0;
    reset_model();
    repeat (length) @(negedge clk);
    if (s_axis_tready || job_ready || row_valid || enq_valid) fail("a port is open in reset");
    rst_n = 1'b1;
  endtask

  // Table reads
  task automatic read_counter(input int index, output int value);
    tbl_req_valid = 1'b1;
    tbl_req = '0;
    tbl_req.table_id = TABLE_ING_COUNTERS;
    tbl_req.index = 16'(index);
    @(negedge clk);
    tbl_req_valid = 1'b0;
    for (int wait_cycles = 0; wait_cycles < 16; wait_cycles++) begin
      if (seg_rsp_valid || buf_rsp_valid) break;
      @(negedge clk);
    end
    if (seg_rsp_valid && buf_rsp_valid) fail($sformatf("two answers for counter %0d", index));
    if (!(seg_rsp_valid || buf_rsp_valid)) fail($sformatf("no answer for counter %0d", index));
    value = int'(seg_rsp_valid ? seg_rsp.rdata[31:0] : buf_rsp.rdata[31:0]);
    if ((seg_rsp_valid ? seg_rsp.error : buf_rsp.error))
      fail($sformatf("counter %0d error", index));
  endtask

  task automatic expect_counter(input int index, input int expected, input string name);
    int value;
    read_counter(index, value);
    if (value != expected) fail($sformatf("counter %s is %0d, model %0d", name, value, expected));
  endtask

  task automatic read_gauge(output int free, output int used);
    tbl_req_valid = 1'b1;
    tbl_req = '0;
    tbl_req.table_id = TABLE_ING_COUNTERS;
    tbl_req.index = 16'(BUF_GAUGE);
    @(negedge clk);
    tbl_req_valid = 1'b0;
    for (int wait_cycles = 0; wait_cycles < 16; wait_cycles++) begin
      if (seg_rsp_valid || buf_rsp_valid) break;
      @(negedge clk);
    end
    if (seg_rsp_valid) fail("bcf_ing_seg answered the buffer gauge");
    if (!buf_rsp_valid) fail("no answer for the buffer gauge");
    if (buf_rsp.error) fail("buffer gauge error");
    free = int'(buf_rsp.rdata[15:0]);
    used = int'(buf_rsp.rdata[47:32]);
  endtask

  task automatic expect_buffers(input int free, input int used, input string name);
    int free_read, used_read;
    read_gauge(free_read, used_read);
    if (free_read != free || used_read != used) begin
      fail($sformatf(
           "%s: %0d buffers free and %0d used, model %0d and %0d",
           name,
           free_read,
           used_read,
           free,
           used
           ));
    end
  endtask

  task automatic expect_internal(input int index, input int expected, input string name);
    int value;
    value = int'(u_buf.counter[index]);
    if (value != expected) fail($sformatf("count %s is %0d, model %0d", name, value, expected));
  endtask

  // Waits until every packet sent has been read out or dropped
  task automatic drain(input string phase, input int limit = 400000);
    int waited;
    waited = 0;
    while (waited < limit) begin
      bit busy;
      busy = tx_list.size() != 0 || tx_pkt != null || expect_enq.size() != 0
           || to_issue.size() != 0 || issued.size() != 0 || job_shown != null
           || mcast_plan.size() != 0 || mcast_shown != null;
      foreach (q_list[queue]) if (q_list[queue].size() != 0) busy = 1'b1;
      if (!busy && u_buf.used_total == '0) break;
      @(negedge clk);
      waited++;
    end
    if (waited == limit) begin
      fail($sformatf(
           "%s did not drain: %0d to send, %0d enqs due, %0d jobs out, %0d used",
           phase,
           tx_list.size(),
           expect_enq.size(),
           issued.size(),
           u_buf.used_total
           ));
    end
    repeat (20) @(negedge clk);
  endtask

  function automatic void set_csr_open();
    csr = '0;
    csr.classes8 = 1'b1;
    csr.voq_cap = '1;
    for (int tc = 0; tc < int'(CLASSES); tc++) begin
      csr.guaranteed[tc] = '1;
      for (int dp = 0; dp < int'(DPS); dp++) csr.shared_threshold[tc][dp] = '1;
    end
  endfunction

  task automatic default_knobs();
    gap_pct = 0;
    mid_gap_pct = 0;
    ready_pct = 100;
    stop_pct = 0;
    zero_close_pct = 0;
    cancel_pct = 0;
    job_cells_max = 16;
    allowance_min = 1;
    allowance_max = 40;
    sched_on = 1'b1;
    picks_ahead = 4;
    allowance_backlog = 1'b0;
    pace = 1'b1;
    gap_fixed = 0;
    mcast_pct = 6;
    mcast_on = 1'b0;
  endtask

  // Counters against the model, for everything since the last reset
  int reads_at_reset = 0;

  task automatic check_counters(input string phase);
    int sent;
    sent = 0;
    foreach (fate_count[fate]) sent += fate_count[fate];
    expect_counter(SEG_PASSED, fate_count[FATE_ENQ] + fate_count[FATE_CUT], {phase, " passed"});
    expect_counter(SEG_BAD_PORT, fate_count[FATE_PORT], {phase, " bad port"});
    expect_counter(SEG_BAD_CLASS, fate_count[FATE_CLASS], {phase, " bad class"});
    expect_counter(SEG_UNREADY, fate_count[FATE_UNREADY], {phase, " unready"});
    expect_counter(SEG_CLOSED, fate_count[FATE_CLOSED], {phase, " closed"});
    expect_counter(BUF_FLUSHED, flushed_total, {phase, " flushed"});
    expect_counter(SEG_BAD_KEEP, fate_count[FATE_KEEP] + fate_count[FATE_ABORT_KEEP], {
                   phase, " bad keep"});
    expect_counter(SEG_BAD_LENGTH, fate_count[FATE_LENGTH] + fate_count[FATE_ABORT_LENGTH], {
                   phase, " bad length"});
    expect_counter(SEG_REFUSED, fate_count[FATE_REFUSED], {phase, " refused"});
    expect_counter(SEG_CUT, fate_count[FATE_CUT], {phase, " cut"});
    expect_internal(BUF_ENQUEUED, fate_count[FATE_ENQ], {phase, " enqueued"});
    expect_internal(BUF_ROWS_READ, reads - reads_at_reset, {phase, " rows read"});
    expect_buffers(BUFFERS, 0, {phase, " buffers"});
    if ((sent != fate_count[FATE_ENQ]) != (drop_pulses != 0)) fail({phase, " drop interrupts"});
  endtask

  task automatic restart(input int length);
    apply_reset(length);
    reads_at_reset = reads;
    drop_pulses = 0;
  endtask

  // Traffic helpers
  task automatic send_random(input int count, input int drop_pct = 0);
    for (int index = 0; index < count; index++) begin
      int len;
      bcf_in_user_t user;
      int fault;
      len   = random_len();
      user  = random_user();
      fault = -1;
      if ($urandom_range(99) < drop_pct) begin
        case ($urandom_range(
            4
        ))
          0: user.tc = CLASS_W'($urandom_range(7, 4));
          1: fault = $urandom_range((len + ROW_BYTES - 1) / ROW_BYTES - 1);
          2: len = $urandom_range(PKT_MIN - 1, 1);
          3: len = PKT_MAX + $urandom_range(300, 1);
          default: user.node = NODE_W'($urandom_range(NODES - 1, NODE_LIMIT));
        endcase
      end
      send(make_packet(len, user, fault));
    end
  endtask

  task automatic wait_sent();
    while (tx_list.size() != 0 || tx_pkt != null) @(negedge clk);
  endtask

  // Phase: packets checked and dropped by the intake
  task automatic phase_drops();
    int edges[$] = '{
        PKT_MIN - 1,
        PKT_MIN,
        PKT_MIN + 1,
        ROW_BYTES - 1,
        ROW_BYTES,
        ROW_BYTES + 1,
        PKT_MAX - 1,
        PKT_MAX,
        PKT_MAX + 1,
        PKT_MAX + ROW_BYTES,
        PKT_MAX + ROW_BYTES + 1
    };
    default_knobs();
    csr.classes8 = 1'b0;
    ready_vec = '1;
    ready_vec[1] = 1'b0;
    for (int index = 0; index < 300; index++) begin
      int len;
      bcf_in_user_t user;
      len = random_len();
      user = good_user(
          $urandom_range(
              NODE_LIMIT - 1
          ),
          $urandom_range(
              15
          ),
          $urandom_range(
              3
          ),
          $urandom_range(
              9) == 0
      );
      case (index % 10)
        0: if (NODE_LIMIT < NODES) user.node = NODE_W'($urandom_range(NODES - 1, NODE_LIMIT));
        1: user.tc = CLASS_W'($urandom_range(7, 4));
        2: begin
          user.node  = 1;
          user.mcast = 1'b0;
        end
        3: len = $urandom_range(PKT_MIN - 1, 1);
        4: len = PKT_MAX + $urandom_range(2 * ROW_BYTES, 1);
        default: ;
      endcase
      case (index % 7)
        0: send(make_packet(len, user, 0));
        1: send(make_packet(len, user, (len + ROW_BYTES - 1) / ROW_BYTES - 1));
        2: send(make_packet(len, user, $urandom_range((len + ROW_BYTES - 1) / ROW_BYTES - 1)));
        default: send(make_packet(len, user));
      endcase
    end
    // Lengths and TKEEP at the edges of the rules
    foreach (edges[index]) send(make_packet(edges[index], good_user(0, 3, 2, 1'b0)));
    send(make_packet(ROW_BYTES, good_user(0, 3, 2, 1'b0), 0));
    send(make_packet(1, good_user(0, 3, 2, 1'b0)));
    send(make_packet(PKT_MAX + 1, good_user(0, 3, 2, 1'b0), MAX_BEATS));
    drain("drops");
    for (int fate = 0; fate < FATES; fate++) begin
      if (fate != FATE_REFUSED && fate != FATE_CUT && fate != FATE_CLOSED && fate_count[fate] == 0
          && !(fate == FATE_PORT && NODE_LIMIT == NODES)) begin
        fail($sformatf("drop phase made no packet of fate %0d", fate));
      end
    end
    check_counters("drops");
    $display("drops: %0d enqueued, port %0d, class %0d, unready %0d, keep %0d+%0d, length %0d+%0d",
             fate_count[FATE_ENQ], fate_count[FATE_PORT], fate_count[FATE_CLASS],
             fate_count[FATE_UNREADY], fate_count[FATE_KEEP], fate_count[FATE_ABORT_KEEP],
             fate_count[FATE_LENGTH], fate_count[FATE_ABORT_LENGTH]);
    csr.classes8 = 1'b1;
    ready_vec = '1;
  endtask

  // Target: one beat per cycle at every packet size, with the buffer read at the same time
  int stall_cycles = 0;
  int offered_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && s_axis_tvalid) begin
      offered_cycles++;
      if (!s_axis_tready) stall_cycles++;
    end
  end

  task automatic phase_sizes();
    int sizes[$] = '{
        64,
        65,
        100,
        127,
        128,
        129,
        200,
        255,
        256,
        257,
        500,
        1000,
        1500,
        4096,
        8191,
        9216
    };
    default_knobs();
    picks_ahead   = 8;
    allowance_min = 16;
    allowance_max = 64;
    $display("target: one beat per cycle accepted at any packet size");
    $display("  size  packets  beats  cycles  beats/cycle  written");
    foreach (sizes[index]) begin
      int count;
      int beats;
      int start;
      int written;
      int stalls;
      drain("sizes");
      beats   = (sizes[index] + ROW_BYTES - 1) / ROW_BYTES;
      count   = 3000 / beats < 24 ? 24 : 3000 / beats;
      written = beats_written;
      stalls  = stall_cycles;
      start   = offered_cycles;
      for (int packet = 0; packet < count; packet++) begin
        send(make_packet(sizes[index], random_user()));
      end
      wait_sent();
      @(negedge clk);
      drain("sizes");
      $display("  %4d  %7d  %5d  %6d  %11.3f  %7d", sizes[index], count, count * beats,
               offered_cycles - start, real'(count * beats) / real'(offered_cycles - start),
               beats_written - written);
      if (stall_cycles != stalls || beats_written - written != count * beats) begin
        fail($sformatf(
             "size %0d: %0d stalls, %0d of %0d beats written",
             sizes[index],
             stall_cycles - stalls,
             beats_written - written,
             count * beats
             ));
      end
    end
  endtask

  // Target: one row read per cycle, every job on another queue
  int row_cycles = 0;
  int row_count = 0;
  bit row_measure = 1'b0;

  always @(posedge clk) begin
    if (rst_n && row_measure) begin
      row_cycles++;
      if (row_valid && row_ready) row_count++;
    end
  end

  task automatic measure_rows(input string name, input int queues, input int len,
                              input int per_queue, input int allowance);
    int total;
    int seen;
    default_knobs();
    sched_on = 1'b0;
    picks_ahead = 8;
    allowance_min = allowance;
    allowance_max = allowance;
    allowance_backlog = 1'b1;
    pace = 1'b0;
    for (int round = 0; round < per_queue; round++) begin
      for (int queue = 0; queue < queues; queue++) begin
        send(make_packet(
             len,
             good_user(
                 queue % NODE_LIMIT, (queue / NODE_LIMIT) % 16, (queue / NODE_LIMIT / 16) % 8, 1'b0)
             ));
      end
    end
    while (expect_enq.size() != 0 || tx_list.size() != 0 || tx_pkt != null) @(negedge clk);
    repeat (10) @(negedge clk);
    total = queues * per_queue * ((len + ROW_BYTES - 1) / ROW_BYTES);
    sched_on = 1'b1;
    seen = rows_data;
    while (rows_data - seen < 32) @(negedge clk);
    row_cycles  = 0;
    row_count   = 0;
    row_measure = 1'b1;
    while (rows_data - seen < total - 32) @(negedge clk);
    row_measure = 1'b0;
    $display("  %-28s  %5d rows  %5d cycles  %5.3f rows/cycle", name, row_count, row_cycles,
             real'(row_count) / real'(row_cycles));
    if (row_count < row_cycles) fail($sformatf("%s: rows fell short of one per cycle", name));
    drain("rows");
  endtask

  task automatic phase_rows();
    $display("target: one buffer read per cycle through VOQ changes");
    measure_rows("64 B, one row per job", 256, 64, 2, 1);
    measure_rows("250 B, two rows per job", 200, 250, 2, 2);
    measure_rows("9216 B, 16-cell jobs", 16, 9216, 1, 39);
    measure_rows("1000 B, several per job", 64, 1000, 3, 17);
  endtask

  // DR-5: enqueues meet job ends on one queue. One-beat packets at every spacing from 0 to 40
  // idle cycles against one-cell picks bring each enqueue to the row in every cycle around a close.
  task automatic phase_meet();
    default_knobs();
    allowance_min = 1;
    allowance_max = 1;
    picks_ahead   = 2;
    for (int spacing = 0; spacing <= 40; spacing++) begin
      gap_fixed = spacing;
      for (int index = 0; index < 30; index++) begin
        send(make_packet($urandom_range(128, 64), good_user(2 % NODE_LIMIT, 5, 1, 1'b0)));
      end
      wait_sent();
    end
    drain("meet");
    $display(
        "enqueue meets job end: close then enqueue %0d (queue emptied %0d), enqueue then close %0d, close after a moved tail %0d",
        cover_close_then_enq, cover_emptied_then_enq, cover_enq_then_close, cover_close_moved);
    if (cover_emptied_then_enq == 0 || cover_enq_then_close == 0 || cover_close_moved == 0) begin
      fail("an enqueue never met a job end on its queue in every order");
    end
  endtask

  // DR-12: a long run of 9,216-byte packets, every row read exactly once
  task automatic phase_long();
    int reads_before;
    int written_before;
    int unread_before_run;
    default_knobs();
    ready_pct = 70;
    stop_pct = 2;
    zero_close_pct = 10;
    allowance_min = 4;
    allowance_max = 60;
    reads_before = reads;
    written_before = beats_written;
    unread_before_run = frees_unread;
    for (int index = 0; index < 700; index++) begin
      send(make_packet(
           PKT_MAX,
           good_user(
               $urandom_range(NODE_LIMIT - 1), $urandom_range(1), $urandom_range(3), 1'b0)
           ));
    end
    drain("long", 2000000);
    $display("long run: %0d rows written, %0d read, %0d freed unread, %0d stops",
             beats_written - written_before, reads - reads_before,
             frees_unread - unread_before_run, stops);
    if (reads - reads_before != beats_written - written_before
        || frees_unread != unread_before_run) begin
      fail("rows of the long run were not each read exactly once");
    end
  endtask

  // Random traffic with backpressure, stops, empty closes and multicast
  task automatic phase_random(input int count);
    default_knobs();
    gap_pct = 20;
    mid_gap_pct = 5;
    ready_pct = 60;
    stop_pct = 3;
    zero_close_pct = 10;
    cancel_pct = 5;
    job_cells_max = $urandom_range(16, 1);
    picks_ahead = 6;
    send_random(count, 8);
    drain("random", 2000000);
  endtask

  // Admission by class, shared pool and queue cap, without dequeue so the counts are exact.
  // One-beat packets step the counts through every value, so each compare meets its boundary.
  int adm_class[CLASSES];
  int adm_queue[QUEUES];
  int adm_guaranteed[CLASSES];
  int adm_shared[DPS];
  int adm_cap;
  int adm_refused_cap;
  int adm_refused_class;

  task automatic admit_one(input int len, input int node, input int port, input int tc,
                           input int dp);
    Packet p;
    bcf_in_user_t user;
    int shared;
    user = good_user(node, port, tc, 1'b0);
    user.dp = DP_W'(dp);
    p = make_packet(len, user);
    shared = 0;
    foreach (adm_class[index]) begin
      shared += adm_class[index] > adm_guaranteed[index] ? adm_class[index] - adm_guaranteed[index] : 0;
    end
    if (adm_queue[p.queue] > adm_cap) begin
      p.fate = FATE_REFUSED;
      adm_refused_cap++;
    end else if (!(adm_class[tc] < adm_guaranteed[tc] || shared < adm_shared[dp])) begin
      p.fate = FATE_REFUSED;
      adm_refused_class++;
    end else begin
      adm_class[tc] += p.beats;
      adm_queue[p.queue] += p.beats;
    end
    send(p);
    wait_sent();
    repeat (12) @(negedge clk);
  endtask

  task automatic phase_admission();
    default_knobs();
    sched_on = 1'b0;
    pace = 1'b0;
    adm_cap = 40;
    adm_guaranteed = '{20, 20, 100, 20, 20, 20, 20, 20};
    adm_shared = '{30, 24, 18, 12};
    csr.voq_cap = BUF_W'(adm_cap);
    for (int tc = 0; tc < int'(CLASSES); tc++) begin
      csr.guaranteed[tc] = BUF_W'(adm_guaranteed[tc]);
      for (int dp = 0; dp < int'(DPS); dp++) csr.shared_threshold[tc][dp] = BUF_W'(adm_shared[dp]);
    end
    foreach (adm_class[tc]) adm_class[tc] = 0;
    foreach (adm_queue[queue]) adm_queue[queue] = 0;
    adm_refused_cap   = 0;
    adm_refused_class = 0;

    // Class 1 over its guarantee into the shared pool, on four queues, until the pool is spent
    for (int index = 0; index < 60; index++) admit_one(100, 0, index % 4, 1, 0);

    // Class 0 up to its guarantee, with the shared pool spent
    for (int index = 0; index < 30; index++) admit_one(64, 1, index % 3, 0, index % 4);

    // Class 2 is guaranteed far enough for one queue to reach its cap
    for (int index = 0; index < 50; index++) admit_one(128, 0, 7, 2, 0);

    // Mixed sizes and precedences
    for (int index = 0; index < 60; index++) begin
      admit_one($urandom_range(1100, 64), $urandom_range(1), $urandom_range(2), $urandom_range(7, 3
                ), $urandom_range(3));
    end
    expect_internal(BUF_REFUSED, adm_refused_class, "refused by class");
    expect_internal(BUF_REFUSED_CAP, adm_refused_cap, "refused by cap");
    if (adm_refused_cap == 0 || adm_refused_class == 0) fail("admission missed a refusal reason");
    $display("admission: %0d of 200 refused, %0d by class and pool, %0d by queue cap",
             fate_count[FATE_REFUSED], adm_refused_class, adm_refused_cap);
    set_csr_open();
    sched_on = 1'b1;
    drain("admission");
  endtask

  // Buffer exhaustion: the packet that finds no buffer is cut and its buffers are walked back.
  // Nothing is dequeued, so the free count follows from the packet sizes alone.
  task automatic expect_free(input int expected, input string name);
    int value;
    int used;
    repeat (300) @(negedge clk);
    read_gauge(value, used);
    if (value + used != int'(BUFFERS))
      fail($sformatf("%s: free plus used buffers is not the total", name));
    if (value != expected)
      fail($sformatf("%s: %0d buffers free, model %0d", name, value, expected));
  endtask

  task automatic phase_exhaustion();
    int fit;
    int left;
    Packet p;
    default_knobs();
    sched_on = 1'b0;
    pace = 1'b0;
    fit = BUFFERS / MAX_BEATS;
    left = BUFFERS - fit * MAX_BEATS;
    for (int index = 0; index <= fit; index++) begin
      p = make_packet(PKT_MAX, random_user());
      if (index == fit) p.fate = FATE_CUT;
      send(p);
    end
    wait_sent();
    expect_free(left, "after the first cut");
    expect_counter(SEG_CUT, 1, "cut");

    // A packet aborted by the intake inside the remaining buffers
    send(make_packet(PKT_MAX, random_user(), left / 2));
    wait_sent();
    expect_free(left, "after an abort");

    // A packet that just fits, then one that is cut at its first beat
    send(make_packet(left * ROW_BYTES, random_user()));
    wait_sent();
    expect_free(0, "when full");
    p = make_packet(300, random_user());
    p.fate = FATE_CUT;
    send(p);
    wait_sent();
    expect_free(0, "after a cut with no buffer");
    $display("exhaustion: %0d packets fit, %0d cut, %0d buffers left over", fit + 1,
             fate_count[FATE_CUT], left);
    sched_on = 1'b1;
    drain("exhaustion");
  endtask

  // Multicast jobs beside unicast picks, with backpressure and stops
  task automatic phase_mcast_jobs(input int count);
    int copies_before;
    default_knobs();
    copies_before = copies;
    gap_pct = 10;
    ready_pct = 70;
    stop_pct = 2;
    mcast_pct = 35;
    mcast_on = 1'b1;
    picks_ahead = 6;
    send_random(count, 4);
    drain("multicast jobs", 2000000);
    if (copies == copies_before) fail("no copy was sent");
    $display("multicast jobs: %0d copies, %0d stopped", copies - copies_before, copy_stops);
    mcast_on = 1'b0;
  endtask

  // One class alone: one-copy packets of 64 bytes, queued before the first job, must leave at
  // one packet every two cycles
  task automatic phase_mcast_rate();
    localparam int PACKETS = 200;
    bcf_in_user_t user;
    real rate;
    default_knobs();
    sched_on = 1'b0;
    for (int index = 0; index < PACKETS; index++) begin
      user = good_user(0, 3, 5, 1'b1);
      user.group = '0;
      send(make_packet(64, user));
    end
    while (expect_enq.size() != 0 || tx_list.size() != 0 || tx_pkt != null) @(negedge clk);
    repeat (10) @(negedge clk);
    copy_starts = 0;
    copy_measure = 1'b1;
    mcast_single = 1'b1;
    mcast_on = 1'b1;
    while (copy_starts < PACKETS) @(negedge clk);
    copy_measure = 1'b0;
    mcast_on = 1'b0;
    mcast_single = 1'b0;
    rate = real'(PACKETS - 1) / real'(copy_last_cycle - copy_first_cycle);
    $display("one multicast class alone: %0d one-copy packets in %0d cycles, %.3f a cycle", PACKETS,
             copy_last_cycle - copy_first_cycle, rate);
    if (rate < 0.5) fail("one-copy packets of one class fell short of one every two cycles");
    drain("multicast rate");
  endtask

  // Multicast admission: a class whose mcast_full bit is set refuses multicast packets only
  task automatic phase_mcast_full();
    int refused_before;
    default_knobs();
    refused_before = fate_count[FATE_REFUSED];
    mcast_full = CLASSES'($urandom_range(254, 1));
    for (int index = 0; index < 160; index++) begin
      bcf_in_user_t user;
      user = random_user();
      user.mcast = 1'(index % 2);
      send(make_packet(random_len(), user));
    end
    wait_sent();
    repeat (10) @(negedge clk);
    mcast_full = '0;
    drain("multicast admission");
    if (fate_count[FATE_REFUSED] == refused_before) fail("no multicast packet met mcast_full");
    $display("multicast admission: %0d refused under mcast_full",
             fate_count[FATE_REFUSED] - refused_before);
  endtask

  // Mode-change flush of some classes. A held pick keeps one flushed queue open with its rows
  // stalled: released after the first pass has met it, the next pass flushes the rest, and
  // stalled through the whole flush, the flush still ends. The queue then refuses new packets,
  // and what the pick leaves is flushed when it closes the queue.
  typedef enum int {
    FLUSH_TRAFFIC,
    FLUSH_RELEASED,
    FLUSH_STALLED
  } flush_case_e;

  int flush_busy_answers = 0;
  int flush_dones = 0;
  int late_chains = 0;

  always @(posedge clk) begin
    if (rst_n && u_buf.u_flush.answer_valid && u_buf.u_flush.answer.busy) flush_busy_answers++;
    if (rst_n && u_buf.u_flush.late_load) late_chains++;
    if (rst_n && flush_done) flush_dones++;
  end

  function automatic bit held_jobs_waiting();
    if (job_shown != null && hold_classes[class_of(job_shown.pick.queue)]) return 1'b1;
    foreach (to_issue[index]) if (hold_classes[class_of(to_issue[index].pick.queue)]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit held_picks_busy();
    foreach (q_busy[queue]) if (q_busy[queue] && hold_classes[class_of(queue)]) return 1'b1;
    return 1'b0;
  endfunction

  // Buffers held by VOQs, as bcf_voq_ctl asks for them, against the packets the model has queued
  task automatic check_held();
    int checked;
    int empty;
    checked = 0;
    empty = 0;
    foreach (q_list[queue]) begin
      int expected;
      if (queue >= int'(CFG.voqs) || checked == 40) continue;
      if (q_list[queue].size() == 0) begin
        if (empty == 5) continue;
        empty++;
      end
      expected = 0;
      foreach (q_list[queue][index]) expected += pkts[q_list[queue][index]].beats;
      @(negedge clk);
      held_query_valid = 1'b1;
      held_query = VOQ_W'(queue);
      @(negedge clk);
      held_query_valid = 1'b0;
      repeat (2) @(negedge clk);
      if (!held_answer_valid || int'(held_answer) != expected) begin
        fail($sformatf("VOQ %0d holds %0d buffers by the model, answer %0d (valid %0d)", queue,
                       expected, held_answer, held_answer_valid));
      end
      checked++;
    end
    $display("buffers held: %0d VOQs answered, %0d of them empty", checked, empty);
  endtask

  task automatic phase_flush(input flush_case_e flush_case);
    bit busy;
    logic [CLASSES-1:0] mask;
    logic [CLASSES-1:0] holding;
    int flushed_model;
    int flushed_before;
    int busy_before;
    int waited;
    int busy_queue;
    int dones_before;
    int refused_before;
    int late_before;
    bcf_in_user_t busy_user;
    busy = flush_case != FLUSH_TRAFFIC;
    default_knobs();
    sched_on = 1'b0;
    send_random(BUFFERS / 80);
    wait_sent();
    while (expect_enq.size() != 0) @(negedge clk);
    repeat (10) @(negedge clk);
    check_held();

    // Classes that hold data read as not empty
    holding = '0;
    foreach (q_list[queue]) if (q_list[queue].size() != 0) holding[class_of(queue)] = 1'b1;
    if ((classes_empty & holding) != '0) fail("a class holding packets reads as empty");

    mask = CLASSES'($urandom_range(254, 1)) & holding;
    if (mask == '0) mask = holding & -holding;
    // The held pick takes part of its queue, more than the rows that fit between the walk and
    // the stalled row port
    busy_queue = -1;
    if (busy) begin
      foreach (q_list[queue]) begin
        if (q_list[queue].size() != 0
            && (busy_queue < 0 || backlog_cells(queue) > backlog_cells(busy_queue))) begin
          busy_queue = queue;
        end
      end
      if (backlog_cells(busy_queue) <= 12) fail("no queue for a held pick");
      mask[class_of(busy_queue)] = 1'b1;
      if (busy_queue >= int'(CFG.voqs)) begin
        busy_user = good_user(0, 0, class_of(busy_queue), 1'b1);
        busy_user.group = '0;
      end else begin
        busy_user = good_user(busy_queue / int'(CFG.ports * CFG.classes),
                              busy_queue / int'(CFG.classes) % int'(CFG.ports),
                              class_of(busy_queue), 1'b0);
      end
      ready_pct = 0;
      repeat (3) @(negedge clk);
      allowance_min = 10;
      allowance_max = 10;
      plan_pick(busy_queue);
      while (to_issue.size() != 0 || job_shown != null) @(negedge clk);
    end

    // Close, then flush while the other classes keep their traffic
    hold_classes = mask;
    close_voq = mask;
    close_mcast = mask;
    flushed_before = flushed_total;
    busy_before = flush_busy_answers;
    late_before = late_chains;
    if (!busy) begin
      sched_on = 1'b1;
      send_random(150, 5);
      while (held_jobs_waiting()) @(negedge clk);
    end
    if (!flush_ready) fail("the flush port is not ready");
    dones_before = flush_dones;
    flush_valid = 1'b1;
    flush.classes = mask;
    @(negedge clk);
    flush_valid = 1'b0;
    if (flush_case == FLUSH_RELEASED) begin
      waited = 0;
      while (flush_busy_answers == busy_before && waited < 100000) begin
        @(negedge clk);
        waited++;
      end
      if (flush_busy_answers == busy_before) fail("the flush never met the held pick");
      ready_pct = 100;
    end
    waited = 0;
    while (flush_dones == dones_before && waited < 400000) begin
      @(negedge clk);
      waited++;
    end
    if (flush_dones != dones_before + 1) fail("no flush_done");
    if (flush_case == FLUSH_STALLED) begin
      if (flush_busy_answers - busy_before != 3) fail("the stalled pick was not met in three passes");
      // Admission reopens while the pick still holds the queue
      q_owed[busy_queue] = 1'b1;
      close_voq = '0;
      close_mcast = '0;
      refused_before = fate_count[FATE_REFUSED];
      send(make_packet(random_len(), busy_user));
      wait_sent();
      repeat (10) @(negedge clk);
      close_voq = mask;
      close_mcast = mask;
      ready_pct = 100;
    end
    wait_sent();
    repeat (10) @(negedge clk);
    while (held_picks_busy()) @(negedge clk);
    repeat (20) @(negedge clk);
    q_owed = '{default: 1'b0};

    // What the model still holds in the flushed classes is what the flush took
    flushed_model = 0;
    foreach (q_list[queue]) begin
      if (mask[class_of(queue)]) begin
        flushed_model += q_list[queue].size();
        foreach (q_list[queue][index]) pkts.delete(q_list[queue][index]);
        q_list[queue].delete();
        q_off[queue] = 0;
      end
    end
    flushed_total += flushed_model;
    expect_counter(BUF_FLUSHED, flushed_total, "flushed packets");
    waited = 0;
    while ((classes_empty & mask) != mask && waited < 100000) begin
      @(negedge clk);
      waited++;
    end
    if ((classes_empty & mask) != mask) fail("flushed classes never read as empty");
    if (flush_case == FLUSH_STALLED && fate_count[FATE_REFUSED] != refused_before + 1) begin
      fail("a packet for the held queue was not refused");
    end
    if (flush_case == FLUSH_STALLED && late_chains != late_before + 1) begin
      fail("the held pick's close left no late chain");
    end
    $display("flush of classes %02h %s: %0d packets, %0d busy rows met", mask, flush_case.name(),
             flushed_model, flush_busy_answers - busy_before);

    close_voq = '0;
    close_mcast = '0;
    hold_classes = '0;
    sched_on = 1'b1;
    default_knobs();
    drain("flush");
    if (classes_empty != '1) fail("classes not empty after the drain");
  endtask

  // Reset in the middle of traffic, then a packet and a job in the first cycle after it
  task automatic phase_reset();
    for (int round = 0; round < 3; round++) begin
      int release_cycle;
      int first_accept;
      int first_job;
      default_knobs();
      ready_pct = 70;
      stop_pct  = 2;
      send_random(60, 5);
      repeat ($urandom_range(3000, 500)) @(negedge clk);
      restart($urandom_range(9, 2));
      release_cycle = cycle;
      send(make_packet(300, random_user()));
      sched_on = 1'b0;
      plan_pick($urandom_range(QUEUES - 1));
      first_accept = -1;
      first_job = -1;
      while ((first_accept < 0 || first_job < 0) && cycle < release_cycle + 10) begin
        @(posedge clk);
        if (s_axis_tvalid && s_axis_tready && first_accept < 0) first_accept = cycle;
        if (job_valid && job_ready && first_job < 0) first_job = cycle;
      end
      if (first_accept < 0 || first_accept > release_cycle + 2) begin
        fail("the first beat after reset was not taken at once");
      end
      if (first_job < 0 || first_job > release_cycle + 2) begin
        fail("the first job after reset was not taken at once");
      end
      expect_counter(SEG_CUT, 0, "cut after reset");
      sched_on = 1'b1;
      send_random(100, 5);
      drain("reset");
      check_counters("reset");
    end
  endtask

  initial begin
    int random_packets;
    set_csr_open();
    ready_vec = '1;
    tbl_req_valid = 1'b0;
    tbl_req = '0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tkeep = '0;
    s_axis_tlast = 1'b0;
    s_axis_tuser = '0;
    close_voq = '0;
    close_mcast = '0;
    mcast_full = '0;
    flush_valid = 1'b0;
    flush = '0;
    job_valid = 1'b0;
    job = '0;
    mcast_job_valid = 1'b0;
    mcast_job = '0;
    job_stop = 1'b0;
    row_ready = 1'b1;
    default_knobs();
    #1 rst_n = 1'b0;
    reset_model();
    $display("config: %0d buffers, %0d VOQs", BUFFERS, CFG.voqs);
    repeat (5) @(negedge clk);
    send(make_packet(200, random_user()));
    rst_n = 1'b1;

    send_random(200);
    drain("basic");
    check_counters("basic");
    $display("basic: %0d packets", fate_count[FATE_ENQ]);

    phase_drops();
    phase_sizes();
    phase_rows();
    phase_meet();
    phase_long();
    if (!$value$plusargs("random_packets=%d", random_packets)) random_packets = 1500;
    phase_random(random_packets);
    check_counters("random");
    phase_admission();
    check_counters("admission");
    restart(4);
    phase_exhaustion();
    check_counters("exhaustion");
    phase_mcast_full();
    check_counters("multicast admission");
    phase_mcast_jobs(BUFFERS / 40 < 300 ? 300 : BUFFERS / 40);
    check_counters("multicast jobs");
    phase_mcast_rate();
    check_counters("multicast rate");
    phase_flush(FLUSH_RELEASED);
    check_counters("flush with a released pick");
    phase_flush(FLUSH_STALLED);
    check_counters("flush with a stalled pick");
    phase_flush(FLUSH_TRAFFIC);
    check_counters("flush under traffic");
    phase_reset();
    phase_random(800);
    check_counters("final");

    // DR-3: every pattern of a read and a write over the four banks
    for (int read_bank = 0; read_bank <= 4; read_bank++) begin
      for (int write_bank = 0; write_bank <= 4; write_bank++) begin
        if (read_bank == write_bank && read_bank != 4 && bank_pattern[read_bank][write_bank] != 0) begin
          fail($sformatf("bank %0d read and written in one cycle", read_bank));
        end
        if (read_bank != write_bank && bank_pattern[read_bank][write_bank] == 0) begin
          fail($sformatf("bank pattern read %0d write %0d never seen", read_bank, write_bank));
        end
      end
    end
    $display("bank patterns: all 20 read/write pairs seen, %0d writes steered off a readable bank",
             steered);
    $display("rows: %0d data, %0d empty; %0d stops; %0d buffers freed unread", rows_data,
             rows_empty, stops, frees_unread);
    if (errors == 0) $display("PASS");
    else begin
      $display("FAIL %0d errors", errors);
      $fatal(1);
    end
    $finish(0);
  end

  // Progress watchdog: something must move while the model still waits for traffic
  localparam int unsigned STALL_LIMIT = 50_000;
  int unsigned last_progress = 0;

  always @(posedge clk) begin
    if (!rst_n || s_axis_tvalid && s_axis_tready || row_valid && row_ready || enq_valid
        || job_valid && job_ready || u_buf.u_flush.flush_issue || u_buf.free_valid
        || expect_enq.size() == 0 && issued.size() == 0 && tx_list.size() == 0) begin
      last_progress = cycle;
    end else if (cycle - last_progress > STALL_LIMIT) begin
      $display("FAIL watchdog: no progress for %0d cycles", STALL_LIMIT);
      $fatal(1);
    end
  end

  // Cycle watchdog
  initial begin
    #(2 * WATCHDOG);
    $display("FAIL watchdog");
    $fatal(1);
  end

endmodule
