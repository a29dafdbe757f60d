// Ingress scheduler: VOQ picker, dequeue jobs and cell packer
//
// bcf_ing_pick chooses a credited VOQ whose destination is ready, bcf_ing_issue works the pick's
// allowance as dequeue jobs for bcf_ing_buf, and bcf_ing_pack turns the returned rows into cells
// for bcf_spray and reports what each pick took to bcf_voq_ctl. A VOQ stays out of the picker
// from its pick until bcf_voq_ctl answers the report with a settling eligibility event. The
// multicast group table lives here too. Software reads and writes it through the table port, and
// it is cleared after reset, before the unit reports itself initialized.
module bcf_ing_sched
  import bcf_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter type elig_t = bcf_elig_t,
    parameter type enq_t = bcf_enq_t,
    parameter type job_t = bcf_job_t,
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

    // Multicast enqueues have no user until replication is built
    /* verilator lint_off UNUSEDSIGNAL */
    input logic enq_valid,
    input enq_t enq,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [NODES-1:0] ready_vec,

    output logic job_valid,
    input  logic job_ready,
    output job_t job,
    output logic job_stop,

    input  logic row_valid,
    output logic row_ready,
    input  row_t row,

    output logic    job_report_valid,
    output report_t job_report,

    output logic  data_cell_valid,
    input  logic  data_cell_ready,
    output cell_t data_cell,

    input logic                            restart_valid,
    input restart_t                        restart,
    input logic     [NODES-1:0][INC_W-1:0] peer_inc,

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

  assign elig_ready = init_done;

  // Multicast class queues have their slot in the picker but no requests until replication is
  // built, so their request vector is held at zero here.
  bcf_ing_pick #(
      .CFG   (CFG),
      .elig_t(elig_t)
  ) u_pick (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (csr.enable),
      .elig_valid    (elig_valid && elig_ready),
      .elig          (elig),
      .ready_vec     (ready_vec),
      .mcast_req     ('0),
      .pick_valid    (pick_valid),
      .pick_ready    (pick_ready),
      .pick_queue    (pick_queue),
      .pick_allowance(pick_allowance)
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
      .ready_vec     (ready_vec),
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

  // Packer
  bcf_ing_pack #(
      .CFG      (CFG),
      .row_t    (row_t),
      .report_t (report_t),
      .cell_t   (cell_t),
      .restart_t(restart_t)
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
      .peer_inc        (peer_inc)
  );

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

  logic [COUNT_TOTAL-1:0]       count_event;
  logic [COUNT_TOTAL-1:0][31:0] counter;

  assign count_event[COUNT_CELLS]   = data_cell_valid && data_cell_ready;
  assign count_event[COUNT_PICKS]   = pick_valid && pick_ready;
  assign count_event[COUNT_JOBS]    = job_valid && job_ready;
  assign count_event[COUNT_STOPS]   = job_stop;
  assign count_event[COUNT_CANCELS] = cancel;
  assign count_event[COUNT_REPORTS] = job_report_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter <= '0;
    end else begin
      for (int index = 0; index < COUNT_TOTAL; index++) begin
        counter[index] <= counter[index] + 32'(count_event[index]);
      end
    end
  end

  // Multicast group table
  localparam int unsigned GROUPS = CFG.groups;
  localparam int unsigned GROUP_ADDR_W = $clog2(GROUPS);

  logic [GROUP_ADDR_W-1:0] clear_index;
  logic                    group_write;
  logic                    group_read;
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

  bcf_ram_1r1w #(
      .WIDTH(64),
      .DEPTH(GROUPS)
  ) u_groups (
      .clk  (clk),
      .we   (groups_clearing || group_write),
      .waddr(groups_clearing ? clear_index : tbl_req.index[GROUP_ADDR_W-1:0]),
      .wdata(groups_clearing ? '0 : tbl_req.wdata),
      .re   (group_read),
      .raddr(tbl_req.index[GROUP_ADDR_W-1:0]),
      .rdata(group_rdata)
  );

  // Table port
  // Counters are read-only, so a write answers with an error. The group table answers with an
  // error while it is being cleared, because the clear owns its write port until then.
  localparam logic [15:0] ING_UNICAST_CELLS = 16'h0300;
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

  assign table_offset = tbl_req.index - COUNTER_BASE;
  assign counter_hit = tbl_req_valid && tbl_req.table_id == TABLE_ING_COUNTERS
                     && tbl_req.index >= COUNTER_BASE && 32'(table_offset) < COUNT_TOTAL;
  assign spec_hit = tbl_req_valid && tbl_req.table_id == TABLE_ING_COUNTERS
                  && tbl_req.index >= ING_UNICAST_CELLS && tbl_req.index <= ING_MCAST_EMPTY_GROUP;
  assign group_hit = tbl_req_valid && tbl_req.table_id == TABLE_GROUPS;
  assign group_ok = group_hit && 32'(tbl_req.index) < GROUPS && !groups_clearing;
  assign group_write = group_ok && tbl_req.write;
  assign group_read = group_ok && !tbl_req.write;

  // Multicast is not replicated yet, so its three counters read 0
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
      end else if (spec_hit && !tbl_req.write && tbl_req.index == ING_UNICAST_CELLS) begin
        answer_data <= 64'(counter[COUNT_CELLS]);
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

  assign irq_event = '0;

  // Assertions
`ifndef SYNTHESIS
  no_elig_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !elig_ready);
  one_table_range :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {counter_hit, spec_hit, group_hit}
  ));
  no_group_write_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) groups_clearing |-> !group_write);
`endif

endmodule
