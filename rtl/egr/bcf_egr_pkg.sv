// Types shared by the egress units only
package bcf_egr_pkg;

  // Each egress unit uses a part of these constants
  /* verilator lint_off UNUSEDPARAM */

  import bcf_pkg::*;

  // Cell store
  localparam int unsigned BANK_W = $clog2(STORE_BANKS);
  localparam int unsigned PAYLOAD_BITS = PAYLOAD_MAX * 8;

  // Reorder window: a row holds eight consecutive sequence numbers of one source
  localparam int unsigned ROW_ENTRIES = 8;
  localparam int unsigned POS_W = $clog2(ROW_ENTRIES);
  localparam int unsigned LAP_W = SEQ_W - WIN_W;
  localparam int unsigned WROW_W = WIN_W - POS_W;
  localparam int unsigned WIN_ROWS = 1 << WROW_W;

  // Arrival times count units of eight cycles
  localparam int unsigned TIME_SHIFT = 3;
  localparam int unsigned TIME_W = 16 - TIME_SHIFT;

  // What an empty entry keeps of the cell it stands for
  typedef struct packed {
    logic                mcast;
    logic [CLASS_W-1:0]  tc;
    logic [PORT_W-1:0]   port;
    logic [VCOUNT_W-1:0] vcount;
  } bcf_empty_info_t;

  localparam int unsigned INFO_W = $bits(bcf_empty_info_t);

  // A window entry is valid for sequence q when present is set and lap equals q[11:10]
  typedef struct packed {
    logic              present;
    logic [LAP_W-1:0]  lap;
    logic              empty;
    logic [INFO_W-1:0] info;
  } bcf_win_entry_t;

  typedef struct packed {
    logic             present;
    logic [LAP_W-1:0] lap;
  } bcf_win_tag_t;

  typedef enum logic [1:0] {
    EMPTY_NONE  = 2'd0,
    EMPTY_MCAST = 2'd1,
    EMPTY_FULL  = 2'd2
  } bcf_empty_e;

  // A data cell on its way from the store write to the window
  typedef struct packed {
    logic [NODE_W-1:0]   src;
    logic [SEQ_W-1:0]    seq;
    logic [INC_W-1:0]    src_inc;
    logic                mcast;
    logic [PORT_W-1:0]   port;
    logic [CLASS_W-1:0]  tc;
    logic [VCOUNT_W-1:0] vcount;
    bcf_empty_e          empty;
    logic [STORE_W-1:0]  slot;
  } bcf_arrival_tag_t;

  typedef struct packed {
    bcf_arrival_tag_t tag;
    bcf_segmap_t      segmap;
  } bcf_arrival_t;

  // Per store cell, written when the cell enters the window
  typedef struct packed {
    logic [PORT_W-1:0]   port;
    logic [CLASS_W-1:0]  tc;
    logic                mcast;
    logic [VCOUNT_W-1:0] vcount;
    bcf_segmap_t         segmap;
  } bcf_cell_map_t;

  // One window row read and the entries it lets go, lowest position first
  typedef enum logic {
    RUN_RELEASE = 1'b0,
    RUN_DROP    = 1'b1
  } bcf_run_kind_e;

  typedef struct packed {
    bcf_run_kind_e                    kind;
    logic [NODE_W-1:0]                src;
    logic [ROW_ENTRIES-1:0]           emit;
    logic [ROW_ENTRIES-1:0]           skip;
    logic [ROW_ENTRIES-1:0]           beyond;
    bcf_win_entry_t [ROW_ENTRIES-1:0] entry;
  } bcf_run_t;

  // Arrival log entry, kept per source in arrival order
  typedef struct packed {
    logic [SEQ_W-1:0]  seq;
    logic [TIME_W-1:0] stamp;
  } bcf_log_entry_t;

  // ---------------------------------------------------------------------------
  // Reassembly
  // ---------------------------------------------------------------------------

  localparam int unsigned CTX_BANKS = 8;
  localparam int unsigned CTX_BANK_W = $clog2(CTX_BANKS);
  localparam int unsigned EPOCH_W = 3;
  localparam int unsigned BEATS_W = 7;
  localparam int unsigned OUT_QUEUES = PORTS * CLASSES;
  localparam int unsigned OUT_QUEUE_W = PORT_W + CLASS_W;
  localparam int unsigned BEAT_BYTES_W = $clog2(BEAT_BYTES + 1);

  // Idle time counts units of 256 cycles
  localparam int unsigned IDLE_SHIFT = 8;
  localparam int unsigned IDLE_W = 20 - IDLE_SHIFT;

  // What a context is in the middle of
  typedef enum logic [1:0] {
    MODE_IDLE   = 2'd0,
    MODE_PACKET = 2'd1,
    MODE_DROP   = 2'd2
  } bcf_ctx_mode_e;

  // One row per unicast flow and per multicast context
  typedef struct packed {
    logic [EPOCH_W-1:0]   epoch;
    bcf_ctx_mode_e        mode;
    logic                 vc_valid;
    logic [VCOUNT_W-1:0]  vc_next;
    logic [STORE_W-1:0]   first_slot;
    logic [PAYLOAD_W-1:0] first_offset;
    logic                 second_valid;
    logic [STORE_W-1:0]   second_slot;
    logic [STORE_W-1:0]   last_slot;
    logic [LEN_W-1:0]     remaining;
    logic [LEN_W-1:0]     length;
    logic [PORT_W-1:0]    port;
    logic [IDLE_W-1:0]    idle;
    logic [IDLE_W-1:0]    seen;
  } bcf_ctx_t;

  // A packet to send, or a byte range to drop, over a chain of store cells. The range starts at
  // first_offset of first_slot and ends after last_bytes of last_slot (counted from first_offset when
  // the range has one cell), or at the end of last_slot with last_to_end. second_slot follows
  // first_slot when the range has more than one cell.
  typedef struct packed {
    logic                 drop;
    logic                 mcast;
    logic [NODE_W-1:0]    src;
    logic [PORT_W-1:0]    port;
    logic [CLASS_W-1:0]   tc;
    logic [BEATS_W-1:0]   beats;
    logic [STORE_W-1:0]   first_slot;
    logic [PAYLOAD_W-1:0] first_offset;
    logic [STORE_W-1:0]   second_slot;
    logic [STORE_W-1:0]   last_slot;
    logic [PAYLOAD_W-1:0] last_bytes;
    logic                 last_to_end;
    logic                 last_ends;
  } bcf_desc_t;

  typedef struct packed {
    logic           desc_valid;
    bcf_desc_t      desc;
    logic           event_valid;
    bcf_pkt_event_t pkt_event;
  } bcf_action_t;

  // The part of one store cell that a descriptor covers
  typedef struct packed {
    logic                 drop;
    logic                 last;
    logic                 to_end;
    logic                 ends;
    logic [STORE_W-1:0]   slot;
    logic [PAYLOAD_W-1:0] start;
    logic [PAYLOAD_W-1:0] bytes;
    logic                 mcast;
    logic [NODE_W-1:0]    src;
    logic [PORT_W-1:0]    port;
    logic [CLASS_W-1:0]   tc;
  } bcf_piece_t;

  // One egress beat
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic [PORT_W-1:0] dest;
    bcf_out_user_t     user;
  } bcf_beat_out_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
