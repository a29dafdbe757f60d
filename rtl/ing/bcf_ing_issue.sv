// Dequeue job issue
//
// We turn each pick into jobs of up to 16 cells and issue them ahead of bcf_ing_buf, so the jobs
// of a pick and the first job of the next pick follow without a gap. Before every job we check the
// destination in ready_vec. A pick whose destination is not ready, or whose rows showed a stop or
// an empty queue, is closed with a job of zero cells, which bcf_ing_buf answers with one empty row.
// Every issued job is also queued for the packer, which matches the rows against it.
module bcf_ing_issue
  import bcf_pkg::*;
#(
    parameter type job_t = bcf_job_t,
    parameter int unsigned TRACK_DEPTH = 16,
    parameter int unsigned JOB_EXPOSURE = 4,
    parameter int unsigned EXPOSURE_LIMIT = 10,
    localparam int unsigned JOB_CELLS_W = $clog2(JOB_MAX_CELLS + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic               pick_valid,
    output logic               pick_ready,
    input  logic [QUEUE_W-1:0] pick_queue,
    input  logic [CELLS_W-1:0] pick_allowance,

    input logic [NODES-1:0] ready_vec,

    input logic               close_valid,
    input logic [QUEUE_W-1:0] close_queue,

    output logic job_valid,
    input  logic job_ready,
    output job_t job,

    output logic                   track_valid,
    input  logic                   track_ready,
    output logic [    QUEUE_W-1:0] track_queue,
    output logic [JOB_CELLS_W-1:0] track_cells,
    output logic                   track_first,
    output logic                   track_last,

    output logic cancel
);

  typedef struct packed {
    logic [QUEUE_W-1:0]     id;
    logic [JOB_CELLS_W-1:0] cells;
    logic                   first;
    logic                   last;
  } track_t;

  // Pick being worked
  logic                   current_valid;
  logic [    QUEUE_W-1:0] current_queue;
  logic [    CELLS_W-1:0] current_left;
  logic                   current_closed;

  // Next job, from the current pick or a new one
  logic                   track_in_ready;
  logic                   exposure_ok;
  logic                   issue;
  logic [    QUEUE_W-1:0] source_queue;
  logic [     NODE_W-1:0] source_node;
  logic [    CELLS_W-1:0] source_left;
  logic                   source_closed;
  logic                   source_stop;
  logic                   source_last;
  logic [JOB_CELLS_W-1:0] source_cells;

  assign issue = (!job_valid || job_ready) && track_in_ready && exposure_ok
               && (current_valid || pick_valid);
  assign pick_ready = (!job_valid || job_ready) && track_in_ready && exposure_ok && !current_valid;

  assign source_queue = current_valid ? current_queue : pick_queue;
  assign source_node = source_queue[VOQ_W-1-:NODE_W];
  assign source_left = current_valid ? current_left : pick_allowance;
  assign source_closed = current_valid
                       && (current_closed || close_valid && close_queue == current_queue);
  assign source_stop = !ready_vec[source_node] || source_closed || source_left == '0;
  assign source_last = source_stop || 32'(source_left) <= JOB_MAX_CELLS;

  always_comb begin
    if (source_stop) begin
      source_cells = '0;
    end else if (32'(source_left) > JOB_MAX_CELLS) begin
      source_cells = JOB_CELLS_W'(JOB_MAX_CELLS);
    end else begin
      source_cells = JOB_CELLS_W'(source_left);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid  <= 1'b0;
      current_queue  <= '0;
      current_left   <= '0;
      current_closed <= 1'b0;
    end else if (issue) begin
      current_valid  <= !source_last;
      current_queue  <= source_queue;
      current_left   <= source_left - CELLS_W'(source_cells);
      current_closed <= source_closed;
    end else if (source_closed) begin
      current_closed <= 1'b1;
    end
  end

  assign cancel = issue && source_stop && !current_valid;

  // Exposure per destination
  // After ready_vec falls, a job can still deliver the rows that bcf_ing_buf had read before our
  // stop reached it, at most JOB_EXPOSURE cells. We count that for every job until its last row
  // reaches the packer and hold back jobs that would take a destination past EXPOSURE_LIMIT, so the
  // cells still on their way to bcf_spray are bounded however many jobs bcf_ing_buf accepts.
  localparam int unsigned EXPOSURE_W = $clog2(EXPOSURE_LIMIT + 1);

  function automatic logic [EXPOSURE_W-1:0] exposure_of(logic [JOB_CELLS_W-1:0] cells);
    return 32'(cells) > JOB_EXPOSURE ? EXPOSURE_W'(JOB_EXPOSURE) : EXPOSURE_W'(cells);
  endfunction

  logic [     NODES-1:0][EXPOSURE_W-1:0] exposure;
  logic [EXPOSURE_W-1:0]                 source_exposure;
  logic [EXPOSURE_W-1:0]                 done_exposure;
  logic [    NODE_W-1:0]                 done_node;
  logic                                  done;

  assign source_exposure = exposure_of(source_cells);
  assign done_exposure = exposure_of(track_cells);
  assign done_node = track_queue[VOQ_W-1-:NODE_W];
  assign done = track_valid && track_ready;
  assign exposure_ok = 32'(exposure[source_node]) + 32'(source_exposure) <= EXPOSURE_LIMIT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exposure <= '0;
    end else begin
      for (int node = 0; node < NODES; node++) begin
        exposure[node] <= exposure[node]
                        + (issue && source_node == NODE_W'(node) ? source_exposure : '0)
                        - (done && done_node == NODE_W'(node) ? done_exposure : '0);
      end
    end
  end

  // Job register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
    end else if (issue) begin
      job_valid <= 1'b1;
    end else if (job_ready) begin
      job_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      job.queue <= source_queue;
      job.cells <= source_cells;
      job.last  <= source_last;
    end
  end

  // Jobs for the packer
  track_t track_in;
  track_t track_out;

  assign track_in.id = source_queue;
  assign track_in.cells = source_cells;
  assign track_in.first = !current_valid;
  assign track_in.last = source_last;

  bcf_fifo #(
      .data_t(track_t),
      .DEPTH (TRACK_DEPTH)
  ) u_track (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (issue),
      .in_ready   (track_in_ready),
      .in         (track_in),
      .out_valid  (track_valid),
      .out_ready  (track_ready),
      .out        (track_out),
      .count      (),
      .almost_full()
  );

  assign track_queue = track_out.id;
  assign track_cells = track_out.cells;
  assign track_first = track_out.first;
  assign track_last  = track_out.last;

  // Assertions
`ifndef SYNTHESIS
  job_held :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> job_valid);
  job_stable :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> $stable(job));
  unicast_picks_only :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> !pick_queue[VOQ_W]);
  empty_job_ends_pick :
  assert property (@(posedge clk) disable iff (!rst_n) issue && source_cells == '0 |-> source_last);
  track_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> track_in_ready);
  exposure_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(exposure[done_node]) <= EXPOSURE_LIMIT);
  exposure_released :
  assert property (@(posedge clk) disable iff (!rst_n)
    done |-> exposure[done_node] >= done_exposure);
`endif

endmodule
