// One bank of the VOQ state pipeline in bcf_voq_ctl.
// Events wait in a short queue where a new event for a VOQ that is already queued is
// added into its entry. Each cycle one op (a scan step, a table peek, the queue head or a
// retry) reads its row and writes it back five cycles later. Every stage that needs a field
// takes it from the youngest op of the same row still in flight, so ops on one row may issue
// back to back. A message or offer that finds its FIFO full leaves the row number in one of
// two retry queues, which hold each row at most once and are served between events.
module bcf_voq_bank
  import bcf_pkg::*;
  import bcf_voq_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter int unsigned BANK = 0,
    parameter int unsigned QUEUE_DEPTH = 12,
    parameter int unsigned FIFO_DEPTH = 8,
    parameter type elig_t = bcf_elig_t,
    parameter type msg_t = bcf_msg_t
) (
    input logic                   clk,
    input logic                   rst_n,
    input bcf_csr_t               csr,
    input logic     [STAMP_W-1:0] tick,
    input logic     [  NODES-1:0] reach_vec,

    input  logic          [ITEM_SLOTS-1:0] item_valid,
    input  bcf_voq_item_t [ITEM_SLOTS-1:0] item,
    output logic                           accept_grant,
    input  logic          [    NODE_W-1:0] grant_node,
    output logic                           grant_queued,
    output logic                           overflow,

    input logic          scan_valid,
    input bcf_voq_scan_t scan,

    input  logic                     peek_valid,
    input  logic         [ROW_W-1:0] peek_row,
    output logic                     peek_taken,
    output logic                     peek_done,
    output bcf_voq_row_t             peek_data,
    output bcf_status_e              peek_status,

    output logic                             elig_valid,
    input  logic                             elig_ready,
    output elig_t                            elig,
    output logic  [$clog2(FIFO_DEPTH+1)-1:0] elig_count,

    output logic                  status_valid,
    input  logic                  status_ready,
    output msg_t                  status_msg,
    output logic [RESTARTS_W-1:0] status_restarts,

    output logic                  return_valid,
    input  logic                  return_ready,
    output msg_t                  return_msg,
    output logic [RESTARTS_W-1:0] return_restarts,

    output logic                            vector_valid,
    output bcf_vec_entry_t                  vector_entry,
    output logic           [RESTARTS_W-1:0] vector_restarts,

    output logic ready,

    output logic status_deferred,
    output logic elig_deferred,
    output logic underflow,
    output logic overdraw,
    output logic [BALANCE_W-1:0] cleared
);

  localparam int unsigned ROWS = CFG.voqs / BANKS;
  localparam int unsigned ADDR_W = $clog2(ROWS);
  localparam int unsigned QCOUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned GRANT_ROOM = 2 * ITEM_SLOTS;
  localparam logic [BANK_W-1:0] BANK_ID = BANK_W'(BANK);

  typedef struct packed {
    bcf_voq_op_e           kind;
    logic                  vector;
    logic                  flush;
    logic [RESTARTS_W-1:0] restarts;
    bcf_voq_item_t         item;
  } op_t;

  // A message with the restart count of the row it was built from
  typedef struct packed {
    logic [RESTARTS_W-1:0] restarts;
    msg_t                  msg;
  } stamped_t;

  typedef struct packed {
    bcf_voq_op_e          kind;
    logic [ROW_W-1:0]     row;
    logic                 vector;
    logic                 report;
    logic                 release_offer;
    logic                 quiet;
    logic [BALANCE_W-1:0] granted;
    bcf_voq_row_t         state;
  } stage_t;

  typedef struct packed {
    logic [ROW_W-1:0] row;
    bcf_voq_row_t     state;
  } written_t;

  // Forwarding sources, youngest first
  typedef enum int unsigned {
    AHEAD_S3 = 0,
    AHEAD_S4 = 1,
    AHEAD_S5 = 2,
    AHEAD_W  = 3,
    AHEAD_W2 = 4,
    AHEAD_W3 = 5,
    AHEADS   = 6
  } ahead_e;

  typedef enum int unsigned {
    LATE_W  = 0,
    LATE_W2 = 1,
    LATE_W3 = 2,
    LATES   = 3
  } late_e;

  function automatic logic [CLASS_W-1:0] row_class(logic [ROW_W-1:0] row);
    return class_of(BANK_ID, row);
  endfunction

  // Init walk
  logic [ADDR_W:0] init_row;
  logic            init_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_row <= '0;
    end else if (init_active) begin
      init_row <= init_row + 1'b1;
    end
  end

  assign init_active = init_row != (ADDR_W + 1)'(ROWS);
  assign ready       = !init_active;

  // Event queue, one entry per row with later events added into it
  bcf_voq_item_t                                   head;
  logic          [   QCOUNT_W-1:0]                 count;
  logic                                            pop;
  bcf_voq_item_t                                   queue_entry [QUEUE_DEPTH];
  bcf_voq_item_t                                   queue_merged[QUEUE_DEPTH];
  bcf_voq_item_t                                   slot_item   [ITEM_SLOTS];
  logic          [ITEM_SLOTS-1:0][      ROW_W-1:0] slot_row;
  logic          [QUEUE_DEPTH-1:0][ITEM_SLOTS-1:0] queue_match;
  logic          [ITEM_SLOTS-1:0]                  queue_dropped;
  logic                                            double_report;

  always_comb begin
    for (int s = 0; s < ITEM_SLOTS; s++) begin
      slot_item[s] = item[s];
      slot_row[s]  = item[s].row;
    end
  end

  always_comb begin
    double_report = 1'b0;
    grant_queued  = 1'b0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      queue_merged[i] = queue_entry[i];
      for (int s = 0; s < ITEM_SLOTS; s++) begin
        if (queue_match[i][s]) begin
          queue_merged[i] = merge_items(queue_merged[i], item[s]);
          double_report   = double_report || queue_entry[i].report && item[s].report;
        end
      end
      // Grants toward the node whose restart waits for them to land
      if (i < 32'(count) && queue_entry[i].grant
          && queue_entry[i].row[ROW_W-1-:NODE_W] == grant_node) begin
        grant_queued = 1'b1;
      end
    end
  end

  bcf_event_queue #(
      .item_t(bcf_voq_item_t),
      .KEY_W (ROW_W),
      .SLOTS (ITEM_SLOTS),
      .DEPTH (QUEUE_DEPTH),
      .MARGIN(GRANT_ROOM)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .item_valid (item_valid),
      .item_key   (slot_row),
      .item_fence ('0),
      .item       (slot_item),
      .entry      (queue_entry),
      .merge_match(queue_match),
      .merged     (queue_merged),
      .pop        (pop),
      .head       (head),
      .count      (count),
      .room       (accept_grant),
      .dropped    (queue_dropped)
  );

  assign overflow = |queue_dropped;

  // Pipeline registers
  logic                             s1_valid;
  op_t                              s1_op;
  logic                             s2_valid;
  op_t                              s2_op;
  logic signed  [      BYTES_W+1:0] s2_backlog_delta;
  logic signed  [    BALANCE_W+1:0] s2_balance_delta;
  logic         [       AHEADS-1:0] s2_ahead;
  bcf_voq_row_t                     s2_row;
  logic                             s3_valid;
  stage_t                           s3;
  logic         [ESTIMATE_IN_W-1:0] s3_rounded;
  logic                             s4_valid;
  stage_t                           s4;
  logic         [   ESTIMATE_W-1:0] s4_estimate;
  logic                             s5_valid;
  stage_t                           s5;
  bcf_status_e                      s5_status;
  logic         [    BACKLOG_W-1:0] s5_uncovered;
  logic         [      CELLS_W-1:0] s5_allowance;
  logic         [        LATES-1:0] s5_late;
  logic                             w_valid;
  written_t                         w;
  logic                             w2_valid;
  written_t                         w2;
  bcf_voq_row_t                     w3_state;

  // Retry queues
  localparam int unsigned RETRY_COUNT_W = $clog2(ROWS + 1);
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned RETRY_FIRST_BELOW = 4;

  logic                     resend_in_valid;
  logic                     resend_ok;
  logic                     resend_take;
  logic [        ROW_W-1:0] resend_row;
  logic [RETRY_COUNT_W-1:0] resend_count;
  logic                     retry_in_valid;
  logic                     retry_ok;
  logic                     retry_take;
  logic [        ROW_W-1:0] retry_row;
  logic [        ROW_W-1:0] requeue_row;
  logic [              2:0] inflight;
  logic [ FIFO_COUNT_W-1:0] status_count;
  logic [ FIFO_COUNT_W-1:0] return_count;
  logic                     retry_first;

  assign inflight = 3'(s1_valid) + 3'(s2_valid) + 3'(s3_valid) + 3'(s4_valid) + 3'(s5_valid);
  assign retry_first = 32'(count) < RETRY_FIRST_BELOW;

  bcf_voq_retry #(
      .ROWS      (ROWS),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_retry (
      .clk            (clk),
      .rst_n          (rst_n),
      .ready          (ready),
      .inflight       (inflight),
      .status_count   (status_count),
      .elig_count     (elig_count),
      .return_count   (return_count),
      .row_in         (requeue_row),
      .resend_in_valid(resend_in_valid),
      .retry_in_valid (retry_in_valid),
      .resend_ok      (resend_ok),
      .resend_take    (resend_take),
      .resend_row     (resend_row),
      .resend_count   (resend_count),
      .retry_ok       (retry_ok),
      .retry_take     (retry_take),
      .retry_row      (retry_row)
  );

  // Issue
  op_t  issue_op;
  logic issue;

  always_comb begin
    issue_op    = '0;
    issue       = 1'b0;
    pop         = 1'b0;
    peek_taken  = 1'b0;
    resend_take = 1'b0;
    retry_take  = 1'b0;
    if (scan_valid) begin
      issue             = 1'b1;
      issue_op.kind     = scan.kind;
      issue_op.vector   = scan.vector;
      issue_op.flush    = scan.flush[row_class(scan.row)];
      issue_op.restarts = scan.restarts;
      issue_op.item.row = scan.row;
    end else if (ready && peek_valid) begin
      issue             = 1'b1;
      peek_taken        = 1'b1;
      issue_op.kind     = OP_PEEK;
      issue_op.item.row = peek_row;
    end else if (resend_ok && (retry_first || count == '0)) begin
      issue             = 1'b1;
      resend_take       = 1'b1;
      issue_op.kind     = OP_RESEND;
      issue_op.item.row = resend_row;
    end else if (retry_ok && (retry_first || count == '0)) begin
      issue             = 1'b1;
      retry_take        = 1'b1;
      issue_op.kind     = OP_RETRY;
      issue_op.item.row = retry_row;
    end else if (ready && count != '0) begin
      issue         = 1'b1;
      pop           = 1'b1;
      issue_op.kind = OP_EVENT;
      issue_op.item = head;
    end
  end

  // State RAM
  logic                      ram_we;
  logic         [ADDR_W-1:0] ram_waddr;
  bcf_voq_row_t              ram_wdata;
  bcf_voq_row_t              ram_rdata;

  bcf_ram_1r1w #(
      .WIDTH($bits(bcf_voq_row_t)),
      .DEPTH(ROWS)
  ) u_ram (
      .clk  (clk),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re   (issue),
      .raddr(issue_op.item.row[ADDR_W-1:0]),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
      s5_valid <= 1'b0;
      w_valid  <= 1'b0;
      w2_valid <= 1'b0;
    end else begin
      s1_valid <= issue;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
      s5_valid <= s4_valid;
      w_valid  <= s5_valid;
      w2_valid <= w_valid;
    end
  end

  // S1: deltas and forwarding matches
  always_ff @(posedge clk) begin
    s1_op <= issue_op;
    s2_op <= s1_op;
    s2_row <= ram_rdata;
    s2_backlog_delta <= $signed(
        {2'b00, s1_op.item.enq_bytes}
    ) - $signed(
        {2'b00, s1_op.item.removed}
    );
    s2_balance_delta <= $signed(
        {2'b00, s1_op.item.granted}
    ) - $signed(
        (BALANCE_W + 2)'(s1_op.item.used)
    );
    s2_ahead[AHEAD_S3] <= s2_valid && s2_op.item.row == s1_op.item.row;
    s2_ahead[AHEAD_S4] <= s3_valid && s3.row == s1_op.item.row;
    s2_ahead[AHEAD_S5] <= s4_valid && s4.row == s1_op.item.row;
    s2_ahead[AHEAD_W] <= s5_valid && s5.row == s1_op.item.row;
    s2_ahead[AHEAD_W2] <= w_valid && w.row == s1_op.item.row;
    s2_ahead[AHEAD_W3] <= w2_valid && w2.row == s1_op.item.row;
  end

  // S2: update the row
  bcf_voq_row_t                        final_row;
  bcf_voq_row_t                        current;
  bcf_voq_row_t                        updated;
  logic                                quiet;
  logic                                is_event;
  logic                                returnable;
  logic signed     [      BYTES_W+1:0] backlog_sum;
  // Bits below one 16-byte step of the estimate are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed     [      BYTES_W+1:0] rounded_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed     [    BALANCE_W+1:0] balance_sum;
  logic            [      STAMP_W-1:0] age;
  logic            [      STAMP_W-1:0] age_limit;
  logic                                aged;
  logic                                return_due;
  logic                                return_fire;
  logic                                repeat_fire;
  logic                                return_push;
  logic                                return_in_ready;
  logic            [     RETURN_W-1:0] return_cells;
  logic            [ESTIMATE_IN_W-1:0] rounded;
  msg_t                                return_in;
  bcf_msg_return_t                     return_body;
  logic            [       NODE_W-1:0] s2_node;

  assign s2_node   = s2_op.item.row[ROW_W-1-:NODE_W];

  assign age_limit = csr.age_limit[TICK_SHIFT+:STAMP_W];

  always_comb begin
    final_row = s2_row;
    if (s2_ahead[AHEAD_W3]) final_row = w3_state;
    if (s2_ahead[AHEAD_W2]) final_row = w2.state;
    if (s2_ahead[AHEAD_W]) final_row = w.state;
    current = final_row;
    if (s2_ahead[AHEAD_S5]) current = s5.state;
    if (s2_ahead[AHEAD_S4]) current = s4.state;
    if (s2_ahead[AHEAD_S3]) current = s3.state;
    quiet = !(s2_ahead[AHEAD_S3] || s2_ahead[AHEAD_S4] || s2_ahead[AHEAD_S5]);

    is_event = s2_op.kind == OP_EVENT;
    returnable = (s2_op.kind == OP_WALK || s2_op.kind == OP_RETRY || s2_op.kind == OP_RESEND)
        && reach_vec[s2_node];
    backlog_sum = $signed({2'b00, current.backlog}) + (is_event ? s2_backlog_delta : '0);
    rounded_sum = backlog_sum + (BYTES_W + 2)'(CELL_ROUNDING);
    balance_sum = $signed({2'b00, current.balance}) + (is_event ? s2_balance_delta : '0);
    age = tick - current.stamp;
    aged = age_limit != '0 && age >= age_limit;

    updated = current;
    updated.reported = final_row.reported;
    updated.reported_backlog = final_row.reported_backlog;
    updated.off_omitted = final_row.off_omitted;
    updated.offer = final_row.offer;
    updated.fence = final_row.fence;
    updated.settle = final_row.settle;
    updated.resend_queued = final_row.resend_queued;
    updated.retry_queued = final_row.retry_queued;
    underflow = 1'b0;
    overdraw = 1'b0;
    rounded = '0;

    // Backlog and its rounded form for the estimate
    if (s2_op.flush) begin
      updated.backlog = '0;
    end else if (backlog_sum < 0) begin
      updated.backlog = '0;
      underflow       = s2_valid;
    end else begin
      updated.backlog = BYTES_W'(backlog_sum);
      rounded = rounded_sum[BYTES_W+1:ESTIMATE_IN_W+4] != '0 ? '1 : rounded_sum[ESTIMATE_IN_W+3:4];
    end

    // Credit
    if (balance_sum < 0) begin
      updated.balance = '0;
      overdraw        = s2_valid;
    end else begin
      updated.balance = BALANCE_W'(balance_sum);
    end
    if (is_event && s2_op.item.grant) begin
      updated.received = current.received + GCOUNT_W'(s2_op.item.granted);
    end
    if (is_event && (s2_op.item.grant || s2_op.item.report)) begin
      updated.stamp   = tick;
      updated.expired = 1'b0;
    end

    // Peer restart
    cleared = '0;
    if (s2_op.kind == OP_RESTART) begin
      cleared             = s2_valid ? current.balance : '0;
      updated.balance     = '0;
      updated.received    = '0;
      updated.total       = '0;
      updated.repeat_owed = 1'b0;
      updated.repeat_due  = 1'b0;
      updated.expired     = 1'b0;
      updated.stamp       = tick;
      updated.restarts    = s2_op.restarts;
    end

    // Aging
    if (s2_op.kind == OP_WALK && !current.expired && current.balance != '0
        && updated.backlog != '0 && aged) begin
      updated.expired = 1'b1;
    end

    // Returns need the offer and fence to be final, so only a quiet row returns
    return_due = returnable && quiet && final_row.offer == '0 && final_row.fence == '0
        && current.balance != '0 && (updated.backlog == '0 || current.expired);
    return_fire = s2_valid && return_due;
    return_cells = current.balance > BALANCE_W'(RETURN_MAX) ? RETURN_W'(RETURN_MAX)
        : RETURN_W'(current.balance);
    if (return_fire && return_in_ready) begin
      updated.balance     = current.balance - BALANCE_W'(return_cells);
      updated.total       = current.total + RETURN_TOTAL_W'(return_cells);
      updated.repeat_owed = 1'b1;
      updated.repeat_due  = 1'b0;
    end

    // A vector toward the node repeats the latest return since the last vector, unless the op
    // returns credit itself. A repeat that finds the FIFO full goes out through a retry.
    repeat_fire = s2_valid && !return_due && reach_vec[s2_node] && (s2_op.vector
        && s2_op.kind != OP_RESTART && current.repeat_owed || s2_op.kind == OP_RETRY
        && current.repeat_due);
    if (repeat_fire) begin
      updated.repeat_owed = !return_in_ready;
      updated.repeat_due  = !return_in_ready;
    end
    return_push = return_fire || repeat_fire;
    if (updated.balance == '0) begin
      updated.expired = 1'b0;
    end
  end

  always_comb begin
    return_body       = '0;
    return_body.kind  = MSG_RETURN;
    return_body.port  = s2_op.item.row[PORT_W-1:0];
    return_body.tc    = row_class(s2_op.item.row);
    return_body.cells = repeat_fire ? '0 : return_cells;
    return_body.total = repeat_fire ? current.total : current.total + RETURN_TOTAL_W'(return_cells);
    return_in         = '0;
    return_in.node    = s2_op.item.row[ROW_W-1-:NODE_W];
    return_in.msg     = return_body;
  end

  stamped_t return_stamped;

  bcf_fifo #(
      .data_t(stamped_t),
      .DEPTH (FIFO_DEPTH)
  ) u_return (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (return_push),
      .in_ready   (return_in_ready),
      .in         ({current.restarts, return_in}),
      .out_valid  (return_valid),
      .out_ready  (return_ready),
      .out        (return_stamped),
      .count      (return_count),
      .almost_full()
  );

  assign return_msg      = return_stamped.msg;
  assign return_restarts = return_stamped.restarts;

  always_ff @(posedge clk) begin
    s3.kind    <= s2_op.kind;
    s3.row     <= s2_op.item.row;
    s3.vector  <= s2_op.vector;
    s3.report  <= s2_op.kind == OP_EVENT && s2_op.item.report;
    s3.release_offer <= s2_op.kind == OP_EVENT && s2_op.item.release_offer;
    s3.quiet   <= quiet;
    s3.granted <= is_event && s2_op.item.grant ? s2_op.item.granted : '0;
    s3.state   <= updated;
    s3_rounded <= rounded;
  end

  // S3: backlog in cells
  logic [2*ESTIMATE_IN_W-1:0] product;

  assign product = s3_rounded * RECIPROCAL_15;

  always_ff @(posedge clk) begin
    s4          <= s3;
    s4_estimate <= ESTIMATE_W'(product >> RECIPROCAL_SHIFT);
  end

  // S4: status and allowance
  logic signed [ESTIMATE_W+1:0] uncovered;
  bcf_status_e                  status;
  logic        [ BACKLOG_W-1:0] uncovered_sat;
  logic        [   CELLS_W-1:0] allowance;
  logic        [ESTIMATE_W-1:0] smaller;

  always_comb begin
    uncovered = $signed({2'b00, s4_estimate}) - $signed((ESTIMATE_W + 2)'(s4.state.balance));
    if (uncovered <= 0) begin
      status        = STATUS_OFF;
      uncovered_sat = '0;
    end else begin
      status = uncovered < $signed((ESTIMATE_W + 2)'(csr.slow_threshold)) ? STATUS_SLOW :
          STATUS_NORMAL;
      uncovered_sat = uncovered > (ESTIMATE_W + 2)'(UNCOVERED_MAX) ? BACKLOG_W'(UNCOVERED_MAX)
          : BACKLOG_W'(uncovered);
    end
    smaller = s4_estimate < ESTIMATE_W'(s4.state.balance) ? s4_estimate
        : ESTIMATE_W'(s4.state.balance);
    if (s4.state.expired) begin
      allowance = '0;
    end else begin
      allowance = smaller > ESTIMATE_W'(ALLOWANCE_MAX) ? CELLS_W'(ALLOWANCE_MAX)
          : CELLS_W'(smaller);
    end
  end

  always_ff @(posedge clk) begin
    s5               <= s4;
    s5_status        <= status;
    s5_uncovered     <= uncovered_sat;
    s5_allowance     <= allowance;
    s5_late[LATE_W]  <= s5_valid && s5.row == s4.row;
    s5_late[LATE_W2] <= w_valid && w.row == s4.row;
    s5_late[LATE_W3] <= w2_valid && w2.row == s4.row;
  end

  // S5: messages, offer and fence
  bcf_voq_row_t                    resolved;
  bcf_voq_row_t                    written;
  logic                            is_peek;
  bcf_status_e                     status_base;
  logic            [BACKLOG_W-1:0] backlog_base;
  logic                            want_status;
  logic            [BACKLOG_W-1:0] countdown;
  logic                            covered;
  logic                            omit_off;
  logic                            covering;
  bcf_status_e                     status_seen;
  logic                            off_owed;
  logic                            status_fire;
  logic                            status_in_ready;
  logic                            settle_base;
  logic                            restart_fence;
  logic            [  CELLS_W-1:0] offer_base;
  logic            [  FENCE_W-1:0] fence_base;
  logic            [  FENCE_W-1:0] fence_next;
  logic            [  CELLS_W-1:0] allowance_final;
  logic                            want_elig;
  logic                            elig_fire;
  logic                            return_owed;
  logic                            resend_want;
  logic                            retry_want;
  logic            [   NODE_W-1:0] s5_node;
  logic                            elig_in_ready;
  msg_t                            status_in;
  bcf_msg_status_t                 status_body;
  elig_t                           elig_in;

  always_comb begin
    resolved = s5.state;
    if (s5_late[LATE_W3]) begin
      resolved.reported = w3_state.reported;
      resolved.offer    = w3_state.offer;
      resolved.fence    = w3_state.fence;
      resolved.settle   = w3_state.settle;
      resolved.resend_queued = w3_state.resend_queued;
      resolved.retry_queued = w3_state.retry_queued;
      resolved.reported_backlog = w3_state.reported_backlog;
      resolved.off_omitted = w3_state.off_omitted;
    end
    if (s5_late[LATE_W2]) begin
      resolved.reported = w2.state.reported;
      resolved.offer    = w2.state.offer;
      resolved.fence    = w2.state.fence;
      resolved.settle   = w2.state.settle;
      resolved.resend_queued = w2.state.resend_queued;
      resolved.retry_queued = w2.state.retry_queued;
      resolved.reported_backlog = w2.state.reported_backlog;
      resolved.off_omitted = w2.state.off_omitted;
    end
    if (s5_late[LATE_W]) begin
      resolved.reported = w.state.reported;
      resolved.offer    = w.state.offer;
      resolved.fence    = w.state.fence;
      resolved.settle   = w.state.settle;
      resolved.resend_queued = w.state.resend_queued;
      resolved.retry_queued = w.state.retry_queued;
      resolved.reported_backlog = w.state.reported_backlog;
      resolved.off_omitted = w.state.off_omitted;
    end

    is_peek = s5.kind == OP_PEEK;
    s5_node = s5.row[ROW_W-1-:NODE_W];
    // A restarted peer knows nothing of us, and a slow VOQ also reports each new backlog. A grant
    // that finds the VOQ off after its off message was left out means the egress still takes the
    // flow as slow, so the off message goes out after all.
    off_owed = s5.kind != OP_RESTART && resolved.off_omitted && s5.granted != '0;
    status_base = s5.kind == OP_RESTART ? STATUS_OFF : off_owed ? STATUS_SLOW : resolved.reported;
    backlog_base = s5.kind == OP_RESTART ? '0 : resolved.reported_backlog;

    // A normal VOQ counts its grants down from the backlog it last reported and reports again once
    // they cover it, because the egress grants no further than that backlog
    if (status_base != STATUS_NORMAL) begin
      countdown = backlog_base;
    end else if (s5.granted >= BALANCE_W'(backlog_base)) begin
      countdown = '0;
    end else begin
      countdown = backlog_base - BACKLOG_W'(s5.granted);
    end
    covered = status_base == STATUS_NORMAL && s5_status == STATUS_NORMAL && countdown == '0;

    // The egress turns a slow flow off by itself once a grant equals the backlog it holds, so such
    // a grant stands for an off report. A VOQ that the grant turns off leaves out its off message,
    // and one that stays on reports again.
    covering = status_base == STATUS_SLOW && s5.granted != '0
        && s5.granted == BALANCE_W'(backlog_base);
    status_seen = covering ? STATUS_OFF : status_base;
    omit_off = s5_valid && !is_peek && !s5.vector && reach_vec[s5_node] && covering
        && s5_status == STATUS_OFF;

    // Nothing is sent toward a node that is not reachable. The vector sent when its reach bit rises
    // brings it up to date.
    want_status = s5_valid && !is_peek && !s5.vector && reach_vec[s5_node]
        && (s5_status != status_seen || s5_status == STATUS_SLOW && s5_uncovered != backlog_base
        || covered);
    // While statuses wait for a resend, new ones queue behind them, so every status of the bank
    // leaves in order and a resend cannot be starved of FIFO room
    status_fire = want_status && status_in_ready && (resend_count == '0 || s5.kind == OP_RESEND);

    // Every job report owes the picker exactly one settle event, which stays owed in the
    // row until the elig FIFO takes it. Until then the picker holds nothing it could use,
    // so the settle waits for the next offer and a one-packet job costs a single event.
    // The picker forgets its allowances toward a restarted peer by itself, so a restart
    // takes the offer back without an event, and fences the row in case a job still runs
    settle_base = s5.report || resolved.settle;
    restart_fence = s5.kind == OP_RESTART && resolved.offer != '0;
    offer_base = s5.report || s5.kind == OP_RESTART ? '0 : resolved.offer;

    // A withdrawn offer may still be held by a pick that cannot send, so only the picker's
    // answer lifts its fence. Timing it out would return credit that the pick later spends.
    fence_base = s5.report || s5.release_offer ? '0 : resolved.fence;
    fence_next = s5.kind == OP_WALK && s5.quiet && fence_base != '0 && fence_base != FENCE_ANSWER
        ? fence_base - 1'b1 : fence_base;
    allowance_final = fence_next != '0 ? '0 : s5_allowance;
    // A larger allowance waits for the next settle, to keep the single elig port free
    want_elig = s5_valid && !is_peek && (settle_base ? allowance_final != '0
        : (offer_base == '0) != (allowance_final == '0));
    elig_fire = want_elig && elig_in_ready;

    // Taking an offer back fences the row, because a job may already run on it
    written = resolved;
    written.reported = s5.vector || status_fire || omit_off ? s5_status : status_seen;
    written.off_omitted = omit_off || resolved.off_omitted && !off_owed && !s5.vector
        && !status_fire && s5.kind != OP_RESTART;
    // The egress takes a vector's normal entry as a backlog of SLOW_THRESHOLD and a slow one as 1
    if (s5.vector) begin
      written.reported_backlog = s5_status == STATUS_NORMAL ? csr.slow_threshold
          : s5_status == STATUS_SLOW ? BACKLOG_W'(1) : '0;
    end else begin
      written.reported_backlog = status_fire || omit_off ? s5_uncovered : countdown;
    end
    written.offer = elig_fire ? allowance_final : offer_base;
    written.settle = settle_base && !elig_fire;
    if (elig_fire && allowance_final == '0 && offer_base != '0) begin
      written.fence = FENCE_ANSWER;
    end else if (restart_fence) begin
      written.fence = FENCE_VISITS;
    end else begin
      written.fence = fence_next;
    end

    // A balance left with no backlog, or expired and no longer offered, goes back through a
    // retry. An op taken from a queue owns that entry, so it may queue its row again.
    return_owed = ((s5.state.backlog == '0 || s5.state.expired) && s5.state.balance != '0
        && written.offer == '0 && written.fence == '0 || s5.state.repeat_due) && reach_vec[s5_node];
    resend_want = want_status && !status_fire;
    retry_want = s5_valid && !is_peek && (want_elig && !elig_in_ready || return_owed);
    resend_in_valid = resend_want && (!resolved.resend_queued || s5.kind == OP_RESEND);
    retry_in_valid = retry_want && (!resolved.retry_queued || s5.kind == OP_RETRY);
    written.resend_queued = resend_in_valid || resolved.resend_queued && s5.kind != OP_RESEND;
    written.retry_queued = retry_in_valid || resolved.retry_queued && s5.kind != OP_RETRY;
  end

  always_comb begin
    status_body          = '0;
    status_body.kind     = MSG_STATUS;
    status_body.port     = s5.row[PORT_W-1:0];
    status_body.tc       = row_class(s5.row);
    status_body.status   = s5_status;
    status_body.received = s5.state.received;
    status_body.backlog  = s5_uncovered;
    status_in            = '0;
    status_in.node       = s5.row[ROW_W-1-:NODE_W];
    status_in.msg        = status_body;
    elig_in              = '0;
    elig_in.voq          = {s5.row, row_class(s5.row)};
    elig_in.allowance    = allowance_final;
    elig_in.settle       = settle_base;
  end

  stamped_t status_stamped;

  bcf_fifo #(
      .data_t(stamped_t),
      .DEPTH (FIFO_DEPTH)
  ) u_status (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (status_fire),
      .in_ready   (status_in_ready),
      .in         ({s5.state.restarts, status_in}),
      .out_valid  (status_valid),
      .out_ready  (status_ready),
      .out        (status_stamped),
      .count      (status_count),
      .almost_full()
  );

  assign status_msg      = status_stamped.msg;
  assign status_restarts = status_stamped.restarts;

  bcf_fifo #(
      .data_t(elig_t),
      .DEPTH (FIFO_DEPTH)
  ) u_elig (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (elig_fire),
      .in_ready   (elig_in_ready),
      .in         (elig_in),
      .out_valid  (elig_valid),
      .out_ready  (elig_ready),
      .out        (elig),
      .count      (elig_count),
      .almost_full()
  );

  assign status_deferred = resend_want;
  assign elig_deferred = want_elig && !elig_in_ready;

  assign requeue_row = s5.row;

  assign vector_valid    = s5_valid && s5.vector;
  assign vector_restarts = s5.state.restarts;
  // With four classes, the upper four report off
  always_comb begin
    vector_entry.status   = s5_status;
    vector_entry.received = s5.state.received;
    if (!csr.classes8 && row_class(s5.row) >= CLASS_W'(CLASSES / 2)) begin
      vector_entry.status = STATUS_OFF;
    end
  end

  assign peek_done   = s5_valid && is_peek;
  assign peek_data   = written;
  assign peek_status = s5_status;

  // Write back
  always_ff @(posedge clk) begin
    w.row    <= s5.row;
    w.state  <= written;
    w2       <= w;
    w3_state <= w2.state;
  end

  always_comb begin
    ram_we    = init_active || w_valid;
    ram_waddr = init_active ? init_row[ADDR_W-1:0] : w.row[ADDR_W-1:0];
    ram_wdata = init_active ? '0 : w.state;
  end

  // Assertions
`ifndef SYNTHESIS
  // Lint takes disable iff for a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  // One job per VOQ at a time, so two reports never wait in one entry
  one_report_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !double_report);
  no_write_during_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_active |-> !w_valid);
  no_issue_during_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_active |-> !issue);
  row_in_table :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> 32'(issue_op.item.row) < ROWS);
  // A resend was issued with room reserved, so its status is never turned away
  resend_status_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    s5_valid && s5.kind == OP_RESEND && want_status |-> status_in_ready);
  no_message_to_unreachable_node :
  assert property (@(posedge clk) disable iff (!rst_n) status_fire |-> reach_vec[s5_node]);
  backlog_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |-> backlog_sum < $signed(
      (BYTES_W + 2)'(1) <<< BYTES_W
  ));
  balance_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |-> balance_sum < $signed(
      (BALANCE_W + 2)'(1) <<< BALANCE_W
  ));
  // An offer only grows until a job report settles it, so it never exceeds the allowance
  offer_covered :
  assert property (@(posedge clk) disable iff (!rst_n)
    s5_valid && !is_peek && offer_base != '0 && allowance_final != '0
        |-> allowance_final >= offer_base);
  // A release answers exactly one withdrawal, and a report cannot overtake it
  release_answers_withdrawal :
  assert property (@(posedge clk) disable iff (!rst_n)
    s5_valid && s5.release_offer |-> resolved.fence == FENCE_ANSWER);
  fenced_row_offers_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    s5_valid && written.fence != '0 |-> written.offer == '0);
  no_return_with_offer :
  assert property (@(posedge clk) disable iff (!rst_n)
    return_fire |-> final_row.offer == '0 && quiet);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
