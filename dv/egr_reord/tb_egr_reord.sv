// bcf_egr_reord unit testbench
module tb_egr_reord;
  import bcf_pkg::*;

  localparam int SOURCES = 64;
  localparam int WINDOW = 1024;
  localparam int SEQ_SPAN = 4096;
  localparam int STORE_CELLS = 8192;
  localparam int READ_DELAY = STORE_RD_LATENCY + 1;
  localparam longint WATCHDOG = 3_000_000;
  localparam logic [NODE_W-1:0] OWN_NODE = 6'd17;
  localparam logic [INC_W-1:0] OWN_INC = 2'd1;

  // Counter indices of table EGR
  localparam int C_RECEIVED = 0;
  localparam int C_INCARNATION = 1;
  localparam int C_OTHER_NODE = 2;
  localparam int C_OUT_OF_RANGE = 3;
  localparam int C_STALE = 4;
  localparam int C_DUPLICATE = 5;
  localparam int C_DISABLED = 6;
  localparam int C_SKIP_TIMEOUT = 7;
  localparam int C_SKIP_BEYOND = 8;
  localparam int C_EMPTY_MCAST = 9;
  localparam int C_RESTART_FREE = 11;
  localparam int C_GAUGE = 12;
  localparam int COUNTERS = 13;

  // What the rules say must become of a cell
  typedef enum {
    FATE_KEEP,     // released in order, never skipped
    FATE_LOST,     // never delivered, its entry is skipped
    FATE_LATE,     // delivered long after its neighbours: released or skipped and then stale
    FATE_REFUSED,  // wrong incarnation or node, dropped at intake without credit
    FATE_COPY,     // second copy of a waiting cell, dropped as duplicate
    FATE_OLD       // sent after its sequence number was released, dropped as stale
  } fate_e;

  typedef struct {
    int          src;
    int          abs_seq;
    bcf_cell_t   frame;
    bcf_segmap_t segmap;
    fate_e       fate;
    bit          delivered;
    longint      delivered_at;
    bit          released;
    bit          mcast;
    int          original;
  } cell_rec_t;

  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  bcf_csr_t                                        csr;
  logic           [         LINKS-1:0]             rx_data_valid;
  logic           [         LINKS-1:0]             rx_data_ready;
  bcf_cell_t      [         LINKS-1:0]             rx_data;
  logic           [         NODES-1:0][ INC_W-1:0] peer_inc;
  logic           [         NODES-1:0]             peer_known;
  logic                                            restart_valid;
  bcf_restart_t                                    restart;
  logic                                            consume_valid;
  bcf_consume_t                                    consume;
  logic                                            released_valid;
  logic                                            released_ready;
  bcf_release_t                                    released;
  logic           [STORE_RD_PORTS-1:0]             store_rd_valid;
  bcf_store_rd_t  [STORE_RD_PORTS-1:0]             store_rd;
  logic           [STORE_RD_PORTS-1:0][CELL_W-1:0] store_data;
  logic                                            free_valid;
  bcf_cell_free_t                                  free;
  logic                                            init_done;
  logic                                            tbl_req_valid;
  bcf_tbl_req_t                                    tbl_req;
  logic                                            tbl_rsp_valid;
  bcf_tbl_rsp_t                                    tbl_rsp;
  logic           [     IRQ_COUNT-1:0]             irq_event;

  bcf_egr_reord dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr           (csr),
      .rx_data_valid (rx_data_valid),
      .rx_data_ready (rx_data_ready),
      .rx_data       (rx_data),
      .peer_inc      (peer_inc),
      .peer_known    (peer_known),
      .restart_valid (restart_valid),
      .restart       (restart),
      .consume_valid (consume_valid),
      .consume       (consume),
      .released_valid(released_valid),
      .released_ready(released_ready),
      .released      (released),
      .store_rd_valid(store_rd_valid),
      .store_rd      (store_rd),
      .store_data    (store_data),
      .free_valid    (free_valid),
      .free          (free),
      .init_done     (init_done),
      .tbl_req_valid (tbl_req_valid),
      .tbl_req       (tbl_req),
      .tbl_rsp_valid (tbl_rsp_valid),
      .tbl_rsp       (tbl_rsp),
      .irq_event     (irq_event)
  );

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------

  int errors = 0;

  function automatic void fail(string what);
    errors++;
    $display("ERROR @%0d: %s", cycle, what);
    if (errors >= 20) begin
      $display("FAIL too many errors, first: see above");
      $fatal(1);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  cell_rec_t cells          [int];
  int        next_id;
  int        by_seq         [longint];  // source and absolute sequence to cell id
  int        expected       [SOURCES];  // next absolute sequence the DUT must release or skip
  longint    head_since     [SOURCES];  // when expected took its value
  int        sent_seq       [SOURCES];  // next absolute sequence to generate
  int        timeout_cycles;
  int        upper_slack;
  int        release_pct;
  int        restarting     [SOURCES];

  // Link queues and the delivery schedule
  int        link_queue     [  LINKS]                                                         [$];
  int        schedule       [longint]                                                         [$];

  // Consumer state
  typedef struct {
    int     slot;
    int     id;
    bit     drop;
    longint check_at;
    int     port;
    bit     mcast;
  } read_t;

  read_t  read_wait        [      $];
  read_t  read_flight      [      $];
  int     free_wait        [      $];
  bit     free_mcast       [      $];
  longint free_due         [      $];
  bit     held             [int];

  // Tallies of the current phase
  int     n_consume;
  int     n_consume_stored;
  int     n_released;
  int     n_skipped;
  int     n_empty;
  int     n_dropped;
  int     n_refused;
  int     n_copies;
  int     n_old;
  int     n_late_skipped;
  int     n_drop_irq;
  longint added_wait_max;
  longint added_wait_sum;
  int     added_wait_count;
  int     added_waits      [      $];
  longint ideal_ready      [SOURCES];
  longint last_skip_at     [SOURCES];
  longint skip_late_max;
  longint first_release_at;
  longint last_release_at;

  function automatic longint key(int src, int abs_seq);
    return longint'(src) * 64'd16777216 + longint'(abs_seq);
  endfunction

  task automatic clear_model();
    cells.delete();
    by_seq.delete();
    schedule.delete();
    next_id = 0;
    for (int link = 0; link < LINKS; link++) begin
      link_queue[link].delete();
    end
    for (int src = 0; src < SOURCES; src++) begin
      expected[src]     = 0;
      head_since[src]   = cycle;
      sent_seq[src]     = 0;
      ideal_ready[src]  = 0;
      last_skip_at[src] = -1;
      restarting[src]   = 0;
    end
    read_wait.delete();
    read_flight.delete();
    free_wait.delete();
    free_mcast.delete();
    free_due.delete();
    held.delete();
    clear_tallies();
  endtask

  task automatic clear_tallies();
    n_consume        = 0;
    n_consume_stored = 0;
    n_released       = 0;
    n_skipped        = 0;
    n_empty          = 0;
    n_dropped        = 0;
    n_refused        = 0;
    n_copies         = 0;
    n_old            = 0;
    n_late_skipped   = 0;
    n_drop_irq       = 0;
    added_wait_max   = 0;
    added_wait_sum   = 0;
    added_wait_count = 0;
    added_waits.delete();
    skip_late_max    = 0;
    first_release_at = -1;
    last_release_at  = -1;
  endtask

  // ---------------------------------------------------------------------------
  // Cells
  // ---------------------------------------------------------------------------

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic void put_byte(ref bcf_cell_t frame, input int index, input logic [7:0] value);
    frame.data[WORD_W+8*index+:8] = value;
  endfunction

  function automatic logic [7:0] get_byte(logic [CELL_W-1:0] data, int index);
    return data[WORD_W+8*index+:8];
  endfunction

  // Bytes a packet takes in the stream after its segment header
  function automatic int padded(int length);
    return (length + 3) / 4 * 4;
  endfunction

  // A directed cell: its len, its first_seg and the lengths of its first packets
  bit directed;
  int directed_len;
  int directed_first;
  int directed_lengths[$];

  // A payload that follows the packing rules, sometimes with a broken header
  function automatic bcf_cell_t make_cell(int src, int seq, bit mcast, int port, int tc, int vcount,
                                          bit allow_bad);
    bcf_cell_t     frame;
    bcf_cell_hdr_t header;
    int            len;
    int            first;
    int            offset;
    int            length;
    int            headers;
    int            broken;
    int            listed  [$];

    frame = '0;
    len   = $urandom_range(99) < 75 ? PAYLOAD_MAX : 4 * rand_range(1, PAYLOAD_MAX / 4);
    for (int index = 0; index < PAYLOAD_MAX; index++) begin
      put_byte(frame, index, 8'($urandom));
    end

    first = SEG_NONE;
    if (directed) begin
      len    = directed_len;
      first  = directed_first;
      listed = directed_lengths;
    end else if ($urandom_range(99) < 70) begin
      first = $urandom_range(99) < 40 ? 0 : 4 * rand_range(0, len / 4 - 1);
    end

    // Headers follow each packet and its zero padding up to the end of the cell
    if (first != SEG_NONE) begin
      offset  = first;
      headers = 0;
      while (1) begin
        if (listed.size() != 0) begin
          length = listed.pop_front();
        end else begin
          case ($urandom_range(
              9
          ))
            0, 1, 2, 3, 4, 5: length = rand_range(PKT_MIN, 200);
            6, 7, 8:          length = rand_range(200, 1500);
            default:          length = rand_range(1500, PKT_MAX);
          endcase
        end
        put_byte(frame, offset, 8'(length));
        put_byte(frame, offset + 1, 8'(length >> 8) | 8'($urandom_range(3) << 6));
        put_byte(frame, offset + 2, 8'd0);
        put_byte(frame, offset + 3, SEG_MARK);
        for (int index = offset + SEG_HDR_BYTES + length; index % 4 != 0; index++) begin
          if (index < PAYLOAD_MAX) put_byte(frame, index, 8'd0);
        end
        headers++;
        offset = offset + SEG_HDR_BYTES + padded(length);
        if (offset >= len || headers == SEGS_PER_CELL) break;
      end
    end

    // Broken headers now and then: a bad mark, a short length, a first_seg off the dword grid or
    // past the payload, or a cell len off the dword grid
    if (allow_bad && !directed && $urandom_range(99) < 6) begin
      broken = $urandom_range(3);
      if (broken == 3) begin
        len = len - 1 - $urandom_range(2);
      end else if (first != SEG_NONE) begin
        case (broken)
          0: put_byte(frame, first + 3, 8'h5b);
          1: begin
            put_byte(frame, first, 8'd63);
            put_byte(frame, first + 1, 8'd0);
          end
          default: first = $urandom_range(1) ? len - 2 : len;
        endcase
      end
    end

    for (int index = len; index < PAYLOAD_MAX; index++) begin
      put_byte(frame, index, 8'd0);
    end

    header                 = '0;
    header.kind            = KIND_DATA;
    header.mcast           = mcast;
    header.src             = NODE_W'(src);
    header.dst             = OWN_NODE;
    header.src_inc         = peer_inc[src];
    header.dst_inc         = OWN_INC;
    header.seq             = SEQ_W'(seq);
    header.port            = PORT_W'(port);
    header.tc              = CLASS_W'(tc);
    header.vcount          = VCOUNT_W'(vcount);
    header.first_seg       = PAYLOAD_W'(first);
    header.len             = PAYLOAD_W'(len);
    frame.data[WORD_W-1:0] = header;
    frame.words            = WORDS_W'(1 + (len + WORD_BYTES - 1) / WORD_BYTES);
    return frame;
  endfunction

  // Segment map from the segment header rules. A cell len or first_seg off the dword grid breaks the
  // whole cell, and the walk steps over each packet's padding.
  function automatic bcf_segmap_t expected_map(logic [CELL_W-1:0] data);
    bcf_cell_hdr_t header;
    bcf_segmap_t   map;
    int            offset;
    int            length;
    int            len;
    int            count;

    header = data[WORD_W-1:0];
    len = header.len;
    map = '0;
    map.len = header.len;
    if (len % 4 != 0) begin
      map.bad = 1'b1;
      return map;
    end
    if (header.first_seg == SEG_NONE) return map;
    if (header.first_seg % 4 != 0) begin
      map.bad = 1'b1;
      return map;
    end
    offset = header.first_seg;
    count  = 0;
    while (count < SEGS_PER_CELL) begin
      if (offset + SEG_HDR_BYTES > len) begin
        map.bad = 1'b1;
        map.offset[count] = count == 0 ? '0 : PAYLOAD_W'(offset);
        break;
      end
      length = {get_byte(data, offset + 1), get_byte(data, offset)} & 16'h3fff;
      if (get_byte(data, offset + 3) != SEG_MARK || length < PKT_MIN || length > PKT_MAX) begin
        map.bad = 1'b1;
        map.offset[count] = PAYLOAD_W'(offset);
        break;
      end
      map.offset[count]  = PAYLOAD_W'(offset);
      map.pkt_len[count] = LEN_W'(length);
      count++;
      map.count = 3'(count);
      offset = offset + SEG_HDR_BYTES + padded(length);
      if (offset >= len) break;
    end
    return map;
  endfunction

  // Create a cell of a source's stream and schedule it
  function automatic int add_cell(int src, int abs_seq, fate_e fate, int delay, bit mcast = 0,
                                  bit allow_bad = 1);
    cell_rec_t record;
    int        id;
    int        port;
    int        tc;

    port = $urandom_range(PORTS - 1);
    tc = $urandom_range(CLASSES - 1);
    record.src = src;
    record.abs_seq = abs_seq;
    record.mcast = mcast;
    record.frame =
        make_cell(src, abs_seq % SEQ_SPAN, mcast, port, tc, $urandom_range(255), allow_bad);
    record.segmap = expected_map(record.frame.data);
    record.fate = fate;
    record.delivered = 0;
    record.delivered_at = -1;
    record.released = 0;
    id = next_id++;
    record.original = id;
    cells[id] = record;
    if (fate == FATE_KEEP || fate == FATE_LOST || fate == FATE_LATE) begin
      by_seq[key(src, abs_seq)] = id;
    end
    if (fate != FATE_LOST) begin
      schedule[cycle+1+delay].push_back(id);
    end
    return id;
  endfunction

  // Extra copy of an existing cell, or a cell that the intake must refuse
  function automatic void add_copy(int id, fate_e fate, int delay);
    cell_rec_t record;
    int        copy;
    record = cells[id];
    record.fate = fate;
    record.delivered = 0;
    record.released = 0;
    copy = next_id++;
    cells[copy] = record;
    schedule[cycle+1+delay].push_back(copy);
  endfunction

  // ---------------------------------------------------------------------------
  // Replay of the skip rule
  // ---------------------------------------------------------------------------

  // The rule of the specification on the same arrivals: a missing head is skipped at once while the
  // oldest waiting cell has waited the timeout, and one cell a cycle leaves, the sources in turn
  bit     replay_on = 0;
  int     replay_head    [SOURCES];
  longint replay_arrival [longint];
  int     replay_order   [SOURCES] [$];
  int     replay_pointer;
  int     last_lost      [SOURCES];
  longint replay_resume  [SOURCES];
  longint dut_resume     [SOURCES];

  function automatic void replay_clear();
    replay_arrival.delete();
    replay_pointer = 0;
    for (int src = 0; src < SOURCES; src++) begin
      replay_head[src]   = 0;
      last_lost[src]     = -1;
      replay_resume[src] = -1;
      dut_resume[src]    = -1;
      replay_order[src].delete();
    end
  endfunction

  function automatic void replay_arrive(int src, int abs_seq);
    replay_arrival[key(src, abs_seq)] = cycle;
    replay_order[src].push_back(abs_seq);
  endfunction

  function automatic longint replay_oldest(int src);
    while (replay_order[src].size() != 0) begin
      int abs_seq;
      abs_seq = replay_order[src][0];
      if (abs_seq >= replay_head[src] && replay_arrival.exists(key(src, abs_seq))) begin
        return replay_arrival[key(src, abs_seq)];
      end
      void'(replay_order[src].pop_front());
    end
    return -1;
  endfunction

  function automatic void replay_tick();
    int ready[$];
    int src;
    for (int source = 0; source < SOURCES; source++) begin
      while (1) begin
        longint oldest;
        if (replay_arrival.exists(key(source, replay_head[source]))) begin
          ready.push_back(source);
          break;
        end
        oldest = replay_oldest(source);
        if (oldest < 0 || cycle < oldest + timeout_cycles) break;
        replay_head[source]++;
      end
    end
    if (ready.size() == 0) return;
    src = ready[0];
    foreach (ready[index]) begin
      if (ready[index] >= replay_pointer) begin
        src = ready[index];
        break;
      end
    end
    replay_arrival.delete(key(src, replay_head[src]));
    if (last_lost[src] >= 0 && replay_head[src] > last_lost[src] && replay_resume[src] < 0) begin
      replay_resume[src] = cycle;
    end
    replay_head[src]++;
    replay_pointer = src + 1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && replay_on) replay_tick();
  end

  // ---------------------------------------------------------------------------
  // Links
  // ---------------------------------------------------------------------------

  int link_rr = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_data_valid <= '0;
    end else begin
      // Handshakes of the cycle that ends here
      for (int link = 0; link < LINKS; link++) begin
        if (rx_data_valid[link] && rx_data_ready[link]) begin
          int id;
          id = link_queue[link].pop_front();
          if (replay_on && cells[id].fate == FATE_KEEP && !cells[id].delivered) begin
            replay_arrive(cells[id].src, cells[id].abs_seq);
          end
          cells[id].delivered = 1;
          cells[id].delivered_at = cycle;
          // A copy that overtakes its original stands in for it
          if (cells[id].original != id && !cells[cells[id].original].delivered) begin
            cells[cells[id].original].delivered = 1;
            cells[cells[id].original].delivered_at = cycle;
          end
        end
      end

      // Due cells join a link queue
      if (schedule.exists(cycle)) begin
        foreach (schedule[cycle][index]) begin
          link_queue[$urandom_range(LINKS-1)].push_back(schedule[cycle][index]);
        end
        schedule.delete(cycle);
      end

      for (int link = 0; link < LINKS; link++) begin
        rx_data_valid[link] <= link_queue[link].size() != 0;
        if (link_queue[link].size() != 0) begin
          rx_data[link] <= cells[link_queue[link][0]].frame;
        end else begin
          rx_data[link] <= 'x;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Consumer of releases: checks order, reads the store and frees cells
  // ---------------------------------------------------------------------------

  function automatic bit waiting_cell(int src, int abs_seq, output longint at);
    longint k;
    k = key(src, abs_seq);
    if (!by_seq.exists(k)) return 0;
    if (!cells[by_seq[k]].delivered || cells[by_seq[k]].released) return 0;
    at = cells[by_seq[k]].delivered_at;
    return 1;
  endfunction

  function automatic void check_skip(int src, int abs_seq);
    longint oldest;
    longint at;
    bit     found;
    bit     forced;
    longint deadline;
    longint k;

    k = key(src, abs_seq);
    if (by_seq.exists(k)) begin
      case (cells[by_seq[k]].fate)
        FATE_KEEP:
        fail($sformatf("source %0d sequence %0d skipped but must be kept", src, abs_seq));
        FATE_LATE: n_late_skipped++;
        default: ;
      endcase
    end

    // Oldest cell waiting in the window behind the skipped entry
    found  = 0;
    oldest = 0;
    for (int ahead = 1; ahead < WINDOW; ahead++) begin
      if (waiting_cell(src, abs_seq + ahead, at)) begin
        if (!found || at < oldest) oldest = at;
        found = 1;
      end
    end

    // A delivered cell beyond the window forces the skip
    forced = 0;
    for (int ahead = WINDOW; ahead < 2 * WINDOW; ahead++) begin
      if (waiting_cell(src, abs_seq + ahead, at)) forced = 1;
    end

    if (!found && !forced) begin
      fail($sformatf("source %0d sequence %0d skipped with nothing waiting", src, abs_seq));
    end else if (!forced) begin
      if (cycle - oldest < timeout_cycles) begin
        fail($sformatf(
             "source %0d sequence %0d skipped %0d cycles after the oldest arrival",
             src,
             abs_seq,
             cycle - oldest
             ));
      end
      deadline = oldest + timeout_cycles > head_since[src] ? oldest + timeout_cycles : head_since[src];
      if (cycle - deadline > skip_late_max) skip_late_max = cycle - deadline;
      if (cycle > deadline + upper_slack) begin
        fail($sformatf(
             "source %0d sequence %0d skipped %0d cycles late", src, abs_seq, cycle - deadline));
      end
    end
    n_skipped++;
    last_skip_at[src] = cycle;
  endfunction

  function automatic void check_release(bcf_release_t entry);
    int        src;
    int        id;
    longint    k;
    cell_rec_t record;
    longint    ideal;

    src = entry.flow.src;
    if (entry.drop) begin
      if (!restarting[src]) fail($sformatf("drop entry for source %0d without a restart", src));
      if (held.exists(entry.slot)) fail($sformatf("drop of slot %0d that is held", entry.slot));
      held[entry.slot] = 1;
      read_wait.push_back('{slot: entry.slot, id: -1, drop: 1, check_at: 0, port: 0,
                          mcast: entry.mcast});
      n_dropped++;
      return;
    end

    k = key(src, expected[src]);
    if (entry.skipped) begin
      check_skip(src, expected[src]);
    end else begin
      if (!by_seq.exists(k)) begin
        fail($sformatf("source %0d sequence %0d released but never sent", src, expected[src]));
        return;
      end
      id = by_seq[k];
      record = cells[id];
      if (!record.delivered)
        fail($sformatf("source %0d sequence %0d released before delivery", src, expected[src]));
      if (record.released)
        fail($sformatf("source %0d sequence %0d released twice", src, expected[src]));
      cells[id].released = 1;
      if (entry.flow.port != record.frame.data[35:32] || entry.flow.tc != record.frame.data[38:36] ||
          entry.mcast != record.mcast || entry.vcount != record.frame.data[47:40]) begin
        fail($sformatf("source %0d sequence %0d flow fields differ", src, expected[src]));
      end
      if (entry.empty) begin
        if (!record.mcast)
          fail($sformatf("source %0d sequence %0d empty but unicast", src, expected[src]));
        n_empty++;
      end else begin
        if (entry.segmap != record.segmap) begin
          fail($sformatf(
               "source %0d sequence %0d segment map %h, expected %h",
               src,
               expected[src],
               entry.segmap,
               record.segmap
               ));
        end
        if (held.exists(entry.slot)) fail($sformatf("slot %0d released while held", entry.slot));
        held[entry.slot] = 1;
        read_wait.push_back('{slot: entry.slot, id: id, drop: 0, check_at: 0, port: 0,
                            mcast: entry.mcast});
      end

      // Wait added beyond the time the cell and all before it were in
      if (record.delivered_at > ideal_ready[src]) ideal_ready[src] = record.delivered_at;
      ideal = ideal_ready[src] > last_skip_at[src] ? ideal_ready[src] : last_skip_at[src];
      if (cycle - ideal > added_wait_max) added_wait_max = cycle - ideal;
      added_wait_sum += cycle - ideal;
      added_wait_count++;
      added_waits.push_back(int'(cycle - ideal));
      n_released++;
      if (first_release_at < 0) first_release_at = cycle;
      last_release_at = cycle;
    end
    if (replay_on && !entry.skipped && last_lost[src] >= 0 && expected[src] > last_lost[src] &&
        dut_resume[src] < 0) begin
      dut_resume[src] = cycle;
    end
    expected[src]++;
    head_since[src] = cycle;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      released_ready <= 1'b0;
    end else begin
      if (released_valid && released_ready) begin
        check_release(released);
      end
      released_ready <= $urandom_range(99) < release_pct;
    end
  end

  always @(posedge clk) begin
    if (rst_n && consume_valid) begin
      n_consume++;
      if (consume.stored) n_consume_stored++;
    end
    if (rst_n && irq_event[IRQ_DROP]) n_drop_irq++;
  end

  // Cycles with IRQ_DROP since the last call, against the drops counted in them
  task automatic check_drop_irq(int drops, string name);
    if (drops == 0 ? n_drop_irq != 0 : n_drop_irq == 0 || n_drop_irq > drops) begin
      fail($sformatf("IRQ_DROP raised in %0d cycles for %0d %s drops", n_drop_irq, drops, name));
    end
    n_drop_irq = 0;
  endtask

  // Store reads, two per cycle in different banks
  always @(posedge clk) begin
    if (!rst_n) begin
      store_rd_valid <= '0;
      read_flight.delete();
    end else begin
      // Data of reads issued READ_DELAY cycles ago
      while (read_flight.size() != 0 && read_flight[0].check_at == cycle) begin
        read_t done;
        int    port;
        done = read_flight.pop_front();
        port = done.port;
        if (done.id >= 0) begin
          if (store_data[port] != cells[done.id].frame.data) begin
            fail($sformatf("store slot %0d holds the wrong frame", done.slot));
          end
        end else begin
          bcf_cell_hdr_t header;
          header = store_data[port][WORD_W-1:0];
          if (!restarting[header.src])
            fail($sformatf("dropped slot %0d of a source without restart", done.slot));
        end
        free_wait.push_back(done.slot);
        free_mcast.push_back(done.mcast);
        free_due.push_back(cycle + $urandom_range(30));
      end

      store_rd_valid <= '0;
      if (read_wait.size() != 0) begin
        read_t first;
        first = read_wait.pop_front();
        first.check_at = cycle + READ_DELAY;
        first.port = 0;
        store_rd_valid[0] <= 1'b1;
        store_rd[0].slot  <= STORE_W'(first.slot);
        read_flight.push_back(first);
        foreach (read_wait[index]) begin
          if (index < 4 && read_wait[index].slot[1:0] != first.slot[1:0]) begin
            read_t second;
            second = read_wait[index];
            read_wait.delete(index);
            second.check_at = cycle + READ_DELAY;
            second.port = 1;
            store_rd_valid[1] <= 1'b1;
            store_rd[1].slot  <= STORE_W'(second.slot);
            read_flight.push_back(second);
            break;
          end
        end
      end
    end
  end

  // Frees, one per cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
    end else begin
      free_valid <= 1'b0;
      if (free_wait.size() != 0 && free_due[0] <= cycle) begin
        int slot;
        bit mcast;
        slot  = free_wait.pop_front();
        mcast = free_mcast.pop_front();
        void'(free_due.pop_front());
        held.delete(slot);
        free_valid <= 1'b1;
        free.slot  <= STORE_W'(slot);
        free.port  <= '0;
        free.mcast <= mcast;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table access
  // ---------------------------------------------------------------------------

  task automatic table_read(input int index, output logic [63:0] data, output bit error);
    int waited;
    @(posedge clk);
    tbl_req_valid <= 1'b1;
    tbl_req.table_id <= TABLE_EGR_COUNTERS;
    tbl_req.index <= 16'(index);
    tbl_req.write <= 1'b0;
    tbl_req.wdata <= '0;
    @(posedge clk);
    tbl_req_valid <= 1'b0;
    waited = 0;
    while (!tbl_rsp_valid) begin
      @(posedge clk);
      waited++;
      if (waited > 16) begin
        fail("table read not answered within 16 cycles");
        break;
      end
    end
    data  = tbl_rsp.rdata;
    error = tbl_rsp.error;
  endtask

  logic [31:0] counter_base[COUNTERS];

  task automatic snapshot_counters();
    logic [63:0] data;
    bit          error;
    for (int index = 0; index < C_GAUGE; index++) begin
      table_read(index, data, error);
      counter_base[index] = data[31:0];
    end
  endtask

  task automatic check_counter(int index, int expected_delta, string name);
    logic [63:0] data;
    bit          error;
    table_read(index, data, error);
    if (error) fail($sformatf("counter %s read error", name));
    if (data[31:0] - counter_base[index] != 32'(expected_delta)) begin
      fail($sformatf(
           "counter %s moved by %0d, expected %0d",
           name,
           data[31:0] - counter_base[index],
           expected_delta
           ));
    end
  endtask

  task automatic check_counter_sum(int first, int second, int expected_delta, string name);
    logic [63:0] data;
    logic [31:0] total;
    bit          error;
    table_read(first, data, error);
    total = data[31:0] - counter_base[first];
    table_read(second, data, error);
    total += data[31:0] - counter_base[second];
    if (total != 32'(expected_delta)) begin
      fail($sformatf("counters %s moved by %0d, expected %0d", name, total, expected_delta));
    end
  endtask

  task automatic check_store_accounting(int waiting);
    logic [63:0] data;
    bit          error;
    table_read(C_GAUGE, data, error);
    if (32'(data[15:0]) + 32'(data[47:32]) != STORE_CELLS) begin
      fail($sformatf("free %0d plus used %0d is not the store size", data[15:0], data[47:32]));
    end
    if (32'(data[47:32]) != 32'(held.size() + waiting)) begin
      fail($sformatf(
           "store holds %0d cells, expected %0d held and %0d waiting",
           data[47:32],
           held.size(),
           waiting
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequencing helpers
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit traffic_idle();
    if (schedule.size() != 0) return 0;
    for (int link = 0; link < LINKS; link++) begin
      if (link_queue[link].size() != 0) return 0;
    end
    return 1;
  endfunction

  // Wait until every scheduled cell is in and nothing has left for a while
  task automatic settle(int quiet);
    longint last_activity;
    last_activity = cycle;
    while (cycle - last_activity < quiet) begin
      @(posedge clk);
      if (!traffic_idle() || released_valid || read_wait.size() != 0 || read_flight.size() != 0 ||
          free_wait.size() != 0) begin
        last_activity = cycle;
      end
    end
  endtask

  task automatic reset_dut();
    rst_n <= 1'b0;
    wait_cycles(4);
    clear_model();
    rst_n <= 1'b1;
    // The table answers in the first cycle after reset, before the window is cleared
    begin
      logic [63:0] data;
      bit          error;
      table_read(C_RECEIVED, data, error);
      if (error || data != 0) fail("first table read after reset");
    end
    while (!init_done) @(posedge clk);
    wait_cycles(2);
    snapshot_counters();
  endtask

  task automatic set_peer(int src, int inc, bit known);
    peer_inc[src]   = INC_W'(inc);
    peer_known[src] = known;
  endtask

  function automatic int wait_percentile(int per_mille);
    int sorted[$];
    sorted = added_waits;
    sorted.sort();
    if (sorted.size() == 0) return 0;
    return sorted[(sorted.size()-1)*per_mille/1000];
  endfunction

  task automatic report_phase(string name);
    $display(
        "  %-28s released %0d skipped %0d empty %0d dropped %0d, added wait mean %0.1f p99.9 %0d max %0d",
        name, n_released, n_skipped, n_empty, n_dropped,
        added_wait_count != 0 ? real'(added_wait_sum) / added_wait_count : 0.0, wait_percentile(999
        ), added_wait_max);
  endtask

  // Check that every kept cell came out and nothing is left behind
  task automatic check_all_released(string name);
    foreach (cells[id]) begin
      if (cells[id].fate == FATE_KEEP && !cells[id].released) begin
        fail($sformatf(
             "%s: source %0d sequence %0d never released", name, cells[id].src, cells[id].abs_seq));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Ordered cells of a few sources on one link
  task automatic test_in_order();
    reset_dut();
    timeout_cycles = 2000;
    csr.reorder_timeout = 16'(timeout_cycles);
    for (int step = 0; step < 600; step++) begin
      int src;
      src = step % 4;
      void'(add_cell(src, sent_seq[src]++, FATE_KEEP, step));
    end
    settle(200);
    check_all_released("in order");
    check_counter(C_RECEIVED, 600, "received");
    check_counter(C_OTHER_NODE, 0, "other node");
    check_counter(C_OUT_OF_RANGE, 0, "out of range");
    check_store_accounting(0);
    if (n_consume != 600 || n_consume_stored != 600) fail("consume events in order test");
    report_phase("in order");
  endtask

  // Many sources out of order over all links, with losses, late cells, copies and refused cells
  task automatic test_random(int cycles, int sources, int spread, int loss_pct10, int pct_ready,
                             string name, bit reset_midway);
    int step;
    int refused;
    int copies;
    int late;
    int mcast_cells;
    int reset_at;

    reset_dut();
    timeout_cycles = spread + 400;
    csr.reorder_timeout = 16'(timeout_cycles);
    release_pct = pct_ready;
    upper_slack = pct_ready == 100 ? 64 : 4000;
    refused = 0;
    copies = 0;
    late = 0;
    reset_at = reset_midway ? cycles / 2 : -1;

    for (step = 0; step < cycles; step++) begin
      if (step == reset_at) begin
        $display("  reset under traffic at cycle %0d", cycle);
        reset_dut();
        refused = 0;
        copies = 0;
        late = 0;
      end
      // About 0.7 cells per cycle
      if ($urandom_range(99) < 70) begin
        int    src;
        int    roll;
        fate_e fate;
        int    delay;
        int    id;
        src   = $urandom_range(sources - 1);
        roll  = $urandom_range(999);
        delay = $urandom_range(spread);
        fate  = FATE_KEEP;
        if (roll < loss_pct10) begin
          fate = FATE_LOST;
        end else if (roll < loss_pct10 + 2) begin
          fate  = FATE_LATE;
          delay = timeout_cycles + 300 + $urandom_range(200);
          late++;
        end
        id = add_cell(src, sent_seq[src]++, fate, delay, $urandom_range(99) < 10);
        if (fate == FATE_KEEP && $urandom_range(999) < 5) begin
          add_copy(id, FATE_COPY, delay + 1 + $urandom_range(3));
          copies++;
        end
      end
      if ($urandom_range(999) < 4) begin
        int id;
        id = add_cell($urandom_range(sources - 1), $urandom_range(SEQ_SPAN - 1), FATE_REFUSED, 0);
        cells[id].frame.data[17:16] = cells[id].frame.data[17:16] + 2'd1;
        refused++;
      end
      @(posedge clk);
    end
    settle(timeout_cycles + 400);
    check_all_released(name);
    check_store_accounting(0);
    check_counter(C_INCARNATION, refused, "wrong incarnation");
    // A copy finds its original waiting (duplicate) or already released (stale)
    check_counter_sum(C_DUPLICATE, C_STALE, copies + n_late_skipped, "duplicate and stale");
    check_counter(C_SKIP_TIMEOUT, n_skipped, "skip timeout");
    if (n_consume_stored != n_released - n_empty)
      fail($sformatf(
           "%s: stored consumes %0d, releases %0d", name, n_consume_stored, n_released - n_empty));
    upper_slack = 400;
    // Target: no reorder wait added beyond the fabric's own spread plus 64 cycles
    if (pct_ready == 100 && wait_percentile(999) > 64) begin
      fail($sformatf(
           "%s: 99.9th percentile of the added wait is %0d cycles", name, wait_percentile(999)));
    end
    report_phase(name);
    $display("  %-28s late skips %0d of %0d late cells, skip lateness max %0d", "", n_late_skipped,
             late, skip_late_max);
  endtask

  // Design review case DR-8: two lost cells of one source cost one timeout
  task automatic test_two_losses();
    longint first_skip;
    longint second_skip;
    int     src;

    reset_dut();
    src = 5;
    timeout_cycles = 1000;
    csr.reorder_timeout = 16'(timeout_cycles);
    release_pct = 100;
    upper_slack = 64;
    for (int abs_seq = 0; abs_seq < 100; abs_seq++) begin
      fate_e fate;
      fate = abs_seq == 40 || abs_seq == 45 ? FATE_LOST : FATE_KEEP;
      void'(add_cell(src, abs_seq, fate, abs_seq + $urandom_range(30)));
    end
    first_skip  = -1;
    second_skip = -1;
    while (expected[src] < 100 && cycle < WATCHDOG) begin
      @(posedge clk);
      if (expected[src] == 41 && first_skip < 0) first_skip = cycle;
      if (expected[src] == 46 && second_skip < 0) second_skip = cycle;
    end
    settle(200);
    check_all_released("two losses");
    check_counter(C_SKIP_TIMEOUT, 2, "skip timeout");
    if (second_skip - first_skip > 64) begin
      fail($sformatf("second loss waited %0d cycles after the first skip", second_skip - first_skip
           ));
    end
    report_phase("two losses (DR-8)");
    $display("  %-28s second skip %0d cycles after the first, skip lateness max %0d", "",
             second_skip - first_skip, skip_late_max);
    upper_slack = 400;
  endtask

  // A link cut at full load: every source loses the cells it sprays on link 3 from the ones in flight
  // at the cut until the cut is found. The gaps of a source must cost one timeout together, so the last
  // source resumes at most 64 cycles (the coarse arrival time) plus 16 later than under the rule.
  task automatic test_cut();
    localparam int CutAt = 2500;
    localparam int Detect = 400;
    localparam int CutSources = 32;
    longint start;
    longint worst_late;
    longint worst_resume;
    longint replay_worst;
    int     pairs;

    reset_dut();
    timeout_cycles = 2048;
    csr.reorder_timeout = 16'(timeout_cycles);
    release_pct = 100;
    upper_slack = 64;
    replay_clear();
    replay_on = 1;
    start = cycle;
    for (int step = 0; step < 9000; step++) begin
      if ($urandom_range(99) < 80) begin
        int src;
        int delay;
        int abs_seq;
        bit lost;
        src = $urandom_range(CutSources - 1);
        delay = rand_range(200, 1200);
        abs_seq = sent_seq[src]++;
        lost = abs_seq % LINKS == 3 && step + delay >= CutAt && step < CutAt + Detect;
        void'(add_cell(src, abs_seq, lost ? FATE_LOST : FATE_KEEP, delay));
        if (lost) last_lost[src] = abs_seq;
      end
      @(posedge clk);
    end
    settle(timeout_cycles + 400);
    replay_on = 0;
    check_all_released("link cut");
    check_counter(C_SKIP_TIMEOUT, n_skipped, "skip timeout");

    worst_late = 0;
    worst_resume = 0;
    replay_worst = 0;
    pairs = 0;
    for (int src = 0; src < CutSources; src++) begin
      if (last_lost[src] < 0) continue;
      pairs++;
      if (dut_resume[src] < 0 || replay_resume[src] < 0) begin
        fail($sformatf("link cut: source %0d never resumed", src));
        continue;
      end
      if (dut_resume[src] - replay_resume[src] > worst_late)
        worst_late = dut_resume[src] - replay_resume[src];
      if (dut_resume[src] - start - CutAt > worst_resume)
        worst_resume = dut_resume[src] - start - CutAt;
      if (replay_resume[src] - start - CutAt > replay_worst)
        replay_worst = replay_resume[src] - start - CutAt;
    end
    if (worst_resume > replay_worst + 80) begin
      fail($sformatf(
           "link cut: every source resumed after %0d cycles, %0d under the rule",
           worst_resume,
           replay_worst
           ));
    end
    report_phase("link cut");
    $display("  %-28s %0d sources resumed within %0d cycles of the cut (%0d under the rule)", "",
             pairs, worst_resume, replay_worst);
    $display("  %-28s one source resumed %0d cycles behind the rule at most, skip lateness max %0d",
             "", worst_late, skip_late_max);
    upper_slack = 400;
  endtask

  // Sequence wrap while a cell is missing, then a stale copy of the lost cell
  task automatic test_wrap();
    int src;
    reset_dut();
    src = 9;
    timeout_cycles = 600;
    csr.reorder_timeout = 16'(timeout_cycles);
    release_pct = 100;
    for (int abs_seq = 0; abs_seq < SEQ_SPAN + 40; abs_seq++) begin
      fate_e fate;
      fate = abs_seq == SEQ_SPAN - 3 || abs_seq == SEQ_SPAN + 1 ? FATE_LOST : FATE_KEEP;
      void'(add_cell(src, abs_seq, fate, abs_seq + abs_seq / 4 + $urandom_range(8)));
    end
    settle(timeout_cycles + 200);
    check_all_released("wrap");
    check_counter(C_SKIP_TIMEOUT, 2, "skip timeout");
    cover_seq_wrap_missing : cover (1'b1);
    // The lost cell turns up after its skip and is stale
    void'(add_cell(src, SEQ_SPAN - 3, FATE_OLD, 0));
    settle(100);
    check_counter(C_STALE, 1, "stale");
    check_store_accounting(0);
    report_phase("wrap while missing");
  endtask

  // Stale, duplicate, refused and disabled cells
  task automatic test_drops();
    int src;
    int id;
    int head_id;
    reset_dut();
    src = 3;
    timeout_cycles = 20000;
    csr.reorder_timeout = 16'(timeout_cycles);
    release_pct = 100;

    // Released cells sent again are stale
    for (int abs_seq = 0; abs_seq < 20; abs_seq++)
      void'(add_cell(src, sent_seq[src]++, FATE_KEEP, abs_seq));
    settle(100);
    for (int abs_seq = 0; abs_seq < 5; abs_seq++)
      add_copy(by_seq[key(src, abs_seq)], FATE_OLD, abs_seq);
    settle(100);
    check_counter(C_STALE, 5, "stale");
    check_drop_irq(5, "stale");

    // Copies of waiting cells are duplicates
    head_id = add_cell(src, sent_seq[src]++, FATE_KEEP, 500);
    for (int step = 0; step < 10; step++) begin
      id = add_cell(src, sent_seq[src]++, FATE_KEEP, step);
      if (step % 3 == 0) add_copy(id, FATE_COPY, 40 + step);
    end
    wait_cycles(100);
    check_counter(C_DUPLICATE, 4, "duplicate");
    check_store_accounting(10);
    settle(600);
    check_all_released("drops");
    if (!cells[head_id].released) fail("held-back head never released");
    check_drop_irq(4, "duplicate");

    // Wrong source incarnation, unknown peer, wrong destination incarnation, other node
    id = add_cell(src, sent_seq[src], FATE_REFUSED, 0);
    cells[id].frame.data[17:16] = cells[id].frame.data[17:16] + 2'd1;
    id = add_cell(40, 0, FATE_REFUSED, 0);
    set_peer(40, 0, 0);
    id = add_cell(src, sent_seq[src], FATE_REFUSED, 0);
    cells[id].frame.data[19:18] = cells[id].frame.data[19:18] + 2'd1;
    id = add_cell(src, sent_seq[src], FATE_REFUSED, 0);
    cells[id].frame.data[15:10] = cells[id].frame.data[15:10] + 6'd1;
    settle(50);
    check_counter(C_INCARNATION, 3, "wrong incarnation");
    check_counter(C_OTHER_NODE, 1, "other node");
    if (n_consume != 20 + 5 + 11 + 4) fail($sformatf("consume count %0d after drops", n_consume));
    check_drop_irq(4, "refused");
    set_peer(40, 0, 1);

    // Cells taken while disabled are dropped
    csr.enable = 1'b0;
    for (int step = 0; step < 3; step++)
      void'(add_cell(src, sent_seq[src] + step, FATE_REFUSED, step));
    settle(50);
    check_counter(C_DISABLED, 3, "disabled");
    check_drop_irq(0, "disabled");
    csr.enable = 1'b1;
    check_store_accounting(0);
    report_phase("stale, duplicate, refused");
  endtask

  // A cell beyond the window forces the skip of the missing head
  task automatic test_beyond();
    int     src;
    longint sent_at;
    reset_dut();
    src = 12;
    timeout_cycles = 30000;
    csr.reorder_timeout = 16'(timeout_cycles);
    release_pct = 100;
    void'(add_cell(src, 0, FATE_LOST, 0));
    for (int abs_seq = 1; abs_seq < WINDOW; abs_seq++)
      void'(add_cell(src, abs_seq, FATE_KEEP, abs_seq / 2));
    settle(100);
    check_store_accounting(WINDOW - 1);
    sent_at = cycle;
    void'(add_cell(src, WINDOW + 6, FATE_KEEP, 0));
    while (expected[src] < 7 && cycle - sent_at < 1000) @(posedge clk);
    if (expected[src] < 7) fail("beyond-window frame did not force the skip");
    for (int abs_seq = WINDOW; abs_seq < WINDOW + 6; abs_seq++)
      void'(add_cell(src, abs_seq, FATE_KEEP, 0));
    settle(200);
    check_all_released("beyond");
    check_counter(C_SKIP_BEYOND, 1, "skip beyond");
    check_counter(C_SKIP_TIMEOUT, 0, "skip timeout");
    check_store_accounting(0);
    report_phase("beyond the window");
  endtask

  // A full multicast share gives empty entries
  task automatic test_mcast_share();
    int src;
    reset_dut();
    src = 20;
    timeout_cycles = 20000;
    csr.reorder_timeout = 16'(timeout_cycles);
    csr.mcast_share = 13'd4;
    release_pct = 100;
    for (int abs_seq = 1; abs_seq <= 10; abs_seq++)
      void'(add_cell(src, abs_seq, FATE_KEEP, abs_seq, 1'b1));
    settle(50);
    void'(add_cell(src, 0, FATE_KEEP, 0));
    settle(100);
    check_all_released("multicast share");
    check_counter(C_EMPTY_MCAST, 6, "empty multicast");
    if (n_empty != 6) fail($sformatf("%0d empty entries released, expected 6", n_empty));
    check_store_accounting(0);
    csr.mcast_share = 13'd1024;
    report_phase("multicast share full");
  endtask

  // A restart frees the waiting cells and the window starts again at 0
  task automatic test_restart();
    int src;
    reset_dut();
    src = 30;
    timeout_cycles = 20000;
    csr.reorder_timeout = 16'(timeout_cycles);
    release_pct = 100;
    for (int abs_seq = 0; abs_seq < 50; abs_seq++) begin
      void'(add_cell(src, abs_seq, abs_seq == 10 ? FATE_LOST : FATE_KEEP, abs_seq));
    end
    settle(100);
    if (expected[src] != 10) fail($sformatf("restart test head at %0d", expected[src]));
    check_store_accounting(39);
    restarting[src] = 1;
    @(posedge clk);
    restart_valid <= 1'b1;
    restart.node <= NODE_W'(src);
    restart.incarnation <= peer_inc[src] + 1'b1;
    set_peer(src, peer_inc[src] + 1, 1);
    @(posedge clk);
    restart_valid <= 1'b0;
    settle(300);
    if (n_dropped != 39) fail($sformatf("restart dropped %0d cells, expected 39", n_dropped));
    check_counter(C_RESTART_FREE, 39, "restart frees");
    check_store_accounting(0);
    // The waiting cells are gone from the model, and the new incarnation starts at 0
    foreach (cells[id]) begin
      if (cells[id].src == src && !cells[id].released) cells[id].fate = FATE_OLD;
    end
    by_seq.delete();
    expected[src]   = 0;
    head_since[src] = cycle;
    restarting[src] = 0;
    for (int abs_seq = 0; abs_seq < 30; abs_seq++)
      void'(add_cell(src, abs_seq, FATE_KEEP, abs_seq));
    settle(100);
    check_all_released("restart");
    check_store_accounting(0);
    report_phase("restart");
  endtask

  // A run of waiting cells drains at one per cycle
  task automatic test_drain_rate();
    int     held_back[8];
    longint span;
    int     total;
    reset_dut();
    timeout_cycles = 30000;
    csr.reorder_timeout = 16'(timeout_cycles);
    release_pct = 100;
    total = 0;
    for (int src = 0; src < 8; src++) begin
      for (int abs_seq = 1; abs_seq < 400; abs_seq++) begin
        void'(add_cell(src, abs_seq, FATE_KEEP, (abs_seq * 8 + src) / 10, 1'b0, 1'b0));
        total++;
      end
    end
    settle(200);
    check_store_accounting(total);
    clear_tallies();
    for (int src = 0; src < 8; src++) void'(add_cell(src, 0, FATE_KEEP, 0));
    total += 8;
    settle(200);
    check_all_released("drain");
    span = last_release_at - first_release_at + 1;
    $display("  %-28s %0d cells in %0d cycles, %0.3f cells per cycle", "drain rate", n_released,
             span, real'(n_released) / real'(span));
    if (real'(n_released) / real'(span) < 0.95) fail("drain slower than one frame per cycle");
    check_store_accounting(0);
  endtask

  // Segment maps of cells whose packets leave pad bytes, and of a packet that ends on a cell boundary
  // ahead of a 9,216-byte packet in 39 cells
  task automatic test_padding();
    int src;
    int step;

    reset_dut();
    src = 3;
    step = 0;
    timeout_cycles = 2000;
    csr.reorder_timeout = 16'(timeout_cycles);
    release_pct = 100;
    directed = 1;
    directed_lengths = '{65, 66, 67, 1499};
    add_directed(src, step++, PAYLOAD_MAX, 0);
    add_directed(src, step++, PAYLOAD_MAX, SEG_NONE);
    directed_lengths = '{9215};
    add_directed(src, step++, PAYLOAD_MAX, 100);
    directed_lengths = '{233};
    add_directed(src, step++, PAYLOAD_MAX, 0);
    directed_lengths = '{PKT_MAX};
    add_directed(src, step++, PAYLOAD_MAX, 0);
    for (int index = 0; index < 37; index++) add_directed(src, step++, PAYLOAD_MAX, SEG_NONE);
    directed_lengths = '{67, 65};
    add_directed(src, step++, PAYLOAD_MAX, 100);
    directed_lengths = '{66};
    add_directed(src, step++, 12, 8);
    directed_lengths = '{70, 71, 69};
    add_directed(src, step++, 172, 4);
    directed_lengths = '{73, 64};
    add_directed(src, step++, PAYLOAD_MAX, 92);
    directed = 0;
    settle(200);
    check_all_released("padding");
    check_store_accounting(0);
    report_phase("padded packets");
  endtask

  function automatic void add_directed(int src, int delay, int len, int first);
    directed_len   = len;
    directed_first = first;
    void'(add_cell(src, sent_seq[src]++, FATE_KEEP, delay, 1'b0, 1'b0));
  endfunction

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------

  initial begin
    int    seed;
    string only;
    // A falling edge at time zero puts every flop in reset before the first clock
    rst_n = 1'b0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    csr = '0;
    csr.node = OWN_NODE;
    csr.incarnation = OWN_INC;
    csr.enable = 1'b1;
    csr.reorder_timeout = 16'd2048;
    csr.mcast_share = 13'd1024;
    for (int src = 0; src < NODES; src++) set_peer(src, src % 4, 1);
    restart_valid  = 1'b0;
    restart        = '0;
    tbl_req_valid  = 1'b0;
    tbl_req        = '0;
    store_rd       = '0;
    free           = '0;
    rx_data        = '0;
    release_pct    = 100;
    upper_slack    = 400;
    timeout_cycles = 2048;
    directed       = 0;

    $display("bcf_egr_reord unit test");
    if ($value$plusargs("test=%s", only)) begin
      case (only)
        "cut":   test_cut();
        default: fail($sformatf("no test named %s", only));
      endcase
      finish_run();
    end
    test_padding();
    test_in_order();
    test_two_losses();
    test_cut();
    test_drops();
    test_beyond();
    test_mcast_share();
    test_restart();
    test_wrap();
    test_drain_rate();
    test_random(40000, 64, 200, 3, 100, "random, no backpressure", 1'b0);
    test_random(30000, 64, 300, 5, 70, "random, backpressure", 1'b1);
    test_random(20000, 6, 120, 8, 85, "random, few sources", 1'b0);
    finish_run();
  end

  task automatic finish_run();
    if (errors != 0) begin
      $display("FAIL %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  endtask

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog");
      $fatal(1);
    end
  end

endmodule
