// Private types of bcf_voq_ctl and its bank pipeline
package bcf_voq_pkg;

  import bcf_pkg::*;

  // Banking
  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned ROW_W = VOQ_W - BANK_W;

  // Row field widths
  localparam int unsigned BYTES_W = 23;
  localparam int unsigned BALANCE_W = 12;
  localparam int unsigned STAMP_W = 12;
  localparam int unsigned TICK_SHIFT = 8;
  localparam int unsigned ESTIMATE_W = 13;
  localparam int unsigned ALLOWANCE_MAX = (1 << CELLS_W) - 1;
  localparam int unsigned RETURN_MAX = (1 << RETURN_W) - 1;
  localparam int unsigned UNCOVERED_MAX = (1 << BACKLOG_W) - 1;

  // Restarts taken per peer, modulo 4. A row keeps the count of its last restart step, and a
  // message keeps the count of the row it was built from.
  localparam int unsigned RESTARTS_W = 2;

  // Backlog in cells is ceil(bytes / 240) = floor(floor((bytes + 239) / 16) / 15), and the
  // division by 15 is a multiply by 0x8889 and a shift by 19, exact below 2^16.
  localparam int unsigned ESTIMATE_IN_W = 16;
  localparam logic [ESTIMATE_IN_W-1:0] RECIPROCAL_15 = 16'h8889;
  localparam int unsigned RECIPROCAL_SHIFT = 19;
  localparam int unsigned CELL_ROUNDING = PAYLOAD_MAX - 1;

  // Event slots per cycle: enqueue, job report and one grant per message lane. A release from
  // the picker takes a slot that is free.
  localparam int unsigned ITEM_SLOTS = 2 + MSG_LANES;

  // A fenced row offers nothing. A withdrawn offer stays fenced until the picker answers it with a
  // job report or a release. A restart fence also lifts after two walk visits, at least one lap.
  localparam int unsigned FENCE_W = 2;
  localparam logic [FENCE_W-1:0] FENCE_VISITS = 2'd2;
  localparam logic [FENCE_W-1:0] FENCE_ANSWER = 2'd3;

  // The walk takes at least this many cycles per lap, whatever the table depth
  localparam int unsigned LAP_MIN = 2048;

  typedef enum logic [2:0] {
    OP_EVENT   = 3'd0,
    OP_RETRY   = 3'd1,
    OP_WALK    = 3'd2,
    OP_RESTART = 3'd3,
    OP_PEEK    = 3'd4,
    OP_VECTOR  = 3'd5,
    OP_RESEND  = 3'd6
  } bcf_voq_op_e;

  // Sum of the events for one VOQ that wait in a bank queue
  typedef struct packed {
    logic [ROW_W-1:0]     row;
    logic [BYTES_W-1:0]   enq_bytes;
    logic                 report;
    logic                 release_offer;
    logic [CELLS_W-1:0]   used;
    logic [BYTES_W-1:0]   removed;
    logic                 grant;
    logic [BALANCE_W-1:0] granted;
  } bcf_voq_item_t;

  // One row of the VOQ state RAM
  typedef struct packed {
    logic [BYTES_W-1:0]   backlog;
    logic [BALANCE_W-1:0] balance;
    logic [GCOUNT_W-1:0]  received;
    logic [RETURN_TOTAL_W-1:0] total;
    logic                 repeat_owed;
    logic                 repeat_due;
    logic [STAMP_W-1:0]   stamp;
    logic                 expired;
    bcf_status_e          reported;
    logic [BACKLOG_W-1:0] reported_backlog;
    logic                 off_omitted;
    logic [CELLS_W-1:0]   offer;
    logic [FENCE_W-1:0]   fence;
    logic                 settle;
    logic                 resend_queued;
    logic                 retry_queued;
    logic [RESTARTS_W-1:0] restarts;
  } bcf_voq_row_t;

  // A scan step, issued to every bank in the same cycle
  typedef struct packed {
    bcf_voq_op_e        kind;
    logic [ROW_W-1:0]   row;
    logic               vector;
    logic [CLASSES-1:0] flush;
    logic [RESTARTS_W-1:0] restarts;
  } bcf_voq_scan_t;

  // Only the first item's row is kept, because callers merge items of one row
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bcf_voq_item_t merge_items(bcf_voq_item_t a, bcf_voq_item_t b);
    bcf_voq_item_t sum;
    sum           = a;
    sum.enq_bytes = a.enq_bytes + b.enq_bytes;
    sum.report    = a.report | b.report;
    sum.release_offer = a.release_offer | b.release_offer;
    sum.used      = a.used + b.used;
    sum.removed   = a.removed + b.removed;
    sum.grant     = a.grant | b.grant;
    sum.granted   = a.granted + b.granted;
    return sum;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Bank of a VOQ: its class XORed with a fold of the row, so the eight classes of one
  // {node, port} row sit in eight different banks.
  function automatic logic [BANK_W-1:0] row_hash(logic [ROW_W-1:0] row);
    return row[2:0] ^ row[5:3] ^ row[8:6] ^ {2'b00, row[9]};
  endfunction

  function automatic logic [BANK_W-1:0] bank_of(logic [VOQ_W-1:0] voq);
    return voq[BANK_W-1:0] ^ row_hash(voq[VOQ_W-1:BANK_W]);
  endfunction

  function automatic logic [CLASS_W-1:0] class_of(logic [BANK_W-1:0] bank, logic [ROW_W-1:0] row);
    return bank ^ row_hash(row);
  endfunction

endpackage
