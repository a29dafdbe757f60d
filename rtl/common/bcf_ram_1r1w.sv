// RAM with one write port and one read port
//
// Read data is registered and appears the cycle after re, and it holds until
// the next read. A read and a write of the same address in one cycle return
// the old data. Callers that need the new data forward it themselves.
module bcf_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    // Behavioral model, for simulation and for arrays small enough for flops
    parameter bit MODEL = 1'b1,
    localparam int unsigned ADDR_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input logic clk,

    input logic                  we,
    input logic [ADDR_WIDTH-1:0] waddr,
    input logic [     WIDTH-1:0] wdata,

    input  logic                  re,
    input  logic [ADDR_WIDTH-1:0] raddr,
    output logic [     WIDTH-1:0] rdata
);

  if (MODEL) begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
      if (re) begin
        rdata <= mem[raddr];
      end
    end
  end else begin : g_macro
    $error("bcf_ram_1r1w: no ASAP7 macro mapping for %0d x %0d", DEPTH, WIDTH);
  end

  // Assertions
`ifndef SYNTHESIS
  if (DEPTH < 2 ** ADDR_WIDTH) begin : g_range
    write_in_range :
    assert property (@(posedge clk) we |-> 32'(waddr) < DEPTH);
    read_in_range :
    assert property (@(posedge clk) re |-> 32'(raddr) < DEPTH);
  end
`endif

endmodule
