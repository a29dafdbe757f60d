// Ingress scheduler: VOQ picker, dequeue jobs and cell packer
//
// bcf_ing_pick chooses a credited VOQ whose destination is ready, bcf_ing_issue works the pick's
// allowance as dequeue jobs for bcf_ing_buf, and bcf_ing_pack turns the returned rows into cells
// for bcf_spray and reports what each pick took to bcf_voq_ctl. A VOQ stays out of the picker
// from its pick until bcf_voq_ctl answers the report with a settling eligibility event.
// bcf_ing_mcast turns queued multicast packets into copy jobs on the second job port of
// bcf_ing_buf and copies for the packer, reading its masks from the group table here. Software
// shares that table's read port and goes first. The table is cleared after reset, before the unit
// reports itself initialized.
module bcf_ing_sched
  import bcf_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter type elig_t = bcf_elig_t,
    parameter type mcast_enq_t = bcf_mcast_enq_t,
    parameter type job_t = bcf_job_t,
    parameter type mcast_job_t = bcf_mcast_job_t,
    parameter type copy_t = bcf_mcast_copy_t,
    parameter type flush_t = bcf_voq_flush_t,
    parameter type row_t = bcf_row_t,
    parameter type report_t = bcf_job_report_t,
    parameter type cell_t = bcf_cell_t,
    parameter type restart_t = bcf_restart_t,
    parameter type tbl_req_t = bcf_tbl_req_t,
    parameter type tbl_rsp_t = bcf_tbl_rsp_t,
    parameter logic [15:0] COUNTER_BASE = 16'h0030
) (
    input logic     clk,
    input logic     rst_n,
    input bcf_csr_t csr,

    input  logic  elig_valid,
    output logic  elig_ready,
    input  elig_t elig,

    input logic [NODES-1:0] ready_vec,
    input logic [NODES-1:0] peer_known,

    output logic job_valid,
    input  logic job_ready,
    output job_t job,
    output logic job_stop,

    input  logic                     mcast_enq_valid,
    input  mcast_enq_t               mcast_enq,
    output logic       [CLASSES-1:0] mcast_full,
    output logic                     mcast_job_valid,
    input  logic                     mcast_job_ready,
    output mcast_job_t               mcast_job,
    input  logic                     mcast_flush_valid,
    input  flush_t                   mcast_flush,
    output logic                     mcast_flush_done,

    input  logic row_valid,
    output logic row_ready,
    input  row_t row,

    output logic    job_report_valid,
    output report_t job_report,

    output logic             release_valid,
    input  logic             release_ready,
    output logic [VOQ_W-1:0] release_voq,

    output logic  data_cell_valid,
    input  logic  data_cell_ready,
    output cell_t data_cell,

    input logic                            restart_valid,
    input restart_t                        restart,
    input logic     [NODES-1:0][INC_W-1:0] peer_inc,
    input logic                            restart_done_valid,
    // Only the node of a finished restart is read
    /* verilator lint_off UNUSEDSIGNAL */
    input restart_t                        restart_done,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                     tbl_req_valid,
    input  tbl_req_t                 tbl_req,
    output logic                     tbl_rsp_valid,
    output tbl_rsp_t                 tbl_rsp,
    output logic     [IRQ_COUNT-1:0] irq_event,
    output logic                     init_done
);

  localparam int unsigned JOB_CELLS_W = $clog2(JOB_MAX_CELLS + 1);

  logic pack_init_done;
  logic groups_clearing;

  assign init_done = pack_init_done && !groups_clearing;

  // Picker
  logic               pick_valid;
  logic               pick_ready;
  logic [QUEUE_W-1:0] pick_queue;
  logic [CELLS_W-1:0] pick_allowance;
  logic [  NODES-1:0] cut_vec;
  logic [  NODES-1:0] issue_ready;

  // Picks cut by a peer restart are closed like picks toward an unready node
  assign issue_ready = ready_vec & ~cut_vec;

  // Releases wait here while bcf_voq_ctl has no free event slot. An elig reaches the queue as a
  // release three cycles after it is taken, so eligs are held while fewer than four places are free.
  localparam int unsigned RELEASE_DEPTH = 8;
  localparam int unsigned RELEASE_LAG = 4;

  logic             pick_release_valid;
  logic [VOQ_W-1:0] pick_release_voq;
  logic             release_in_ready;
  logic             release_crowded;

  assign elig_ready = init_done && !release_crowded;

  // Multicast jobs bypass the picker, which keeps unicast at one pick per cycle, so its
  // multicast slot never requests.
  bcf_ing_pick #(
      .CFG   (CFG),
      .elig_t(elig_t)
  ) u_pick (
      .clk               (clk),
      .rst_n             (rst_n),
      .enable            (csr.enable),
      .elig_valid        (elig_valid && elig_ready),
      .elig              (elig),
      .ready_vec         (ready_vec),
      .mcast_req         ('0),
      .pick_valid        (pick_valid),
      .pick_ready        (pick_ready),
      .pick_queue        (pick_queue),
      .pick_allowance    (pick_allowance),
      .release_valid     (pick_release_valid),
      .release_voq       (pick_release_voq),
      .restart_valid     (restart_valid),
      .restart_node      (restart.node),
      .restart_done_valid(restart_done_valid),
      .restart_done_node (restart_done.node),
      .pick_end_valid    (job_report_valid),
      .pick_end_node     (job_report.voq[VOQ_W-1-:NODE_W]),
      .cut_vec           (cut_vec)
  );

  bcf_fifo #(
      .data_t     (logic [VOQ_W-1:0]),
      .DEPTH      (RELEASE_DEPTH),
      .ALMOST_FULL(RELEASE_DEPTH - RELEASE_LAG + 1)
  ) u_release (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (pick_release_valid),
      .in_ready   (release_in_ready),
      .in         (pick_release_voq),
      .out_valid  (release_valid),
      .out_ready  (release_ready),
      .out        (release_voq),
      .count      (),
      .almost_full(release_crowded)
  );

  // Jobs
  logic                   close_valid;
  logic [    QUEUE_W-1:0] close_queue;
  logic                   track_valid;
  logic                   track_ready;
  logic [    QUEUE_W-1:0] track_queue;
  logic [JOB_CELLS_W-1:0] track_cells;
  logic                   track_first;
  logic                   track_last;
  logic                   cancel;

  bcf_ing_issue #(
      .job_t(job_t)
  ) u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .pick_valid    (pick_valid),
      .pick_ready    (pick_ready),
      .pick_queue    (pick_queue),
      .pick_allowance(pick_allowance),
      .ready_vec     (issue_ready),
      .close_valid   (close_valid),
      .close_queue   (close_queue),
      .job_valid     (job_valid),
      .job_ready     (job_ready),
      .job           (job),
      .track_valid   (track_valid),
      .track_ready   (track_ready),
      .track_queue   (track_queue),
      .track_cells   (track_cells),
      .track_first   (track_first),
      .track_last    (track_last),
      .cancel        (cancel)
  );

  // Multicast replication
  // A node takes copies only once we know its incarnation. Before that the egress drops them, and
  // the sequence numbers they used would later look stale there.
  logic                  group_req_valid;
  logic                  group_req_ready;
  bcf_group_req_t        group_req;
  logic                  group_rsp_valid;
  bcf_group_rsp_t        group_rsp;
  logic                  copy_valid;
  logic                  copy_ready;
  copy_t                 copy;
  logic           [31:0] mcast_dropped;
  logic           [31:0] mcast_empty;
  logic                  mcast_irq_drop;

  bcf_ing_mcast #(
      .CFG    (CFG),
      .enq_t  (mcast_enq_t),
      .job_t  (mcast_job_t),
      .copy_t (copy_t),
      .flush_t(flush_t)
  ) u_mcast (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr            (csr),
      .enq_valid      (mcast_enq_valid),
      .enq            (mcast_enq),
      .mcast_full     (mcast_full),
      .ready_vec      (ready_vec & peer_known),
      .group_req_valid(group_req_valid),
      .group_req_ready(group_req_ready),
      .group_req      (group_req),
      .group_rsp_valid(group_rsp_valid),
      .group_rsp      (group_rsp),
      .job_valid      (mcast_job_valid),
      .job_ready      (mcast_job_ready),
      .job            (mcast_job),
      .copy_valid     (copy_valid),
      .copy_ready     (copy_ready),
      .copy           (copy),
      .flush_valid    (mcast_flush_valid),
      .flush          (mcast_flush),
      .flush_done     (mcast_flush_done),
      .dropped_count  (mcast_dropped),
      .empty_count    (mcast_empty),
      .irq_drop       (mcast_irq_drop)
  );

  // Packer
  bcf_ing_pack #(
      .CFG      (CFG),
      .row_t    (row_t),
      .report_t (report_t),
      .cell_t   (cell_t),
      .restart_t(restart_t),
      .copy_t   (copy_t)
  ) u_pack (
      .clk             (clk),
      .rst_n           (rst_n),
      .node            (csr.node),
      .incarnation     (csr.incarnation),
      .init_done       (pack_init_done),
      .row_valid       (row_valid),
      .row_ready       (row_ready),
      .row             (row),
      .track_valid     (track_valid),
      .track_ready     (track_ready),
      .track_queue     (track_queue),
      .track_cells     (track_cells),
      .track_first     (track_first),
      .track_last      (track_last),
      .ready_vec       (ready_vec),
      .job_stop        (job_stop),
      .close_valid     (close_valid),
      .close_queue     (close_queue),
      .job_report_valid(job_report_valid),
      .job_report      (job_report),
      .data_cell_valid (data_cell_valid),
      .data_cell_ready (data_cell_ready),
      .data_cell       (data_cell),
      .restart_valid   (restart_valid),
      .restart         (restart),
      .peer_inc        (peer_inc),
      .cut_vec         (cut_vec),
      .copy_valid      (copy_valid),
      .copy            (copy)
  );

  // The packer takes a copy with the first row of its job, the only multicast row with pkt_first
  assign copy_ready = row_valid && row_ready && row.queue[VOQ_W] && row.pkt_first;

  // Diagnostic counters, read in TABLE_ING_COUNTERS from COUNTER_BASE on
  typedef enum int unsigned {
    COUNT_CELLS   = 0,
    COUNT_PICKS   = 1,
    COUNT_JOBS    = 2,
    COUNT_STOPS   = 3,
    COUNT_CANCELS = 4,
    COUNT_REPORTS = 5,
    COUNT_TOTAL   = 6
  } counter_e;

  logic          [COUNT_TOTAL-1:0]       count_event;
  logic          [COUNT_TOTAL-1:0][31:0] counter;
  logic                                  cell_sent;
  bcf_cell_hdr_t                         cell_header;
  logic          [           31:0]       unicast_cells;
  logic          [           31:0]       mcast_cells;

  assign cell_sent = data_cell_valid && data_cell_ready;
  assign cell_header = bcf_cell_hdr_t'(data_cell.data[WORD_W-1:0]);

  assign count_event[COUNT_CELLS]   = cell_sent;
  assign count_event[COUNT_PICKS]   = pick_valid && pick_ready;
  assign count_event[COUNT_JOBS]    = job_valid && job_ready;
  assign count_event[COUNT_STOPS]   = job_stop;
  assign count_event[COUNT_CANCELS] = cancel;
  assign count_event[COUNT_REPORTS] = job_report_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter       <= '0;
      unicast_cells <= '0;
      mcast_cells   <= '0;
    end else begin
      // Each event selects the incremented count instead of entering the carry chain, because
      // several events come late from the ports
      for (int index = 0; index < COUNT_TOTAL; index++) begin
        if (count_event[index]) begin
          counter[index] <= counter[index] + 1'b1;
        end
      end
      if (cell_sent && !cell_header.mcast) begin
        unicast_cells <= unicast_cells + 1'b1;
      end
      if (cell_sent && cell_header.mcast) begin
        mcast_cells <= mcast_cells + 1'b1;
      end
    end
  end

  // Multicast group table
  localparam int unsigned GROUPS = CFG.groups;
  localparam int unsigned GROUP_ADDR_W = $clog2(GROUPS);

  logic [GROUP_ADDR_W-1:0] clear_index;
  logic                    group_write;
  logic                    group_read;
  logic                    engine_read;
  logic [            63:0] group_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      groups_clearing <= 1'b1;
      clear_index     <= '0;
    end else if (groups_clearing) begin
      clear_index     <= clear_index + 1'b1;
      groups_clearing <= 32'(clear_index) != GROUPS - 1;
    end
  end

  // Software's read goes first and the engine's read waits a cycle. Read data holds only until
  // the next read, so the engine's answer is flagged in the cycle after its read, when it takes it.
  assign group_req_ready = !groups_clearing && !group_read;
  assign engine_read = group_req_valid && group_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_rsp_valid <= 1'b0;
    end else begin
      group_rsp_valid <= engine_read;
    end
  end

  assign group_rsp.mask = group_rdata[NODES-1:0];

  bcf_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(GROUPS)
  ) u_groups (
      .clk  (clk),
      .we   (groups_clearing || group_write),
      .waddr(groups_clearing ? clear_index : tbl_req.index[GROUP_ADDR_W-1:0]),
      .wdata(groups_clearing ? '0 : tbl_req.wdata),
      .re   (group_read || engine_read),
      .raddr(group_read ? tbl_req.index[GROUP_ADDR_W-1:0] : group_req.group[GROUP_ADDR_W-1:0]),
      .rdata(group_rdata)
  );

  // Table port
  // Counters are read-only, so a write answers with an error. The group table answers with an
  // error while it is being cleared, because the clear owns its write port until then.
  localparam logic [15:0] ING_UNICAST_CELLS = 16'h0300;
  localparam logic [15:0] ING_MCAST_CELLS = 16'h0301;
  localparam logic [15:0] ING_MCAST_DROPPED = 16'h0302;
  localparam logic [15:0] ING_MCAST_EMPTY_GROUP = 16'h0303;

  logic        counter_hit;
  logic        spec_hit;
  logic        group_hit;
  logic        group_ok;
  logic [15:0] table_offset;
  logic        answer_valid;
  logic        answer_error;
  logic        answer_group;
  logic [63:0] answer_data;
  logic [31:0] spec_count;

  assign table_offset = tbl_req.index - COUNTER_BASE;
  assign counter_hit = tbl_req_valid && tbl_req.table_id == TABLE_ING_COUNTERS
                     && tbl_req.index >= COUNTER_BASE && 32'(table_offset) < COUNT_TOTAL;
  assign spec_hit = tbl_req_valid && tbl_req.table_id == TABLE_ING_COUNTERS
                  && tbl_req.index >= ING_UNICAST_CELLS && tbl_req.index <= ING_MCAST_EMPTY_GROUP;
  assign group_hit = tbl_req_valid && tbl_req.table_id == TABLE_GROUPS;
  assign group_ok = group_hit && 32'(tbl_req.index) < GROUPS && !groups_clearing;
  assign group_write = group_ok && tbl_req.write;
  assign group_read = group_ok && !tbl_req.write;

  always_comb begin
    unique case (tbl_req.index[1:0])
      ING_UNICAST_CELLS[1:0]: spec_count = unicast_cells;
      ING_MCAST_CELLS[1:0]:   spec_count = mcast_cells;
      ING_MCAST_DROPPED[1:0]: spec_count = mcast_dropped;
      default:                spec_count = mcast_empty;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid  <= 1'b0;
      answer_error  <= 1'b0;
      answer_group  <= 1'b0;
      answer_data   <= '0;
      tbl_rsp_valid <= 1'b0;
      tbl_rsp       <= '0;
    end else begin
      answer_valid <= counter_hit || spec_hit || group_hit;
      answer_error <= (counter_hit || spec_hit) && tbl_req.write || group_hit && !group_ok;
      answer_group <= group_read;
      if (counter_hit && !tbl_req.write) begin
        answer_data <= 64'(counter[table_offset[2:0]]);
      end else if (spec_hit && !tbl_req.write) begin
        answer_data <= 64'(spec_count);
      end else begin
        answer_data <= '0;
      end

      tbl_rsp_valid <= answer_valid;
      if (answer_valid) begin
        tbl_rsp.error <= answer_error;
        tbl_rsp.rdata <= answer_error ? '0 : answer_group ? group_rdata : answer_data;
      end
    end
  end

  always_comb begin
    irq_event = '0;
    irq_event[IRQ_DROP] = mcast_irq_drop;
  end

  // Assertions
`ifndef SYNTHESIS
  no_elig_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !elig_ready);
  release_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) pick_release_valid |-> release_in_ready);
  release_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid && !release_ready |=> release_valid && $stable(
      release_voq
  ));
  one_table_range :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {counter_hit, spec_hit, group_hit}
  ));
  no_group_write_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) groups_clearing |-> !group_write);
  one_group_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(group_read && engine_read));
`endif

endmodule
