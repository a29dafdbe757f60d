// Output rows of the dequeue engine, whose queue_empty flags follow enqueues until a row is shown
module bcf_ing_row_queue
  import bcf_pkg::*;
  import bcf_ing_pkg::*;
#(
    parameter type row_t = bcf_row_t,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned FILL_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                in_valid,
    input row_t                in_row,
    input logic [QINDEX_W-1:0] in_index,

    input logic                enq_seen_valid,
    input logic [QINDEX_W-1:0] enq_seen,

    output logic row_valid,
    input  logic row_ready,
    output row_t row,

    output logic [  FILL_W-1:0] count,
    output logic [QINDEX_W-1:0] head_index
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  row_t [DEPTH-1:0]               rows;
  logic [DEPTH-1:0][QINDEX_W-1:0] indices;
  logic [PTR_W-1:0]               head;
  logic [PTR_W-1:0]               tail;
  logic                           pop;

  assign row_valid  = count != '0;
  assign row        = rows[head];
  assign head_index = indices[head];
  assign pop        = row_valid && row_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (in_valid) begin
        tail <= tail + 1'b1;
      end
      if (pop) begin
        head <= head + 1'b1;
      end
      count <= count + FILL_W'(in_valid) - FILL_W'(pop);
    end
  end

  // The row on show keeps its flag, so the port holds still while it waits
  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (enq_seen_valid && indices[entry] == enq_seen && !(row_valid && PTR_W'(entry) == head)) begin
        rows[entry].queue_empty <= 1'b0;
      end
    end
    if (in_valid) begin
      rows[tail]    <= in_row;
      indices[tail] <= in_index;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  if (DEPTH != 2 ** PTR_W) begin : g_bad_depth
    $error("bcf_ing_row_queue: DEPTH %0d is not a power of two", DEPTH);
  end

  never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) + 32'(in_valid) <= DEPTH);
  row_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid && !row_ready |=> row_valid && $stable(
      row
  ));
  no_row_in_reset :
  assert property (@(posedge clk) !rst_n |-> !row_valid);
`endif

endmodule
