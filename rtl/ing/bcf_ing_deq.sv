// Dequeue engine of bcf_ing_buf
//
// Jobs wait in eight slots, and the first job of each pick opens its queue in the pointer pipeline
// as soon as it is accepted, so the head of the next pick is known long before it is needed. We
// walk a pick with the link RAM output fed straight back to its read address, one row a cycle, and
// fix each buffer read a cycle ahead so that the writer can keep out of that bank. A job ends at a
// row boundary before it would overrun its cell budget, and the pick is closed in the pointer
// pipeline when its last job ends. A multicast job walks one packet from a kept head and only the
// job that frees it closes the queue. When the next packet of the class is already chained, that
// close reopens the queue and the link entry of the last row becomes the chained job's head. A
// flushed chain is walked like the discard queue but belongs to no row, so its tail is freed with
// the rest.
module bcf_ing_deq
  import bcf_pkg::*;
  import bcf_ing_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter type job_t = bcf_job_t,
    parameter type mcast_job_t = bcf_mcast_job_t,
    parameter type row_t = bcf_row_t,
    parameter int unsigned CLOSE_DEPTH = 4,
    localparam int unsigned CLOSE_COUNT_W = $clog2(CLOSE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic job_valid,
    output logic job_ready,
    input  job_t job,
    input  logic job_stop,

    input  logic       mcast_job_valid,
    output logic       mcast_job_ready,
    input  mcast_job_t mcast_job,

    output logic row_valid,
    input  logic row_ready,
    output row_t row,

    input logic discard_waiting,

    input  logic                flush_list_valid,
    output logic                flush_list_ready,
    input  bcf_ing_flush_list_t flush_list,

    output logic              [PTR_BANKS-1:0]                    open_valid,
    output bcf_ing_open_op_t                                     open_op,
    input  logic              [PTR_BANKS-1:0]                    open_room,
    output logic              [PTR_BANKS-1:0]                    close_valid,
    output bcf_ing_close_op_t                                    close_op,
    input  logic              [PTR_BANKS-1:0][CLOSE_COUNT_W-1:0] close_count,
    input  logic              [PTR_BANKS-1:0]                    opened_valid,
    input  bcf_ing_opened_t   [PTR_BANKS-1:0]                    opened,
    input  logic              [PTR_BANKS-1:0]                    reopened_valid,
    input  logic              [PTR_BANKS-1:0]                    closed_valid,
    input  logic              [PTR_BANKS-1:0][        TAG_W-1:0] closed_tag,
    input  logic                                                 enq_seen_valid,
    input  logic              [ QINDEX_W-1:0]                    enq_seen,

    output logic                      link_re,
    output logic          [BUF_W-1:0] link_raddr,
    input  bcf_ing_link_t             link_rdata,

    output logic                             read_valid,
    output logic [    BUF_W-1:0]             read_buffer,
    input  logic [BUF_BANKS-1:0][DATA_W-1:0] read_data,

    output logic          free_valid,
    output bcf_ing_free_t free,
    output logic          tail_free_valid,
    input  logic          tail_free_ready,
    output bcf_ing_free_t tail_free,

    output logic job_taken
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned CLOSES = 1 << TAG_W;
  localparam int unsigned CLOSE_W = TAG_W;
  localparam int unsigned CLOSE_SLOT_COUNT_W = CLOSE_W + 1;
  localparam logic [QINDEX_W-1:0] DISCARD_INDEX = QINDEX_W'(CFG.voqs + CFG.classes);
  localparam logic [QINDEX_W-1:0] COPY_TAG_INDEX = DISCARD_INDEX + 1'b1;

  typedef struct packed {
    logic [ROW_BYTES_W-1:0] bytes;
    logic                   pkt_first;
    logic                   pkt_last;
    logic [LEN_W-1:0]       pkt_len;
    logic [DP_W-1:0]        pkt_dp;
    logic                   job_last;
    logic                   queue_empty;
    logic [QUEUE_W-1:0]     queue_number;
    logic [QINDEX_W-1:0]    index;
  } meta_t;

  typedef enum logic [2:0] {
    SEL_NONE = 3'd0,
    SEL_WALK = 3'd1,
    SEL_HEAD = 3'd2,
    SEL_NULL = 3'd3,
    SEL_SKIP = 3'd4
  } sel_e;

  // Job slots
  logic                        next_valid;
  bcf_ing_slot_t               next_job;
  logic                        pop;
  logic                        discard_done;
  logic                        close_now;
  logic                        walk_mcast;
  logic                        in_pick;
  logic          [CLASSES-1:0] mcast_chained;
  logic          [CLASS_W-1:0] walk_tc;

  bcf_ing_slots #(
      .CFG        (CFG),
      .job_t      (job_t),
      .mcast_job_t(mcast_job_t)
  ) u_slots (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_valid       (job_valid),
      .job_ready       (job_ready),
      .job             (job),
      .mcast_job_valid (mcast_job_valid),
      .mcast_job_ready (mcast_job_ready),
      .mcast_job       (mcast_job),
      .discard_waiting (discard_waiting),
      .flush_list_valid(flush_list_valid),
      .flush_list_ready(flush_list_ready),
      .flush_list      (flush_list),
      .open_valid      (open_valid),
      .open_op         (open_op),
      .open_room       (open_room),
      .opened_valid    (opened_valid),
      .opened          (opened),
      .enq_seen_valid  (enq_seen_valid),
      .enq_seen        (enq_seen),
      .next_valid      (next_valid),
      .next_job        (next_job),
      .pop             (pop),
      .discard_done    (discard_done),
      .mcast_closed    (close_now && walk_mcast),
      .mcast_closed_tc (walk_tc),
      .mcast_chained   (mcast_chained),
      .in_pick         (in_pick),
      .job_taken       (job_taken)
  );


  // Walk of the current pick. The walk registers describe the last row chosen.
  logic                                   walk_active;
  logic          [          QINDEX_W-1:0] walk_index;
  logic          [           QUEUE_W-1:0] walk_queue;
  logic                                   walk_discard;
  logic                                   walk_flush;
  logic                                   walk_keep;
  logic                                   walk_parity;
  logic          [          QINDEX_W-1:0] walk_stop_index;
  logic          [          QINDEX_W-1:0] next_stop_index;
  bcf_ing_head_t                          mcast_head;
  logic          [             BUF_W-1:0] mcast_tail;
  bcf_ing_head_t                          next_head;
  logic          [             BUF_W-1:0] next_tail;
  logic          [           COUNT_W-1:0] walk_packets;
  logic          [             BUF_W-1:0] walk_tail;
  logic          [           COUNT_W-1:0] walk_reads;
  logic                                   walk_moved;
  logic                                   walk_at_tail;
  logic                                   walk_new_packet;
  logic          [             LEN_W-1:0] walk_left;
  logic          [              DP_W-1:0] walk_dp;
  logic                                   job_open;
  logic                                   job_final;
  logic          [          BUDGET_W-1:0] job_budget;
  logic                                   stop_pending;
  logic                                   ended_empty;
  logic          [          QINDEX_W-1:0] ended_index;

  // Stage B: the row whose buffer is read this cycle
  logic                                   b_valid;
  logic                                   b_walk;
  logic                                   b_read;
  logic                                   b_out;
  logic          [             BUF_W-1:0] b_buffer;
  logic                                   b_at_tail;
  meta_t                                  b_meta;
  meta_t                                  b_final;

  // Stage C: read data arrives
  logic                                   c_valid;
  logic                                   c_read;
  logic          [        BUF_BANK_W-1:0] c_bank;
  meta_t                                  c_meta;

  // Output queue
  logic          [       OUT_COUNT_W-1:0] out_count;
  logic          [          QINDEX_W-1:0] out_index;
  logic                                   out_room;

  // Close slots, in order, until the pointer pipeline has taken each close
  logic          [            CLOSES-1:0] close_done;
  logic          [            CLOSES-1:0] close_tail_free;
  bcf_ing_free_t [            CLOSES-1:0] close_free;
  logic          [           CLOSE_W-1:0] close_head;
  logic          [           CLOSE_W-1:0] close_tail;
  logic          [CLOSE_SLOT_COUNT_W-1:0] close_slots;
  logic                                   close_pop;

  logic                                   enq_hits_walk;
  logic                                   enq_hits_next;

  assign enq_hits_walk = enq_seen_valid && enq_seen == walk_index;
  assign enq_hits_next = enq_seen_valid && enq_seen == next_job.index;

  // Next row of the walk, from the link entry of the last row read
  logic [BUF_W-1:0] cand_buffer;
  logic             cand_first;
  logic [LEN_W-1:0] cand_left;
  logic [ DP_W-1:0] cand_dp;
  logic             cand_exists;
  logic             cand_fits;

  assign cand_buffer = link_rdata.next;
  assign cand_first  = walk_new_packet;
  assign cand_left   = walk_new_packet ? link_rdata.len : walk_left;
  assign cand_dp     = walk_new_packet ? link_rdata.dp : walk_dp;
  assign cand_exists = walk_active && !walk_at_tail;

  // The fit of a packet's first row is one compare of the link RAM output against a limit taken
  // from registers, which keeps the single-cycle loop short. The first row of a packet of len
  // bytes fits when min(len, 128) <= first_room, the budget less a segment header, in dwords.
  logic [BUDGET_W-1:0] first_room;
  logic                first_fits;
  logic                inside_fits;

  assign first_room = job_budget > BUDGET_W'(SEG_HDR_BYTES)
                    ? (job_budget - BUDGET_W'(SEG_HDR_BYTES)) & ~BUDGET_W'(DWORD_BYTES - 1) : '0;
  assign first_fits = first_room >= BUDGET_W'(ROW_BYTES) || link_rdata.len <= LEN_W'(first_room);
  assign inside_fits = row_cost(walk_left, 1'b0) <= job_budget;
  assign cand_fits = walk_mcast || walk_discard || (walk_new_packet ? first_fits : inside_fits);

  // Stops: the job that owns the oldest row not yet delivered, or the walk when none is in flight
  logic [QINDEX_W-1:0] stop_index;
  logic                stop_any;
  logic                stop_hits;
  logic                stop_now;

  always_comb begin
    stop_any   = 1'b1;
    stop_index = b_meta.index;
    if (out_count != '0) begin
      stop_index = out_index;
    end else if (c_valid) begin
      stop_index = c_meta.index;
    end else if (!(b_valid && b_out)) begin
      stop_any = 1'b0;
    end
  end

  // Rows of a copy carry a tag index of their own, which alternates from copy to copy, so that a
  // stop meant for one copy never lands on the next copy of the same queue
  assign walk_stop_index = walk_mcast ? COPY_TAG_INDEX + QINDEX_W'(walk_parity) : walk_index;
  assign next_stop_index = next_job.mcast ? COPY_TAG_INDEX + QINDEX_W'(next_job.parity)
                                          : next_job.index;
  assign stop_hits = job_stop && walk_active && !walk_discard
                   && (!stop_any || stop_index == walk_stop_index);
  assign stop_now = stop_hits || stop_pending;

  // Job and pick ends for the row in stage B. A multicast job ends with its packet, and a stop
  // ends its copy there, though a job that frees the packet walks on without reading.
  logic closing;
  logic ending;
  logic mcast_stop;

  assign mcast_stop = walk_mcast && b_walk && stop_now && !walk_discard;
  assign closing = b_walk && (walk_mcast ? walk_new_packet || mcast_stop && walk_keep
                                         : !cand_exists || !cand_fits || stop_now);
  assign ending = closing && (job_final || !cand_exists || stop_now);

  // Heads for chained multicast jobs, one per class. A reopen at the tail waits for the pointer
  // pipeline to answer with the head that succ kept.
  logic          [CLASSES-1:0]            fwd_valid;
  logic          [CLASSES-1:0]            fwd_wait;
  bcf_ing_head_t [CLASSES-1:0]            fwd_head;
  logic          [CLASSES-1:0][BUF_W-1:0] fwd_tail;
  logic          [CLASS_W-1:0]            next_tc;
  logic          [CLASSES-1:0]            fwd_load;
  logic          [CLASSES-1:0]            fwd_answer;
  bcf_ing_head_t [CLASSES-1:0]            answer_head;
  logic          [CLASSES-1:0][BUF_W-1:0] answer_tail;
  logic                                   reopen;
  logic                                   chain_ready;

  assign walk_tc = walk_queue[CLASS_W-1:0];
  assign next_tc = next_job.queue_number[CLASS_W-1:0];
  assign reopen = walk_mcast && mcast_chained[walk_tc];
  assign chain_ready = next_job.chained && fwd_valid[next_tc];

  for (genvar tc = 0; tc < CLASSES; tc++) begin : g_fwd
    localparam logic [PTR_BANK_W-1:0] BANK = ptr_bank(QINDEX_W'(CFG.voqs) + QINDEX_W'(tc));

    assign fwd_load[tc]    = close_now && reopen && walk_tc == CLASS_W'(tc);
    assign fwd_answer[tc]  = fwd_wait[tc] && reopened_valid[BANK];
    assign answer_head[tc] = opened[BANK].head;
    assign answer_tail[tc] = opened[BANK].tail;
  end

  // Room downstream
  logic [PTR_BANK_W-1:0] walk_bank;
  logic [PTR_BANK_W-1:0] next_bank;
  logic                  close_room;
  logic                  walk_room;
  logic                  head_room;
  logic                  idle_room;

  assign walk_bank = ptr_bank(walk_index);
  assign next_bank = ptr_bank(next_job.index);
  assign out_room = 32'(out_count) + 32'(b_valid && b_out) + 32'(c_valid) < OUT_DEPTH;
  assign close_room = 32'(close_slots) + 2 <= CLOSES;
  assign walk_room  = (walk_discard || out_room) && close_room
                    && 32'(close_count[walk_bank]) + 2 <= CLOSE_DEPTH;
  assign head_room  = (next_job.discard || out_room) && close_room
                    && 32'(close_count[next_bank]) + 2 <= CLOSE_DEPTH;
  assign idle_room = 32'(close_slots) < CLOSES && 32'(close_count[walk_bank]) < CLOSE_DEPTH;

  // Choice of the next row
  sel_e                sel;
  logic                sel_new_job;
  logic                idle_end;
  logic [   BUF_W-1:0] sel_buffer;
  logic                sel_first;
  logic [   LEN_W-1:0] sel_left;
  logic [    DP_W-1:0] sel_dp;
  logic [BUDGET_W-1:0] sel_budget;
  logic [   BUF_W-1:0] sel_tail;
  logic                walk_waiting;

  assign walk_waiting = walk_active && !job_open;

  always_comb begin
    sel         = SEL_NONE;
    sel_new_job = 1'b0;
    idle_end    = 1'b0;
    if (job_open && !closing) begin
      if (walk_room) begin
        sel = SEL_WALK;
      end
    end else if (walk_waiting && stop_now) begin
      if (idle_room && (!next_valid || out_room)) begin
        idle_end = 1'b1;
        if (next_valid) begin
          sel = SEL_NULL;
        end
      end
    end else if (next_valid && !next_job.first) begin
      if (walk_active && !ending && !next_job.none) begin
        if (walk_room) begin
          sel = SEL_WALK;
          sel_new_job = 1'b1;
        end
      end else if (walk_active && !ending && next_job.last) begin
        if (idle_room && out_room) begin
          sel = SEL_NULL;
          idle_end = 1'b1;
        end
      end else if (out_room) begin
        sel = SEL_NULL;
      end
    end else if (next_valid && !(walk_active && !ending)) begin
      if (next_job.none) begin
        if (out_room) begin
          sel = SEL_NULL;
        end
      end else if (next_job.opened && next_job.empty) begin
        if (next_job.discard) begin
          sel = SEL_SKIP;
        end else if (out_room) begin
          sel = SEL_NULL;
        end
      end else if ((next_job.opened || chain_ready) && head_room) begin
        sel = SEL_HEAD;
      end
    end
  end

  // An empty row closes an empty pick, or answers a job of a pick that ended earlier
  logic null_empty;

  always_comb begin
    if (next_job.first) begin
      null_empty = !next_job.none && !next_job.moved && !enq_hits_next;
    end else if (ending) begin
      null_empty = b_final.queue_empty;
    end else begin
      null_empty = !idle_end && ended_empty && ended_index == next_job.index && !enq_hits_next;
    end
  end

  assign pop = sel == SEL_NULL || sel == SEL_SKIP || sel == SEL_HEAD || sel_new_job;
  assign discard_done = (ending || idle_end) && walk_discard && !walk_flush && !walk_mcast
                      || sel == SEL_SKIP;

  // Later copies of a multicast packet start from the head its first job found
  always_comb begin
    if (next_job.chained) begin
      next_head = fwd_head[next_tc];
      next_tail = fwd_tail[next_tc];
    end else if (next_job.kept_head) begin
      next_head = mcast_head;
      next_tail = mcast_tail;
    end else begin
      next_head = next_job.head;
      next_tail = next_job.tail;
    end
  end

  always_comb begin
    if (sel == SEL_HEAD) begin
      sel_buffer = next_head.buffer;
      sel_first  = !next_head.cont;
      sel_left   = next_head.len;
      sel_dp     = next_head.dp;
      sel_tail   = next_tail;
    end else begin
      sel_buffer = cand_buffer;
      sel_first  = cand_first;
      sel_left   = cand_left;
      sel_dp     = cand_dp;
      sel_tail   = walk_tail;
    end
    sel_budget = (sel == SEL_HEAD || sel_new_job ? next_job.budget : job_budget) -
        row_cost(sel_left, sel_first);
  end

  // The chosen buffer goes straight to the link RAM, the one single-cycle loop of the unit
  assign link_re    = sel == SEL_WALK || sel == SEL_HEAD;
  assign link_raddr = sel_buffer;

  // Walk state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active  <= 1'b0;
      job_open     <= 1'b0;
      stop_pending <= 1'b0;
      ended_empty  <= 1'b0;
    end else begin
      if (sel == SEL_HEAD) begin
        walk_active <= 1'b1;
      end else if (ending || idle_end) begin
        walk_active <= 1'b0;
      end
      if (sel == SEL_WALK || sel == SEL_HEAD) begin
        job_open <= 1'b1;
      end else if (closing) begin
        job_open <= 1'b0;
      end
      if (sel == SEL_HEAD || ending || idle_end || mcast_stop) begin
        stop_pending <= 1'b0;
      end else if (stop_hits) begin
        stop_pending <= 1'b1;
      end
      if (ending || idle_end) begin
        ended_empty <= b_final.queue_empty && ending;
      end else if (sel == SEL_NULL && next_job.first) begin
        ended_empty <= null_empty;
      end else if (enq_seen_valid && enq_seen == ended_index) begin
        ended_empty <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ending || idle_end) begin
      ended_index <= walk_index;
    end else if (sel == SEL_NULL && next_job.first) begin
      ended_index <= next_job.index;
    end
    if (sel == SEL_HEAD) begin
      walk_index   <= next_job.index;
      walk_queue   <= next_job.queue_number;
      walk_discard <= next_job.discard;
      walk_flush   <= next_job.flush;
      walk_mcast   <= next_job.mcast;
      walk_keep    <= next_job.keep;
      walk_parity  <= next_job.parity;
      walk_tail    <= next_tail;
      walk_moved   <= next_job.moved || enq_hits_next;
      walk_reads   <= COUNT_W'(1);
      walk_packets <= COUNT_W'(sel_left <= LEN_W'(ROW_BYTES));
      if (next_job.mcast && !next_job.kept_head) begin
        mcast_head <= next_head;
        mcast_tail <= next_tail;
      end
    end else begin
      walk_moved <= walk_moved || enq_hits_walk;
      if (mcast_stop) begin
        walk_discard <= 1'b1;
      end
      if (sel == SEL_WALK) begin
        walk_reads   <= walk_reads + 1'b1;
        walk_packets <= walk_packets + COUNT_W'(sel_left <= LEN_W'(ROW_BYTES));
      end
    end
    if (sel == SEL_WALK || sel == SEL_HEAD) begin
      walk_at_tail    <= sel_buffer == sel_tail;
      walk_new_packet <= sel_left <= LEN_W'(ROW_BYTES);
      walk_left       <= sel_left - LEN_W'(ROW_BYTES);
      walk_dp         <= sel_dp;
      job_budget      <= sel_budget;
    end
    if (sel == SEL_HEAD || sel_new_job) begin
      job_final <= next_job.last;
    end
  end

  // Stage B
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      b_walk  <= 1'b0;
      b_read  <= 1'b0;
      b_out   <= 1'b0;
    end else begin
      b_valid <= sel == SEL_WALK || sel == SEL_HEAD || sel == SEL_NULL;
      b_walk <= sel == SEL_WALK || sel == SEL_HEAD;
      b_read <= (sel == SEL_WALK && !walk_discard && !mcast_stop)
              || (sel == SEL_HEAD && !next_job.discard);
      b_out   <= (sel == SEL_WALK && !walk_discard && !mcast_stop)
               || (sel == SEL_HEAD && !next_job.discard) || sel == SEL_NULL;
    end
  end

  always_ff @(posedge clk) begin
    b_buffer  <= sel_buffer;
    b_at_tail <= sel_buffer == sel_tail;
    if (sel == SEL_NULL) begin
      b_meta.bytes       <= '0;
      b_meta.pkt_first   <= 1'b0;
      b_meta.pkt_last    <= 1'b0;
      b_meta.pkt_len     <= '0;
      b_meta.pkt_dp      <= '0;
      b_meta.job_last    <= 1'b1;
      b_meta.queue_empty <= null_empty;
    end else begin
      b_meta.bytes       <= row_bytes(sel_left);
      b_meta.pkt_first   <= sel_first;
      b_meta.pkt_last    <= sel_left <= LEN_W'(ROW_BYTES);
      b_meta.pkt_len     <= sel_left;
      b_meta.pkt_dp      <= sel_dp;
      b_meta.job_last    <= 1'b0;
      b_meta.queue_empty <= 1'b0;
    end
    if (sel == SEL_HEAD || sel == SEL_NULL) begin
      b_meta.queue_number <= next_job.queue_number;
      b_meta.index <= next_stop_index;
    end else begin
      b_meta.queue_number <= walk_queue;
      b_meta.index <= walk_stop_index;
    end
  end

  // A pick's last row tells whether the queue is now empty, counting enqueues up to this cycle
  always_comb begin
    b_final = b_meta;
    if (b_walk && walk_mcast) begin
      b_final.job_last    = walk_new_packet || mcast_stop;
      b_final.queue_empty = 1'b0;
    end else if (b_walk) begin
      b_final.job_last    = closing;
      b_final.queue_empty = ending && walk_at_tail && !walk_moved && !enq_hits_walk;
    end else if (enq_seen_valid && enq_seen == b_meta.index) begin
      b_final.queue_empty = 1'b0;
    end
  end

  assign read_valid = b_valid && b_read;
  assign read_buffer = b_buffer;

  // Every row read is freed at once, except the tail, which an enqueue may still link behind
  assign free_valid = b_valid && b_walk && (walk_mcast ? !walk_keep && !b_at_tail
                                                        : !b_at_tail || walk_flush);
  assign free = '{
          buffer: b_buffer,
          tc: walk_queue[CLASS_W-1:0],
          discard: walk_discard && !walk_flush && !walk_mcast
      };

  // Close of the pick
  assign close_now = (ending || idle_end) && !walk_flush && !(walk_mcast && walk_keep);

  always_comb begin
    close_valid = '0;
    close_valid[walk_bank] = close_now;
    close_op.row = ptr_row(walk_index);
    close_op.tag = TAG_W'(close_tail);
    close_op.reads = walk_reads;
    close_op.packets = walk_packets;
    close_op.at_tail = ending && walk_at_tail;
    close_op.reopen = reopen;
    close_op.head = '{buffer: cand_buffer, len: cand_left, dp: cand_dp, cont: !cand_first};
  end

  // The packet behind a chained one was linked before its job came, so the link entry of the last
  // row of the packet before it already names its head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid <= '0;
      fwd_wait  <= '0;
    end else begin
      for (int unsigned tc = 0; tc < CLASSES; tc++) begin
        if (fwd_load[tc]) begin
          fwd_valid[tc] <= !close_op.at_tail;
          fwd_wait[tc]  <= close_op.at_tail;
        end else if (fwd_answer[tc]) begin
          fwd_valid[tc] <= 1'b1;
          fwd_wait[tc]  <= 1'b0;
        end else if (sel == SEL_HEAD && next_job.chained && next_tc == CLASS_W'(tc)) begin
          fwd_valid[tc] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned tc = 0; tc < CLASSES; tc++) begin
      if (fwd_load[tc]) begin
        fwd_head[tc] <= close_op.head;
        fwd_tail[tc] <= walk_tail;
      end else if (fwd_answer[tc]) begin
        fwd_head[tc] <= answer_head[tc];
        fwd_tail[tc] <= answer_tail[tc];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_head  <= '0;
      close_tail  <= '0;
      close_slots <= '0;
      close_done  <= '0;
    end else begin
      for (int unsigned bank = 0; bank < PTR_BANKS; bank++) begin
        if (closed_valid[bank]) begin
          close_done[CLOSE_W'(closed_tag[bank])] <= 1'b1;
        end
      end
      if (close_now) begin
        close_done[close_tail] <= 1'b0;
        close_tail <= close_tail + 1'b1;
      end
      if (close_pop) begin
        close_head <= close_head + 1'b1;
      end
      close_slots <= close_slots + CLOSE_SLOT_COUNT_W'(close_now) - CLOSE_SLOT_COUNT_W'(close_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (close_now) begin
      close_tail_free[close_tail] <= ending && walk_at_tail;
      close_free[close_tail] <= '{
          buffer: walk_tail,
          tc: walk_queue[CLASS_W-1:0],
          discard: walk_discard && !walk_mcast
      };
    end
  end

  assign tail_free_valid = close_slots != '0 && close_done[close_head] && close_tail_free[close_head];
  assign tail_free = close_free[close_head];
  assign close_pop = close_slots != '0 && close_done[close_head]
                   && (!close_tail_free[close_head] || tail_free_ready);

  // Stage C
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else begin
      c_valid <= b_valid && b_out;
    end
  end

  always_ff @(posedge clk) begin
    c_read <= b_read;
    c_bank <= b_buffer[BUF_BANK_W-1:0];
    c_meta <= b_final;
    if (enq_seen_valid && enq_seen == b_final.index) begin
      c_meta.queue_empty <= 1'b0;
    end
  end

  // Output queue
  row_t c_row;

  always_comb begin
    c_row             = '0;
    c_row.data        = c_read ? read_data[c_bank] : '0;
    c_row.bytes       = c_meta.bytes;
    c_row.pkt_first   = c_meta.pkt_first;
    c_row.pkt_last    = c_meta.pkt_last;
    c_row.pkt_len     = c_meta.pkt_len;
    c_row.pkt_dp      = c_meta.pkt_dp;
    c_row.job_last    = c_meta.job_last;
    c_row.queue_empty = c_meta.queue_empty && !(enq_seen_valid && enq_seen == c_meta.index);
    c_row.queue       = c_meta.queue_number;
  end

  bcf_ing_row_queue #(
      .row_t(row_t),
      .DEPTH(OUT_DEPTH)
  ) u_rows (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (c_valid),
      .in_row        (c_row),
      .in_index      (c_meta.index),
      .enq_seen_valid(enq_seen_valid),
      .enq_seen      (enq_seen),
      .row_valid     (row_valid),
      .row_ready     (row_ready),
      .row           (row),
      .count         (out_count),
      .head_index    (out_index)
  );

  // Assertions
`ifndef SYNTHESIS
  mcast_walk_ends_with_its_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    sel == SEL_WALK && walk_mcast |-> cand_exists && !walk_new_packet);
  mcast_copy_starts_a_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    sel == SEL_HEAD && next_job.mcast |-> !next_head.cont);
  reopen_hands_one_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    close_now && reopen |-> !fwd_valid[walk_tc] && !fwd_wait[walk_tc]);
  reopen_ends_a_packet :
  assert property (@(posedge clk) disable iff (!rst_n) close_now && reopen |-> ending);
  chained_job_has_its_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    sel == SEL_HEAD && next_job.chained |-> fwd_valid[next_tc]);
  no_row_in_reset :
  assert property (@(posedge clk) !rst_n |-> !row_valid);
  closes_never_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(close_slots) + 32'(close_now) <= CLOSES);
  close_queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    close_now |-> 32'(close_count[walk_bank]) < CLOSE_DEPTH);
  flush_walk_ends_at_its_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ending || idle_end) && walk_flush |-> ending && walk_at_tail);
  one_pick_per_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_taken && !in_pick && job.cells != '0
    |-> !(walk_active && walk_queue == job.queue && !walk_discard));
  pick_waits_for_its_walk :
  assert property (@(posedge clk) disable iff (!rst_n) next_valid && next_job.first |-> !walk_waiting);
  walk_row_is_a_job_row :
  assert property (@(posedge clk) disable iff (!rst_n) b_walk |-> job_open && walk_active);
  walk_row_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    sel == SEL_WALK && !sel_new_job |-> cand_exists && cand_fits);
  continuation_row_exists :
  assert property (@(posedge clk) disable iff (!rst_n) sel_new_job |-> cand_exists);
  tail_free_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    tail_free_valid && !tail_free_ready |=> tail_free_valid && $stable(
      tail_free
  ));
`endif

endmodule
