// Model of the RAM wrapper for proofs: it starts cleared, as after the clearing walk of its users,
// and keeps only the first DEPTH / 64 rows of each half, at least 8, which a short proof never leaves
module bcf_ram_1r1w #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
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

  localparam int unsigned HALF = DEPTH / 2;
  localparam int unsigned KEEP = DEPTH / 64 > 8 ? DEPTH / 64 : HALF < 8 ? HALF : 8;
  localparam int unsigned KEEP_W = KEEP > 1 ? $clog2(KEEP) : 1;

  logic [1:0][KEEP-1:0][WIDTH-1:0] mem;
  logic                            write_half;
  logic                            read_half;
  logic [KEEP_W-1:0]               write_row;
  logic [KEEP_W-1:0]               read_row;

  assign write_half = 32'(waddr) >= HALF;
  assign read_half  = 32'(raddr) >= HALF;
  assign write_row  = KEEP_W'(32'(waddr) % HALF);
  assign read_row   = KEEP_W'(32'(raddr) % HALF);

  initial begin
    mem = '0;
  end

  always_ff @(posedge clk) begin
    if (we) begin
      mem[write_half][write_row] <= wdata;
    end
    if (re) begin
      rdata <= mem[read_half][read_row];
    end
  end

  always_comb begin
    if (we) begin
      assert (32'(waddr) % HALF < KEEP);
    end
    if (re) begin
      assert (32'(raddr) % HALF < KEEP);
    end
  end

endmodule
