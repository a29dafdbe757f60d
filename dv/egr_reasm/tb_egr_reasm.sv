// bcf_egr_reasm focused testbench, fed through a real bcf_egr_reord
module tb_egr_reasm;
  import bcf_pkg::*;

  localparam longint WATCHDOG = 2_000_000;
  localparam logic [NODE_W-1:0] OWN_NODE = 6'd2;
  localparam logic [INC_W-1:0] OWN_INC = 2'd3;
  localparam int MAX_CELL = PAYLOAD_MAX;

  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // The two units
  // ---------------------------------------------------------------------------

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
  logic                                            pkt_event_valid;
  bcf_pkt_event_t                                  pkt_event;
  logic           [            8191:0]             flow_waiting;
  logic                                            m_axis_tvalid;
  logic                                            m_axis_tready;
  logic           [        DATA_W-1:0]             m_axis_tdata;
  logic           [        KEEP_W-1:0]             m_axis_tkeep;
  logic                                            m_axis_tlast;
  logic           [        PORT_W-1:0]             m_axis_tdest;
  bcf_out_user_t                                   m_axis_tuser;
  logic                                            reord_init_done;
  logic                                            reasm_init_done;
  logic                                            tbl_req_valid;
  bcf_tbl_req_t                                    tbl_req;
  logic                                            reord_rsp_valid;
  bcf_tbl_rsp_t                                    reord_rsp;
  logic                                            reasm_rsp_valid;
  bcf_tbl_rsp_t                                    reasm_rsp;
  logic           [     IRQ_COUNT-1:0]             reord_irq;
  logic           [     IRQ_COUNT-1:0]             reasm_irq;

  bcf_egr_reord u_reord (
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
      .init_done     (reord_init_done),
      .tbl_req_valid (tbl_req_valid),
      .tbl_req       (tbl_req),
      .tbl_rsp_valid (reord_rsp_valid),
      .tbl_rsp       (reord_rsp),
      .irq_event     (reord_irq)
  );

  bcf_egr_reasm u_reasm (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr            (csr),
      .released_valid (released_valid),
      .released_ready (released_ready),
      .released       (released),
      .store_rd_valid (store_rd_valid),
      .store_rd       (store_rd),
      .store_data     (store_data),
      .free_valid     (free_valid),
      .free           (free),
      .pkt_event_valid(pkt_event_valid),
      .pkt_event      (pkt_event),
      .restart_valid  (restart_valid),
      .restart        (restart),
      .flow_waiting   (flow_waiting),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tkeep   (m_axis_tkeep),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tdest   (m_axis_tdest),
      .m_axis_tuser   (m_axis_tuser),
      .init_done      (reasm_init_done),
      .tbl_req_valid  (tbl_req_valid),
      .tbl_req        (tbl_req),
      .tbl_rsp_valid  (reasm_rsp_valid),
      .tbl_rsp        (reasm_rsp),
      .irq_event      (reasm_irq)
  );

  // ---------------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------------

  int errors = 0;

  function automatic void fail(string what);
    errors++;
    $display("ERROR @%0d: %s", cycle, what);
    if (errors >= 20) begin
      $display("FAIL too many errors");
      $fatal(1);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Packets and the source packer
  // ---------------------------------------------------------------------------

  // A packet, its bytes in a shared pool, and whether the rules let it through
  typedef struct {
    int src;
    int port;
    int tc;
    bit mcast;
    int first_byte;
    int length;
    bit doomed;
    bit delivered;
  } packet_t;

  packet_t       packets      [int];
  int            packet_count;
  logic    [7:0] pool         [$];

  // Packets still to leave, per context (flow or multicast context), in order
  int            pending      [int] [$];

  // Byte streams of the VOQs, one byte a time with the packet it belongs to
  logic    [7:0] stream_byte  [int] [$];
  int            stream_pkt   [int] [$];
  bit            stream_head  [int] [$];
  int            vcount       [int];

  // Cells waiting to go, with the packets they touch
  typedef struct {
    bcf_cell_t frame;
    int        src;
    bit        lost;
  } out_cell_t;

  out_cell_t cells       [int];
  longint    cell_in_at  [int];
  int        last_cell   [int];
  int        cell_count;
  int        cell_packets[int]    [$];
  int        seq_next    [NODES];
  int        schedule    [longint][$];
  int        link_queue  [LINKS]  [$];

  function automatic int context_of(int src, int port, int tc, bit mcast);
    return mcast ? 100000 + src * 8 + tc : src * 128 + port * 8 + tc;
  endfunction

  // Packets keep their order per source, port and class; multicast ones of one context can go to
  // different ports and pass each other there
  function automatic int order_of(int src, int port, int tc, bit mcast);
    return mcast ? 200000 + src * 128 + port * 8 + tc : src * 128 + port * 8 + tc;
  endfunction

  function automatic int new_packet(int src, int port, int tc, bit mcast, int length);
    packet_t packet;
    int      id;
    packet.src        = src;
    packet.port       = port;
    packet.tc         = tc;
    packet.mcast      = mcast;
    packet.first_byte = pool.size();
    packet.length     = length;
    packet.doomed     = 0;
    packet.delivered  = 0;
    id                = packet_count++;
    // The first bytes name the packet, which helps when reading a failure
    for (int index = 0; index < length; index++) begin
      pool.push_back(index < 4 ? 8'(id >> (8 * index)) : 8'($urandom));
    end
    packets[id] = packet;
    pending[order_of(src, port, tc, mcast)].push_back(id);
    return id;
  endfunction

  // Queue a packet into its VOQ byte stream behind its segment header
  function automatic void stream_packet(int voq, int id);
    int length;
    length = packets[id].length;
    stream_byte[voq].push_back(8'(length));
    stream_byte[voq].push_back(8'(length >> 8));
    stream_byte[voq].push_back(8'd0);
    stream_byte[voq].push_back(SEG_MARK);
    for (int index = 0; index < 4; index++) begin
      stream_pkt[voq].push_back(id);
      stream_head[voq].push_back(index == 0);
    end
    for (int index = 0; index < length; index++) begin
      stream_byte[voq].push_back(pool[packets[id].first_byte+index]);
      stream_pkt[voq].push_back(id);
      stream_head[voq].push_back(0);
    end
    // Zero pad to a dword
    for (int index = length; index % 4 != 0; index++) begin
      stream_byte[voq].push_back(8'd0);
      stream_pkt[voq].push_back(id);
      stream_head[voq].push_back(0);
    end
  endfunction

  // Cut one cell from a stream by the packer rules and schedule it
  function automatic void cut_cell(int voq, int src, int port, int tc, bit mcast, bit short_end,
                                   bit lose, int delay);
    bcf_cell_t     frame;
    bcf_cell_hdr_t header;
    int            take;
    int            first;
    int            id;

    take = stream_byte[voq].size() < MAX_CELL ? stream_byte[voq].size() : MAX_CELL;
    // A segment header never crosses the end of a cell
    for (int index = 1; index < take; index++) begin
      if (stream_head[voq][index] && index + SEG_HDR_BYTES > take) begin
        take = index;
        break;
      end
    end
    // The last cell of a job may end early at a packet end
    if (short_end) begin
      for (int index = 1; index < take; index++) begin
        if (stream_head[voq][index]) begin
          take = index;
          break;
        end
      end
    end

    frame = '0;
    first = SEG_NONE;
    id = cell_count++;
    for (int index = 0; index < take; index++) begin
      frame.data[WORD_W+8*index+:8] = stream_byte[voq][index];
      if (stream_head[voq][index] && first == SEG_NONE) first = index;
      if (cell_packets[id].size() == 0 || cell_packets[id][$] != stream_pkt[voq][index]) begin
        cell_packets[id].push_back(stream_pkt[voq][index]);
        last_cell[stream_pkt[voq][index]] = id;
      end
    end
    for (int index = 0; index < take; index++) begin
      void'(stream_byte[voq].pop_front());
      void'(stream_pkt[voq].pop_front());
      void'(stream_head[voq].pop_front());
    end

    header                 = '0;
    header.kind            = KIND_DATA;
    header.mcast           = mcast;
    header.src             = NODE_W'(src);
    header.dst             = OWN_NODE;
    header.src_inc         = peer_inc[src];
    header.dst_inc         = OWN_INC;
    header.seq             = SEQ_W'(seq_next[src]++);
    header.port            = PORT_W'(port);
    header.tc              = CLASS_W'(tc);
    header.vcount          = VCOUNT_W'(vcount[voq]++);
    header.first_seg       = PAYLOAD_W'(first);
    header.len             = PAYLOAD_W'(take);
    frame.data[WORD_W-1:0] = header;
    frame.words            = WORDS_W'(1 + (take + WORD_BYTES - 1) / WORD_BYTES);

    cells[id]              = '{frame: frame, src: src, lost: lose};
    if (lose) begin
      foreach (cell_packets[id][index]) packets[cell_packets[id][index]].doomed = 1;
    end else begin
      schedule[cycle+1+delay].push_back(id);
    end
  endfunction

  // Break the first segment header of a cell that has one; its packet and those after it are lost
  function automatic bit break_header(int id);
    bcf_cell_hdr_t header;
    bit            found;
    header = cells[id].frame.data[WORD_W-1:0];
    if (header.first_seg == SEG_NONE) return 0;
    cells[id].frame.data[WORD_W+8*(header.first_seg+3)+:8] = 8'h3c;
    found = 0;
    foreach (cell_packets[id][index]) begin
      int packet;
      packet = cell_packets[id][index];
      if (found || packet_starts_here(id, packet)) begin
        packets[packet].doomed = 1;
        found = 1;
      end
    end
    return 1;
  endfunction

  function automatic bit packet_starts_here(int id, int packet);
    return cell_packets[id][0] != packet || cell_first_is_header(id);
  endfunction

  function automatic bit cell_first_is_header(int id);
    bcf_cell_hdr_t header;
    header = cells[id].frame.data[WORD_W-1:0];
    return header.first_seg == 0;
  endfunction

  // A job of up to a grant of cells from one VOQ
  function automatic void send_job(int src, int port, int tc, int job_cells, int loss_pct,
                                   int delay);
    int voq;
    voq = context_of(src, port, tc, 0);
    for (int index = 0; index < job_cells && stream_byte[voq].size() != 0; index++) begin
      cut_cell(voq, src, port, tc, 0, index == job_cells - 1 && $urandom_range(99) < 30,
               $urandom_range(99) < loss_pct, delay + index);
    end
  endfunction

  // A multicast copy is one packet in cells of its own
  function automatic void send_copy(int src, int port, int tc, int length, int delay);
    int voq;
    int id;
    voq = context_of(src, port, tc, 1);
    id  = new_packet(src, port, tc, 1, length);
    stream_packet(voq, id);
    for (int index = 0; stream_byte[voq].size() != 0; index++) begin
      cut_cell(voq, src, port, tc, 1, 0, 0, delay + index);
    end
  endfunction

  // A copy stopped after its first cells. The source has already moved the stream's vcount on by
  // the whole copy, so the next copy on the stream shows a gap.
  function automatic int send_stopped_copy(int src, int port, int tc, int length, int sent_cells,
                                           int delay);
    int voq;
    int id;
    int total;
    int first_vcount;
    voq = context_of(src, port, tc, 1);
    id = new_packet(src, port, tc, 1, length);
    packets[id].doomed = 1;
    total = (4 + 4 * ((length + 3) / 4) + MAX_CELL - 1) / MAX_CELL;
    first_vcount = vcount[voq];
    stream_packet(voq, id);
    for (int index = 0; index < sent_cells; index++) begin
      cut_cell(voq, src, port, tc, 1, 0, 0, delay + index);
    end
    stream_byte[voq].delete();
    stream_pkt[voq].delete();
    stream_head[voq].delete();
    vcount[voq] = first_vcount + total;
    return id;
  endfunction

  function automatic int packet_length(int mode);
    case (mode)
      0: return PKT_MIN;
      1: return $urandom_range(99) < 70 ? rand_range(PKT_MIN, 300) : rand_range(300, 2000);
      default:
      return $urandom_range(99) < 90 ? rand_range(PKT_MIN, 1500) : rand_range(1500, PKT_MAX);
    endcase
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // ---------------------------------------------------------------------------
  // Links
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_data_valid <= '0;
    end else begin
      for (int link = 0; link < LINKS; link++) begin
        if (rx_data_valid[link] && rx_data_ready[link]) cell_in_at[link_queue[link].pop_front()] = cycle;
      end
      if (schedule.exists(cycle)) begin
        foreach (schedule[cycle][index]) begin
          link_queue[$urandom_range(LINKS-1)].push_back(schedule[cycle][index]);
        end
        schedule.delete(cycle);
      end
      for (int link = 0; link < LINKS; link++) begin
        rx_data_valid[link] <= link_queue[link].size() != 0;
        rx_data[link] <= link_queue[link].size() != 0 ? cells[link_queue[link][0]].frame : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Egress stream monitor
  // ---------------------------------------------------------------------------

  int                  ready_pct;
  logic          [7:0] rx_bytes    [    $];
  int                  rx_port;
  bcf_out_user_t       rx_user;
  bit                  rx_open;
  int                  n_packets;
  longint              n_bytes;
  int                  n_mcast;
  int                  n_beats;
  longint              beat_cycles;
  longint              port_beats  [PORTS];
  int                  order_log   [    $];
  int                  path_waits  [    $];

  function automatic void packet_done();
    int ctx;
    int id;
    ctx = order_of(rx_user.src, rx_port, rx_user.tc, rx_user.mcast);
    // Packets the rules doom may be missing; the next one out must be the next that is not doomed
    while (pending[ctx].size() != 0 && packets[pending[ctx][0]].doomed) begin
      void'(pending[ctx].pop_front());
    end
    if (pending[ctx].size() == 0) begin
      fail($sformatf(
           "packet of %0d bytes on port %0d from source %0d class %0d not expected",
           rx_bytes.size(),
           rx_port,
           rx_user.src,
           rx_user.tc
           ));
      return;
    end
    id = pending[ctx].pop_front();
    if (rx_bytes.size() != packets[id].length) begin
      fail($sformatf(
           "packet %0d left with %0d bytes (looks like packet %0d) on port %0d mcast %0d, expected %0d",
           id,
           rx_bytes.size(),
           rx_bytes.size() >= 4 ? {rx_bytes[3], rx_bytes[2], rx_bytes[1], rx_bytes[0]} : -1,
           rx_port,
           rx_user.mcast,
           packets[id].length
           ));
      return;
    end
    for (int index = 0; index < packets[id].length; index++) begin
      if (rx_bytes[index] != pool[packets[id].first_byte+index]) begin
        fail($sformatf(
             "packet %0d byte %0d differs (looks like packet %0d)",
             id,
             index,
             {
               rx_bytes[3], rx_bytes[2], rx_bytes[1], rx_bytes[0]
             }
             ));
        return;
      end
    end
    packets[id].delivered = 1;

    // Cycles from the packet's last cell at the links to its first beat, with the stream ready. The
    // least is the path through both units; the mixed test offers more than a beat per cycle, so the
    // median and the tail are queueing on the stream.
    if (ready_pct == 100 && cell_in_at.exists(last_cell[id])) begin
      path_waits.push_back(int'(cycle - cell_in_at[last_cell[id]]) - (packets[id].length + 127) / 128 + 1);
    end
    order_log.push_back(id);
    n_packets++;
    n_bytes += packets[id].length;
    if (packets[id].mcast) n_mcast++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axis_tready <= 1'b0;
      rx_open       <= 0;
      rx_bytes.delete();
    end else begin
      if (m_axis_tvalid && m_axis_tready) begin
        int count;
        count = 0;
        while (count < KEEP_W && m_axis_tkeep[count]) count++;
        for (int index = count; index < KEEP_W; index++) begin
          if (m_axis_tkeep[index]) fail("TKEEP not contiguous");
        end
        if (count == 0) fail("beat without bytes");
        if (!m_axis_tlast && count != KEEP_W) fail("short beat inside a packet");
        if (rx_open && (m_axis_tdest != rx_port || m_axis_tuser != rx_user))
          fail("TDEST or TUSER changed in a packet");
        rx_port = m_axis_tdest;
        rx_user = m_axis_tuser;
        for (int index = 0; index < count; index++) rx_bytes.push_back(m_axis_tdata[8*index+:8]);
        n_beats++;
        port_beats[m_axis_tdest]++;
        if (m_axis_tlast) begin
          packet_done();
          rx_bytes.delete();
          rx_open = 0;
        end else begin
          rx_open = 1;
        end
      end
      m_axis_tready <= $urandom_range(99) < ready_pct;
    end
  end

  // Every free says whether its cell was a multicast cell, because the credit unit counts unicast
  // store cells per port from these events
  bit slot_mcast[int];
  int flow_events[int];

  always @(posedge clk) begin
    if (rst_n) begin
      if (released_valid && released_ready && !released.skipped && !released.empty) begin
        slot_mcast[released.slot] = released.mcast;
      end
      if (free_valid) begin
        if (!slot_mcast.exists(free.slot)) begin
          fail($sformatf("free of slot %0d that was never released", free.slot));
        end else begin
          if (free.mcast != slot_mcast[free.slot])
            fail($sformatf("free of slot %0d with mcast %0d", free.slot, free.mcast));
          slot_mcast.delete(free.slot);
        end
      end
      if (pkt_event_valid) begin
        int flow;
        flow = pkt_event.flow.src * 128 + pkt_event.flow.port * 8 + pkt_event.flow.tc;
        flow_events[flow] = flow_events.exists(flow) ? flow_events[flow] + 1 : 1;
      end
    end
  end

  int open_flows[int];

  always @(posedge clk) begin
    if (rst_n && pkt_event_valid) begin
      int flow;
      flow = pkt_event.flow.src * 128 + pkt_event.flow.port * 8 + pkt_event.flow.tc;
      if (pkt_event.open) begin
        if (open_flows.exists(flow)) fail($sformatf("flow %0d opened twice", flow));
        open_flows[flow] = 1;
      end else begin
        if (!open_flows.exists(flow)) fail($sformatf("flow %0d closed while not open", flow));
        open_flows.delete(flow);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table access and helpers
  // ---------------------------------------------------------------------------

  task automatic table_read(input int index, output logic [63:0] data);
    int waited;
    @(posedge clk);
    tbl_req_valid <= 1'b1;
    tbl_req.table_id <= TABLE_EGR_COUNTERS;
    tbl_req.index <= 16'(index);
    tbl_req.write <= 1'b0;
    @(posedge clk);
    tbl_req_valid <= 1'b0;
    waited = 0;
    while (!(reord_rsp_valid || reasm_rsp_valid)) begin
      @(posedge clk);
      if (++waited > 16) begin
        fail("table read not answered");
        break;
      end
    end
    data = reord_rsp_valid ? reord_rsp.rdata : reasm_rsp.rdata;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit quiet();
    if (schedule.size() != 0) return 0;
    for (int link = 0; link < LINKS; link++) if (link_queue[link].size() != 0) return 0;
    return 1;
  endfunction

  task automatic settle(int quiet_cycles);
    longint last;
    last = cycle;
    while (cycle - last < quiet_cycles) begin
      @(posedge clk);
      if (!quiet() || m_axis_tvalid || released_valid || free_valid) last = cycle;
    end
  endtask

  task automatic reset_units();
    rst_n <= 1'b0;
    wait_cycles(4);
    packets.delete();
    pending.delete();
    stream_byte.delete();
    stream_pkt.delete();
    stream_head.delete();
    vcount.delete();
    cells.delete();
    cell_in_at.delete();
    last_cell.delete();
    path_waits.delete();
    cell_packets.delete();
    schedule.delete();
    pool.delete();
    open_flows.delete();
    slot_mcast.delete();
    flow_events.delete();
    packet_count = 0;
    cell_count   = 0;
    for (int link = 0; link < LINKS; link++) link_queue[link].delete();
    for (int node = 0; node < NODES; node++) seq_next[node] = 0;
    rst_n <= 1'b1;
    // The counters answer from the first cycle after reset, while the contexts are still cleared
    begin
      logic [63:0] data;
      table_read('h0100, data);
      if (data != 0) fail("first table read after reset");
    end
    while (!reord_init_done || !reasm_init_done) @(posedge clk);
    wait_cycles(4);
    n_packets = 0;
    n_bytes   = 0;
    n_mcast   = 0;
  endtask

  // Every packet the rules let through has left, and the store is empty again
  task automatic check_drained(string name);
    logic [63:0] gauge;
    int          missing;
    missing = 0;
    foreach (packets[id]) begin
      if (!packets[id].doomed && !packets[id].delivered) begin
        if (missing < 5) begin
          fail($sformatf(
               "%s: packet %0d (%0d bytes, source %0d port %0d class %0d mcast %0d) never left",
               name,
               id,
               packets[id].length,
               packets[id].src,
               packets[id].port,
               packets[id].tc,
               packets[id].mcast
               ));
        end
        missing++;
      end
    end
    table_read('h000C, gauge);
    if (gauge[47:32] != 0) fail($sformatf("%s: %0d store cells still used", name, gauge[47:32]));
  endtask

  // Send what is left of every unicast stream, ending each with a short packet, so a lost cell always
  // has a later cell of its flow that shows the gap
  task automatic finish_streams();
    foreach (stream_byte[voq]) begin
      if (voq < 100000) begin
        stream_packet(voq, new_packet(voq / 128, (voq / 8) % 16, voq % 8, 0, PKT_MIN));
        while (stream_byte[voq].size() != 0) begin
          send_job(voq / 128, (voq / 8) % 16, voq % 8, 16, 0, 0);
          wait_cycles(10);
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Mixed sizes over several flows and multicast contexts, with lost cells and broken headers
  task automatic test_mixed(int jobs, int loss_pct, int pct_ready, string name, bit reset_midway);
    int          sent_jobs;
    logic [63:0] count;
    logic [63:0] discards;
    reset_units();
    ready_pct = pct_ready;
    sent_jobs = 0;
    while (sent_jobs < jobs) begin
      int src;
      int port;
      int tc;
      int voq;
      if (reset_midway && sent_jobs == jobs / 2) begin
        $display("  %-30s reset under traffic at cycle %0d", "", cycle);
        reset_units();
      end
      src  = $urandom_range(5);
      port = $urandom_range(3);
      tc   = $urandom_range(7);
      if ($urandom_range(99) < 8) begin
        send_copy(src, port, tc, packet_length(2), 0);
      end else begin
        voq = context_of(src, port, tc, 0);
        while (stream_byte[voq].size() < 16 * MAX_CELL) begin
          stream_packet(voq, new_packet(src, port, tc, 0, packet_length(sent_jobs % 3)));
        end
        send_job(src, port, tc, rand_range(1, 16), loss_pct, 0);
        if ($urandom_range(99) < 3) void'(break_header(cell_count - 1));
      end
      sent_jobs++;
      wait_cycles(rand_range(4, 20));
    end
    finish_streams();
    settle(3000);
    check_drained(name);

    // Counters agree with what left, and every doomed packet that was open is a counted discard
    table_read('h0100, count);
    if (count[31:0] != 32'(n_packets))
      fail($sformatf("%s: packets sent counter %0d", name, count[31:0]));
    table_read('h0101, count);
    if (count[31:0] != 32'(n_bytes))
      fail($sformatf("%s: bytes sent counter %0d", name, count[31:0]));
    table_read('h0102, count);
    if (count[31:0] != 32'(n_mcast))
      fail($sformatf("%s: multicast counter %0d", name, count[31:0]));
    discards = 0;
    for (int index = 'h0103; index <= 'h0106; index++) begin
      table_read(index, count);
      discards += count[31:0];
    end
    if (discards > 64'(packet_count - n_packets))
      fail($sformatf(
           "%s: %0d discards for %0d doomed packets", name, discards, packet_count - n_packets));
    if (loss_pct != 0 && discards == 0) fail($sformatf("%s: no discards counted", name));
    $display(
        "  %-30s %0d packets out, %0d doomed by lost cells or broken headers, %0d discards counted",
        name, n_packets, packet_count - n_packets, discards);
    if (path_waits.size() != 0) begin
      path_waits.sort();
      $display("  %-30s last cell in to first beat out: least %0d, median %0d, 99.9th percentile %0d cycles",
               "", path_waits[0], path_waits[path_waits.size()/2],
               path_waits[(path_waits.size()-1)*999/1000]);
    end
  endtask

  // Short packets back to back on one port must leave at one beat per cycle
  task automatic test_rate(int length_mode, string name);
    longint first;
    longint last;
    int     beats;
    reset_units();
    ready_pct = 0;
    // Cells come at most one per cycle, as the links deliver them
    for (int round = 0; round < 60; round++) begin
      for (int tc = 0; tc < 4; tc++) begin
        int voq;
        voq = context_of(1, 6, tc, 0);
        while (stream_byte[voq].size() < 16 * MAX_CELL) begin
          stream_packet(voq, new_packet(1, 6, tc, 0, packet_length(length_mode)));
        end
        send_job(1, 6, tc, 16, 0, (round * 4 + tc) * 20);
      end
    end
    // Hold the stream until a backlog has built, then measure
    wait_cycles(1500);
    n_beats = 0;
    ready_pct = 100;
    first = cycle;
    while (n_beats < 3000 && cycle - first < 20000) @(posedge clk);
    last  = cycle;
    beats = n_beats;
    $display("  %-30s %0d beats in %0d cycles, %0.3f beats per cycle", name, beats, last - first,
             real'(beats) / real'(last - first));
    if (real'(beats) / real'(last - first) < 0.95)
      fail($sformatf("%s below one beat per cycle", name));
    finish_streams();
    settle(3000);
    check_drained(name);
  endtask

  // A paced port gets its rate, and a strict class goes first
  task automatic test_pacing();
    longint start;
    real    rate;
    reset_units();
    ready_pct = 100;
    csr.port_rate[9] = 16'd16384;
    for (int round = 0; round < 80; round++) begin
      int voq;
      voq = context_of(3, 9, 5, 0);
      while (stream_byte[voq].size() < 16 * MAX_CELL) begin
        stream_packet(voq, new_packet(3, 9, 5, 0, packet_length(2)));
      end
      send_job(3, 9, 5, 16, 0, round * 20);
    end
    wait_cycles(1000);
    port_beats[9] = 0;
    start = cycle;
    wait_cycles(6000);
    rate = real'(port_beats[9]) / real'(cycle - start);
    $display("  %-30s port 9 at %0.3f beats per cycle for a rate of 0.250", "pacing", rate);
    if (rate < 0.24 || rate > 0.26) fail("paced port off its rate");
    csr.port_rate[9] = 16'hffff;
    finish_streams();
    settle(2000);
    check_drained("pacing");

    // Classes 2 and 6 queue up while the stream is held, then class 6 leaves first
    ready_pct = 0;
    wait_cycles(10);
    for (int tc = 2; tc <= 6; tc += 4) begin
      int voq;
      voq = context_of(4, 11, tc, 0);
      for (int count = 0; count < 10; count++) stream_packet(voq, new_packet(4, 11, tc, 0, 200));
      while (stream_byte[voq].size() != 0) begin
        send_job(4, 11, tc, 16, 0, 0);
        wait_cycles(2);
      end
    end
    wait_cycles(400);
    order_log.delete();
    ready_pct = 100;
    settle(500);
    // Class 2 packets already on their way when class 6 arrived go first, then all of class 6
    begin
      int first_high;
      first_high = -1;
      foreach (order_log[index]) begin
        if (first_high < 0 && packets[order_log[index]].tc == 6) first_high = index;
      end
      if (first_high < 0 || first_high + 10 > order_log.size()) begin
        fail("class 6 packets missing");
      end else begin
        for (int index = first_high; index < first_high + 10; index++) begin
          if (packets[order_log[index]].tc != 6) fail("class 2 left ahead of queued class 6");
        end
      end
    end
    check_drained("priority");
    $display("  %-30s class 6 ahead of class 2", "strict priority");
  endtask

  // A packet left open goes after the idle limit, and a restart ends another
  task automatic test_idle_restart();
    logic [63:0] count;
    int          voq;
    reset_units();
    ready_pct = 100;
    csr.idle_limit = 20'd4096;

    // Packet of 1,000 bytes whose second cell never comes
    voq = context_of(7, 2, 1, 0);
    stream_packet(voq, new_packet(7, 2, 1, 0, 1000));
    cut_cell(voq, 7, 2, 1, 0, 0, 0, 0);
    packets[packet_count-1].doomed = 1;
    wait_cycles(4096 + 9000);
    table_read('h0105, count);
    if (count[31:0] != 1) fail($sformatf("idle discards %0d, expected 1", count[31:0]));
    check_drained("idle");

    // Open a packet on source 8, then restart it
    voq = context_of(8, 0, 0, 0);
    stream_packet(voq, new_packet(8, 0, 0, 0, 2000));
    cut_cell(voq, 8, 0, 0, 0, 0, 0, 0);
    packets[packet_count-1].doomed = 1;
    wait_cycles(200);
    @(posedge clk);
    restart_valid <= 1'b1;
    restart.node <= 6'd8;
    restart.incarnation <= peer_inc[8] + 1'b1;
    @(posedge clk);
    restart_valid <= 1'b0;
    peer_inc[8] = peer_inc[8] + 1'b1;
    wait_cycles(9000);
    table_read('h0106, count);
    if (count[31:0] != 1) fail($sformatf("restart discards %0d, expected 1", count[31:0]));
    check_drained("restart");
    csr.idle_limit = 20'd131072;
    $display("  %-30s idle and restart discards counted, cells freed", "idle and restart");
  endtask

  // Multicast contexts beside unicast flows of the same sources: stopped copies, the port of each
  // copy, idle discards that count without credit, empty entries from a full multicast share, and
  // no packet events for multicast packets
  task automatic test_mcast();
    logic [63:0] base_count[7];
    logic [63:0] count;
    int          unicast;
    int          voq;
    reset_units();
    ready_pct = 100;
    flow_waiting = '0;
    csr.idle_limit = 20'd4096;
    for (int index = 0; index < 7; index++) table_read('h0100 + index, base_count[index]);

    // Source 3, class 5: a whole copy to port 7, a copy to port 2 stopped after 5 of its 13 cells,
    // then a copy to port 2 that must come out. A unicast packet of flow (3, 4, 5) runs through them.
    voq = context_of(3, 4, 5, 0);
    unicast = new_packet(3, 4, 5, 0, 2000);
    stream_packet(voq, unicast);
    stream_packet(voq, new_packet(3, 4, 5, 0, PKT_MIN));
    send_copy(3, 7, 5, 1500, 0);
    cut_cell(voq, 3, 4, 5, 0, 0, 0, 10);
    void'(send_stopped_copy(3, 2, 5, 3000, 5, 20));
    cut_cell(voq, 3, 4, 5, 0, 0, 0, 30);
    send_copy(3, 2, 5, 200, 40);
    while (stream_byte[voq].size() != 0) cut_cell(voq, 3, 4, 5, 0, 0, 0, 50);
    settle(500);
    if (!packets[unicast].delivered) fail("multicast: the unicast packet among the copies is lost");
    table_read('h0103, count);
    if (count[31:0] - base_count[3][31:0] != 1)
      fail($sformatf("multicast: %0d gap discards for one stopped copy", count[31:0] - base_count[3][31:0]));

    // Source 4, class 1: a copy stopped with nothing behind it goes after the idle limit although
    // no flow has credit out, while an open unicast packet of the source waits for its credit
    voq = context_of(4, 0, 1, 0);
    unicast = new_packet(4, 0, 1, 0, 1000);
    stream_packet(voq, unicast);
    stream_packet(voq, new_packet(4, 0, 1, 0, PKT_MIN));
    cut_cell(voq, 4, 0, 1, 0, 0, 0, 0);
    void'(send_stopped_copy(4, 9, 1, 2000, 3, 5));
    wait_cycles(4096 + 8192 + 1000);
    table_read('h0105, count);
    if (count[31:0] - base_count[5][31:0] != 1)
      fail($sformatf("multicast: %0d idle discards, expected 1", count[31:0] - base_count[5][31:0]));
    while (stream_byte[voq].size() != 0) cut_cell(voq, 4, 0, 1, 0, 0, 0, 0);
    settle(500);
    if (!packets[unicast].delivered) fail("multicast: a unicast packet waiting for credit was discarded");

    // Source 5, class 2, with the stream held: a share of 3 cells stores the first 3 cells of a 5-cell
    // copy, the other two become empty entries and the copy is discarded. Unicast cells are stored.
    ready_pct = 0;
    csr.mcast_share = 13'd3;
    wait_cycles(10);
    begin
      int doomed;
      doomed = packet_count;
      send_copy(5, 1, 2, 1100, 0);
      packets[doomed].doomed = 1;
    end
    voq = context_of(5, 1, 2, 0);
    stream_packet(voq, new_packet(5, 1, 2, 0, 1100));
    while (stream_byte[voq].size() != 0) cut_cell(voq, 5, 1, 2, 0, 0, 0, 30);
    wait_cycles(300);
    table_read('h0009, count);
    if (count[31:0] != 2) fail($sformatf("multicast: %0d empty entries, expected 2", count[31:0]));
    ready_pct = 100;
    settle(500);
    csr.mcast_share = 13'd1024;
    send_copy(5, 1, 2, 700, 0);
    settle(500);

    // Multicast packets make no packet events, so the flows of the copies' ports saw none
    foreach (flow_events[flow]) begin
      if (flow == 3 * 128 + 7 * 8 + 5 || flow == 3 * 128 + 2 * 8 + 5 || flow == 4 * 128 + 9 * 8 + 1)
        fail($sformatf("multicast: %0d packet events on flow %0d", flow_events[flow], flow));
    end
    if (!flow_events.exists(3 * 128 + 4 * 8 + 5)) fail("multicast: no events for the unicast flow");
    check_drained("multicast");
    table_read('h0102, count);
    if (count[31:0] - base_count[2][31:0] != 32'(n_mcast))
      fail($sformatf("multicast: %0d multicast packets counted, %0d sent", count[31:0] - base_count[2][31:0],
                     n_mcast));
    flow_waiting = '1;
    csr.idle_limit = 20'd131072;
    $display("  %-30s %0d packets out, %0d of them multicast, stopped, idle and empty copies discarded",
             "multicast", n_packets, n_mcast);
  endtask

  // Cells after a lost cell, and the copy cells after an empty entry, hold no segment header and must
  // be freed when they arrive. IDLE_LIMIT stays at its reset value, so nothing here waits for the scan.
  task automatic test_lost_cells();
    int          counters  [4] = '{'h0007, 'h0009, 'h0103, 'h0105};
    int          expected  [4] = '{3, 1, 3, 0};
    logic [63:0] base_count[4];
    logic [63:0] count;
    int          lossy     [3];
    int          copy;
    int          voq;
    reset_units();
    ready_pct = 100;
    foreach (counters[index]) table_read(counters[index], base_count[index]);

    // 40 packets over random flows. Three of them lose a cell that has later cells of the packet
    // behind it: the second cell, the first cell with the segment header, and one in the middle.
    lossy = '{5, 17, 29};
    for (int packet = 0; packet < 40; packet++) begin
      int src;
      int port;
      int tc;
      int id;
      int total;
      int lost;
      src  = $urandom_range(5);
      port = $urandom_range(15);
      tc   = $urandom_range(7);
      voq  = context_of(src, port, tc, 0);
      lost = -1;
      if (packet == lossy[0] || packet == lossy[1] || packet == lossy[2]) begin
        id = new_packet(src, port, tc, 0, rand_range(1200, 2500));
        total = (SEG_HDR_BYTES + 4 * ((packets[id].length + 3) / 4) + MAX_CELL - 1) / MAX_CELL;
        lost = packet == lossy[0] ? 1 : packet == lossy[1] ? 0 : rand_range(2, total - 2);
      end else begin
        id = new_packet(src, port, tc, 0, rand_range(200, 2500));
      end
      stream_packet(voq, id);
      for (int index = 0; stream_byte[voq].size() != 0; index++) begin
        cut_cell(voq, src, port, tc, 0, 0, index == lost, index);
      end
      wait_cycles(rand_range(4, 20));
    end
    settle(2000);

    // With the stream held, a copy of 2 cells and the first cell of a 5-cell copy fill a multicast
    // share of 3, so the second cell of that copy becomes an empty entry. Its last 3 cells come after
    // the held cells have gone.
    ready_pct = 0;
    csr.mcast_share = 13'd3;
    wait_cycles(10);
    send_copy(6, 1, 2, 300, 0);
    voq = context_of(7, 4, 3, 1);
    copy = new_packet(7, 4, 3, 1, 1000);
    packets[copy].doomed = 1;
    stream_packet(voq, copy);
    for (int index = 0; stream_byte[voq].size() != 0; index++) begin
      cut_cell(voq, 7, 4, 3, 1, 0, 0, index < 2 ? 2 + index : 600 + index);
    end
    wait_cycles(300);
    ready_pct = 100;
    settle(2000);
    csr.mcast_share = 13'd1024;
    check_drained("lost cells");

    // Three skips, one empty entry, a gap discard for each of the two packets that were open and for
    // the copy, and no idle discard
    foreach (counters[index]) begin
      table_read(counters[index], count);
      if (count[31:0] - base_count[index][31:0] != 32'(expected[index]))
        fail($sformatf("lost cells: EGR:%04h went up by %0d, expected %0d", counters[index],
                       count[31:0] - base_count[index][31:0], expected[index]));
    end
    $display("  %-30s %0d packets out around three lost cells and an empty entry", "lost cells",
             n_packets);
  endtask

  // Lengths that leave pad bytes, and a packet that ends on a cell boundary ahead of a 9,216-byte
  // packet in 39 cells. With the stream held, every packet has to be complete in the queues.
  task automatic test_padding();
    int          voq;
    int          lengths    [$];
    int          first_cell;
    logic [63:0] count;
    reset_units();
    ready_pct = 100;
    voq = context_of(5, 3, 2, 0);
    lengths = '{233, PKT_MAX, 65, 66, 67, 1499, PKT_MAX - 1, 70, 71, 72, 73, 64};
    foreach (lengths[index]) stream_packet(voq, new_packet(5, 3, 2, 0, lengths[index]));
    first_cell = cell_count;
    while (stream_byte[voq].size() != 0) begin
      send_job(5, 3, 2, 16, 0, 0);
      wait_cycles(20);
    end
    // The first packet fills cell 0 with its padding, the long one starts cell 1 and ends in cell 39
    begin
      bcf_cell_hdr_t header;
      header = cells[first_cell].frame.data[WORD_W-1:0];
      if (header.len != 8'(PAYLOAD_MAX) || header.first_seg != 0)
        fail("padding: cell 0 is not one full packet");
      header = cells[first_cell+1].frame.data[WORD_W-1:0];
      if (header.first_seg != 0) fail("padding: the long packet does not start cell 1");
      header = cells[first_cell+39].frame.data[WORD_W-1:0];
      if (header.first_seg != 8'(PKT_MAX + 4 - 38 * PAYLOAD_MAX))
        fail("padding: the long packet does not end in cell 39");
      cover_boundary_next_to_39_cells : cover (header.first_seg == 8'(PKT_MAX + 4 - 38 * PAYLOAD_MAX));
    end
    settle(3000);
    check_drained("padding");
    if (n_packets != lengths.size())
      fail($sformatf("padding: %0d of %0d packets left", n_packets, lengths.size()));
    for (int index = 'h0103; index <= 'h0106; index++) begin
      table_read(index, count);
      if (count[31:0] != 0)
        fail($sformatf("padding: discard counter %0h reads %0d", index, count[31:0]));
    end
    $display("  %-30s %0d packets of odd lengths out whole", "padding", n_packets);
  endtask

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
    csr.reorder_timeout = 16'd300;
    csr.idle_limit = 20'd131072;
    csr.mcast_share = 13'd1024;
    for (int port = 0; port < PORTS; port++) csr.port_rate[port] = 16'hffff;
    for (int node = 0; node < NODES; node++) begin
      peer_inc[node]   = INC_W'(node);
      peer_known[node] = 1'b1;
    end
    flow_waiting  = '1;
    restart_valid = 1'b0;
    restart       = '0;
    tbl_req_valid = 1'b0;
    tbl_req       = '0;
    rx_data       = '0;
    ready_pct     = 100;

    $display("bcf_egr_reasm focused test");
    if ($value$plusargs("test=%s", only)) begin
      case (only)
        "mcast": test_mcast();
        "lost":  test_lost_cells();
        default: fail($sformatf("no test named %s", only));
      endcase
      finish_run();
    end
    test_padding();
    test_mixed(400, 0, 100, "mixed, no loss", 1'b0);
    test_mixed(400, 2, 70, "mixed, losses and backpressure", 1'b1);
    test_rate(0, "64-byte packets");
    test_rate(1, "small and medium packets");
    test_pacing();
    test_idle_restart();
    test_mcast();
    test_lost_cells();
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

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog");
      $fatal(1);
    end
  end

endmodule
