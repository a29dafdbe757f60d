// Single-port RAM, one read or one write per cycle
//
// Read data is registered and appears the cycle after a read, and it holds
// until the next read. A write leaves it unchanged.
module bcf_ram_sp #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    // Behavioral model, for simulation and for arrays small enough for flops
    parameter bit MODEL = 1'b1,
    localparam int unsigned ADDR_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input logic clk,

    input  logic                  req,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  if (MODEL) begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (req && we) begin
        mem[addr] <= wdata;
      end
      if (req && !we) begin
        rdata <= mem[addr];
      end
    end
  end else begin : g_macro
    $error("bcf_ram_sp: no ASAP7 macro mapping for %0d x %0d", DEPTH, WIDTH);
  end

  // Assertions
`ifndef SYNTHESIS
  // we, addr and wdata are don't-care while req is low
  if (DEPTH < 2 ** ADDR_WIDTH) begin : g_range
    access_in_range :
    assert property (@(posedge clk) req |-> 32'(addr) < DEPTH);
  end
`endif

endmodule
