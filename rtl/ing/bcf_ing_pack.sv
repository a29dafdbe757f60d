// Cell packer
//
// Rows of each job arrive one per cycle. We put a 4-byte segment header ahead of every packet,
// pack the byte stream into 240-byte payloads and close a short cell at the end of each job. Where
// a row lands and which cells it closes is settled when the row is accepted, and its bytes follow
// three stages behind: a dword shift, a word shift into a two-cell window, and a merge with the
// open cell, after which the closed cells are stamped and queued for bcf_spray. Rows of a multicast
// queue belong to the copy at the head of the copy port, which gives the node, port and vcount of
// its cells in place of the VOQ, and they send no job report.
module bcf_ing_pack
  import bcf_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter type row_t = bcf_row_t,
    parameter type report_t = bcf_job_report_t,
    parameter type cell_t = bcf_cell_t,
    parameter type restart_t = bcf_restart_t,
    parameter type copy_t = bcf_mcast_copy_t,
    parameter int unsigned COMMIT_LIMIT = 6,
    localparam int unsigned JOB_CELLS_W = $clog2(JOB_MAX_CELLS + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [NODE_W-1:0] node,
    input  logic [ INC_W-1:0] incarnation,
    output logic              init_done,

    input  logic row_valid,
    output logic row_ready,
    input  row_t row,

    input  logic                   track_valid,
    output logic                   track_ready,
    input  logic [    QUEUE_W-1:0] track_queue,
    input  logic [JOB_CELLS_W-1:0] track_cells,
    input  logic                   track_first,
    input  logic                   track_last,

    // The copy at the head of the port is taken with the first row of its job, where the row is
    // a multicast row with pkt_first set, so the port has no ready of its own. Left open, it
    // offers no copy.
    input logic  copy_valid = 1'b0,
    input copy_t copy = '0,

    input  logic [  NODES-1:0] ready_vec,
    output logic               job_stop,
    output logic               close_valid,
    output logic [QUEUE_W-1:0] close_queue,

    output logic    job_report_valid,
    output report_t job_report,

    output logic  data_cell_valid,
    input  logic  data_cell_ready,
    output cell_t data_cell,

    input logic                            restart_valid,
    // The new incarnation comes in through peer_inc, so only the node is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input restart_t                        restart,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [NODES-1:0][INC_W-1:0] peer_inc,

    // Unicast picks toward a node whose bit is set were made before its restart notice
    input logic [NODES-1:0] cut_vec = '0
);

  localparam int unsigned VOQS = CFG.voqs;
  localparam int unsigned ADDR_W = $clog2(VOQS);
  localparam int unsigned DWORD_BYTES = 4;
  localparam int unsigned DWORD_W = DWORD_BYTES * 8;
  localparam int unsigned CELL_DWORDS = PAYLOAD_MAX / DWORD_BYTES;
  localparam int unsigned PAYLOAD_BITS = PAYLOAD_MAX * 8;
  localparam int unsigned CHUNK_BYTES = BEAT_BYTES + SEG_HDR_BYTES;
  localparam int unsigned SHIFT_BYTES = CHUNK_BYTES + WORD_BYTES - DWORD_BYTES;
  localparam int unsigned WINDOW_BYTES = PAYLOAD_MAX - WORD_BYTES + SHIFT_BYTES;
  localparam int unsigned SPILL_W = (WINDOW_BYTES - PAYLOAD_MAX) * 8;
  localparam int unsigned OUT_DEPTH = (COMMIT_LIMIT + 1) / 2;
  localparam int unsigned COMMIT_W = $clog2(COMMIT_LIMIT + 3);
  localparam int unsigned FILL_W = $clog2(CELL_DWORDS);
  localparam int unsigned SPAN_W = FILL_W + 1;

  if (COMMIT_LIMIT < 3) begin : g_bad_limit
    $error("bcf_ing_pack: COMMIT_LIMIT %0d leaves no room for a row", COMMIT_LIMIT);
  end

  report_t report_next;
  localparam int unsigned BYTES_W = $bits(report_next.bytes);

  typedef logic [CHUNK_BYTES*8-1:0] chunk_t;
  typedef logic [SHIFT_BYTES*8-1:0] shifted_t;
  typedef logic [WINDOW_BYTES*8-1:0] window_t;
  typedef logic [PAYLOAD_BITS-1:0] payload_t;

  // What a row does to the open cell, worked out at acceptance
  typedef struct packed {
    logic [VOQ_W-1:0]     voq;
    logic [FILL_W-1:0]    fill;
    logic                 overflow;
    logic                 emit_first;
    logic                 emit_second;
    logic [FILL_W-1:0]    rest;
    logic [PAYLOAD_W-1:0] first_seg;
    logic                 pick_start;
    logic                 pick_end;
    logic                 job_last;
    logic [CELLS_W-1:0]   pick_cells;
    logic [BYTES_W-1:0]   pick_bytes;
    logic                 queue_empty;
    logic                 mcast;
    logic [VCOUNT_W-1:0]  copy_vcount;
  } control_t;

  // Cell count sweep after reset
  // Every VOQ's cell count starts at zero, so we hold off rows until the RAM has been written.
  logic              sweeping;
  logic [ADDR_W-1:0] sweep_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweeping   <= 1'b1;
      sweep_addr <= '0;
      init_done  <= 1'b0;
    end else begin
      if (sweeping) begin
        sweep_addr <= sweep_addr + 1'b1;
        sweeping   <= 32'(sweep_addr) != VOQS - 1;
      end
      init_done <= !sweeping;
    end
  end

  // Row acceptance
  logic                  accept;
  logic  [   NODE_W-1:0] row_node;
  logic  [   SPAN_W-1:0] row_span;
  logic  [   SPAN_W-1:0] total;
  logic                  overflow;
  logic  [   FILL_W-1:0] rest;
  logic                  emit_first;
  logic                  emit_second;
  logic  [          1:0] row_cells;
  logic  [PAYLOAD_W-1:0] first_seg;
  logic                  pick_start;
  logic                  stop_now;
  logic                  row_mcast;
  logic                  copy_start;
  copy_t                 copy_held;
  copy_t                 copy_now;
  logic  [    VOQ_W-1:0] row_voq;

  logic                  job_open;
  logic                  job_stopped;
  logic  [   FILL_W-1:0] fill;
  logic  [PAYLOAD_W-1:0] open_first;
  logic  [  CELLS_W-1:0] pick_cells;
  logic  [  BYTES_W-1:0] pick_bytes;
  logic  [  CELLS_W-1:0] pick_cells_next;
  logic  [  BYTES_W-1:0] pick_bytes_next;

  assign accept = row_valid && row_ready;
  assign row_mcast = row.queue[VOQ_W];
  assign track_ready = accept && row.job_last && !row_mcast;

  // A copy stands in for the VOQ: its node, port and class make up the row's destination
  assign copy_start = accept && row_mcast && row.pkt_first;
  assign copy_now = job_open ? copy_held : copy;
  assign row_voq = row_mcast ? {copy_now.node, copy_now.port, copy_now.tc} : row.queue[VOQ_W-1:0];
  assign row_node = row_voq[VOQ_W-1-:NODE_W];

  always_ff @(posedge clk) begin
    if (copy_start) begin
      copy_held <= copy;
    end
  end

  // Packets are padded to a dword in the stream. Cells hold 60 dwords, so a segment header then
  // never straddles two cells and the egress can parse every cell on its own. Offsets and
  // lengths are kept in dwords here.
  assign row_span = SPAN_W'(row.bytes[7:2]) + SPAN_W'(|row.bytes[1:0]) + SPAN_W'(row.pkt_first);
  assign total = SPAN_W'(fill) + row_span;
  assign overflow = total >= SPAN_W'(CELL_DWORDS);
  assign rest = overflow ? FILL_W'(total - SPAN_W'(CELL_DWORDS)) : FILL_W'(total);
  assign emit_first = overflow || row.job_last && rest != '0;
  assign emit_second = overflow && row.job_last && rest != '0;
  assign row_cells = 2'(emit_first) + 2'(emit_second);
  assign pick_start = (track_first || row_mcast) && !job_open;

  always_comb begin
    if (open_first != SEG_NONE) begin
      first_seg = open_first;
    end else if (row.pkt_first) begin
      first_seg = {fill, 2'b00};
    end else begin
      first_seg = SEG_NONE;
    end
  end

  assign pick_cells_next = (pick_start ? '0 : pick_cells) + CELLS_W'(row_cells);
  assign pick_bytes_next = (pick_start ? '0 : pick_bytes) + BYTES_W'(row.bytes)
      + (row.pkt_first ? BYTES_W'(SEG_HDR_BYTES) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open    <= 1'b0;
      job_stopped <= 1'b0;
      fill        <= '0;
      open_first  <= SEG_NONE;
      pick_cells  <= '0;
      pick_bytes  <= '0;
    end else if (accept) begin
      job_open    <= !row.job_last;
      job_stopped <= !row.job_last && (job_stopped || stop_now);
      fill        <= row.job_last ? '0 : rest;
      open_first  <= row.job_last || overflow ? SEG_NONE : first_seg;
      pick_cells  <= pick_cells_next;
      pick_bytes  <= pick_bytes_next;
    end
  end

  // Readiness check on every row
  // Stopping ends the job at bcf_ing_buf after the row it is reading, and the pick's later jobs
  // come back empty. The close also tells the issue stage to send no more jobs for the pick.
  assign stop_now = accept && !row.job_last && !job_stopped
      && (!ready_vec[row_node] || !row_mcast && cut_vec[row_node]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_stop    <= 1'b0;
      close_valid <= 1'b0;
    end else begin
      job_stop <= stop_now;
      close_valid <= stop_now && !row_mcast
                   || accept && row.job_last && row.queue_empty && !track_last && !row_mcast;
    end
  end

  always_ff @(posedge clk) begin
    close_queue <= row.queue;
  end

  // Cell count per VOQ
  logic [VCOUNT_W-1:0] vcount_rdata;
  logic                vcount_we;
  logic [  ADDR_W-1:0] vcount_waddr;
  logic [VCOUNT_W-1:0] vcount_end;

  bcf_ram_1r1w #(
      .WIDTH(VCOUNT_W),
      .DEPTH(VOQS)
  ) u_vcount (
      .clk  (clk),
      .we   (vcount_we),
      .waddr(vcount_waddr),
      .wdata(sweeping ? '0 : vcount_end),
      .re   (accept && pick_start && !row_mcast),
      .raddr(row.queue[ADDR_W-1:0]),
      .rdata(vcount_rdata)
  );

  // Stage 1: mask the row, insert the header, shift by dwords
  logic                      stage1_valid;
  control_t                  stage1;
  logic         [DATA_W-1:0] stage1_data;
  logic         [       7:0] stage1_bytes;
  logic                      stage1_has_header;
  bcf_seg_hdr_t              stage1_header;
  logic         [DATA_W-1:0] masked;
  chunk_t                    chunk;
  shifted_t                  shifted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      stage1.voq         <= row_voq;
      stage1.fill        <= fill;
      stage1.overflow    <= overflow;
      stage1.emit_first  <= emit_first;
      stage1.emit_second <= emit_second;
      stage1.rest        <= rest;
      stage1.first_seg   <= first_seg;
      stage1.pick_start  <= pick_start;
      stage1.pick_end    <= row.job_last && track_last;
      stage1.job_last    <= row.job_last;
      stage1.pick_cells  <= pick_cells_next;
      stage1.pick_bytes  <= pick_bytes_next;
      stage1.queue_empty <= row.queue_empty;
      stage1.mcast       <= row_mcast;
      stage1.copy_vcount <= copy_now.vcount;
      if (row_mcast) begin
        stage1.pick_end <= 1'b0;
      end
      stage1_data        <= row.data;
      stage1_bytes       <= row.bytes;
      stage1_has_header  <= row.pkt_first;
      stage1_header.mark <= SEG_MARK;
      stage1_header.rsvd <= '0;
      stage1_header.dp   <= row.pkt_dp;
      stage1_header.len  <= row.pkt_len;
    end
  end

  always_comb begin
    for (int index = 0; index < BEAT_BYTES; index++) begin
      masked[index*8+:8] = 32'(index) < 32'(stage1_bytes) ? stage1_data[index*8+:8] : '0;
    end
  end

  assign chunk   = stage1_has_header ? {masked, stage1_header} : chunk_t'(masked);
  assign shifted = shifted_t'(chunk) << {stage1.fill[1:0], 5'd0};

  // Stage 2: shift by words into the two-cell window
  logic                       stage2_valid;
  control_t                   stage2;
  shifted_t                   stage2_shifted;
  logic     [   VCOUNT_W-1:0] stage2_vcount;
  window_t                    window;
  logic     [CELL_DWORDS-1:0] keep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
    end else begin
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage2         <= stage1;
    stage2_shifted <= shifted;
    stage2_vcount  <= stage1.mcast ? stage1.copy_vcount : vcount_rdata;
  end

  assign window = window_t'(stage2_shifted) << {stage2.fill[FILL_W-1:2], 7'd0};

  always_comb begin
    for (int index = 0; index < CELL_DWORDS; index++) begin
      keep[index] = 32'(index) < 32'(stage2.fill);
    end
  end

  // Stage 3: merge with the open cell, stamp and queue the closed cells
  logic                       stage3_valid;
  // The landing offset is not needed after the word shift
  /* verilator lint_off UNUSEDSIGNAL */
  control_t                   stage3;
  /* verilator lint_on UNUSEDSIGNAL */
  window_t                    stage3_window;
  logic     [CELL_DWORDS-1:0] stage3_keep;
  logic     [   VCOUNT_W-1:0] stage3_vcount;
  payload_t                   open_cell;
  payload_t                   merged;
  payload_t                   spill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage3_valid <= 1'b0;
    end else begin
      stage3_valid <= stage2_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage3        <= stage2;
    stage3_window <= window;
    stage3_keep   <= keep;
    stage3_vcount <= stage2_vcount;
  end

  always_comb begin
    for (int index = 0; index < CELL_DWORDS; index++) begin
      merged[index*DWORD_W+:DWORD_W] = stage3_keep[index] ? open_cell[index*DWORD_W+:DWORD_W]
                                                          : stage3_window[index*DWORD_W+:DWORD_W];
    end
  end

  assign spill = payload_t'(stage3_window[PAYLOAD_BITS+:SPILL_W]);

  always_ff @(posedge clk) begin
    if (stage3_valid) begin
      open_cell <= stage3.overflow ? spill : merged;
    end
  end

  // Restarts and peer incarnations, delayed together
  logic                         restart_q_valid;
  logic [NODE_W-1:0]            restart_q_node;
  logic [ NODES-1:0][INC_W-1:0] peer_inc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_q_valid <= 1'b0;
      restart_q_node  <= '0;
      peer_inc_q      <= '0;
    end else begin
      restart_q_valid <= restart_valid;
      restart_q_node  <= restart.node;
      peer_inc_q      <= peer_inc;
    end
  end

  // Sequence numbers per destination and cell counts per pick
  // A job keeps the destination incarnation and the sequence numbers it started with. A restart of
  // its destination seen while its rows are still coming is held until its last row, and only then
  // are the destination's sequence numbers set back to 0, so the rest of the job goes to the old
  // incarnation and is dropped there. Cells of a cut pick take no sequence number and carry the
  // peer's incarnation plus 2, which the peer drops even when it came back at the value we held.
  logic [   NODES-1:0][SEQ_W-1:0] seq;
  logic [  NODE_W-1:0]            dst;
  logic [   SEQ_W-1:0]            seq_first;
  logic [VCOUNT_W-1:0]            vcount_run;
  logic [VCOUNT_W-1:0]            vcount_first;
  logic [         1:0]            stage3_cells;
  logic                           job_running;
  logic [  NODE_W-1:0]            job_node;
  logic [   INC_W-1:0]            job_inc;
  logic                           job_restarted;
  logic                           job_first;
  logic                           row_restart;
  logic                           restart_held;
  logic                           stale;
  logic [   INC_W-1:0]            dst_inc;

  assign dst = stage3.voq[VOQ_W-1-:NODE_W];
  assign stale = !stage3.mcast && cut_vec[dst];
  assign job_first = !job_running;
  assign row_restart = restart_q_valid && restart_q_node == dst;
  assign restart_held = !job_first && (job_restarted || row_restart);
  assign seq_first = job_first && row_restart ? '0 : seq[dst];
  assign dst_inc = stale ? peer_inc_q[dst] + INC_W'(2) : job_first ? peer_inc_q[dst] : job_inc;
  assign vcount_first = stage3.pick_start ? stage3_vcount : vcount_run;
  assign stage3_cells = 2'(stage3.emit_first) + 2'(stage3.emit_second);
  assign vcount_end = vcount_first + VCOUNT_W'(stage3_cells);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq           <= '0;
      vcount_run    <= '0;
      job_running   <= 1'b0;
      job_node      <= '0;
      job_inc       <= '0;
      job_restarted <= 1'b0;
    end else begin
      for (int peer = 0; peer < NODES; peer++) begin
        if (stage3_valid && dst == NODE_W'(peer)) begin
          if (stage3.job_last && restart_held) begin
            seq[peer] <= '0;
          end else if (stage3_cells != '0 && !stale) begin
            seq[peer] <= seq_first + SEQ_W'(stage3_cells);
          end else if (row_restart && job_first) begin
            seq[peer] <= '0;
          end
        end else if (restart_q_valid && restart_q_node == NODE_W'(peer)
                     && !(job_running && job_node == NODE_W'(peer))) begin
          seq[peer] <= '0;
        end
      end
      if (stage3_valid) begin
        vcount_run    <= vcount_end;
        job_running   <= !stage3.job_last;
        job_restarted <= !stage3.job_last && restart_held;
        if (job_first) begin
          job_node <= dst;
          job_inc  <= peer_inc_q[dst];
        end
      end else if (restart_q_valid && job_running && restart_q_node == job_node) begin
        job_restarted <= 1'b1;
      end
    end
  end

  assign vcount_we    = sweeping || stage3_valid && stage3.pick_end;
  assign vcount_waddr = sweeping ? sweep_addr : stage3.voq[ADDR_W-1:0];

  // Cell headers
  bcf_cell_hdr_t header_first;
  bcf_cell_hdr_t header_second;
  cell_t         cell_first;
  cell_t         cell_second;

  always_comb begin
    header_first            = '0;
    header_first.kind       = KIND_DATA;
    header_first.mcast      = stage3.mcast;
    header_first.src        = node;
    header_first.dst        = dst;
    header_first.src_inc    = incarnation;
    header_first.dst_inc    = dst_inc;
    header_first.seq        = seq_first;
    header_first.port       = stage3.voq[LOCAL_VOQ_W-1-:PORT_W];
    header_first.tc         = stage3.voq[CLASS_W-1:0];
    header_first.vcount     = vcount_first;
    header_first.first_seg  = stage3.first_seg;
    header_first.len        = stage3.overflow ? PAYLOAD_W'(PAYLOAD_MAX) : {stage3.rest, 2'b00};

    header_second           = header_first;
    header_second.seq       = seq_first + 1'b1;
    header_second.vcount    = vcount_first + 1'b1;
    header_second.first_seg = SEG_NONE;
    header_second.len       = {stage3.rest, 2'b00};
  end

  function automatic logic [WORDS_W-1:0] cell_words(logic [PAYLOAD_W-1:0] len);
    return WORDS_W'(1) + WORDS_W'((9'(len) + 9'(WORD_BYTES - 1)) >> 4);
  endfunction

  assign cell_first.data   = {merged, header_first};
  assign cell_first.words  = cell_words(header_first.len);
  assign cell_second.data  = {spill, header_second};
  assign cell_second.words = cell_words(header_second.len);

  // Output queue
  // Two FIFOs take alternate cells, so a row that closes two cells queues both in one cycle.
  logic        write_sel;
  logic        read_sel;
  logic  [1:0] out_in_valid;
  logic  [1:0] out_in_ready;
  cell_t [1:0] out_in;
  logic  [1:0] out_valid;
  logic  [1:0] out_ready;
  cell_t [1:0] out_data;

  for (genvar side = 0; side < 2; side++) begin : g_out
    assign out_in_valid[side] = stage3_valid && (stage3.emit_first && write_sel == 1'(side)
                              || stage3.emit_second && write_sel != 1'(side));
    assign out_in[side] = write_sel == 1'(side) ? cell_first : cell_second;
    assign out_ready[side] = data_cell_ready && read_sel == 1'(side);

    bcf_fifo #(
        .data_t(cell_t),
        .DEPTH (OUT_DEPTH)
    ) u_queue (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (out_in_valid[side]),
        .in_ready   (out_in_ready[side]),
        .in         (out_in[side]),
        .out_valid  (out_valid[side]),
        .out_ready  (out_ready[side]),
        .out        (out_data[side]),
        .count      (),
        .almost_full()
    );
  end

  assign data_cell_valid = out_valid[read_sel];
  assign data_cell = out_data[read_sel];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_sel <= 1'b0;
      read_sel  <= 1'b0;
    end else begin
      if (stage3_valid && stage3_cells == 2'd1) begin
        write_sel <= !write_sel;
      end
      if (data_cell_valid && data_cell_ready) begin
        read_sel <= !read_sel;
      end
    end
  end

  // Row credit
  // A row is taken only while every cell that the rows in flight can close still fits the output
  // queue, so the stages never stall. Two cells is the most one row can close.
  logic [COMMIT_W-1:0] committed;
  logic [COMMIT_W-1:0] committed_kept;
  logic [COMMIT_W-1:0] committed_next;
  logic [         2:0] room_after;

  // The row's cell count comes late, so the room for each count is worked out beforehand
  assign committed_kept = committed - COMMIT_W'(data_cell_valid && data_cell_ready);
  assign committed_next = committed_kept + (accept ? COMMIT_W'(row_cells) : '0);

  always_comb begin
    for (int cells = 0; cells < 3; cells++) begin
      room_after[cells] = 32'(committed_kept) + 32'(cells) + 2 <= COMMIT_LIMIT;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed <= '0;
      row_ready <= 1'b0;
    end else begin
      committed <= committed_next;
      row_ready <= init_done && room_after[accept?row_cells : 2'd0];
    end
  end

  // Job report
  always_comb begin
    report_next       = '0;
    report_next.voq   = stage3.voq;
    report_next.cells = stale ? '0 : stage3.pick_cells;
    report_next.bytes = stage3.pick_bytes;
    report_next.last  = stage3.queue_empty;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_report_valid <= 1'b0;
    end else begin
      job_report_valid <= stage3_valid && stage3.pick_end;
    end
  end

  always_ff @(posedge clk) begin
    if (stage3_valid && stage3.pick_end) begin
      job_report <= report_next;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [CELLS_W-1:0] job_cells;
  logic               in_packet;
  logic               cell_waiting;

  assign cell_waiting = data_cell_valid && !data_cell_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_cells <= '0;
      in_packet <= 1'b0;
    end else if (accept) begin
      job_cells <= row.job_last ? '0 : job_cells + CELLS_W'(row_cells);
      in_packet <= !row.job_last && (row.bytes == '0 ? in_packet : !row.pkt_last);
    end
  end

  row_held :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && !row_ready |=> row_valid);
  row_stable :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && !row_ready |=> $stable(row));
  row_has_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid && !row_mcast |-> track_valid && row.queue == track_queue);
  row_has_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid && row_mcast && row.pkt_first |-> copy_valid && !job_open);
  copy_takes_its_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && row_mcast && row.job_last && !job_stopped && !stop_now
    |-> 32'(job_cells) + 32'(row_cells) == 32'(copy_now.cells));
  row_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid |-> 32'(row.bytes) <= BEAT_BYTES
               && (row.bytes != '0 || row.job_last && !row.pkt_first));
  packets_follow :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && job_open && row.bytes != '0 |-> row.pkt_first == !in_packet);
  job_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && row.job_last && !row_mcast |-> 32'(job_cells) + 32'(row_cells) <= 32'(track_cells));
  vcount_written_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && pick_start && !row_mcast |-> !(stage3_valid && stage3.pick_end
                               && stage3.voq == row.queue[VOQ_W-1:0]));
  cell_held :
  assert property (@(posedge clk) disable iff (!rst_n) cell_waiting |=> data_cell_valid);
  cell_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cell_waiting |=> $stable(data_cell));
  out_queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) (out_in_valid & ~out_in_ready) == '0);
  job_keeps_its_node :
  assert property (@(posedge clk) disable iff (!rst_n) stage3_valid && !job_first |-> dst == job_node);
  commit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(committed) <= COMMIT_LIMIT);
  no_rows_while_sweeping :
  assert property (@(posedge clk) disable iff (!rst_n) sweeping |-> !row_ready);
`endif

endmodule
