// Job slots of the dequeue engine
//
// Unicast jobs, multicast jobs, discard walks and flushed chains wait here in arrival order until
// the walk pops them. The first job of each pick, the first job of a multicast packet and a discard
// walk open their queue in the pointer pipeline as they enter, and the answer is written into the
// slot, so the walk finds the head ready. The first job of a multicast packet that comes while the
// packet before it in its class has not been freed yet is chained instead. It opens nothing, and
// the walk hands it the head that the free of that packet left. Background walks go between picks
// only.
module bcf_ing_slots
  import bcf_pkg::*;
  import bcf_ing_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter type job_t = bcf_job_t,
    parameter type mcast_job_t = bcf_mcast_job_t,
    localparam int unsigned JOB_COUNT_W = TAG_W + 1
) (
    input logic clk,
    input logic rst_n,

    input  logic job_valid,
    output logic job_ready,
    input  job_t job,

    input  logic       mcast_job_valid,
    output logic       mcast_job_ready,
    input  mcast_job_t mcast_job,

    input logic discard_waiting,

    input  logic                flush_list_valid,
    output logic                flush_list_ready,
    input  bcf_ing_flush_list_t flush_list,

    output logic             [PTR_BANKS-1:0] open_valid,
    output bcf_ing_open_op_t                 open_op,
    input  logic             [PTR_BANKS-1:0] open_room,
    input  logic             [PTR_BANKS-1:0] opened_valid,
    input  bcf_ing_opened_t  [PTR_BANKS-1:0] opened,
    input  logic                             enq_seen_valid,
    input  logic             [ QINDEX_W-1:0] enq_seen,

    output logic                        next_valid,
    output bcf_ing_slot_t               next_job,
    input  logic                        pop,
    input  logic                        discard_done,
    input  logic                        mcast_closed,
    input  logic          [CLASS_W-1:0] mcast_closed_tc,
    output logic          [CLASSES-1:0] mcast_chained,
    output logic                        in_pick,
    output logic                        job_taken
);

  localparam int unsigned JOBS = 1 << TAG_W;
  localparam int unsigned STARVE_W = 8;
  localparam int unsigned LIST_STARVE_W = 4;
  localparam logic [QINDEX_W-1:0] DISCARD_INDEX = QINDEX_W'(CFG.voqs + CFG.classes);
  localparam logic [PTR_BANK_W-1:0] DISCARD_BANK = ptr_bank(DISCARD_INDEX);

  logic live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  // Job slots
  bcf_ing_slot_t [       JOBS-1:0]                  slots;
  logic          [      TAG_W-1:0]                  slot_head;
  logic          [      TAG_W-1:0]                  slot_tail;
  logic          [JOB_COUNT_W-1:0]                  slot_count;
  logic                                             discard_queued;
  logic          [   STARVE_W-1:0]                  starve;
  logic                                             discard_want;
  logic                                             inject_discard;
  logic                                             inject_list;
  logic                                             inject;
  logic                                             accept;
  logic          [   QINDEX_W-1:0]                  accept_index;
  logic          [ PTR_BANK_W-1:0]                  accept_bank;
  logic                                             accept_none;
  logic                                             accept_open;
  logic                                             mcast_take;
  logic                                             mcast_turn;
  logic                                             mcast_parity;
  logic                                             mcast_chain;
  logic                                             mcast_meets_close;
  logic          [    CLASSES-1:0][JOB_COUNT_W-1:0] mcast_frees;
  logic          [    CLASSES-1:0][JOB_COUNT_W-1:0] mcast_chain_count;
  logic          [    CLASS_W-1:0]                  pop_tc;
  logic          [   QINDEX_W-1:0]                  mcast_index;
  logic          [ PTR_BANK_W-1:0]                  mcast_bank;
  logic          [    QUEUE_W-1:0]                  pick_queue;

  assign next_job = slots[slot_head];
  assign next_valid = slot_count != '0;

  assign accept_index = queue_index(job.queue, QINDEX_W'(CFG.voqs));
  assign accept_bank = ptr_bank(accept_index);
  assign accept_none = job.cells == '0;
  assign accept_open = !in_pick && !accept_none;

  // Background walks go between picks, at once when no job waits, else after a starve count
  assign discard_want = discard_waiting && !discard_queued;
  assign inject_discard = live && discard_want && !in_pick && 32'(slot_count) < JOBS
                        && open_room[DISCARD_BANK] && (!job_valid || &starve);
  assign inject_list = live && flush_list_valid && !inject_discard && !in_pick
                     && 32'(slot_count) < JOBS && (!job_valid || &starve[LIST_STARVE_W-1:0]);
  assign inject = inject_discard || inject_list;
  assign flush_list_ready = inject_list;

  // A multicast job goes between unicast picks, taking turns with new picks when both wait. The
  // first job of a packet opens its queue only when no free job of its class is outstanding, else
  // it is chained to that free job. It waits out a cycle in which such a free job closes, because
  // the close has already decided whether to reopen the queue.
  assign mcast_index = QINDEX_W'(CFG.voqs) + QINDEX_W'(mcast_job.tc);
  assign mcast_bank = ptr_bank(mcast_index);
  assign mcast_chain = mcast_job.first && mcast_frees[mcast_job.tc] != '0;
  assign mcast_meets_close = mcast_job.first && mcast_closed && mcast_closed_tc == mcast_job.tc;
  assign mcast_take = live && mcast_job_valid && !inject && !in_pick && 32'(slot_count) < JOBS
                    && !mcast_meets_close
                    && (!mcast_job.first || mcast_chain || open_room[mcast_bank])
                    && (!job_valid || mcast_turn);
  assign pop_tc = next_job.queue_number[CLASS_W-1:0];

  for (genvar tc = 0; tc < CLASSES; tc++) begin : g_chained
    assign mcast_chained[tc] = mcast_chain_count[tc] != '0;
  end

  assign mcast_job_ready = mcast_take;
  assign job_ready = live && !inject && !mcast_take && 32'(slot_count) < JOBS
                   && (!accept_open || open_room[accept_bank]);
  assign accept = job_valid && job_ready;
  assign job_taken = accept;

  always_comb begin
    open_valid  = '0;
    open_op.tag = slot_tail;
    open_op.row = ptr_row(accept_index);
    if (inject_discard) begin
      open_valid[DISCARD_BANK] = 1'b1;
      open_op.row = ptr_row(DISCARD_INDEX);
    end else if (mcast_take && mcast_job.first && !mcast_chain) begin
      open_valid[mcast_bank] = 1'b1;
      open_op.row = ptr_row(mcast_index);
    end else if (accept && accept_open) begin
      open_valid[accept_bank] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_tail         <= '0;
      slot_head         <= '0;
      slot_count        <= '0;
      in_pick           <= 1'b0;
      mcast_turn        <= 1'b0;
      mcast_parity      <= 1'b0;
      mcast_frees       <= '0;
      mcast_chain_count <= '0;
      pick_queue        <= '0;
      discard_queued    <= 1'b0;
      starve            <= '0;
    end else begin
      if (accept || inject || mcast_take) begin
        slot_tail <= slot_tail + 1'b1;
      end
      if (pop) begin
        slot_head <= slot_head + 1'b1;
      end
      slot_count <= slot_count + JOB_COUNT_W'(accept || inject || mcast_take) - JOB_COUNT_W'(pop);
      if (mcast_take) begin
        mcast_parity <= !mcast_parity;
      end
      for (int unsigned tc = 0; tc < CLASSES; tc++) begin
        mcast_frees[tc] <= mcast_frees[tc]
            + JOB_COUNT_W'(mcast_take && mcast_job.free && mcast_job.tc == CLASS_W'(tc))
            - JOB_COUNT_W'(mcast_closed && mcast_closed_tc == CLASS_W'(tc));
        mcast_chain_count[tc] <= mcast_chain_count[tc]
            + JOB_COUNT_W'(mcast_take && mcast_chain && mcast_job.tc == CLASS_W'(tc))
            - JOB_COUNT_W'(pop && next_job.chained && pop_tc == CLASS_W'(tc));
      end
      if (mcast_take) begin
        mcast_turn <= 1'b0;
      end else if (accept && !in_pick) begin
        mcast_turn <= 1'b1;
      end
      if (accept) begin
        in_pick    <= !job.last;
        pick_queue <= job.queue;
      end
      if (inject_discard) begin
        discard_queued <= 1'b1;
      end else if (discard_done) begin
        discard_queued <= 1'b0;
      end
      if (!(discard_want || flush_list_valid) || inject) begin
        starve <= '0;
      end else if (!(&starve)) begin
        starve <= starve + 1'b1;
      end
    end
  end

  // Slot contents: a new job, the answer to its open, and enqueues seen after that answer
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < JOBS; slot++) begin
      if (enq_seen_valid && slots[slot].opened && slots[slot].index == enq_seen) begin
        slots[slot].moved <= 1'b1;
      end
    end
    for (int unsigned bank = 0; bank < PTR_BANKS; bank++) begin
      if (opened_valid[bank]) begin
        slots[opened[bank].tag].opened <= 1'b1;
        slots[opened[bank].tag].empty  <= opened[bank].empty;
        slots[opened[bank].tag].head   <= opened[bank].head;
        slots[opened[bank].tag].tail   <= opened[bank].tail;
      end
    end
    if (inject_discard) begin
      slots[slot_tail] <= '{
          queue_number: '0,
          index: DISCARD_INDEX,
          budget: '1,
          none: 1'b0,
          first: 1'b1,
          last: 1'b1,
          discard: 1'b1,
          flush: 1'b0,
          mcast: 1'b0,
          keep: 1'b0,
          kept_head: 1'b0,
          parity: 1'b0,
          opened: 1'b0,
          chained: 1'b0,
          empty: 1'b1,
          head: '0,
          tail: '0,
          moved: 1'b0
      };
    end else if (inject_list) begin
      slots[slot_tail] <= '{
          queue_number: QUEUE_W'(flush_list.tc),
          index: DISCARD_INDEX,
          budget: '1,
          none: 1'b0,
          first: 1'b1,
          last: 1'b1,
          discard: 1'b1,
          flush: 1'b1,
          mcast: 1'b0,
          keep: 1'b0,
          kept_head: 1'b0,
          parity: 1'b0,
          opened: 1'b1,
          chained: 1'b0,
          empty: 1'b0,
          head: '{buffer: flush_list.head, len: '0, dp: '0, cont: 1'b0},
          tail: flush_list.tail,
          moved: 1'b0
      };
    end else if (mcast_take) begin
      slots[slot_tail] <= '{
          queue_number: QUEUE_W'(MCAST_QUEUE_BASE) + QUEUE_W'(mcast_job.tc),
          index: mcast_index,
          budget: '1,
          none: 1'b0,
          first: 1'b1,
          last: 1'b1,
          discard: !mcast_job.send,
          flush: 1'b0,
          mcast: 1'b1,
          keep: !mcast_job.free,
          kept_head: !mcast_job.first,
          parity: mcast_parity,
          opened: !mcast_job.first,
          chained: mcast_chain,
          empty: 1'b0,
          head: '0,
          tail: '0,
          moved: 1'b0
      };
    end else if (accept) begin
      slots[slot_tail] <= '{
          queue_number: job.queue,
          index: accept_index,
          budget: BUDGET_W'(job.cells) * BUDGET_W'(PAYLOAD_MAX),
          none: accept_none,
          first: !in_pick,
          last: job.last,
          discard: 1'b0,
          flush: 1'b0,
          mcast: 1'b0,
          keep: 1'b0,
          kept_head: 1'b0,
          parity: 1'b0,
          opened: accept_none,
          chained: 1'b0,
          empty: 1'b1,
          head: '0,
          tail: '0,
          moved: 1'b0
      };
    end
  end

  // Assertions
`ifndef SYNTHESIS
  job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && !job_ready |=> job_valid && $stable(
      job
  ));
  mcast_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    mcast_job_valid && !mcast_job_ready |=> mcast_job_valid && $stable(
      mcast_job
  ));
  no_mcast_job_in_reset :
  assert property (@(posedge clk) !rst_n |-> !mcast_job_ready);
  no_job_in_reset :
  assert property (@(posedge clk) !rst_n |-> !job_ready);
  mcast_job_between_picks :
  assert property (@(posedge clk) disable iff (!rst_n) mcast_take |-> !in_pick && !accept);
  slots_never_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(slot_count) + 32'(accept || inject) <= JOBS);
  pop_has_a_job :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> next_valid);
  chain_follows_a_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    mcast_take && mcast_chain |-> !(mcast_closed && mcast_closed_tc == mcast_job.tc));
  close_has_a_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    mcast_closed |-> mcast_frees[mcast_closed_tc] != '0);
  continuation_follows_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && in_pick |-> job.queue == pick_queue);
`endif

endmodule
