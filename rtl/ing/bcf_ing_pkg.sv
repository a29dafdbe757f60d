// Private types of bcf_ing_seg, bcf_ing_buf and the parts of bcf_ing_buf
package bcf_ing_pkg;

  import bcf_pkg::*;

  // bcf_ing_seg and the parts of bcf_ing_buf each use their own subset of these
  /* verilator lint_off UNUSEDPARAM */

  // bcf_ing_buf answers an admission request this many cycles after it
  localparam int unsigned ADM_LATENCY = 2;

  // Buffer b is row b >> 2 of bank b[1:0]
  localparam int unsigned BUF_BANKS = 4;
  localparam int unsigned BUF_BANK_W = 2;
  localparam int unsigned ROW_BYTES = BEAT_BYTES;
  localparam int unsigned ROW_BYTES_W = 8;
  localparam int unsigned PKT_MAX_BEATS = PKT_MAX / BEAT_BYTES;
  localparam int unsigned BEATS_W = $clog2(PKT_MAX_BEATS + 1);
  localparam int unsigned DWORD_BYTES = 4;

  // Queue index: unicast VOQ number, then CFG.voqs + class for multicast, then one discard queue
  localparam int unsigned QINDEX_W = QUEUE_W;
  localparam int unsigned COUNT_W = BUF_W + 1;

  // Pointer rows sit in eight banks, chosen by a hash of the queue index
  localparam int unsigned PTR_BANKS = 8;
  localparam int unsigned PTR_BANK_W = 3;
  localparam int unsigned PTR_ROW_W = QINDEX_W - PTR_BANK_W;

  // Job budget in bytes, up to 31 cells of 240
  localparam int unsigned BUDGET_W = 13;

  // Tags name a job slot (opens) or a close slot (closes) in the dequeue engine
  localparam int unsigned TAG_W = 3;

  // Link entry of a buffer. At a packet boundary len and dp describe the next packet.
  typedef struct packed {
    logic [BUF_W-1:0] next;
    logic [LEN_W-1:0] len;
    logic [DP_W-1:0]  dp;
  } bcf_ing_link_t;

  // Where a queue resumes: len is what is left of the packet, cont says it already started
  typedef struct packed {
    logic [BUF_W-1:0] buffer;
    logic [LEN_W-1:0] len;
    logic [DP_W-1:0]  dp;
    logic             cont;
  } bcf_ing_head_t;

  // One pointer row. succ is the link written behind the tail by the first enqueue after an open,
  // or after a reopen at the tail. packets counts the packets that end in the queue, and open marks
  // a pick that will close the row.
  // A flush parks the queue's chain of buffers in the row until it is handed out to be freed.
  typedef struct packed {
    bcf_ing_head_t      head;
    logic [BUF_W-1:0]   tail;
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] packets;
    logic               open;
    logic               moved;
    bcf_ing_link_t      succ;
    logic [BUF_W-1:0]   park_head;
    logic [BUF_W-1:0]   park_tail;
  } bcf_ing_ptr_row_t;

  /* verilator lint_on UNUSEDPARAM */

  typedef struct packed {
    logic [BUF_W-1:0]   first;
    logic [BUF_W-1:0]   last;
    logic [BEATS_W-1:0] count;
    logic [LEN_W-1:0]   len;
    logic [DP_W-1:0]    dp;
  } bcf_ing_enq_t;

  typedef struct packed {
    logic [PTR_ROW_W-1:0] row;
    logic [TAG_W-1:0]     tag;
  } bcf_ing_open_op_t;

  typedef struct packed {
    logic [PTR_ROW_W-1:0] row;
    logic [TAG_W-1:0]     tag;
    logic [COUNT_W-1:0]   reads;
    logic [COUNT_W-1:0]   packets;
    logic                 at_tail;
    logic                 reopen;
    bcf_ing_head_t        head;
  } bcf_ing_close_op_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic             empty;
    bcf_ing_head_t    head;
    logic [BUF_W-1:0] tail;
  } bcf_ing_opened_t;

  // Answer to a flush op. A marking op parks the queue's chain (taken, with its packet count) or
  // finds a pick holding the row open (busy). A taking op hands a parked chain out (listed).
  typedef struct packed {
    logic               taken;
    logic               busy;
    logic               listed;
    logic [COUNT_W-1:0] packets;
    logic [BUF_W-1:0]   head;
    logic [BUF_W-1:0]   tail;
  } bcf_ing_flushed_t;

  // What a pick left in a queue that a flush passed over, flushed when the pick closes it
  typedef struct packed {
    logic [PTR_ROW_W-1:0] row;
    logic [COUNT_W-1:0]   packets;
    logic [BUF_W-1:0]     head;
    logic [BUF_W-1:0]     tail;
  } bcf_ing_late_t;

  // A flushed chain on its way to the dequeue engine, which frees it from head to tail
  typedef struct packed {
    logic [CLASS_W-1:0] tc;
    logic [BUF_W-1:0]   head;
    logic [BUF_W-1:0]   tail;
  } bcf_ing_flush_list_t;

  typedef struct packed {
    logic [BUF_W-1:0]   buffer;
    logic [CLASS_W-1:0] tc;
    logic               discard;
  } bcf_ing_free_t;

  // A job waiting in the dequeue engine, with the answer to its open once that has come back. A
  // chained job sends no open and takes its head from the close of the packet before it.
  typedef struct packed {
    logic [QUEUE_W-1:0]  queue_number;
    logic [QINDEX_W-1:0] index;
    logic [BUDGET_W-1:0] budget;
    logic                none;
    logic                first;
    logic                last;
    logic                discard;
    logic                flush;
    logic                mcast;
    logic                keep;
    logic                kept_head;
    logic                parity;
    logic                opened;
    logic                chained;
    logic                empty;
    bcf_ing_head_t       head;
    logic [BUF_W-1:0]    tail;
    logic                moved;
  } bcf_ing_slot_t;

  function automatic logic [QINDEX_W-1:0] queue_index(input logic [QUEUE_W-1:0] queue,
                                                      input logic [QINDEX_W-1:0] mcast_base);
    if (queue[VOQ_W]) begin
      return mcast_base + QINDEX_W'(queue[CLASS_W-1:0]);
    end
    return QINDEX_W'(queue[VOQ_W-1:0]);
  endfunction

  // Class bits sit at the bottom of a VOQ number, so fold the port and node bits over them
  function automatic logic [PTR_BANK_W-1:0] ptr_bank(input logic [QINDEX_W-1:0] index);
    logic [PTR_BANK_W-1:0] bank;
    bank = index[PTR_BANK_W-1:0];
    for (int unsigned bit_index = PTR_BANK_W; bit_index < QINDEX_W; bit_index++) begin
      bank[bit_index%PTR_BANK_W] ^= index[bit_index];
    end
    return bank;
  endfunction

  function automatic logic [PTR_ROW_W-1:0] ptr_row(input logic [QINDEX_W-1:0] index);
    return PTR_ROW_W'(index >> PTR_BANK_W);
  endfunction

  // Class of the queue in a pointer row, undoing the fold of ptr_bank. Multicast queues start at a
  // multiple of 8, so their low bits are the class too.
  function automatic logic [CLASS_W-1:0] ptr_class(input logic [PTR_BANK_W-1:0] bank,
                                                   input logic [PTR_ROW_W-1:0] row);
    logic [PTR_BANK_W-1:0] low;
    low = bank;
    for (int unsigned bit_index = 0; bit_index < PTR_ROW_W; bit_index++) begin
      low[bit_index%PTR_BANK_W] ^= row[bit_index];
    end
    return CLASS_W'(low);
  endfunction

  // Bytes a row takes in a cell payload, padded to a dword, with a segment header at a packet start
  function automatic logic [ROW_BYTES_W-1:0] row_bytes(input logic [LEN_W-1:0] left);
    return left > LEN_W'(ROW_BYTES) ? ROW_BYTES_W'(ROW_BYTES) : ROW_BYTES_W'(left);
  endfunction

  function automatic logic [BUDGET_W-1:0] row_cost(input logic [LEN_W-1:0] left, input logic first);
    logic [BUDGET_W-1:0] padded;
    padded = (BUDGET_W'(row_bytes(left)) +
              BUDGET_W'(DWORD_BYTES - 1)) & ~BUDGET_W'(DWORD_BYTES - 1);
    return padded + (first ? BUDGET_W'(SEG_HDR_BYTES) : '0);
  endfunction

endpackage
