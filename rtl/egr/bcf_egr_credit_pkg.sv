// Private types of bcf_egr_credit and its bank pipelines
package bcf_egr_credit_pkg;

  import bcf_pkg::*;

  // Banking: a bank row is {source, port}, and the class picks the bank
  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned ROW_W = FLOW_W - BANK_W;
  localparam int unsigned SOURCE_FLOWS = PORTS * CLASSES;

  // Item slots per bank and cycle: control (restart or wake), two entries of each message lane,
  // consume, packet
  localparam int unsigned ENTRIES = 2 * MSG_LANES;
  localparam int unsigned SLOTS = ENTRIES + 3;
  localparam int unsigned SLOT_CONTROL = 0;
  localparam int unsigned SLOT_MSG = 1;
  localparam int unsigned SLOT_CONSUME = SLOT_MSG + ENTRIES;
  localparam int unsigned SLOT_PACKET = SLOT_CONSUME + 1;

  // Store reservation
  localparam int unsigned RESERVE_CELLS = PKT_MAX_CELLS;
  localparam int unsigned OPEN_NEED = PKT_MAX_CELLS - 1;
  localparam int unsigned NEED_W = $clog2(RESERVE_CELLS + 1);

  // Field widths
  localparam int unsigned OUT_W = 10;
  localparam int unsigned GRANT_W = 5;
  localparam int unsigned MERGE_W = 8;
  localparam int unsigned RETURNED_W = 12;
  localparam int unsigned TOTAL_HALF = 1 << (RETURN_TOTAL_W - 1);
  localparam int unsigned WRITTEN_W = OUT_W + 1;
  localparam int unsigned CLAIM_W = 10;
  localparam int unsigned LOST_MAX = 511;
  localparam int unsigned BUSY_W = 10;
  localparam int unsigned BUSY_LIMIT = 512;
  localparam int unsigned DEBT_W = 8;

  // Stale returns that one bank queue can find in a cycle
  localparam int unsigned STALE_W = $clog2(SLOTS + 1);

  // Time stamps: grants in units of 16 cycles, activity in units of 4,096 cycles
  localparam int unsigned EPOCH_W = 2;
  localparam int unsigned GRANT_SHIFT = 4;
  localparam int unsigned GRANT_STAMP_W = 12;
  localparam int unsigned ACTIVE_SHIFT = 12;
  localparam int unsigned ACTIVE_STAMP_W = 9;
  localparam int unsigned TIME_W = ACTIVE_SHIFT + ACTIVE_STAMP_W;

  // Port accounting
  localparam int unsigned USED_W = STORE_W + 1;
  localparam int unsigned PORT_OUT_W = 16;
  localparam int unsigned PENDING_W = 12;
  localparam int unsigned CLAIMS_W = 17;
  localparam int unsigned HEAD_W = 19;
  localparam int unsigned TOTAL_W = 20;
  localparam int unsigned BUCKET_W = 32;

  // A port bucket counts 1/65,536 of a beat. A cell charges 240 bytes, 1.875 beats.
  localparam int unsigned BUCKET_MAX = 16 << 16;
  localparam int unsigned CELL_CHARGE = (PAYLOAD_MAX << 16) / BEAT_BYTES;

  // Events for one flow that wait in a bank queue, summed. restart is applied first.
  typedef struct packed {
    logic [ROW_W-1:0]      row;
    logic                  restart;
    logic [MERGE_W-1:0]        consumed;
    logic                      ret_valid;
    logic [RETURN_TOTAL_W-1:0] ret_total;
    logic [RETURN_TOTAL_W-1:0] ret_cells;
    logic                  msg_valid;
    bcf_status_e           msg_status;
    logic [BACKLOG_W-1:0]  msg_backlog;
    logic                  vec_valid;
    bcf_status_e           vec_status;
    logic                  report;
    logic [GCOUNT_W-1:0]   received;
    logic                  packet;
    logic                  closed;
    logic                  opened;
  } bcf_credit_item_t;

  // One row of the flow state RAM; the all-zero row is a flow never heard from
  typedef struct packed {
    bcf_status_e               status;
    logic                      known;
    logic [BACKLOG_W-1:0]      backlog;
    logic [OUT_W-1:0]          outstanding;
    logic [GCOUNT_W-1:0]       issued;
    logic [GCOUNT_W-1:0]       reported;
    logic [RETURN_TOTAL_W-1:0] returned;
    logic                      returned_unknown;
    logic [GCOUNT_W-1:0]       copy_old;
    logic [GCOUNT_W-1:0]       copy_new;
    logic [EPOCH_W-1:0]        epoch;
    logic [BUSY_W-1:0]         busy_old;
    logic [BUSY_W-1:0]         busy_new;
    logic                      aged;
    logic [GRANT_STAMP_W-1:0]  grant_stamp;
    logic [ACTIVE_STAMP_W-1:0] active_stamp;
    logic                      open;
    logic [NEED_W-1:0]         need;
    logic                      room;
    logic [DEBT_W-1:0]         debt;
    logic                      covered;
  } bcf_flow_row_t;

  // A pick of the scheduler on its way to a bank. cells were held in the port's pending count,
  // plus a maximum-size packet when fresh, and drawn came out of the port reserve. A pick in the
  // round robin of its class pays off the flow's debt first, and a pick of an open flow served
  // alone adds its cells to the debt.
  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    logic [GRANT_W-1:0]      cells;
    logic [GRANT_W-1:0]      drawn;
    logic                    fresh;
    logic                    round;
    logic                    alone;
  } bcf_credit_pick_t;

  // What the scheduler sees of each flow. Only the first four bits are kept per flow, and
  // outstanding serves the claim of the port's waiting flow.
  typedef struct packed {
    logic request;
    logic open;
    logic room;
    logic waiting;
    logic [OUT_W-1:0] outstanding;
  } bcf_credit_mirror_t;

  // What one finished bank op changes in the port accounting
  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    logic                    open;
    logic                    closed;
    logic                    holding;
    logic                    grant;
    logic                    pass;
    logic                    slow;
    logic                    extra;
    logic [GRANT_W-1:0]      issued;
    logic [GRANT_W-1:0]      held;
    logic [GRANT_W-1:0]      given_back;
    logic                    fresh;
    logic [MERGE_W-1:0]      consumed;
    logic [MERGE_W-1:0]      late;
    logic [RETURNED_W-1:0]   returned;
    logic [RETURNED_W-1:0]   excess;
    logic                    stale;
    logic [WRITTEN_W-1:0]    written;
    logic                    lost;
    logic                    resync;
    logic                    backstop;
    logic                    restarted;
    logic [CLAIM_W-1:0]      claim;
  } bcf_credit_result_t;

  // Flow number {source, port, class} to bank and row. The class is XORed with a fold of the row, so
  // the eight classes of one {source, port} sit in eight different banks.
  function automatic logic [BANK_W-1:0] row_hash(logic [ROW_W-1:0] row);
    return row[2:0] ^ row[5:3] ^ row[8:6] ^ {2'b00, row[9]};
  endfunction

  function automatic logic [BANK_W-1:0] bank_of(logic [FLOW_W-1:0] flow);
    return flow[BANK_W-1:0] ^ row_hash(flow[FLOW_W-1:BANK_W]);
  endfunction

  function automatic logic [FLOW_W-1:0] flow_of(logic [BANK_W-1:0] bank, logic [ROW_W-1:0] row);
    return {row, bank ^ row_hash(row)};
  endfunction

  function automatic logic [MERGE_W-1:0] add_merge(logic [MERGE_W-1:0] a, logic [MERGE_W-1:0] b);
    logic [MERGE_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[MERGE_W] ? '1 : sum[MERGE_W-1:0];
  endfunction

  // Of two returned totals the one ahead by less than half the range is the newer. The other is
  // a repeat when equal, and stale when it came later. The queue counts such a stale return as it
  // combines the two, so no count waits in an entry.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic overtaken(bcf_credit_item_t older, bcf_credit_item_t newer);
    logic [RETURN_TOTAL_W-1:0] ahead;
    ahead = newer.ret_total - older.ret_total;
    return older.ret_valid && newer.ret_valid && ahead >= RETURN_TOTAL_W'(TOTAL_HALF);
  endfunction

  function automatic bcf_credit_item_t merge_return(bcf_credit_item_t sum, bcf_credit_item_t older,
                                                    bcf_credit_item_t newer);
    logic [RETURN_TOTAL_W-1:0] ahead;
    logic [  RETURN_TOTAL_W:0] cells;
    logic                      behind;
    bcf_credit_item_t          merged;
    merged = sum;
    ahead  = newer.ret_total - older.ret_total;
    behind = ahead >= RETURN_TOTAL_W'(TOTAL_HALF);
    cells  = (RETURN_TOTAL_W + 1)'(older.ret_cells) + (RETURN_TOTAL_W + 1)'(newer.ret_cells);
    if (newer.ret_valid && !older.ret_valid) begin
      merged.ret_valid = 1'b1;
      merged.ret_total = newer.ret_total;
      merged.ret_cells = newer.ret_cells;
    end else if (newer.ret_valid) begin
      merged.ret_total = behind ? older.ret_total : newer.ret_total;
      merged.ret_cells = behind ? older.ret_cells : cells[RETURN_TOTAL_W] ? '1 :
          cells[RETURN_TOTAL_W-1:0];
    end
    return merged;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Newer reports win, except that a vector entry after a status message keeps the message's
  // backlog when it agrees with its status. Callers merge items of one row only.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bcf_credit_item_t merge_items(bcf_credit_item_t older,
                                                   bcf_credit_item_t newer);
    bcf_credit_item_t sum;
    sum          = older;
    sum.consumed = add_merge(older.consumed, newer.consumed);
    sum          = merge_return(sum, older, newer);
    if (newer.msg_valid) begin
      sum.msg_valid   = 1'b1;
      sum.msg_status  = newer.msg_status;
      sum.msg_backlog = newer.msg_backlog;
      sum.vec_valid   = newer.vec_valid;
      sum.vec_status  = newer.vec_status;
    end else if (newer.vec_valid) begin
      sum.vec_valid  = 1'b1;
      sum.vec_status = newer.vec_status;
    end
    if (newer.report) begin
      sum.report   = 1'b1;
      sum.received = newer.received;
    end
    if (newer.packet) begin
      sum.packet = 1'b1;
      sum.closed = older.packet && older.closed || newer.closed;
      sum.opened = newer.opened;
    end
    return sum;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
