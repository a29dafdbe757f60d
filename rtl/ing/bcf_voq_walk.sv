// Scan slots of bcf_voq_ctl: the walk over every row, vector and flush passes, and the row
// steps that the peer sequencer asks for. Every bank gets the same scan op in the same cycle.
// The walk steps every fourth cycle at least, and a sequencer step takes one of the other
// even cycles. Vector entries are only built for rows whose node is reachable.
module bcf_voq_walk
  import bcf_pkg::*;
  import bcf_voq_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter int unsigned VECTOR_GROUPS = 2,
    parameter int unsigned PIPE_DEPTH = 8,
    localparam int unsigned QUEUED_W = $clog2(VECTOR_GROUPS + 1),
    localparam int unsigned ADDR_W = $clog2(CFG.voqs / BANKS)
) (
    input logic     clk,
    input logic     rst_n,
    input bcf_csr_t csr,
    input logic     init_done,

    input logic             link_down_event,
    input logic [NODES-1:0] reach_vec,

    input  logic                         step_request,
    input  bcf_voq_op_e                  step_kind,
    input  logic        [     ROW_W-1:0] step_row,
    input  logic        [RESTARTS_W-1:0] step_restarts,
    output logic                         step_taken,

    input  logic               flush_valid,
    output logic               flush_ready,
    input  logic [CLASSES-1:0] flush_classes_in,
    output logic               flush_done,
    output logic               flush_mark,
    output logic [CLASSES-1:0] flush_classes,
    output logic [ ADDR_W-1:0] walk_row,

    input  logic [QUEUED_W-1:0] vector_queued,
    input  logic                vector_out,
    output logic [   ROW_W-1:0] vector_row,

    output logic          scan_valid,
    output bcf_voq_scan_t scan
);

  localparam int unsigned ROWS = CFG.voqs / BANKS;
  localparam int unsigned WALK_GAP = ROWS * 4 >= LAP_MIN ? 4 : LAP_MIN / ROWS;
  localparam int unsigned WALK_GAP_W = $clog2(WALK_GAP);
  localparam int unsigned VECTOR_ROW_STAGE = 4;

  // Slot phase
  logic          [WALK_GAP_W-1:0] slot_phase;
  logic                           walk_step;
  logic                           scan_issue;
  bcf_voq_scan_t                  scan_next;

  logic                           vector_request;
  logic                           vector_active;
  logic          [    ADDR_W-1:0] vector_steps;
  logic          [  QUEUED_W-1:0] vector_inflight;
  logic                           vector_room;
  logic          [          15:0] refresh_count;
  logic                           refresh_due;

  logic                           flush_active;
  logic                           flush_closing;
  logic          [    ADDR_W-1:0] flush_steps;
  logic          [           3:0] flush_close_count;
  logic                           flush_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_phase <= '0;
    end else if (init_done) begin
      slot_phase <= slot_phase + 1'b1;
    end
  end

  assign vector_room = 32'(vector_queued) + 32'(vector_inflight) < VECTOR_GROUPS;
  assign walk_step = init_done && !step_request && slot_phase == '0
      && (!vector_active || vector_room);
  assign step_taken = step_request && !slot_phase[0] && vector_room;
  assign scan_issue = walk_step || step_taken;

  logic [ROW_W-1:0] walk_scan_row;

  assign walk_scan_row = ROW_W'(walk_row);

  always_comb begin
    scan_next = '0;
    if (step_taken) begin
      scan_next.kind     = step_kind;
      scan_next.row      = step_row;
      scan_next.vector   = reach_vec[step_row[ROW_W-1-:NODE_W]];
      scan_next.restarts = step_restarts;
    end else begin
      scan_next.kind   = OP_WALK;
      scan_next.row    = walk_scan_row;
      scan_next.vector = vector_active && reach_vec[walk_scan_row[ROW_W-1-:NODE_W]];
      scan_next.flush  = flush_active ? flush_classes : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid <= 1'b0;
    end else begin
      scan_valid <= scan_issue;
    end
  end

  always_ff @(posedge clk) begin
    scan <= scan_next;
  end

  // Walk position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_row <= '0;
    end else if (walk_step) begin
      walk_row <= walk_row == ADDR_W'(ROWS - 1) ? '0 : walk_row + 1'b1;
    end
  end

  // Status vector passes
  assign refresh_due = csr.refresh_period != '0 && refresh_count >= csr.refresh_period - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_count  <= '0;
      vector_request <= 1'b0;
      vector_active  <= 1'b0;
      vector_steps   <= '0;
    end else begin
      refresh_count <= refresh_due || csr.refresh_period == '0 ? '0 : refresh_count + 1'b1;
      if (refresh_due || link_down_event) begin
        vector_request <= 1'b1;
      end
      if (!vector_active && vector_request && init_done) begin
        vector_request <= refresh_due || link_down_event;
        vector_active  <= 1'b1;
        vector_steps   <= '0;
      end else if (vector_active && walk_step) begin
        vector_steps <= vector_steps + 1'b1;
        if (vector_steps == ADDR_W'(ROWS - 1)) begin
          vector_active <= 1'b0;
        end
      end
    end
  end

  // Vector steps on their way through the banks
  logic [ROW_W-1:0] vector_row_delay[PIPE_DEPTH];

  always_ff @(posedge clk) begin
    vector_row_delay[0] <= scan.row;
    for (int i = 1; i < PIPE_DEPTH; i++) begin
      vector_row_delay[i] <= vector_row_delay[i-1];
    end
  end

  // The scan row reaches S5 five cycles after the scan register
  assign vector_row = vector_row_delay[VECTOR_ROW_STAGE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vector_inflight <= '0;
    end else begin
      vector_inflight <= vector_inflight + QUEUED_W'(scan_issue && scan_next.vector)
          - QUEUED_W'(vector_out);
    end
  end

  // Flush passes
  assign flush_ready = init_done && !flush_active && !flush_closing;
  assign flush_take  = flush_valid && flush_ready;
  assign flush_mark  = flush_active && walk_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_active      <= 1'b0;
      flush_closing     <= 1'b0;
      flush_classes     <= '0;
      flush_steps       <= '0;
      flush_close_count <= '0;
      flush_done        <= 1'b0;
    end else begin
      flush_done <= 1'b0;
      if (flush_take) begin
        flush_active  <= 1'b1;
        flush_classes <= flush_classes_in;
        flush_steps   <= '0;
      end else if (flush_active && walk_step) begin
        flush_steps <= flush_steps + 1'b1;
        if (flush_steps == ADDR_W'(ROWS - 1)) begin
          flush_active      <= 1'b0;
          flush_closing     <= 1'b1;
          flush_close_count <= 4'(PIPE_DEPTH);
        end
      end
      if (flush_closing) begin
        flush_close_count <= flush_close_count - 1'b1;
        if (flush_close_count == '0) begin
          flush_closing <= 1'b0;
          flush_done    <= 1'b1;
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Lint takes disable iff for a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  vector_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(vector_queued) + 32'(vector_inflight) <= VECTOR_GROUPS);
  one_scan_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !(walk_step && step_taken));
  no_scan_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !scan_issue);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
