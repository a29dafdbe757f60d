// One bank of the flow credit state in bcf_egr_credit.
// Events wait in a short queue where a new event for a flow that is already queued is added into
// its entry. Each cycle one op (a scheduler pick, a table peek, a scan step or the queue head) reads
// its row, passes three compute stages and writes the row back in the fifth cycle. A row may not
// issue while an op on it sits in the first two compute stages, and later reads take the row from
// the write stage or from the write of the cycle before.
module bcf_egr_credit_bank
  import bcf_pkg::*;
  import bcf_egr_credit_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter int unsigned BANK = 0,
    parameter int unsigned QUEUE_DEPTH = 32,
    parameter int unsigned QUEUE_MARGIN = 2 * SLOTS,
    parameter int unsigned SCAN_GAP = 64,
    localparam int unsigned ROWS = CFG.flows / BANKS,
    localparam int unsigned ADDR_W = $clog2(ROWS)
) (
    input logic     clk,
    input logic     rst_n,
    input bcf_csr_t csr,

    input logic [ GRANT_STAMP_W-1:0] grant_time,
    input logic [ACTIVE_STAMP_W-1:0] active_time,
    input logic [       EPOCH_W-1:0] epoch,
    input logic [ GRANT_STAMP_W-1:0] timeout_units,
    input logic [ACTIVE_STAMP_W-1:0] writeoff_units,
    input logic [       GRANT_W-1:0] credit_cells,

    input  logic             [  SLOTS-1:0] item_valid,
    input  bcf_credit_item_t [  SLOTS-1:0] item,
    output logic                           room,
    output logic                           overflow,
    output logic             [STALE_W-1:0] stale,

    input logic             pick_valid,
    input bcf_credit_pick_t pick,

    input  logic                       peek_valid,
    input  logic          [ADDR_W-1:0] peek_row,
    output logic                       peek_taken,
    output logic                       peek_done,
    output bcf_flow_row_t              peek_data,

    output logic [1:0]            busy_valid,
    output logic [1:0][ROW_W-1:0] busy_row,

    output logic                           mirror_valid,
    output logic               [ROW_W-1:0] mirror_row,
    output bcf_credit_mirror_t             mirror,

    output logic               result_valid,
    output bcf_credit_result_t result,

    output logic ready
);

  localparam int unsigned GAP_W = $clog2(SCAN_GAP);
  localparam logic [BANK_W-1:0] BANK_ID = BANK_W'(BANK);
  localparam logic [NEED_W-1:0] NEED_OPEN = NEED_W'(OPEN_NEED);

  typedef enum logic [1:0] {
    OP_ITEM  = 2'd0,
    OP_GRANT = 2'd1,
    OP_SCAN  = 2'd2,
    OP_PEEK  = 2'd3
  } op_kind_e;

  typedef struct packed {
    op_kind_e         kind;
    logic [ROW_W-1:0] row;
    bcf_credit_item_t item;
    bcf_credit_pick_t pick;
  } op_t;

  typedef struct packed {
    op_t                   op;
    bcf_flow_row_t         state;
    logic [MERGE_W-1:0]    consumed;
    logic [MERGE_W-1:0]    late;
    logic [RETURNED_W-1:0] returned;
    logic [RETURNED_W-1:0] excess;
    logic                  stale;
    logic [WRITTEN_W-1:0]  written;
    logic                  lost;
    logic                  resync;
    logic                  backstop;
    logic                  restarted;
    logic [CLAIM_W-1:0]    claim;
    logic                  requesting;
  } stage_t;

  typedef struct packed {
    op_kind_e           kind;
    logic [ROW_W-1:0]   row;
    bcf_flow_row_t      state;
    bcf_credit_result_t result;
  } final_t;

  function automatic logic [FLOW_W-1:0] row_flow(logic [ROW_W-1:0] row);
    return flow_of(BANK_ID, row);
  endfunction

  function automatic logic [BUSY_W-1:0] add_busy(logic [BUSY_W-1:0] busy,
                                                 logic [GRANT_W-1:0] cells);
    logic [BUSY_W:0] sum;
    sum = {1'b0, busy} + (BUSY_W + 1)'(cells);
    return sum >= (BUSY_W + 1)'(BUSY_LIMIT) ? BUSY_W'(BUSY_LIMIT) : sum[BUSY_W-1:0];
  endfunction

  // Grant size, capped at cap, whether the flow may take it, and its claim. They read a few fields
  // of the row.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [GRANT_W-1:0] grant_size(bcf_flow_row_t state, logic [GRANT_W-1:0] cap);
    logic [GRANT_W-1:0] slow_size;
    if (!state.known || state.backlog == '0) begin
      slow_size = GRANT_W'(1);
    end else if (state.backlog < BACKLOG_W'(cap)) begin
      slow_size = GRANT_W'(state.backlog);
    end else begin
      slow_size = cap;
    end
    return state.status == STATUS_NORMAL ? cap : slow_size;
  endfunction

  // A normal flow stops once the cells granted since its latest report cover that report's
  // backlog. Without a known backlog the status only tells us it was at least SLOW_THRESHOLD.
  function automatic logic grant_allowed(bcf_flow_row_t state, logic aged, logic [GRANT_W-1:0] size,
                                         logic [OUT_W-1:0] limit, logic [BACKLOG_W-1:0] threshold);
    logic [  OUT_W:0] total;
    logic [GCOUNT_W:0] in_flight;
    logic [GCOUNT_W:0] covered;
    total     = {1'b0, state.outstanding} + (OUT_W + 1)'(size);
    in_flight = {1'b0, state.issued - state.reported};
    covered   = (GCOUNT_W + 1)'(state.known ? state.backlog : threshold);
    if (state.status == STATUS_NORMAL) begin
      return total <= {1'b0, limit} && in_flight < covered;
    end
    if (state.status == STATUS_SLOW) begin
      return !total[OUT_W] && (state.outstanding == '0 || aged);
    end
    return 1'b0;
  endfunction

  // Cells the flow holds against the port beyond its outstanding credit: what its open packet may
  // still need, or the maximum-size packet set aside for its first cell
  function automatic logic [CLAIM_W-1:0] claim_of(bcf_flow_row_t state);
    logic [OUT_W-1:0] base;
    base = state.open ? OUT_W'(state.need) : state.room ? OUT_W'(RESERVE_CELLS) : '0;
    return base > state.outstanding ? CLAIM_W'(base - state.outstanding) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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

  // Event queue
  logic             waiting;
  logic             pop;
  bcf_credit_item_t head;

  bcf_egr_credit_queue #(
      .DEPTH (QUEUE_DEPTH),
      .MARGIN(QUEUE_MARGIN)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .item_valid(item_valid),
      .item      (item),
      .pop       (pop),
      .head      (head),
      .waiting   (waiting),
      .room      (room),
      .overflow  (overflow),
      .stale     (stale)
  );

  // Scan position and pacing
  logic [ADDR_W-1:0] scan_row;
  logic [ GAP_W-1:0] scan_wait;
  logic              scan_due;
  logic              scan_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_row  <= '0;
      scan_wait <= '0;
      scan_due  <= 1'b0;
    end else if (ready) begin
      if (scan_take) begin
        scan_row  <= scan_row == ADDR_W'(ROWS - 1) ? '0 : scan_row + 1'b1;
        scan_wait <= '0;
        scan_due  <= 1'b0;
      end else begin
        scan_wait <= scan_wait + 1'b1;
        if (scan_wait == GAP_W'(SCAN_GAP - 1)) begin
          scan_due <= 1'b1;
        end
      end
    end
  end

  // Issue
  logic [1:0]            ahead_valid;
  logic [1:0][ROW_W-1:0] ahead_row;
  logic                  issue;
  op_t                   issue_op;

  function automatic logic hazard(logic [1:0] valid, logic [1:0][ROW_W-1:0] rows,
                                  logic [ROW_W-1:0] row);
    return valid[0] && rows[0] == row || valid[1] && rows[1] == row;
  endfunction

  always_comb begin
    logic [ROW_W-1:0] head_row;
    logic [ROW_W-1:0] peek_at;
    logic [ROW_W-1:0] scan_at;
    head_row   = head.row;
    peek_at    = ROW_W'(peek_row);
    scan_at    = ROW_W'(scan_row);
    issue      = 1'b0;
    issue_op   = '0;
    pop        = 1'b0;
    peek_taken = 1'b0;
    scan_take  = 1'b0;
    if (!ready) begin
      issue = 1'b0;
    end else if (pick_valid) begin
      issue         = 1'b1;
      issue_op.kind = OP_GRANT;
      issue_op.row  = pick.flow[FLOW_W-1:BANK_W];
      issue_op.pick = pick;
    end else if (peek_valid && !hazard(ahead_valid, ahead_row, peek_at)) begin
      issue         = 1'b1;
      peek_taken    = 1'b1;
      issue_op.kind = OP_PEEK;
      issue_op.row  = peek_at;
    end else if (scan_due && !hazard(ahead_valid, ahead_row, scan_at)) begin
      issue         = 1'b1;
      scan_take     = 1'b1;
      issue_op.kind = OP_SCAN;
      issue_op.row  = scan_at;
    end else if (waiting && !hazard(ahead_valid, ahead_row, head_row)) begin
      issue         = 1'b1;
      pop           = 1'b1;
      issue_op.kind = OP_ITEM;
      issue_op.row  = head_row;
      issue_op.item = head;
    end else if (!waiting && !hazard(ahead_valid, ahead_row, scan_at)) begin
      issue         = 1'b1;
      scan_take     = 1'b1;
      issue_op.kind = OP_SCAN;
      issue_op.row  = scan_at;
    end
  end

  assign busy_valid = {ahead_valid[0], issue};
  assign busy_row   = {ahead_row[0], issue_op.row};

  // Flow state RAM
  logic                       ram_we;
  logic          [ADDR_W-1:0] ram_waddr;
  bcf_flow_row_t              ram_wdata;
  bcf_flow_row_t              ram_rdata;

  bcf_ram_1r1w #(
      .WIDTH($bits(bcf_flow_row_t)),
      .DEPTH(ROWS)
  ) u_ram (
      .clk  (clk),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re   (issue),
      .raddr(issue_op.row[ADDR_W-1:0]),
      .rdata(ram_rdata)
  );

  // Pipeline registers
  logic                      s1_valid;
  op_t                       s1_op;
  logic                      s2_valid;
  stage_t                    s2;
  logic                      s3_valid;
  stage_t                    s3;
  logic                      s4_valid;
  final_t                    s4;
  logic                      written_valid;
  logic          [ROW_W-1:0] written_row;
  bcf_flow_row_t             written_state;

  assign ahead_valid = {s2_valid, s1_valid};
  assign ahead_row   = {s2.op.row, s1_op.row};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
    end else begin
      s1_valid <= issue;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_op <= issue_op;
  end

  // Stage 1: forwarding, restart, copy aging, consumption and returns
  bcf_flow_row_t s1_row;
  stage_t        s1_next;

  always_comb begin
    s1_row = ram_rdata;
    if (written_valid && written_row == s1_op.row) begin
      s1_row = written_state;
    end
    if (s4_valid && s4.kind != OP_PEEK && s4.row == s1_op.row) begin
      s1_row = s4.state;
    end
  end

  always_comb begin
    bcf_flow_row_t                  state;
    logic          [   EPOCH_W-1:0] epoch_gap;
    logic          [   MERGE_W-1:0] used;
    logic          [RETURNED_W-1:0] taken;
    logic [RETURN_TOTAL_W-1:0] gap;
    logic [RETURN_TOTAL_W-1:0] given;
    logic          [    NEED_W-1:0] need_used;
    logic                           is_item;

    state      = s1_row;
    used       = '0;
    taken      = '0;
    need_used  = '0;
    s1_next       = '0;
    s1_next.op    = s1_op;
    s1_next.claim = -claim_of(s1_row);
    s1_next.requesting = grant_allowed(s1_row, s1_row.aged, grant_size(s1_row, credit_cells),
                                       csr.flow_limit, csr.slow_threshold);
    is_item       = s1_op.kind == OP_ITEM;

    if (is_item && s1_op.item.restart) begin
      s1_next.written   = WRITTEN_W'(state.outstanding);
      s1_next.restarted = state.outstanding != '0;
      state             = '0;
      state.epoch       = epoch;
    end

    epoch_gap = epoch - state.epoch;
    if (epoch_gap == EPOCH_W'(1)) begin
      state.copy_old = state.copy_new;
      state.busy_old = state.busy_new;
      state.copy_new = state.issued;
      state.busy_new = '0;
    end else if (epoch_gap != '0) begin
      state.copy_old = state.issued;
      state.busy_old = '0;
      state.copy_new = state.issued;
      state.busy_new = '0;
    end
    state.epoch = epoch;

    if (is_item && s1_op.item.consumed != '0) begin
      used = OUT_W'(s1_op.item.consumed) > state.outstanding ?
          MERGE_W'(state.outstanding) : s1_op.item.consumed;
      s1_next.consumed = used;
      s1_next.late = s1_op.item.consumed - used;
      state.outstanding = state.outstanding - OUT_W'(used);
      state.active_stamp = active_time;
      state.room = 1'b0;
      if (state.open) begin
        need_used = MERGE_W'(state.need) < s1_op.item.consumed ?
            state.need : NEED_W'(s1_op.item.consumed);
        state.need = state.need - need_used;
      end
    end

    // A returned total ahead of ours by less than half the range is new credit, and any other
    // is a repeat or an older return overtaken by a newer one. After a backstop write-off our
    // count is unknown, so the next return takes only its own cells and sets the count.
    gap = s1_op.item.ret_total - state.returned;
    given = state.returned_unknown ? s1_op.item.ret_cells : gap;
    if (is_item && s1_op.item.ret_valid && (state.returned_unknown
        || gap != '0 && gap < RETURN_TOTAL_W'(TOTAL_HALF))) begin
      taken = RETURNED_W'(state.outstanding) < RETURNED_W'(given) ?
          RETURNED_W'(state.outstanding) : RETURNED_W'(given);
      s1_next.returned = taken;
      s1_next.excess = RETURNED_W'(given) - taken;
      state.outstanding = state.outstanding - OUT_W'(taken);
      state.returned = s1_op.item.ret_total;
      state.returned_unknown = 1'b0;
      if (given != '0) begin
        state.active_stamp = active_time;
      end
      gap = '0;
    end
    s1_next.stale = is_item && s1_op.item.ret_valid && gap >= RETURN_TOTAL_W'(TOTAL_HALF);

    s1_next.state = state;
  end

  always_ff @(posedge clk) begin
    s2 <= s1_next;
  end

  // Table peeks see the row as the op would read it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peek_done <= 1'b0;
    end else begin
      peek_done <= s1_valid && s1_op.kind == OP_PEEK;
    end
  end

  always_ff @(posedge clk) begin
    peek_data <= s1_row;
  end

  // Stage 2: status, lost grants, packets, backstop and grant age
  stage_t s2_next;

  always_comb begin
    bcf_flow_row_t                      state;
    logic          [      GCOUNT_W-1:0] behind;
    logic          [      GCOUNT_W-1:0] ahead;
    logic          [        GCOUNT_W:0] ahead_sum;
    logic                               quiet_report;
    logic                               resync;
    logic                               was_open;
    logic          [ACTIVE_STAMP_W-1:0] idle;
    logic          [ GRANT_STAMP_W-1:0] age;

    s2_next = s2;
    state   = s2.state;

    if (s2.op.kind == OP_ITEM && s2.op.item.msg_valid) begin
      state.status  = s2.op.item.msg_status;
      state.backlog = s2.op.item.msg_backlog;
      state.known   = 1'b1;
      state.covered = 1'b0;
    end
    if (s2.op.kind == OP_ITEM && s2.op.item.vec_valid) begin
      if (s2.op.item.vec_status != state.status) begin
        state.known = 1'b0;
      end
      state.status  = s2.op.item.vec_status;
      state.covered = 1'b0;
    end

    // A report ahead of the grant count follows a grant written off as lost that arrived after
    // all. Its count is taken over, so the flow is granted as usual. A busy flow can have a report
    // behind by more than half the range, with its cells already consumed, so we wait for a
    // quieter report there. The sum with the outstanding cells covers flows with more outstanding.
    quiet_report = s2.op.kind == OP_ITEM && s2.op.item.report
        && state.busy_old < BUSY_W'(BUSY_LIMIT);
    ahead = s2.op.item.received - state.issued;
    ahead_sum = {1'b0, ahead} + {1'b0, state.outstanding};
    resync = quiet_report && ahead != '0 && ahead < GCOUNT_W'(LOST_MAX + 1) && !ahead_sum[GCOUNT_W];
    if (resync) begin
      state.issued     = s2.op.item.received;
      state.copy_old   = s2.op.item.received;
      state.copy_new   = s2.op.item.received;
      s2_next.resync   = 1'b1;
    end

    // A report behind the old copy of the grant count shows cells that were lost
    behind = state.copy_old - s2.op.item.received;
    if (quiet_report && !resync && behind != '0 && behind <= GCOUNT_W'(LOST_MAX)
        && OUT_W'(behind) <= state.outstanding) begin
      state.outstanding = state.outstanding - OUT_W'(behind);
      state.issued      = state.issued - behind;
      state.copy_old    = state.copy_old - behind;
      state.copy_new    = state.copy_new - behind;
      s2_next.written   = s2.written + WRITTEN_W'(behind);
      s2_next.lost      = 1'b1;
    end
    if (s2.op.kind == OP_ITEM && s2.op.item.report) begin
      state.reported = s2.op.item.received;
    end

    was_open = state.open;
    if (s2.op.kind == OP_ITEM && s2.op.item.packet) begin
      if (s2.op.item.closed) begin
        state.need    = '0;
        state.open    = 1'b0;
      end
      if (s2.op.item.opened && !(was_open && !s2.op.item.closed)) begin
        state.open = 1'b1;
        state.room = 1'b0;
        state.need = NEED_OPEN;
      end
    end

    idle = active_time - state.active_stamp;
    if (s2.op.kind != OP_PEEK && state.outstanding != '0 && idle >= writeoff_units) begin
      s2_next.written   = s2_next.written + WRITTEN_W'(state.outstanding);
      s2_next.backstop  = 1'b1;
      state.outstanding = '0;
      state.returned_unknown = 1'b1;
    end

    age = grant_time - state.grant_stamp;
    state.aged = state.outstanding != '0 && (state.aged || age >= timeout_units);

    s2_next.state = state;
  end

  always_ff @(posedge clk) begin
    s3 <= s2_next;
  end

  // Stage 3: grant, set-aside room and cleanup
  final_t s3_next;

  always_comb begin
    bcf_flow_row_t               state;
    logic          [GRANT_W-1:0] size;
    logic          [GRANT_W-1:0] free_part;
    logic          [GRANT_W-1:0] draw_needed;
    logic          [GRANT_W-1:0] draw_used;
    logic          [ NEED_W-1:0] uncovered;
    logic          [CLAIM_W-1:0] claim;
    logic                        allowed;
    logic                        extra;
    logic                        pass;
    logic          [   DEBT_W:0] debt_sum;

    state = s3.state;
    claim = s3.claim;
    s3_next = '0;
    s3_next.kind = s3.op.kind;
    s3_next.row = s3.op.row;

    size = grant_size(state, s3.op.pick.cells);
    allowed = grant_allowed(state, state.aged, size, csr.flow_limit, csr.slow_threshold);
    free_part = s3.op.pick.cells - s3.op.pick.drawn;

    // The reserve pays only for what the open packet still needs beyond its outstanding cells
    draw_needed = size > free_part ? size - free_part : '0;
    // A fresh flow that takes the reserve holds it for the packet it will open
    uncovered = '0;
    if (state.open && OUT_W'(state.need) > state.outstanding) begin
      uncovered = state.need - NEED_W'(state.outstanding);
    end else if (!state.open && s3.op.pick.fresh && state.outstanding < OUT_W'(RESERVE_CELLS)) begin
      uncovered = NEED_W'(RESERVE_CELLS) - NEED_W'(state.outstanding);
    end
    if (8'(uncovered) < 8'(draw_needed)) begin
      size = free_part + GRANT_W'(uncovered);
    end
    // A flow that owes cells from grants made while it was served alone lets its turn in the
    // round robin go by, and each turn pays off one quantum of the credit size. A flow that had
    // stopped asking for credit comes back without debt.
    if (!s3.requesting) begin
      state.debt = '0;
    end
    pass = s3.op.kind == OP_GRANT && s3.op.pick.round && allowed && state.debt != '0;
    if (s3.op.kind != OP_GRANT || !allowed || pass) begin
      size = '0;
    end
    draw_used = size > free_part ? size - free_part : '0;
    extra     = state.status == STATUS_SLOW && state.outstanding != '0;

    if (size != '0) begin
      state.outstanding  = state.outstanding + OUT_W'(size);
      state.issued       = state.issued + GCOUNT_W'(size);
      state.busy_old     = add_busy(state.busy_old, size);
      state.busy_new     = add_busy(state.busy_new, size);
      state.grant_stamp  = grant_time;
      state.active_stamp = active_time;
      state.aged         = 1'b0;
      if (!state.open) begin
        state.room = 1'b1;
      end
    end

    if (pass) begin
      state.debt = state.debt > DEBT_W'(s3.op.pick.cells) ? state.debt - DEBT_W'(s3.op.pick.cells) :
          '0;
    end
    debt_sum = {1'b0, state.debt} + (DEBT_W + 1)'(size);
    if (s3.op.kind == OP_GRANT && s3.op.pick.alone) begin
      state.debt = debt_sum[DEBT_W] ? '1 : debt_sum[DEBT_W-1:0];
    end

    // A slow grant that covers the reported backlog turns the flow off once its cells are used,
    // since the source may leave out its off message
    if (size != '0 && state.status == STATUS_SLOW
        && BACKLOG_W'(size) == (state.known ? state.backlog : BACKLOG_W'(1))) begin
      state.covered = 1'b1;
    end
    if (state.covered && state.outstanding == '0) begin
      state.status  = STATUS_OFF;
      state.backlog = '0;
      state.known   = 1'b1;
      state.covered = 1'b0;
    end

    if (state.outstanding == '0) begin
      state.aged = 1'b0;
      state.room = 1'b0;
    end
    claim = claim + claim_of(state);

    s3_next.state             = state;
    s3_next.result.flow       = row_flow(s3.op.row);
    s3_next.result.open       = state.open;
    s3_next.result.closed     = s3.op.kind == OP_ITEM && s3.op.item.packet && s3.op.item.closed;
    s3_next.result.holding    = state.open || state.room || state.outstanding != '0;
    s3_next.result.grant      = s3.op.kind == OP_GRANT;
    s3_next.result.pass       = pass;
    s3_next.result.slow       = state.status == STATUS_SLOW;
    s3_next.result.extra      = size != '0 && extra;
    s3_next.result.issued     = size;
    s3_next.result.held       = s3.op.kind == OP_GRANT ? s3.op.pick.cells : '0;
    s3_next.result.given_back = s3.op.kind == OP_GRANT ? s3.op.pick.drawn - draw_used : '0;
    s3_next.result.fresh      = s3.op.kind == OP_GRANT && s3.op.pick.fresh;
    s3_next.result.consumed   = s3.consumed;
    s3_next.result.late       = s3.late;
    s3_next.result.returned   = s3.returned;
    s3_next.result.excess     = s3.excess;
    s3_next.result.stale      = s3.stale;
    s3_next.result.written    = s3.written;
    s3_next.result.lost       = s3.lost;
    s3_next.result.resync     = s3.resync;
    s3_next.result.backstop   = s3.backstop;
    s3_next.result.restarted  = s3.restarted;
    s3_next.result.claim      = claim;
  end

  always_ff @(posedge clk) begin
    s4 <= s3_next;
  end

  // Stage 4: write back, results and the scheduler's view of the flow
  logic [GRANT_W-1:0] next_size;
  logic               younger;

  assign ram_we    = init_active || s4_valid && s4.kind != OP_PEEK;
  assign ram_waddr = init_active ? init_row[ADDR_W-1:0] : s4.row[ADDR_W-1:0];
  assign ram_wdata = init_active ? '0 : s4.state;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_valid <= 1'b0;
    end else begin
      written_valid <= s4_valid && s4.kind != OP_PEEK;
    end
  end

  always_ff @(posedge clk) begin
    written_row   <= s4.row;
    written_state <= s4.state;
  end

  assign result_valid = s4_valid && s4.kind != OP_PEEK;
  assign result = s4.result;

  // Only the youngest op of a row in flight updates the mirror, so a pick's cleared request stays
  // cleared until the pick itself comes back.
  assign younger = s3_valid && s3.op.row == s4.row || s2_valid && s2.op.row == s4.row
      || s1_valid && s1_op.row == s4.row || issue && issue_op.row == s4.row;
  assign next_size = grant_size(s4.state, credit_cells);

  assign mirror_valid = s4_valid && s4.kind != OP_PEEK && !younger;
  assign mirror_row = s4.row;
  assign mirror.request = grant_allowed(s4.state, s4.state.aged, next_size, csr.flow_limit,
                                        csr.slow_threshold);
  assign mirror.open = s4.state.open;
  assign mirror.room = s4.state.room;
  assign mirror.waiting = s4.state.outstanding != '0 || s4.state.status == STATUS_OFF;
  assign mirror.outstanding = s4.state.outstanding;

  // Assertions
`ifndef SYNTHESIS
  // Only the consume slot counts consumed cells, and only message slots carry returns
  logic [SLOTS-1:0] counting_consumed;
  logic [SLOTS-1:0] counting_returned;
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      counting_consumed[s] = item_valid[s] && item[s].consumed != '0;
      counting_returned[s] = item_valid[s] && item[s].ret_valid;
    end
  end

  one_count_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (counting_consumed & ~(SLOTS'(1) << SLOT_CONSUME)) == '0
      && (counting_returned & ~(((SLOTS'(1) << ENTRIES) - 1'b1) << SLOT_MSG)) == '0);
  pick_without_hazard :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> ready && !hazard(
      ahead_valid, ahead_row, pick.flow[FLOW_W-1:BANK_W]
  ));
  pick_in_bank :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> bank_of(
      pick.flow
  ) == BANK_ID);
  pick_draw_within_cells :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> pick.drawn <= pick.cells);
  merge_not_saturated :
  assert property (@(posedge clk) disable iff (!rst_n)
    s1_valid && s1_op.kind == OP_ITEM |-> s1_op.item.consumed != '1);
  need_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    s4_valid |-> 32'(s4.state.need) <= OPEN_NEED);
  room_only_without_open :
  assert property (@(posedge clk) disable iff (!rst_n) s4_valid |-> !(s4.state.room && s4.state.open));
  covered_only_while_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
    s4_valid |-> !s4.state.covered || s4.state.outstanding != '0 && s4.state.status == STATUS_SLOW);
  room_only_with_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    s4_valid |-> !s4.state.room || s4.state.outstanding != '0);
  grant_within_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && result.grant |-> result.issued <= result.held);
  pass_issues_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && result.pass |-> result.grant && result.issued == '0);
  pick_round_or_alone :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> !(pick.round && pick.alone));
`endif

endmodule
