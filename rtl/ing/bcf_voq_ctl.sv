// Per-VOQ occupancy, credit balance and status for the unicast VOQs. Enqueues, job reports,
// releases and grants are combined per VOQ and sent to one of eight bcf_voq_bank pipelines,
// chosen by a hash of the VOQ number. bcf_voq_walk steps all banks in lockstep for aging, status
// vectors and flushes, and bcf_voq_restart borrows its scan slots for peer restarts and for
// vectors to nodes that become reachable or known. bcf_voq_merge hands offers and messages on,
// none to unreachable nodes.
module bcf_voq_ctl
  import bcf_pkg::*;
  import bcf_voq_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter int unsigned QUEUE_DEPTH = 16,
    parameter type enq_t = bcf_enq_t,
    parameter type job_report_t = bcf_job_report_t,
    parameter type elig_t = bcf_elig_t,
    parameter type msg_t = bcf_msg_t,
    parameter type restart_t = bcf_restart_t,
    parameter type flush_t = bcf_voq_flush_t,
    parameter type tbl_req_t = bcf_tbl_req_t,
    parameter type tbl_rsp_t = bcf_tbl_rsp_t
) (
    input logic     clk,
    input logic     rst_n,
    input bcf_csr_t csr,

    input  logic     tbl_req_valid,
    input  tbl_req_t tbl_req,
    output logic     tbl_rsp_valid,
    output tbl_rsp_t tbl_rsp,

    output logic [IRQ_COUNT-1:0] irq_event,

    output logic             held_query_valid,
    output logic [VOQ_W-1:0] held_query,
    input  logic             held_answer_valid,
    input  logic [  BUF_W:0] held_answer,

    input logic enq_valid,
    input enq_t enq,

    input logic        job_report_valid,
    // The backlog bytes show when a queue is empty, so the last flag is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input job_report_t job_report,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic             release_valid,
    output logic             release_ready,
    input  logic [VOQ_W-1:0] release_voq,

    input  logic [MSG_LANES-1:0] grant_valid,
    output logic [MSG_LANES-1:0] grant_ready,
    input  msg_t [MSG_LANES-1:0] grant,

    input logic     restart_valid,
    input restart_t restart,

    output logic     restart_done_valid,
    output restart_t restart_done,

    input logic             link_down_event,
    input logic [NODES-1:0] reach_vec,
    input logic [NODES-1:0] peer_known,

    input  logic   flush_valid,
    output logic   flush_ready,
    input  flush_t flush,
    output logic   flush_done,

    output logic  elig_valid,
    input  logic  elig_ready,
    output elig_t elig,

    output logic [MSG_LANES-1:0] msg_out_valid,
    input  logic [MSG_LANES-1:0] msg_out_ready,
    output msg_t [MSG_LANES-1:0] msg_out
);

  localparam int unsigned ROWS = CFG.voqs / BANKS;
  localparam int unsigned ADDR_W = $clog2(ROWS);
  // Four vector steps in flight or queued keep a vector pass at one message per cycle
  localparam int unsigned VECTOR_GROUPS = 4;
  localparam int unsigned QUEUED_W = $clog2(VECTOR_GROUPS + 1);
  localparam int unsigned PIPE_DEPTH = 8;
  localparam int unsigned BANK_FIFO_DEPTH = 8;
  localparam int unsigned ELIG_COUNT_W = $clog2(BANK_FIFO_DEPTH + 1);

  // Counters in the ING table, from index 0x0200
  localparam logic [7:0] COUNTER_PAGE = 8'h02;

  typedef enum int unsigned {
    COUNT_GRANT_CELLS     = 0,
    COUNT_GRANT_DROPPED   = 1,
    COUNT_RETURN_CELLS    = 2,
    COUNT_CLEARED_CELLS   = 3,
    COUNT_STATUS_SENT     = 4,
    COUNT_VECTOR_SENT     = 5,
    COUNT_GRANT_UNKNOWN   = 6,
    COUNT_EVENT_DROPPED   = 7,
    COUNT_OVERDRAW        = 8,
    COUNT_UNDERFLOW       = 9,
    COUNT_STATUS_DEFERRED = 10,
    COUNT_ELIG_DEFERRED   = 11,
    COUNT_ELIG_SENT       = 12,
    COUNT_UNREACHED_MSG   = 13,
    COUNT_UNREACHED_CELLS = 14,
    COUNT_RESTARTED_MSG   = 15,
    COUNTERS              = 16
  } counter_e;

  function automatic logic in_table(logic [VOQ_W-1:0] voq);
    return 32'(voq) < CFG.voqs;
  endfunction

  // Bank status
  logic [BANKS-1:0] bank_ready;
  logic [BANKS-1:0] bank_accept;
  logic [BANKS-1:0] bank_grant_queued;
  logic [BANKS-1:0] bank_overflow;
  logic             init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= &bank_ready;
    end
  end

  // Coarse time for aging
  logic [STAMP_W+TICK_SHIFT-1:0] now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  // Flushed VOQs drop their grants until their next enqueue
  logic           [     ROWS-1:0][     CLASSES-1:0] flushed;

  // Bank outputs
  logic           [    BANKS-1:0][ELIG_COUNT_W-1:0] bank_elig_count;
  logic           [    BANKS-1:0]                   bank_elig_valid;
  logic           [    BANKS-1:0]                   bank_elig_ready;
  elig_t                                            bank_elig             [BANKS];
  logic           [    BANKS-1:0]                   bank_status_valid;
  logic           [    BANKS-1:0]                   bank_status_ready;
  msg_t                                             bank_status           [BANKS];
  logic           [    BANKS-1:0][  RESTARTS_W-1:0] bank_status_restarts;
  logic           [    BANKS-1:0]                   bank_return_valid;
  logic           [    BANKS-1:0]                   bank_return_ready;
  msg_t                                             bank_return           [BANKS];
  logic           [    BANKS-1:0][  RESTARTS_W-1:0] bank_return_restarts;
  logic           [    BANKS-1:0]                   bank_vector_valid;
  bcf_vec_entry_t                                   bank_vector           [BANKS];
  logic           [    BANKS-1:0][  RESTARTS_W-1:0] bank_vector_restarts;
  logic           [    NODES-1:0][  RESTARTS_W-1:0] peer_restarts;
  logic           [    BANKS-1:0]                   bank_status_deferred;
  logic           [    BANKS-1:0]                   bank_elig_deferred;
  logic           [    BANKS-1:0]                   bank_underflow;
  logic           [    BANKS-1:0]                   bank_overdraw;
  logic           [    BANKS-1:0][   BALANCE_W-1:0] bank_cleared;
  logic           [    NODES-1:0]                   grant_hold;

  // Intake decode
  logic                                             enq_unicast;
  logic           [    VOQ_W-1:0]                   enq_voq;
  logic                                             enq_take;
  logic                                             enq_dropped;
  logic                                             report_take;
  logic                                             report_dropped;
  logic                                             release_take;
  logic                                             release_dropped;
  logic                                             grant_accept;
  // Reserved bits of the grant are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  bcf_msg_grant_t [MSG_LANES-1:0]                   grant_body;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [MSG_LANES-1:0][       VOQ_W-1:0] grant_voq;
  logic           [MSG_LANES-1:0]                   grant_take;
  logic           [MSG_LANES-1:0]                   grant_known;
  logic           [MSG_LANES-1:0]                   grant_flushed;
  logic           [MSG_LANES-1:0]                   grant_apply;
  logic           [MSG_LANES-1:0]                   grant_unknown;
  logic           [MSG_LANES-1:0]                   grant_dropped_flushed;
  logic           [         31:0]                   grant_cells_sum;

  assign enq_unicast = !enq.queue[QUEUE_W-1];
  assign enq_voq = enq.queue[VOQ_W-1:0];
  assign enq_take = enq_valid && enq_unicast && in_table(enq_voq);
  assign enq_dropped = enq_valid && enq_unicast && !in_table(enq_voq);
  assign report_take = job_report_valid && in_table(job_report.voq);
  assign report_dropped = job_report_valid && !in_table(job_report.voq);

  // The picker's answer to a withdrawn offer takes the first slot that has no event this cycle
  logic [ITEM_SLOTS-1:0] slot_free;
  logic [ITEM_SLOTS-1:0] release_slot;

  assign slot_free = {~grant_valid, !job_report_valid, !enq_valid};
  assign release_slot = slot_free & ~(slot_free - 1'b1);
  assign release_ready = slot_free != '0;
  assign release_take = release_valid && release_ready && in_table(release_voq);
  assign release_dropped = release_valid && release_ready && !in_table(release_voq);

  // A grant in the cycle of a restart event belongs to the new incarnation. A grant toward a
  // peer whose restart runs waits in its own lane, and the other lane goes on.
  assign grant_accept = init_done && !restart_valid && &bank_accept;

  always_comb begin
    for (int l = 0; l < MSG_LANES; l++) begin
      grant_ready[l] = grant_accept && !grant_hold[grant[l].node];
    end
  end

  always_comb begin
    grant_cells_sum = '0;
    for (int l = 0; l < MSG_LANES; l++) begin
      grant_take[l] = grant_valid[l] && grant_ready[l];
      grant_body[l] = bcf_msg_grant_t'(grant[l].msg);
      grant_voq[l] = {grant[l].node, grant_body[l].port, grant_body[l].tc};
      grant_known[l] = !grant_body[l].vector && grant_body[l].kind == MSG_GRANT &&
          in_table(grant_voq[l]);
      grant_flushed[l] = flushed[grant_voq[l][VOQ_W-1:BANK_W]][grant_body[l].tc]
          || !csr.classes8 && grant_body[l].tc >= CLASS_W'(CLASSES / 2);
      grant_apply[l] = grant_take[l] && grant_known[l] && !grant_flushed[l];
      grant_unknown[l] = grant_take[l] && !grant_known[l];
      grant_dropped_flushed[l] = grant_take[l] && grant_known[l] && grant_flushed[l];
      if (grant_apply[l]) begin
        grant_cells_sum = grant_cells_sum + 32'(grant_body[l].cells_m1) + 1;
      end
    end
  end

  // Combine the events of one cycle per VOQ, each into the first slot that holds its VOQ
  localparam int unsigned SLOT_ENQ = 0;
  localparam int unsigned SLOT_REPORT = 1;
  localparam int unsigned SLOT_GRANT = 2;

  logic          [ITEM_SLOTS-1:0]             slot_valid;
  logic          [ITEM_SLOTS-1:0][ VOQ_W-1:0] slot_voq;
  bcf_voq_item_t [ITEM_SLOTS-1:0]             slot_item;
  logic          [ITEM_SLOTS-1:0]             slot_valid_q;
  logic          [ITEM_SLOTS-1:0][BANK_W-1:0] slot_bank_q;
  bcf_voq_item_t [ITEM_SLOTS-1:0]             slot_item_q;

  always_comb begin
    logic merged;
    slot_item = '0;
    slot_valid = {grant_apply, report_take, enq_take};
    slot_voq[SLOT_ENQ] = enq_voq;
    slot_voq[SLOT_REPORT] = job_report.voq;
    for (int l = 0; l < MSG_LANES; l++) begin
      slot_voq[SLOT_GRANT+l] = grant_voq[l];
      slot_item[SLOT_GRANT+l].grant = 1'b1;
      slot_item[SLOT_GRANT+l].granted = BALANCE_W'(grant_body[l].cells_m1) + 1'b1;
    end
    // The backlog counts each packet's segment header as well as its bytes
    slot_item[SLOT_ENQ].enq_bytes = BYTES_W'(enq.bytes) + BYTES_W'(SEG_HDR_BYTES);
    slot_item[SLOT_REPORT].report = 1'b1;
    slot_item[SLOT_REPORT].used = job_report.cells;
    slot_item[SLOT_REPORT].removed = BYTES_W'(job_report.bytes);
    for (int s = 0; s < ITEM_SLOTS; s++) begin
      if (release_take && release_slot[s]) begin
        slot_valid[s] = 1'b1;
        slot_voq[s] = release_voq;
        slot_item[s] = '0;
        slot_item[s].release_offer = 1'b1;
      end
      slot_item[s].row = slot_voq[s][VOQ_W-1:BANK_W];
    end

    for (int s = 1; s < ITEM_SLOTS; s++) begin
      merged = 1'b0;
      for (int t = 0; t < s; t++) begin
        if (!merged && slot_valid[t] && slot_valid[s] && slot_voq[t] == slot_voq[s]) begin
          slot_item[t] = merge_items(slot_item[t], slot_item[s]);
          slot_valid[s] = 1'b0;
          merged = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else begin
      slot_valid_q <= slot_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < ITEM_SLOTS; s++) begin
      slot_bank_q[s] <= bank_of(slot_voq[s]);
      slot_item_q[s] <= slot_item[s];
    end
  end

  // Grants toward the restarting peer still on their way to the banks
  logic [NODE_W-1:0] drain_node;
  logic              slot_grant_pending;

  always_comb begin
    slot_grant_pending = 1'b0;
    for (int s = 0; s < ITEM_SLOTS; s++) begin
      if (slot_valid_q[s] && slot_item_q[s].grant
          && slot_item_q[s].row[ROW_W-1-:NODE_W] == drain_node) begin
        slot_grant_pending = 1'b1;
      end
    end
  end

  // Scan slots and the peer sequencer
  logic                           scan_valid;
  bcf_voq_scan_t                  scan;
  logic                           step_request;
  bcf_voq_op_e                    step_kind;
  logic          [     ROW_W-1:0] step_row;
  logic          [RESTARTS_W-1:0] step_restarts;
  logic                           step_taken;
  logic                           flush_mark;
  logic          [   CLASSES-1:0] flush_classes;
  logic          [    ADDR_W-1:0] walk_row;
  logic          [     ROW_W-1:0] vector_row;
  logic                           vector_out;
  logic          [  QUEUED_W-1:0] vector_queued;
  logic          [           1:0] elig_out_count;

  bcf_voq_walk #(
      .CFG          (CFG),
      .VECTOR_GROUPS(VECTOR_GROUPS),
      .PIPE_DEPTH   (PIPE_DEPTH)
  ) u_walk (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr             (csr),
      .init_done       (init_done),
      .link_down_event (link_down_event),
      .reach_vec       (reach_vec),
      .step_request    (step_request),
      .step_kind       (step_kind),
      .step_row        (step_row),
      .step_restarts   (step_restarts),
      .step_taken      (step_taken),
      .flush_valid     (flush_valid),
      .flush_ready     (flush_ready),
      .flush_classes_in(flush.classes),
      .flush_done      (flush_done),
      .flush_mark      (flush_mark),
      .flush_classes   (flush_classes),
      .walk_row        (walk_row),
      .vector_queued   (vector_queued),
      .vector_out      (vector_out),
      .vector_row      (vector_row),
      .scan_valid      (scan_valid),
      .scan            (scan)
  );

  bcf_voq_restart #(
      .CFG       (CFG),
      .PIPE_DEPTH(PIPE_DEPTH),
      .FIFO_DEPTH(BANK_FIFO_DEPTH),
      .restart_t (restart_t)
  ) u_restart (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (init_done),
      .restart_valid      (restart_valid),
      .restart            (restart),
      .reach_vec          (reach_vec),
      .peer_known         (peer_known),
      .peer_grants_drained(!slot_grant_pending && !(|bank_grant_queued)),
      .step_request       (step_request),
      .step_kind          (step_kind),
      .step_row           (step_row),
      .step_taken         (step_taken),
      .bank_elig_count    (bank_elig_count),
      .bank_elig_valid    (bank_elig_valid),
      .bank_elig_ready    (bank_elig_ready),
      .elig_out_count     (elig_out_count),
      .elig_valid         (elig_valid),
      .elig_ready         (elig_ready),
      .grant_hold         (grant_hold),
      .peer_restarts      (peer_restarts),
      .step_restarts      (step_restarts),
      .restart_done_valid (restart_done_valid),
      .restart_done       (restart_done)
  );

  assign drain_node = step_row[ROW_W-1-:NODE_W];

  // Flushed flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed <= '0;
    end else begin
      if (enq_take) begin
        flushed[enq_voq[VOQ_W-1:BANK_W]][enq_voq[CLASS_W-1:0]] <= 1'b0;
      end
      if (flush_mark) begin
        flushed[walk_row] <= flushed[walk_row] | flush_classes;
      end
    end
  end

  // Table peeks
  logic                      peek_pending;
  logic                      peek_issued;
  logic         [BANK_W-1:0] peek_bank;
  logic         [ ROW_W-1:0] peek_row;
  logic         [ BANKS-1:0] bank_peek_taken;
  logic         [ BANKS-1:0] bank_peek_done;
  bcf_voq_row_t              bank_peek_data  [BANKS];
  bcf_status_e               bank_peek_status[BANKS];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [ITEM_SLOTS-1:0] item_valid;
    logic                  peek_valid;

    always_comb begin
      for (int s = 0; s < ITEM_SLOTS; s++) begin
        item_valid[s] = slot_valid_q[s] && slot_bank_q[s] == BANK_W'(b);
      end
    end

    assign peek_valid = peek_pending && !peek_issued && peek_bank == BANK_W'(b);

    bcf_voq_bank #(
        .CFG        (CFG),
        .BANK       (b),
        .QUEUE_DEPTH(QUEUE_DEPTH),
        .FIFO_DEPTH (BANK_FIFO_DEPTH),
        .elig_t     (elig_t),
        .msg_t      (msg_t)
    ) u_bank (
        .clk            (clk),
        .rst_n          (rst_n),
        .csr            (csr),
        .tick           (now[TICK_SHIFT+:STAMP_W]),
        .reach_vec      (reach_vec),
        .item_valid     (item_valid),
        .item           (slot_item_q),
        .accept_grant   (bank_accept[b]),
        .grant_node     (drain_node),
        .grant_queued   (bank_grant_queued[b]),
        .overflow       (bank_overflow[b]),
        .scan_valid     (scan_valid),
        .scan           (scan),
        .peek_valid     (peek_valid),
        .peek_row       (peek_row),
        .peek_taken     (bank_peek_taken[b]),
        .peek_done      (bank_peek_done[b]),
        .peek_data      (bank_peek_data[b]),
        .peek_status    (bank_peek_status[b]),
        .elig_valid     (bank_elig_valid[b]),
        .elig_ready     (bank_elig_ready[b]),
        .elig           (bank_elig[b]),
        .elig_count     (bank_elig_count[b]),
        .status_valid   (bank_status_valid[b]),
        .status_ready   (bank_status_ready[b]),
        .status_msg     (bank_status[b]),
        .status_restarts(bank_status_restarts[b]),
        .return_valid   (bank_return_valid[b]),
        .return_ready   (bank_return_ready[b]),
        .return_msg     (bank_return[b]),
        .return_restarts(bank_return_restarts[b]),
        .vector_valid   (bank_vector_valid[b]),
        .vector_entry   (bank_vector[b]),
        .vector_restarts(bank_vector_restarts[b]),
        .ready          (bank_ready[b]),
        .status_deferred(bank_status_deferred[b]),
        .elig_deferred  (bank_elig_deferred[b]),
        .underflow      (bank_underflow[b]),
        .overdraw       (bank_overdraw[b]),
        .cleared        (bank_cleared[b])
    );
  end

  // Messages toward nodes that became unreachable or restarted while queued
  logic [BANKS-1:0] status_discard;
  logic [BANKS-1:0] return_discard;
  logic             vector_discard;
  logic [      4:0] restarted;

  bcf_voq_merge #(
      .VECTOR_GROUPS(VECTOR_GROUPS),
      .elig_t       (elig_t),
      .msg_t        (msg_t)
  ) u_merge (
      .clk                 (clk),
      .rst_n               (rst_n),
      .reach_vec           (reach_vec),
      .peer_restarts       (peer_restarts),
      .restart_valid       (restart_valid),
      .restart_node        (restart.node),
      .bank_elig_valid     (bank_elig_valid),
      .bank_elig_ready     (bank_elig_ready),
      .bank_elig           (bank_elig),
      .bank_status_valid   (bank_status_valid),
      .bank_status_ready   (bank_status_ready),
      .bank_status         (bank_status),
      .bank_status_restarts(bank_status_restarts),
      .bank_return_valid   (bank_return_valid),
      .bank_return_ready   (bank_return_ready),
      .bank_return         (bank_return),
      .bank_return_restarts(bank_return_restarts),
      .vector_valid        (bank_vector_valid[0]),
      .vector_row          (vector_row),
      .vector_restarts     (bank_vector_restarts[0]),
      .bank_vector         (bank_vector),
      .vector_queued       (vector_queued),
      .elig_out_count      (elig_out_count),
      .vector_out          (vector_out),
      .status_discard      (status_discard),
      .return_discard      (return_discard),
      .vector_discard      (vector_discard),
      .restarted           (restarted),
      .elig_valid          (elig_valid),
      .elig_ready          (elig_ready),
      .elig                (elig),
      .msg_out_valid       (msg_out_valid),
      .msg_out_ready       (msg_out_ready),
      .msg_out             (msg_out)
  );

  // Counters
  logic            [ COUNTERS-1:0][31:0] counter;
  logic            [ COUNTERS-1:0][31:0] counter_add;
  // Only the kind and cells of an outgoing message are counted
  /* verilator lint_off UNUSEDSIGNAL */
  bcf_msg_return_t [MSG_LANES-1:0]       sent_return;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [MSG_LANES-1:0]       sent;
  logic            [         31:0]       cleared_sum;
  logic            [         31:0]       sent_return_cells;
  logic            [         31:0]       sent_status;
  logic            [         31:0]       sent_vector;

  always_comb begin
    sent_return_cells = '0;
    sent_status = '0;
    sent_vector = '0;
    for (int l = 0; l < MSG_LANES; l++) begin
      sent[l] = msg_out_valid[l] && msg_out_ready[l];
      sent_return[l] = bcf_msg_return_t'(msg_out[l].msg);
      if (sent[l] && !sent_return[l].vector && sent_return[l].kind == MSG_RETURN) begin
        sent_return_cells = sent_return_cells + 32'(sent_return[l].cells);
      end
      if (sent[l] && !sent_return[l].vector && sent_return[l].kind == MSG_STATUS) begin
        sent_status = sent_status + 1;
      end
      if (sent[l] && sent_return[l].vector) begin
        sent_vector = sent_vector + 1;
      end
    end
  end

  // Discarded returns are left to the egress write-off, and only their cells are counted
  logic [31:0] discarded_cells;
  /* verilator lint_off UNUSEDSIGNAL */
  bcf_msg_return_t discarded[BANKS];
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    discarded_cells = '0;
    for (int b = 0; b < BANKS; b++) begin
      discarded[b] = bcf_msg_return_t'(bank_return[b].msg);
      if (return_discard[b]) begin
        discarded_cells = discarded_cells + 32'(discarded[b].cells);
      end
    end
  end

  always_comb begin
    cleared_sum = '0;
    for (int b = 0; b < BANKS; b++) begin
      cleared_sum = cleared_sum + 32'(bank_cleared[b]);
    end
  end

  always_comb begin
    counter_add = '0;
    counter_add[COUNT_GRANT_CELLS] = grant_cells_sum;
    counter_add[COUNT_GRANT_DROPPED] = 32'($countones(grant_dropped_flushed));
    counter_add[COUNT_RETURN_CELLS] = sent_return_cells;
    counter_add[COUNT_CLEARED_CELLS] = cleared_sum;
    counter_add[COUNT_STATUS_SENT] = sent_status;
    counter_add[COUNT_VECTOR_SENT] = sent_vector;
    counter_add[COUNT_GRANT_UNKNOWN] = 32'($countones(grant_unknown));
    counter_add[COUNT_EVENT_DROPPED] = 32'(enq_dropped) + 32'(report_dropped)
        + 32'(release_dropped) + 32'($countones(bank_overflow));
    counter_add[COUNT_OVERDRAW] = 32'($countones(bank_overdraw));
    counter_add[COUNT_UNDERFLOW] = 32'($countones(bank_underflow));
    counter_add[COUNT_STATUS_DEFERRED] = 32'($countones(bank_status_deferred));
    counter_add[COUNT_ELIG_DEFERRED] = 32'($countones(bank_elig_deferred));
    counter_add[COUNT_ELIG_SENT] = 32'(elig_valid && elig_ready);
    counter_add[COUNT_UNREACHED_MSG] = 32'($countones(status_discard)) +
        32'($countones(return_discard)) + 32'(vector_discard);
    counter_add[COUNT_UNREACHED_CELLS] = discarded_cells;
    counter_add[COUNT_RESTARTED_MSG] = 32'(restarted);
  end

  // The increments are registered before the adders, so a counter lags its events by one cycle
  logic [COUNTERS-1:0][31:0] counter_add_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_add_q <= '0;
      counter       <= '0;
    end else begin
      counter_add_q <= counter_add;
      for (int c = 0; c < COUNTERS; c++) begin
        counter[c] <= counter[c] + counter_add_q[c];
      end
    end
  end

  // A grant dropped for a flushed VOQ raises IRQ_DROP from its registered count, one cycle after
  // the event, to keep the flushed-flag lookup off the path to the interrupt cause
  always_comb begin
    irq_event           = '0;
    irq_event[IRQ_DROP] = |grant_unknown || enq_dropped || report_dropped || release_dropped
        || |bank_overflow || counter_add_q[COUNT_GRANT_DROPPED] != '0;
  end

  // Table port: our counters in the ING table, and the VOQ_STATE rows read through a bank with
  // the buffers held added from bcf_ing_buf
  logic                     counter_hit;
  logic                     state_hit;
  logic                     state_unicast;
  logic         [VOQ_W-1:0] table_voq;
  logic         [      7:0] counter_index;
  // The activity stamp and the picker fields are not part of the table entry
  /* verilator lint_off UNUSEDSIGNAL */
  bcf_voq_row_t             peek_row_data;
  /* verilator lint_on UNUSEDSIGNAL */
  bcf_status_e              peek_row_status;
  logic         [     63:0] peek_word;

  assign counter_hit = tbl_req_valid && tbl_req.table_id == TABLE_ING_COUNTERS
      && tbl_req.index[15:8] == COUNTER_PAGE;
  assign counter_index = tbl_req.index[7:0];
  assign state_hit = tbl_req_valid && tbl_req.table_id == TABLE_VOQ_STATE;
  assign table_voq = tbl_req.index[VOQ_W-1:0];
  assign state_unicast = tbl_req.index[15:VOQ_W] == '0 && in_table(table_voq);

  always_comb begin
    peek_row_data   = '0;
    peek_row_status = STATUS_OFF;
    for (int b = 0; b < BANKS; b++) begin
      if (peek_bank == BANK_W'(b)) begin
        peek_row_data   = bank_peek_data[b];
        peek_row_status = bank_peek_status[b];
      end
    end
    peek_word = '0;
    peek_word[23:0] = 24'(peek_row_data.backlog);
    peek_word[33:24] = peek_row_data.balance > BALANCE_W'(1023) ? 10'd1023
        : 10'(peek_row_data.balance);
    peek_word[35:34] = peek_row_status;
    peek_word[45:36] = peek_row_data.received;
    peek_word[47] = flushed[peek_row][class_of(peek_bank, peek_row)];
  end

  // The buffers held come from bcf_ing_buf, whose answer can arrive before or after the bank's
  logic           peek_captured;
  logic [   63:0] peek_saved;
  logic           peek_now;
  logic           held_waiting;
  logic [BUF_W:0] held_buffers;
  logic [   63:0] state_word;

  assign peek_now = peek_pending && peek_issued && |bank_peek_done;

  always_comb begin
    state_word        = peek_now ? peek_word : peek_saved;
    state_word[46]    = held_buffers > (BUF_W + 1)'(csr.voq_cap);
    state_word[62:48] = held_buffers[BUF_W] ? '1 : held_buffers[BUF_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_query_valid <= 1'b0;
      held_query       <= '0;
    end else begin
      held_query_valid <= state_hit && !tbl_req.write && state_unicast;
      if (state_hit) begin
        held_query <= table_voq;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp_valid <= 1'b0;
      tbl_rsp       <= '0;
      peek_pending  <= 1'b0;
      peek_issued   <= 1'b0;
      peek_captured <= 1'b0;
      peek_saved    <= '0;
      held_waiting  <= 1'b0;
      held_buffers  <= '0;
      peek_bank     <= '0;
      peek_row      <= '0;
    end else begin
      tbl_rsp_valid <= 1'b0;
      if (counter_hit) begin
        tbl_rsp_valid <= 1'b1;
        tbl_rsp.error <= tbl_req.write || 32'(counter_index) >= COUNTERS;
        tbl_rsp.rdata <= 32'(counter_index) < COUNTERS ? 64'(counter[counter_index]) : '0;
      end
      if (state_hit) begin
        if (!tbl_req.write && state_unicast) begin
          held_waiting  <= 1'b1;
          peek_pending  <= 1'b1;
          peek_issued   <= 1'b0;
          peek_captured <= 1'b0;
          peek_bank     <= bank_of(table_voq);
          peek_row      <= table_voq[VOQ_W-1:BANK_W];
        end else begin
          // Multicast queues hold no state here and read as zero
          tbl_rsp_valid <= 1'b1;
          tbl_rsp.error <= tbl_req.write;
          tbl_rsp.rdata <= '0;
        end
      end
      if (peek_pending && |bank_peek_taken) begin
        peek_issued <= 1'b1;
      end
      if (peek_now) begin
        peek_captured <= 1'b1;
        peek_saved    <= peek_word;
      end
      if (held_answer_valid) begin
        held_waiting <= 1'b0;
        held_buffers <= held_answer;
      end
      if ((peek_now || peek_pending && peek_captured) && !held_waiting) begin
        peek_pending  <= 1'b0;
        tbl_rsp_valid <= 1'b1;
        tbl_rsp.error <= 1'b0;
        tbl_rsp.rdata <= state_word;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Lint takes disable iff for a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  elig_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    elig_valid && !elig_ready |=> elig_valid && $stable(
      elig
  ));
  for (genvar l = 0; l < MSG_LANES; l++) begin : g_lane_rules
    // A message toward a peer is withdrawn at the peer's restart notice
    msg_out_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      msg_out_valid[l] && !msg_out_ready[l] |=> msg_out_valid[l] && $stable(
        msg_out[l]
    ) || restart_valid && restart.node == $past(
        msg_out[l].node
    ));
    held_peer_not_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid[l] && grant_hold[grant[l].node] |-> !grant_ready[l]);
    // bcf_ctl_rx withdraws a held grant of a peer's older incarnation at the peer's restart notice
    grant_held :
    assume property (@(posedge clk) disable iff (!rst_n)
      grant_valid[l] && !grant_ready[l] |=> grant_valid[l] && $stable(
        grant[l]
    ) || restart_valid && restart.node == $past(
        grant[l].node
    ));
  end
  flush_held :
  assume property (@(posedge clk) disable iff (!rst_n)
    flush_valid && !flush_ready |=> flush_valid && $stable(
      flush
  ));
  release_held :
  assume property (@(posedge clk) disable iff (!rst_n)
    release_valid && !release_ready |=> release_valid && $stable(
      release_voq
  ));
  no_grant_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> grant_ready == '0);
  vectors_in_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_vector_valid == '0 || bank_vector_valid == '1);
  // Restart steps reach every bank, so the rows of one vector step carry one count
  vector_restarts_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_vector_valid[0] |-> bank_vector_restarts == {BANKS{bank_vector_restarts[0]}});
  no_event_lost :
  assert property (@(posedge clk) disable iff (!rst_n) bank_overflow == '0);
  held_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) held_answer_valid |-> held_waiting);
  one_peek_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_peek_done));
  peek_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_hit && !tbl_req.write && state_unicast |-> ##[1:16] tbl_rsp_valid);
  table_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    counter_hit || state_hit && !(!tbl_req.write && state_unicast) |=> tbl_rsp_valid);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
