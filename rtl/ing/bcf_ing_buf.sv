// Ingress packet buffer: 128-byte buffers in four single-port banks, per-queue linked lists
//
// We write one beat a cycle into a buffer taken from the free list of a bank that the dequeue
// engine does not read in that cycle, and link each buffer to its successor one beat later.
// A packet becomes visible when its enqueue passes the pointer pipeline, which also links it
// behind the queue's tail. A packet cut short by an empty free list, or aborted by bcf_ing_seg,
// goes onto a discard queue that the dequeue engine walks and frees between picks, and a
// mode-change flush parks the chains of the queues it empties in their pointer rows and later
// hands them to the same walk.
module bcf_ing_buf
  import bcf_pkg::*;
  import bcf_ing_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter type adm_req_t = bcf_adm_req_t,
    parameter type adm_rsp_t = bcf_adm_rsp_t,
    parameter type beat_t = bcf_beat_t,
    parameter type enq_t = bcf_enq_t,
    parameter type mcast_enq_t = bcf_mcast_enq_t,
    parameter type flush_t = bcf_voq_flush_t,
    parameter type job_t = bcf_job_t,
    parameter type mcast_job_t = bcf_mcast_job_t,
    parameter type row_t = bcf_row_t,
    parameter type tbl_req_t = bcf_tbl_req_t,
    parameter type tbl_rsp_t = bcf_tbl_rsp_t
) (
    input logic     clk,
    input logic     rst_n,
    input bcf_csr_t csr,

    input  logic     adm_req_valid,
    input  adm_req_t adm_req,
    output logic     adm_rsp_valid,
    output adm_rsp_t adm_rsp,

    input logic  beat_valid,
    input beat_t beat,

    output logic enq_valid,
    output enq_t enq,

    output logic                     mcast_enq_valid,
    output mcast_enq_t               mcast_enq,
    input  logic       [CLASSES-1:0] mcast_full,

    input  logic job_valid,
    output logic job_ready,
    input  job_t job,
    input  logic job_stop_valid,

    input  logic       mcast_job_valid,
    output logic       mcast_job_ready,
    input  mcast_job_t mcast_job,

    output logic row_valid,
    input  logic row_ready,
    output row_t row,

    output logic cut_valid,

    input  logic                 flush_valid,
    output logic                 flush_ready,
    input  flush_t               flush,
    output logic                 flush_done,
    output logic   [CLASSES-1:0] classes_empty,

    input  logic                     tbl_req_valid,
    input  tbl_req_t                 tbl_req,
    output logic                     tbl_rsp_valid,
    output tbl_rsp_t                 tbl_rsp,
    output logic     [IRQ_COUNT-1:0] irq_event,

    input  logic             held_query_valid,
    input  logic [VOQ_W-1:0] held_query,
    output logic             held_answer_valid,
    output logic [  BUF_W:0] held_answer
);

  localparam int unsigned BUFFERS = CFG.buffers;
  localparam int unsigned BANK_ROWS = BUFFERS / BUF_BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_ROWS);
  localparam int unsigned BANK_ROW_W = BUF_W - BUF_BANK_W;
  localparam int unsigned FREE_COUNT_W = $clog2(BANK_ROWS + 1);
  localparam int unsigned QUEUES = CFG.voqs + CFG.classes + 1;
  localparam int unsigned PTR_ROWS = (QUEUES + PTR_BANKS - 1) / PTR_BANKS;
  localparam int unsigned PTR_ADDR_W = $clog2(PTR_ROWS);
  localparam int unsigned CLOSE_DEPTH = 4;
  localparam int unsigned CLOSE_COUNT_W = $clog2(CLOSE_DEPTH + 1);
  localparam int unsigned OPEN_DEPTH = 4;
  localparam int unsigned OPEN_COUNT_W = $clog2(OPEN_DEPTH + 1);
  localparam logic [QINDEX_W-1:0] DISCARD_INDEX = QINDEX_W'(CFG.voqs + CFG.classes);

  if (BUFFERS % BUF_BANKS != 0 || BUFFERS > (1 << BUF_W)) begin : g_bad_buffers
    $error("bcf_ing_buf: %0d buffers do not fit four banks of %0d-bit numbers", BUFFERS, BUF_W);
  end

  // Table indices in TABLE_ING_COUNTERS
  localparam logic [15:0] INDEX_FLUSHED = 16'h0100;
  localparam logic [15:0] INDEX_GAUGE = 16'h0101;

  // Internal event counts, not in the table
  typedef enum int unsigned {
    COUNT_ENQUEUED      = 0,
    COUNT_REFUSED       = 1,
    COUNT_REFUSED_CAP   = 2,
    COUNT_CUT           = 3,
    COUNT_ROWS_READ     = 4,
    COUNT_DISCARD_FREED = 5,
    COUNT_JOBS          = 6,
    COUNTERS            = 7
  } counter_e;

  // Buffer accounting
  logic          [   CLASSES-1:0][COUNT_W-1:0] class_used;
  logic          [   COUNT_W-1:0]              discard_used;
  logic          [   COUNT_W-1:0]              used_total;
  logic          [   COUNT_W-1:0]              free_total;

  // Read side, from the dequeue engine
  logic                                        read_valid;
  logic          [     BUF_W-1:0]              read_buffer;
  logic          [BUF_BANK_W-1:0]              read_bank;
  logic                                        free_valid;
  bcf_ing_free_t                               free;
  logic                                        tail_free_valid;
  logic                                        tail_free_ready;
  bcf_ing_free_t                               tail_free;
  logic                                        tail_fire;

  assign read_bank = read_buffer[BUF_BANK_W-1:0];

  // Free lists. A bank hands out its rows in order after reset, then what comes back.
  logic [ BUF_BANKS-1:0]                   free_avail;
  logic [ BUF_BANKS-1:0][  BANK_ROW_W-1:0] free_head;
  logic [ BUF_BANKS-1:0]                   free_pop;
  logic [ BUF_BANKS-1:0]                   free_push;
  logic [ BUF_BANKS-1:0][  BANK_ROW_W-1:0] free_push_row;
  logic [ BUF_BANKS-1:0][FREE_COUNT_W-1:0] bank_free;

  logic [BUF_BANK_W-1:0]                   free_bank;
  logic [BUF_BANK_W-1:0]                   tail_bank;

  assign free_bank = free.buffer[BUF_BANK_W-1:0];
  assign tail_bank = tail_free.buffer[BUF_BANK_W-1:0];
  assign tail_free_ready = !(free_valid && free_bank == tail_bank);
  assign tail_fire = tail_free_valid && tail_free_ready;

  for (genvar bank = 0; bank < BUF_BANKS; bank++) begin : g_free
    logic [FREE_COUNT_W-1:0] fresh_row;
    logic                    fresh;
    logic                    queue_ready;
    logic                    queue_valid;
    logic [  BANK_ROW_W-1:0] queue_head;
    logic [FREE_COUNT_W-1:0] queue_count;

    assign free_push[bank] = free_valid && free_bank == bank || tail_fire && tail_bank == bank;
    assign free_push_row[bank] = free_valid && free_bank == bank ? free.buffer[BUF_W-1:BUF_BANK_W]
                                                                 : tail_free.buffer[BUF_W-1:BUF_BANK_W];
    assign fresh = 32'(fresh_row) < BANK_ROWS;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fresh_row <= '0;
      end else if (free_pop[bank] && fresh) begin
        fresh_row <= fresh_row + 1'b1;
      end
    end

    bcf_fifo #(
        .data_t (logic [BANK_ROW_W-1:0]),
        .DEPTH  (BANK_ROWS),
        .USE_RAM(1'b1)
    ) u_list (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (free_push[bank]),
        .in_ready   (queue_ready),
        .in         (free_push_row[bank]),
        .out_valid  (queue_valid),
        .out_ready  (free_pop[bank] && !fresh),
        .out        (queue_head),
        .count      (queue_count),
        .almost_full()
    );

    assign free_avail[bank] = fresh || queue_valid;
    assign free_head[bank]  = fresh ? BANK_ROW_W'(fresh_row) : queue_head;
    assign bank_free[bank]  = FREE_COUNT_W'(BANK_ROWS) - fresh_row + queue_count;

`ifndef SYNTHESIS
    free_list_has_room :
    assert property (@(posedge clk) disable iff (!rst_n) free_push[bank] |-> queue_ready);
`endif
  end

  // Writer: the bank read in this cycle is never written
  logic [ BUF_BANKS-1:0] write_choice;
  logic [ BUF_BANKS-1:0] write_grant;
  logic                  write_need;
  logic                  write_fire;
  logic                  cut_now;
  logic [BUF_BANK_W-1:0] write_bank;
  logic [     BUF_W-1:0] write_buffer;

  logic                  pkt_cut;
  logic [   BEATS_W-1:0] pkt_count;
  logic [     BUF_W-1:0] pkt_first;
  logic [     BUF_W-1:0] pkt_prev;
  logic                  pkt_lost;
  logic                  pkt_enq;

  assign write_choice = free_avail & ~(read_valid ? BUF_BANKS'(1) << read_bank : '0);
  assign write_need = beat_valid && !beat.abort && !pkt_cut;
  assign write_fire = write_need && write_choice != '0;
  assign cut_now = write_need && write_choice == '0;
  assign pkt_lost = beat_valid && beat.abort || cut_now;
  assign pkt_enq = write_fire && beat.last;

  bcf_rr_arb #(
      .N(BUF_BANKS)
  ) u_bank_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (write_choice),
      .advance(write_fire),
      .grant  (write_grant)
  );

  always_comb begin
    write_bank = '0;
    for (int unsigned bank = 0; bank < BUF_BANKS; bank++) begin
      if (write_grant[bank]) begin
        write_bank = BUF_BANK_W'(bank);
      end
    end
  end

  assign write_buffer = {free_head[write_bank], write_bank};
  assign free_pop = write_fire ? write_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_cut   <= 1'b0;
      pkt_count <= '0;
    end else if (beat_valid) begin
      if (beat.abort || beat.last) begin
        pkt_cut   <= 1'b0;
        pkt_count <= '0;
      end else if (cut_now) begin
        pkt_cut   <= 1'b1;
        pkt_count <= '0;
      end else if (write_fire) begin
        pkt_count <= pkt_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_fire) begin
      pkt_prev <= write_buffer;
      if (pkt_count == '0) begin
        pkt_first <= write_buffer;
      end
    end
  end

  // Buffer banks
  logic [BUF_BANKS-1:0][DATA_W-1:0] bank_rdata;

  for (genvar bank = 0; bank < BUF_BANKS; bank++) begin : g_bank
    logic reading;
    logic writing;

    assign reading = read_valid && read_bank == bank;
    assign writing = write_fire && write_bank == bank;

    bcf_ram_sp #(
        .WIDTH(DATA_W),
        .DEPTH(BANK_ROWS)
    ) u_ram (
        .clk(clk),
        .req(reading || writing),
        .we(writing),
        .addr (writing ? BANK_ADDR_W'(write_buffer[BUF_W-1:BUF_BANK_W])
                       : BANK_ADDR_W'(read_buffer[BUF_W-1:BUF_BANK_W])),
        .wdata(beat.data),
        .rdata(bank_rdata[bank])
    );
  end

  // Enqueue op, one cycle after the packet's last beat or its loss
  logic                          enq_op_valid;
  logic                          enq_op_discard;
  logic         [  QINDEX_W-1:0] enq_op_index;
  logic         [   QUEUE_W-1:0] enq_op_queue;
  logic         [    PORT_W-1:0] enq_op_port;
  logic         [   GROUP_W-1:0] enq_op_group;
  bcf_ing_enq_t                  enq_op;
  logic         [PTR_BANK_W-1:0] enq_op_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_op_valid <= 1'b0;
    end else begin
      enq_op_valid <= pkt_enq || pkt_lost && pkt_count != '0;
    end
  end

  always_ff @(posedge clk) begin
    enq_op_discard <= !pkt_enq;
    enq_op_queue   <= beat.queue;
    enq_op_port    <= beat.port;
    enq_op_group   <= beat.group;
    if (pkt_enq) begin
      enq_op_index <= queue_index(beat.queue, QINDEX_W'(CFG.voqs));
      enq_op.first <= pkt_count == '0 ? write_buffer : pkt_first;
      enq_op.last  <= write_buffer;
      enq_op.count <= pkt_count + 1'b1;
      enq_op.len   <= beat.len;
      enq_op.dp    <= beat.dp;
    end else begin
      enq_op_index <= DISCARD_INDEX;
      enq_op.first <= pkt_first;
      enq_op.last  <= pkt_prev;
      enq_op.count <= pkt_count;
      enq_op.len   <= LEN_W'(pkt_count) * LEN_W'(ROW_BYTES);
      enq_op.dp    <= '0;
    end
  end

  assign enq_op_bank = ptr_bank(enq_op_index);

  // Links inside a packet are written one beat late. An enqueue's link write lands two cycles
  // after the last beat, where the beat one cycle behind it is a first beat or none, so the two
  // writers never meet on the one write port.
  logic             link_hold_valid;
  logic [BUF_W-1:0] link_hold_addr;
  logic [BUF_W-1:0] link_hold_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_hold_valid <= 1'b0;
    end else begin
      link_hold_valid <= write_fire && pkt_count != '0;
    end
  end

  always_ff @(posedge clk) begin
    link_hold_addr <= pkt_prev;
    link_hold_next <= write_buffer;
  end

  logic          [PTR_BANKS-1:0]            ptr_link_we;
  logic          [PTR_BANKS-1:0][BUF_W-1:0] ptr_link_waddr;
  bcf_ing_link_t [PTR_BANKS-1:0]            ptr_link_wdata;
  logic                                     link_we;
  logic          [    BUF_W-1:0]            link_waddr;
  bcf_ing_link_t                            link_wdata;
  logic                                     link_re;
  logic          [    BUF_W-1:0]            link_raddr;
  bcf_ing_link_t                            link_rdata;

  always_comb begin
    link_we    = link_hold_valid;
    link_waddr = link_hold_addr;
    link_wdata = '{next: link_hold_next, len: '0, dp: '0};
    for (int unsigned bank = 0; bank < PTR_BANKS; bank++) begin
      if (ptr_link_we[bank]) begin
        link_we    = 1'b1;
        link_waddr = ptr_link_waddr[bank];
        link_wdata = ptr_link_wdata[bank];
      end
    end
  end

  bcf_ram_1r1w #(
      .WIDTH($bits(bcf_ing_link_t)),
      .DEPTH(BUFFERS)
  ) u_links (
      .clk  (clk),
      .we   (link_we),
      .waddr($clog2(BUFFERS)'(link_waddr)),
      .wdata(link_wdata),
      .re   (link_re),
      .raddr($clog2(BUFFERS)'(link_raddr)),
      .rdata(link_rdata)
  );

  // Pointer pipeline
  logic              [ PTR_BANKS-1:0]                    open_valid;
  bcf_ing_open_op_t                                      open_op;
  logic              [ PTR_BANKS-1:0][ OPEN_COUNT_W-1:0] open_count;
  logic              [ PTR_BANKS-1:0]                    open_room;
  logic              [ PTR_BANKS-1:0]                    close_valid;
  bcf_ing_close_op_t                                     close_op;
  logic              [ PTR_BANKS-1:0][CLOSE_COUNT_W-1:0] close_count;
  logic              [ PTR_BANKS-1:0]                    opened_valid;
  bcf_ing_opened_t   [ PTR_BANKS-1:0]                    opened;
  logic              [ PTR_BANKS-1:0]                    reopened_valid;
  logic              [ PTR_BANKS-1:0]                    closed_valid;
  logic              [ PTR_BANKS-1:0][        TAG_W-1:0] closed_tag;
  logic              [ PTR_BANKS-1:0]                    cap_flag;
  logic              [  QINDEX_W-1:0]                    adm_index;
  logic              [ PTR_BANKS-1:0]                    flush_op_valid;
  logic              [ PTR_BANKS-1:0]                    flush_op_ready;
  logic              [ PTR_ROW_W-1:0]                    flush_op_row;
  logic                                                  flush_op_take;
  logic              [ PTR_BANKS-1:0]                    flushed_valid;
  bcf_ing_flushed_t  [ PTR_BANKS-1:0]                    flushed;
  logic              [ PTR_BANKS-1:0]                    late_valid;
  logic              [ PTR_BANKS-1:0]                    late_ready;
  bcf_ing_late_t     [ PTR_BANKS-1:0]                    late;
  logic                                                  held_issue;
  logic              [  QINDEX_W-1:0]                    held_index;
  logic              [PTR_BANK_W-1:0]                    held_bank;
  logic              [ PTR_BANKS-1:0][      COUNT_W-1:0] held_count;

  for (genvar bank = 0; bank < PTR_BANKS; bank++) begin : g_ptr
    bcf_ing_ptr #(
        .ROWS       (PTR_ROWS),
        .OPEN_DEPTH (OPEN_DEPTH),
        .CLOSE_DEPTH(CLOSE_DEPTH)
    ) u_ptr (
        .clk           (clk),
        .rst_n         (rst_n),
        .voq_cap       (csr.voq_cap),
        .enq_valid     (enq_op_valid && enq_op_bank == bank),
        .enq_row       (ptr_row(enq_op_index)),
        .enq           (enq_op),
        .open_valid    (open_valid[bank]),
        .open_op       (open_op),
        .open_count    (open_count[bank]),
        .close_valid   (close_valid[bank]),
        .close_op      (close_op),
        .close_count   (close_count[bank]),
        .link_we       (ptr_link_we[bank]),
        .link_waddr    (ptr_link_waddr[bank]),
        .link_wdata    (ptr_link_wdata[bank]),
        .opened_valid  (opened_valid[bank]),
        .opened        (opened[bank]),
        .reopened_valid(reopened_valid[bank]),
        .closed_valid  (closed_valid[bank]),
        .closed_tag    (closed_tag[bank]),
        .flush_valid   (flush_op_valid[bank]),
        .flush_ready   (flush_op_ready[bank]),
        .flush_row     (flush_op_row),
        .flush_take    (flush_op_take),
        .flushed_valid (flushed_valid[bank]),
        .flushed       (flushed[bank]),
        .late_valid    (late_valid[bank]),
        .late_ready    (late_ready[bank]),
        .late          (late[bank]),
        .cap_row       (PTR_ADDR_W'(ptr_row(adm_index))),
        .cap_flag      (cap_flag[bank]),
        .held_valid    (held_issue && ptr_bank(held_index) == bank),
        .held_row      (PTR_ADDR_W'(ptr_row(held_index))),
        .held_count    (held_count[bank])
    );

    assign open_room[bank] = 32'(open_count[bank]) < OPEN_DEPTH;
  end

  // Enqueue events leave when the op has written its row
  logic                enq_next_valid;
  logic [ QUEUE_W-1:0] enq_next_queue;
  logic [QINDEX_W-1:0] enq_next_index;
  logic [   LEN_W-1:0] enq_next_len;
  logic [  PORT_W-1:0] enq_next_port;
  logic [ GROUP_W-1:0] enq_next_group;
  logic [QINDEX_W-1:0] enq_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_next_valid  <= 1'b0;
      enq_valid       <= 1'b0;
      mcast_enq_valid <= 1'b0;
    end else begin
      enq_next_valid  <= enq_op_valid && !enq_op_discard;
      enq_valid       <= enq_next_valid;
      mcast_enq_valid <= enq_next_valid && enq_next_queue[VOQ_W];
    end
  end

  always_ff @(posedge clk) begin
    enq_next_queue <= enq_op_queue;
    enq_next_index <= enq_op_index;
    enq_next_len <= enq_op.len;
    enq_next_port <= enq_op_port;
    enq_next_group <= enq_op_group;
    mcast_enq <= '{
        tc: enq_next_queue[CLASS_W-1:0],
        port: enq_next_port,
        group: enq_next_group,
        len: enq_next_len
    };
    enq.queue <= enq_next_queue;
    enq.bytes <= enq_next_len;
    enq_index <= enq_next_index;
  end

  // Mode-change flush
  logic                              list_valid;
  logic                              list_ready;
  bcf_ing_flush_list_t               list_head;
  logic                [       31:0] flushed_packets;
  logic                [CLASSES-1:0] inflight_any;

  bcf_ing_flush #(
      .CFG    (CFG),
      .flush_t(flush_t)
  ) u_flush (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush_valid      (flush_valid),
      .flush_ready      (flush_ready),
      .flush            (flush),
      .flush_done       (flush_done),
      .inflight_any     (inflight_any),
      .op_valid         (flush_op_valid),
      .op_ready         (flush_op_ready),
      .op_row           (flush_op_row),
      .op_take          (flush_op_take),
      .answer_valid_bank(flushed_valid),
      .answer_bank      (flushed),
      .late_valid_bank  (late_valid),
      .late_ready_bank  (late_ready),
      .late_bank        (late),
      .list_valid       (list_valid),
      .list_ready       (list_ready),
      .list_head        (list_head),
      .flushed_packets  (flushed_packets)
  );

  // Dequeue engine
  logic job_taken;

  bcf_ing_deq #(
      .CFG        (CFG),
      .job_t      (job_t),
      .mcast_job_t(mcast_job_t),
      .row_t      (row_t),
      .CLOSE_DEPTH(CLOSE_DEPTH)
  ) u_deq (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_valid       (job_valid),
      .job_ready       (job_ready),
      .job             (job),
      .job_stop        (job_stop_valid),
      .mcast_job_valid (mcast_job_valid),
      .mcast_job_ready (mcast_job_ready),
      .mcast_job       (mcast_job),
      .row_valid       (row_valid),
      .row_ready       (row_ready),
      .row             (row),
      .discard_waiting (discard_used != '0),
      .flush_list_valid(list_valid),
      .flush_list_ready(list_ready),
      .flush_list      (list_head),
      .open_valid      (open_valid),
      .open_op         (open_op),
      .open_room       (open_room),
      .close_valid     (close_valid),
      .close_op        (close_op),
      .close_count     (close_count),
      .opened_valid    (opened_valid),
      .opened          (opened),
      .reopened_valid  (reopened_valid),
      .closed_valid    (closed_valid),
      .closed_tag      (closed_tag),
      .enq_seen_valid  (enq_valid),
      .enq_seen        (enq_index),
      .link_re         (link_re),
      .link_raddr      (link_raddr),
      .link_rdata      (link_rdata),
      .read_valid      (read_valid),
      .read_buffer     (read_buffer),
      .read_data       (bank_rdata),
      .free_valid      (free_valid),
      .free            (free),
      .tail_free_valid (tail_free_valid),
      .tail_free_ready (tail_free_ready),
      .tail_free       (tail_free),
      .job_taken       (job_taken)
  );

  // Buffers are charged to a class when written and returned when freed. A lost packet moves its
  // buffers from its class to the discard count at once. Flushed lists stay with their class until
  // they are freed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_used   <= '0;
      discard_used <= '0;
    end else begin
      for (int unsigned tc = 0; tc < CLASSES; tc++) begin
        class_used[tc] <= class_used[tc]
            + COUNT_W'(write_fire && beat.tc == CLASS_W'(tc))
            - COUNT_W'(free_valid && !free.discard && free.tc == CLASS_W'(tc))
            - COUNT_W'(tail_fire && !tail_free.discard && tail_free.tc == CLASS_W'(tc))
            - (pkt_lost && beat.tc == CLASS_W'(tc) ? COUNT_W'(pkt_count) : '0);
      end
      discard_used <= discard_used + (pkt_lost ? COUNT_W'(pkt_count) : '0)
                    - COUNT_W'(free_valid && free.discard) - COUNT_W'(tail_fire && tail_free.discard);
    end
  end

  always_comb begin
    used_total = discard_used;
    free_total = '0;
    for (int unsigned tc = 0; tc < CLASSES; tc++) begin
      used_total += class_used[tc];
    end
    for (int unsigned bank = 0; bank < BUF_BANKS; bank++) begin
      free_total += COUNT_W'(bank_free[bank]);
    end
  end

  // Admission
  logic refused;
  logic refused_cap;

  bcf_ing_adm #(
      .CFG      (CFG),
      .adm_req_t(adm_req_t),
      .adm_rsp_t(adm_rsp_t)
  ) u_adm (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr            (csr),
      .adm_req_valid  (adm_req_valid),
      .adm_req        (adm_req),
      .adm_rsp_valid  (adm_rsp_valid),
      .adm_rsp        (adm_rsp),
      .class_used     (class_used),
      .mcast_full     (mcast_full),
      .cap_index      (adm_index),
      .cap_flag       (cap_flag),
      .last_beat_valid(beat_valid && beat.last),
      .last_beat_tc   (beat.tc),
      .refused        (refused),
      .refused_cap    (refused_cap),
      .inflight_any   (inflight_any),
      .classes_empty  (classes_empty)
  );

  // Counters and table port
  logic [COUNTERS-1:0][ 1:0] increment;
  logic [COUNTERS-1:0][31:0] counter;

  always_comb begin
    increment = '0;
    increment[COUNT_ENQUEUED] = 2'(enq_valid);
    increment[COUNT_REFUSED] = 2'(refused && !refused_cap);
    increment[COUNT_REFUSED_CAP] = 2'(refused_cap);
    increment[COUNT_CUT] = 2'(beat_valid && beat.last && !beat.abort && (pkt_cut || cut_now));
    increment[COUNT_ROWS_READ] = 2'(read_valid);
    increment[COUNT_DISCARD_FREED] = 2'(free_valid && free.discard)
                                   + 2'(tail_fire && tail_free.discard);
    increment[COUNT_JOBS] = 2'(job_taken);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter <= '0;
    end else begin
      for (int unsigned index = 0; index < COUNTERS; index++) begin
        counter[index] <= counter[index] + 32'(increment[index]);
      end
    end
  end

  // Cuts are counted by bcf_ing_seg, which owns the drop counters
  assign cut_valid = increment[COUNT_CUT] != '0;

  // Table port
  logic table_hit;

  assign table_hit = tbl_req_valid && tbl_req.table_id == TABLE_ING_COUNTERS
                   && (tbl_req.index == INDEX_FLUSHED || tbl_req.index == INDEX_GAUGE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp_valid <= 1'b0;
      tbl_rsp       <= '0;
      irq_event     <= '0;
    end else begin
      tbl_rsp_valid <= table_hit;
      tbl_rsp.error <= tbl_req.write;
      tbl_rsp.rdata <= '0;
      if (!tbl_req.write && tbl_req.index == INDEX_FLUSHED) begin
        tbl_rsp.rdata[31:0] <= flushed_packets;
      end
      if (!tbl_req.write && tbl_req.index == INDEX_GAUGE) begin
        tbl_rsp.rdata[15:0]  <= 16'(free_total);
        tbl_rsp.rdata[47:32] <= 16'(used_total);
      end
      irq_event           <= '0;
      irq_event[IRQ_DROP] <= refused || increment[COUNT_CUT] != '0;
    end
  end

  // Buffers held by a VOQ, for bcf_voq_ctl's VOQ_STATE entry, three cycles after the query
  logic held_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_issue        <= 1'b0;
      held_read         <= 1'b0;
      held_answer_valid <= 1'b0;
    end else begin
      held_issue        <= held_query_valid;
      held_read         <= held_issue;
      held_answer_valid <= held_read;
    end
  end

  always_ff @(posedge clk) begin
    held_index  <= QINDEX_W'(held_query);
    held_bank   <= ptr_bank(held_index);
    held_answer <= held_count[held_bank];
  end

  // Assertions
`ifndef SYNTHESIS
  // Ownership of every buffer, kept apart from the free lists
  localparam int unsigned OWNED_W = $clog2(BUFFERS);

  logic               check_owned [BUFFERS];
  logic [OWNED_W-1:0] owned_write;
  logic [OWNED_W-1:0] owned_free;
  logic [OWNED_W-1:0] owned_tail;

  assign owned_write = OWNED_W'(write_buffer);
  assign owned_free  = OWNED_W'(free.buffer);
  assign owned_tail  = OWNED_W'(tail_free.buffer);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_owned <= '{default: 1'b0};
    end else begin
      if (write_fire) begin
        check_owned[owned_write] <= 1'b1;
      end
      if (free_valid) begin
        check_owned[owned_free] <= 1'b0;
      end
      if (tail_fire) begin
        check_owned[owned_tail] <= 1'b0;
      end
    end
  end

  buffer_taken_while_free :
  assert property (@(posedge clk) disable iff (!rst_n) write_fire |-> !check_owned[owned_write]);
  buffer_freed_while_owned :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> check_owned[owned_free]);
  tail_freed_while_owned :
  assert property (@(posedge clk) disable iff (!rst_n) tail_fire |-> check_owned[owned_tail]);
  two_frees_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_valid && tail_fire |-> free.buffer != tail_free.buffer);
  buffers_add_up :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(used_total) + 32'(free_total) == BUFFERS);
  read_and_write_use_different_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_valid && write_fire |-> read_bank != write_bank);
  link_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) link_we |-> 32'(link_waddr) < BUFFERS);
  link_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) link_re |-> 32'(link_raddr) < BUFFERS);
  one_link_write_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({link_hold_valid, ptr_link_we}));
  one_free_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_valid && tail_fire |-> free_bank != tail_bank);
  beat_starts_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid && beat.first |-> pkt_count == '0 && !pkt_cut);
  beat_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid && !beat.first && !beat.abort |-> pkt_count != '0 || pkt_cut);
  full_beats_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid && !beat.last |-> 32'(beat.bytes) == ROW_BYTES);
  abort_ends_packet :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && beat.abort |-> beat.last);
  packet_fits :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pkt_count) <= PKT_MAX_BEATS);
  unicast_queue_exists :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid && !beat.queue[VOQ_W] |-> 32'(beat.queue) < CFG.voqs);
  no_enq_in_reset :
  assert property (@(posedge clk) !rst_n |-> !enq_valid);
`endif

endmodule
