// Bebhionn-CF shared widths, formats, configuration and unit interface types
package bcf_pkg;

  // Build configuration
  // Field widths below never change with the build; only table depths do.
  typedef struct packed {
    int unsigned nodes;
    int unsigned ports;
    int unsigned classes;
    int unsigned voqs;
    int unsigned buffers;
    int unsigned store_cells;
    int unsigned window;
    int unsigned links;
    int unsigned groups;
    int unsigned flows;
  } bcf_cfg_t;

  localparam bcf_cfg_t BCF_CFG_FULL = '{
      nodes: 64,
      ports: 16,
      classes: 8,
      voqs: 8192,
      buffers: 32768,
      store_cells: 8192,
      window: 1024,
      links: 12,
      groups: 4096,
      flows: 8192
  };

  // The layout build keeps four destination and four source nodes.
  localparam bcf_cfg_t BCF_CFG_PNR = '{
      nodes: 64,
      ports: 16,
      classes: 8,
      voqs: 512,
      buffers: 2048,
      store_cells: 8192,
      window: 1024,
      links: 12,
      groups: 4096,
      flows: 512
  };

  // Widths
  localparam int unsigned NODE_W = 6;
  localparam int unsigned PORT_W = 4;
  localparam int unsigned CLASS_W = 3;
  localparam int unsigned DP_W = 2;
  localparam int unsigned GROUP_W = 12;
  localparam int unsigned INC_W = 2;
  localparam int unsigned SEQ_W = 12;
  localparam int unsigned WIN_W = 10;
  localparam int unsigned VOQ_W = NODE_W + PORT_W + CLASS_W;
  localparam int unsigned QUEUE_W = VOQ_W + 1;
  localparam int unsigned FLOW_W = NODE_W + PORT_W + CLASS_W;
  localparam int unsigned LOCAL_VOQ_W = PORT_W + CLASS_W;
  localparam int unsigned BUF_W = 15;
  localparam int unsigned STORE_W = 13;
  localparam int unsigned LEN_W = 14;
  localparam int unsigned VCOUNT_W = 8;
  localparam int unsigned CELLS_W = 8;
  localparam int unsigned GCOUNT_W = 10;
  localparam int unsigned BACKLOG_W = 9;
  localparam int unsigned LINKS = 12;
  localparam int unsigned NODES = 64;
  localparam int unsigned PORTS = 16;
  localparam int unsigned CLASSES = 8;
  localparam int unsigned DPS = 4;
  localparam int unsigned LINK_W = $clog2(LINKS);

  // Stream, cell and link words
  localparam int unsigned DATA_W = 1024;
  localparam int unsigned KEEP_W = DATA_W / 8;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned WORD_W = 128;
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam int unsigned CELL_WORDS = 16;
  localparam int unsigned CELL_W = CELL_WORDS * WORD_W;
  localparam int unsigned WORDS_W = 5;
  localparam int unsigned PAYLOAD_MAX = 240;
  localparam int unsigned PAYLOAD_W = 8;
  localparam int unsigned SEG_HDR_BYTES = 4;
  localparam int unsigned MSG_W = 32;
  // Message lanes between bcf_voq_ctl, bcf_ctl and bcf_egr_credit
  localparam int unsigned MSG_LANES = 2;
  localparam int unsigned MSGS_PER_CELL = PAYLOAD_MAX / (MSG_W / 8);

  // Packet limits
  localparam int unsigned PKT_MIN = 64;
  localparam int unsigned PKT_MAX = 9216;
  localparam int unsigned PKT_FULL_CELLS = 39;
  // Jobs end at row boundaries, so with one-cell grants every cell carries one 128-byte row, and the
  // first cell may be shared with the previous packet.
  localparam int unsigned PKT_MAX_CELLS = PKT_MAX / BEAT_BYTES + 1;
  localparam int unsigned JOB_MAX_CELLS = 16;

  // Queue numbering: unicast VOQ {node, port, class}, then one multicast queue per class
  localparam int unsigned MCAST_QUEUE_BASE = 1 << VOQ_W;

  // Ingress TUSER
  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic               mcast;
    logic [DP_W-1:0]    dp;
    logic [CLASS_W-1:0] tc;
    logic [PORT_W-1:0]  port;
    logic [NODE_W-1:0]  node;
  } bcf_in_user_t;

  localparam int unsigned IN_USER_W = $bits(bcf_in_user_t);

  // Egress TUSER
  typedef struct packed {
    logic               mcast;
    logic [NODE_W-1:0]  src;
    logic [CLASS_W-1:0] tc;
  } bcf_out_user_t;

  localparam int unsigned OUT_USER_W = $bits(bcf_out_user_t);

  // First word of a cell or link-control word
  typedef enum logic [1:0] {
    KIND_DATA    = 2'd0,
    KIND_CONTROL = 2'd1,
    KIND_LINK    = 2'd2,
    KIND_RSVD    = 2'd3
  } bcf_kind_e;

  localparam logic [PAYLOAD_W-1:0] SEG_NONE = 8'hff;

  // Cell header, bits [127:0] of word 0
  typedef struct packed {
    logic [31:0]          crc;
    logic [29:0]          rsvd2;
    logic                 answer;
    logic                 announce;
    logic [PAYLOAD_W-1:0] len;
    logic [PAYLOAD_W-1:0] first_seg;
    logic [VCOUNT_W-1:0]  vcount;
    logic                 rsvd1;
    logic [CLASS_W-1:0]   tc;
    logic [PORT_W-1:0]    port;
    logic [SEQ_W-1:0]     seq;
    logic [INC_W-1:0]     dst_inc;
    logic [INC_W-1:0]     src_inc;
    logic [NODE_W-1:0]    dst;
    logic [NODE_W-1:0]    src;
    logic                 rsvd0;
    logic                 mcast;
    bcf_kind_e            kind;
  } bcf_cell_hdr_t;

  // Link-control word
  typedef enum logic {
    SENDER_ADAPTER = 1'b0,
    SENDER_FABRIC  = 1'b1
  } bcf_sender_e;

  typedef struct packed {
    logic [31:0]       crc;
    logic [7:0]        rsvd2;
    logic [NODES-1:0]  reach;
    logic [7:0]        keepalive;
    logic [2:0]        rsvd1;
    logic              reach_valid;
    logic              xoff_ctl;
    logic              xoff_data;
    logic [NODE_W-1:0] node;
    logic              rsvd0;
    bcf_sender_e       sender;
    bcf_kind_e         kind;
  } bcf_lcw_t;

  // Segment header, 4 bytes ahead of every packet in a data cell payload
  localparam logic [7:0] SEG_MARK = 8'hb5;

  typedef struct packed {
    logic [7:0]       mark;
    logic [7:0]       rsvd;
    logic [DP_W-1:0]  dp;
    logic [LEN_W-1:0] len;
  } bcf_seg_hdr_t;

  // Control messages
  typedef enum logic [1:0] {
    STATUS_OFF    = 2'd0,
    STATUS_SLOW   = 2'd1,
    STATUS_NORMAL = 2'd2
  } bcf_status_e;

  typedef enum logic [2:0] {
    MSG_NONE   = 3'd0,
    MSG_GRANT  = 3'd1,
    MSG_RETURN = 3'd2,
    MSG_STATUS = 3'd3
  } bcf_msg_type_e;

  localparam int unsigned RETURN_W = 9;
  localparam int unsigned RETURN_TOTAL_W = 10;

  typedef struct packed {
    logic               vector;
    bcf_msg_type_e      kind;
    logic [PORT_W-1:0]  port;
    logic [CLASS_W-1:0] tc;
    logic [3:0]         cells_m1;
    logic [16:0]        rsvd;
  } bcf_msg_grant_t;

  typedef struct packed {
    logic                vector;
    bcf_msg_type_e       kind;
    logic [PORT_W-1:0]   port;
    logic [CLASS_W-1:0]  tc;
    logic [RETURN_W-1:0] cells;
    logic [RETURN_TOTAL_W-1:0] total;
    logic [1:0]          rsvd;
  } bcf_msg_return_t;

  typedef struct packed {
    logic                 vector;
    bcf_msg_type_e        kind;
    logic [PORT_W-1:0]    port;
    logic [CLASS_W-1:0]   tc;
    bcf_status_e          status;
    logic [GCOUNT_W-1:0]  received;
    logic [BACKLOG_W-1:0] backlog;
  } bcf_msg_status_t;

  typedef struct packed {
    bcf_status_e         status;
    logic [GCOUNT_W-1:0] received;
  } bcf_vec_entry_t;

  // Entries 2*index and 2*index+1 of the local VOQ number {port, class}
  typedef struct packed {
    logic                   vector;
    logic [LOCAL_VOQ_W-2:0] index;
    bcf_vec_entry_t         odd;
    bcf_vec_entry_t         even;
    logic                   rsvd;
  } bcf_msg_vector_t;

  localparam int unsigned VECTOR_MSGS = (1 << LOCAL_VOQ_W) / 2;

  // A status of 3 in a status message or in either entry of a vector message makes it malformed
  function automatic logic msg_status_legal(logic [MSG_W-1:0] msg);
    bcf_msg_status_t as_status;
    bcf_msg_vector_t as_vector;
    as_status = msg;
    as_vector = msg;
    if (as_vector.vector) begin
      return as_vector.odd.status <= STATUS_NORMAL && as_vector.even.status <= STATUS_NORMAL;
    end
    return as_status.kind != MSG_STATUS || as_status.status <= STATUS_NORMAL;
  endfunction

  // Run-time settings, driven by bcf_regs in the core domain
  typedef enum logic {
    MODE_FABRIC = 1'b0,
    MODE_MESH   = 1'b1
  } bcf_mode_e;

  typedef enum logic [1:0] {
    CREDIT_1K = 2'd0,
    CREDIT_2K = 2'd1,
    CREDIT_4K = 2'd2
  } bcf_credit_e;

  typedef struct packed {
    bcf_mode_e                              mode;
    logic [NODE_W-1:0]                      node;
    logic [INC_W-1:0]                       incarnation;
    logic                                   configured;
    logic                                   enable;
    logic [LINKS-1:0]                       link_mask;
    logic                                   classes8;
    bcf_credit_e                            credit;
    logic [15:0]                            reorder_timeout;
    logic [15:0]                            keepalive_interval;
    logic [7:0]                             link_up_words;
    logic [11:0]                            gather_wait;
    logic [15:0]                            refresh_period;
    logic [BACKLOG_W-1:0]                   slow_threshold;
    logic [19:0]                            age_limit;
    logic [19:0]                            writeoff_limit;
    logic [15:0]                            control_bound;
    logic [9:0]                             flow_limit;
    logic [19:0]                            idle_limit;
    logic [BUF_W-1:0]                       voq_cap;
    logic [CLASSES-1:0][BUF_W-1:0]          guaranteed;
    logic [CLASSES-1:0][DPS-1:0][BUF_W-1:0] shared_threshold;
    logic [PORTS-1:0][15:0]                 port_rate;
    logic [PORTS-1:0][STORE_W-1:0]          port_share;
    logic [CLASSES-1:0][7:0]                class_weight;
    logic [CLASSES-1:0]                     class_strict;
    logic [CLASSES-1:0][15:0]               mcast_rate;
    logic [STORE_W-1:0]                     mcast_share;
  } bcf_csr_t;

  // Interrupt causes
  typedef enum int unsigned {
    IRQ_LINK_DOWN     = 0,
    IRQ_LINK_UP       = 1,
    IRQ_MODE_DONE     = 2,
    IRQ_CRC_ERROR     = 3,
    IRQ_DROP          = 4,
    IRQ_REORDER_SKIP  = 5,
    IRQ_REASM_DISCARD = 6,
    IRQ_PEER_RESTART  = 7,
    IRQ_CREDIT_LOST   = 8,
    IRQ_COUNT         = 9
  } bcf_irq_e;

  // Indirect table and counter access from bcf_regs
  typedef enum logic [7:0] {
    TABLE_ING_COUNTERS  = 8'h01,
    TABLE_VOQ_STATE     = 8'h02,
    TABLE_GROUPS        = 8'h03,
    TABLE_LINK_COUNTERS = 8'h04,
    TABLE_CTL_COUNTERS  = 8'h05,
    TABLE_EGR_COUNTERS  = 8'h06,
    TABLE_PORT_CREDIT   = 8'h07,
    TABLE_FLOW_STATE    = 8'h08
  } bcf_table_e;

  typedef struct packed {
    bcf_table_e  table_id;
    logic [15:0] index;
    logic        write;
    logic [63:0] wdata;
  } bcf_tbl_req_t;

  typedef struct packed {
    logic        error;
    logic [63:0] rdata;
  } bcf_tbl_rsp_t;

  // ---------------------------------------------------------------------------
  // Unit interfaces
  // ---------------------------------------------------------------------------

  // begin ingress: bcf_ing_seg, bcf_ing_buf, bcf_voq_ctl, bcf_ing_sched

  // bcf_ing_seg to bcf_ing_buf: admission at the first beat
  typedef struct packed {
    logic [QUEUE_W-1:0] queue;
    logic [CLASS_W-1:0] tc;
    logic [DP_W-1:0]    dp;
  } bcf_adm_req_t;

  typedef struct packed {logic admit;} bcf_adm_rsp_t;

  // bcf_ing_seg to bcf_ing_buf: one beat of an admitted packet
  typedef struct packed {
    logic [DATA_W-1:0]  data;
    logic [7:0]         bytes;
    logic               first;
    logic               last;
    logic               abort;
    logic [QUEUE_W-1:0] queue;
    logic [CLASS_W-1:0] tc;
    logic [DP_W-1:0]    dp;
    logic [LEN_W-1:0]   len;
    logic [PORT_W-1:0]  port;
    logic [GROUP_W-1:0] group;
  } bcf_beat_t;

  // bcf_ing_buf to bcf_voq_ctl and bcf_ing_sched: a packet enqueued
  typedef struct packed {
    logic [QUEUE_W-1:0] queue;
    logic [LEN_W-1:0]   bytes;
  } bcf_enq_t;

  // bcf_voq_ctl to bcf_ing_sched: eligibility with allowance (0 = not eligible). settle marks the
  // one event that answers a job report; bcf_ing_sched ignores the other events for a VOQ from its
  // pick until that one arrives.
  typedef struct packed {
    logic [VOQ_W-1:0]   voq;
    logic [CELLS_W-1:0] allowance;
    logic               settle;
  } bcf_elig_t;

  // bcf_ing_sched to bcf_ing_buf: one dequeue job
  typedef struct packed {
    logic [QUEUE_W-1:0] queue;
    logic [4:0]         cells;
    logic               last;
  } bcf_job_t;

  // bcf_ing_buf to bcf_ing_sched: one buffer row of a job
  typedef struct packed {
    logic [DATA_W-1:0]  data;
    logic [7:0]         bytes;
    logic               pkt_first;
    logic               pkt_last;
    logic [LEN_W-1:0]   pkt_len;
    logic [DP_W-1:0]    pkt_dp;
    logic               job_last;
    logic               queue_empty;
    logic [QUEUE_W-1:0] queue;
  } bcf_row_t;

  // bcf_ing_sched to bcf_voq_ctl: what a job took
  typedef struct packed {
    logic [VOQ_W-1:0]   voq;
    logic [CELLS_W-1:0] cells;
    logic [22:0]        bytes;
    logic               last;
  } bcf_job_report_t;

  // bcf_ing_buf to the multicast engine: a packet enqueued in the multicast queue of class tc, with
  // the TUSER fields that its copies need
  typedef struct packed {
    logic [CLASS_W-1:0] tc;
    logic [PORT_W-1:0]  port;
    logic [GROUP_W-1:0] group;
    logic [LEN_W-1:0]   len;
  } bcf_mcast_enq_t;

  // Multicast engine to the group table in bcf_ing_sched, answered in order
  typedef struct packed {logic [GROUP_W-1:0] group;} bcf_group_req_t;

  typedef struct packed {logic [NODES-1:0] mask;} bcf_group_rsp_t;

  // Multicast engine to the dequeue engine: one job on the head packet of multicast queue tc. first
  // opens the queue, send reads and delivers the packet's rows, free frees its buffers and moves the
  // head past it. A job without send and with free is a release.
  typedef struct packed {
    logic [CLASS_W-1:0] tc;
    logic               first;
    logic               send;
    logic               free;
  } bcf_mcast_job_t;

  // Multicast engine to the packer: where the rows of the next copy job go
  localparam int unsigned COPY_CELLS_W = 6;

  typedef struct packed {
    logic [NODE_W-1:0] node;
    logic [PORT_W-1:0] port;
    logic [CLASS_W-1:0] tc;
    logic [VCOUNT_W-1:0] vcount;
    logic [COPY_CELLS_W-1:0] cells;
  } bcf_mcast_copy_t;

  // bcf_regs mode sequencer to bcf_voq_ctl: flush every unicast VOQ of these classes
  typedef struct packed {logic [CLASSES-1:0] classes;} bcf_voq_flush_t;

  // end ingress

  // begin fabric: bcf_spray, bcf_link, bcf_ctl

  // A whole cell on the 2,048-bit path; word 0 is the header
  typedef struct packed {
    logic [CELL_W-1:0]  data;
    logic [WORDS_W-1:0] words;
  } bcf_cell_t;

  // bcf_link to bcf_spray and bcf_regs
  typedef struct packed {
    logic             up;
    logic             xoff_data;
    logic             xoff_ctl;
    logic [NODES-1:0] reach;
  } bcf_link_state_t;

  // One TX or RX word at a link port
  typedef struct packed {
    logic [WORD_W-1:0] data;
    logic              start;
  } bcf_word_t;

  // end fabric

  // begin control: messages between bcf_ctl and the credit units
  typedef struct packed {
    logic [NODE_W-1:0] node;
    logic [MSG_W-1:0]  msg;
  } bcf_msg_t;

  // A peer whose incarnation moved on
  typedef struct packed {
    logic [NODE_W-1:0] node;
    logic [INC_W-1:0]  incarnation;
  } bcf_restart_t;

  // end control

  // begin egress: bcf_egr_reord, bcf_egr_reasm, bcf_egr_credit

  localparam int unsigned SEGS_PER_CELL = 4;

  // Cell store: slot[1:0] is the bank. The two store_rd events of one cycle must name different banks,
  // and store_data returns each cell STORE_RD_LATENCY cycles after its event.
  localparam int unsigned STORE_BANKS = 4;
  localparam int unsigned STORE_RD_PORTS = 2;
  localparam int unsigned STORE_RD_LATENCY = 3;

  // Parsed segment headers of one data cell. The first count headers are good. When bad is set, the
  // cell is broken from offset[count] on (offset 0 for a first_seg out of range).
  typedef struct packed {
    logic [PAYLOAD_W-1:0]                    len;
    logic [2:0]                              count;
    logic [SEGS_PER_CELL-1:0][PAYLOAD_W-1:0] offset;
    logic [SEGS_PER_CELL-1:0][LEN_W-1:0]     pkt_len;
    logic                                    bad;
  } bcf_segmap_t;

  typedef struct packed {
    logic [NODE_W-1:0]  src;
    logic [PORT_W-1:0]  port;
    logic [CLASS_W-1:0] tc;
  } bcf_flow_t;

  // bcf_egr_reord to bcf_egr_credit: a data cell consumed one cell of credit. stored is set when the
  // cell now holds a store cell that a later free event returns.
  typedef struct packed {
    bcf_flow_t flow;
    logic            mcast;
    logic            stored;
  } bcf_consume_t;

  // bcf_egr_reord to bcf_egr_reasm: one released window entry. A skipped entry has no cell and only
  // flow.src is known. An empty entry has no cell but flow, mcast and vcount are those of the cell
  // that was not stored. A drop entry is a waiting cell of a restarted source, to be freed unsent.
  typedef struct packed {
    logic [STORE_W-1:0]  slot;
    bcf_flow_t flow;
    logic                mcast;
    logic [VCOUNT_W-1:0] vcount;
    bcf_segmap_t         segmap;
    logic                skipped;
    logic                empty;
    logic                drop;
  } bcf_release_t;

  // bcf_egr_reasm store reads, one of two ports
  typedef struct packed {logic [STORE_W-1:0] slot;} bcf_store_rd_t;

  // bcf_egr_reasm to bcf_egr_reord and bcf_egr_credit: a store cell freed
  typedef struct packed {
    logic [STORE_W-1:0] slot;
    logic [PORT_W-1:0]  port;
    logic               mcast;
  } bcf_cell_free_t;

  // bcf_egr_reasm to bcf_egr_credit: a packet opened or closed on a flow
  typedef struct packed {
    bcf_flow_t flow;
    logic            open;
    logic            discard;
  } bcf_pkt_event_t;

  // end egress

endpackage
