// FIFO that takes several entries a cycle, in input order, and gives one
module bcf_egr_ring #(
    parameter type data_t = logic [7:0],
    parameter int unsigned DEPTH = 8,
    parameter int unsigned PUSHES = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic  [PUSHES-1:0] push,
    input data_t [PUSHES-1:0] in,

    output logic  out_valid,
    input  logic  out_ready,
    output data_t out,

    output logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  typedef logic [PTR_W-1:0] ptr_t;

  if (DEPTH != 1 << PTR_W) begin : g_bad_depth
    $error("bcf_egr_ring: DEPTH %0d is not a power of two", DEPTH);
  end

  data_t               entries   [DEPTH];
  ptr_t                write_ptr;
  ptr_t                read_ptr;
  ptr_t  [ PUSHES-1:0] position;
  logic  [COUNT_W-1:0] pushes;
  logic                pop;

  // Each entry goes behind the valid ones before it
  always_comb begin
    pushes = '0;
    for (int index = 0; index < PUSHES; index++) begin
      position[index] = write_ptr + ptr_t'(pushes);
      pushes          = pushes + COUNT_W'(push[index]);
    end
  end

  assign out_valid = count != '0;
  assign out = entries[read_ptr];
  assign pop = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      write_ptr <= write_ptr + ptr_t'(pushes);
      read_ptr  <= read_ptr + ptr_t'(pop);
      count     <= count + pushes - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < PUSHES; index++) begin
      if (push[index]) begin
        entries[position[index]] <= in[index];
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) + 32'(pushes) - 32'(pop) <= DEPTH);
`endif

endmodule
