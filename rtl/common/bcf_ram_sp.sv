// Single-port RAM, one read or one write per cycle
//
// Read data is registered and appears the cycle after a read, and it holds
// until the next read. A write leaves it unchanged. With MACRO set the array
// is tiled from ASAP7 fakeram macros in depth and width; the macros hold their
// read data while idle or writing, and the tile of the last read drives rdata.
module bcf_ram_sp
  import bcf_ram_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
`ifdef BCF_RAM_MACROS
    parameter bit MACRO = WIDTH * DEPTH > MACRO_MIN_BITS && DEPTH >= MACRO_MIN_DEPTH,
`else
    parameter bit MACRO = 1'b0,
`endif
    localparam int unsigned ADDR_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input logic clk,

    input  logic                  req,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [     WIDTH-1:0] wdata,
    output logic [     WIDTH-1:0] rdata
);

  if (MACRO) begin : g_macro
    localparam bcf_sp_macro_e SHAPE = sp_macro(WIDTH, DEPTH);
    localparam int unsigned ROWS = SP_DEPTH[SHAPE];
    localparam int unsigned COLUMNS = SP_WIDTH[SHAPE];
    localparam int unsigned ROW_WIDTH = $clog2(ROWS);
    localparam int unsigned TILES_DEEP = ceil_div(DEPTH, ROWS);
    localparam int unsigned TILES_WIDE = ceil_div(WIDTH, COLUMNS);
    localparam int unsigned TILE_WIDTH = TILES_DEEP > 1 ? $clog2(TILES_DEEP) : 1;

    logic [ROW_WIDTH+TILE_WIDTH-1:0]                         full_addr;
    logic [           ROW_WIDTH-1:0]                         row;
    logic [          TILE_WIDTH-1:0]                         tile;
    logic [          TILE_WIDTH-1:0]                         read_tile;
    logic [  TILES_WIDE*COLUMNS-1:0]                         wide_wdata;
    logic [          TILES_DEEP-1:0][TILES_WIDE*COLUMNS-1:0] tile_rdata;

    assign full_addr  = (ROW_WIDTH + TILE_WIDTH)'(addr);
    assign row        = full_addr[ROW_WIDTH-1:0];
    assign tile       = TILES_DEEP > 1 ? full_addr[ROW_WIDTH+:TILE_WIDTH] : '0;
    assign wide_wdata = (TILES_WIDE * COLUMNS)'(wdata);

    // Tile of the last read, selecting the read data
    always_ff @(posedge clk) begin
      if (req && !we) begin
        read_tile <= tile;
      end
    end

    assign rdata = WIDTH'(tile_rdata[read_tile]);

    for (genvar deep = 0; deep < TILES_DEEP; deep++) begin : g_deep
      logic enable;

      assign enable = req && tile == TILE_WIDTH'(deep);

      for (genvar wide = 0; wide < TILES_WIDE; wide++) begin : g_wide
        if (SHAPE == SP_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (enable),
              .we_in  (we),
              .addr_in(row),
              .wd_in  (wide_wdata[wide*COLUMNS+:COLUMNS]),
              .rd_out (tile_rdata[deep][wide*COLUMNS+:COLUMNS])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (enable),
              .we_in  (we),
              .addr_in(row),
              .wd_in  (wide_wdata[wide*COLUMNS+:COLUMNS]),
              .rd_out (tile_rdata[deep][wide*COLUMNS+:COLUMNS])
          );
        end
      end
    end
  end else if (DEPTH < MACRO_MIN_DEPTH && WIDTH * DEPTH > MACRO_MIN_BITS) begin : g_rows
    // A packed array, so that synthesis maps it to flops instead of refusing a large memory
    logic [DEPTH-1:0][WIDTH-1:0] rows;

    always_ff @(posedge clk) begin
      if (req && we) begin
        rows[addr] <= wdata;
      end
      if (req && !we) begin
        rdata <= rows[addr];
      end
    end
  end else begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (req && we) begin
        mem[addr] <= wdata;
      end
      if (req && !we) begin
        rdata <= mem[addr];
      end
    end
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
