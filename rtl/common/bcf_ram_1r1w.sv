// RAM with one write port and one read port
//
// Read data is registered and appears the cycle after re, and it holds until
// the next read. A read and a write of the same address in one cycle return
// the old data. Callers that need the new data forward it themselves. With
// MACRO set the array is tiled from ASAP7 fakeregfile macros in depth and
// width, and the tile of the last read drives rdata.
module bcf_ram_1r1w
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

    input logic                  we,
    input logic [ADDR_WIDTH-1:0] waddr,
    input logic [     WIDTH-1:0] wdata,

    input  logic                  re,
    input  logic [ADDR_WIDTH-1:0] raddr,
    output logic [     WIDTH-1:0] rdata
);

  if (MACRO) begin : g_macro
    localparam bcf_rf_macro_e SHAPE = rf_macro(WIDTH, DEPTH);
    localparam int unsigned ROWS = RF_DEPTH[SHAPE];
    localparam int unsigned COLUMNS = RF_WIDTH[SHAPE];
    localparam int unsigned ROW_WIDTH = $clog2(ROWS);
    localparam int unsigned TILES_DEEP = ceil_div(DEPTH, ROWS);
    localparam int unsigned TILES_WIDE = ceil_div(WIDTH, COLUMNS);
    localparam int unsigned TILE_WIDTH = TILES_DEEP > 1 ? $clog2(TILES_DEEP) : 1;

    logic [ROW_WIDTH+TILE_WIDTH-1:0]                         full_waddr;
    logic [ROW_WIDTH+TILE_WIDTH-1:0]                         full_raddr;
    logic [           ROW_WIDTH-1:0]                         write_row;
    logic [           ROW_WIDTH-1:0]                         read_row;
    logic [          TILE_WIDTH-1:0]                         write_tile;
    logic [          TILE_WIDTH-1:0]                         read_tile;
    logic [          TILE_WIDTH-1:0]                         last_read_tile;
    logic [  TILES_WIDE*COLUMNS-1:0]                         wide_wdata;
    logic [          TILES_DEEP-1:0][TILES_WIDE*COLUMNS-1:0] tile_rdata;

    assign full_waddr = (ROW_WIDTH + TILE_WIDTH)'(waddr);
    assign full_raddr = (ROW_WIDTH + TILE_WIDTH)'(raddr);
    assign write_row  = full_waddr[ROW_WIDTH-1:0];
    assign read_row   = full_raddr[ROW_WIDTH-1:0];
    assign write_tile = TILES_DEEP > 1 ? full_waddr[ROW_WIDTH+:TILE_WIDTH] : '0;
    assign read_tile  = TILES_DEEP > 1 ? full_raddr[ROW_WIDTH+:TILE_WIDTH] : '0;
    assign wide_wdata = (TILES_WIDE * COLUMNS)'(wdata);

    // Tile of the last read, selecting the read data
    always_ff @(posedge clk) begin
      if (re) begin
        last_read_tile <= read_tile;
      end
    end

    assign rdata = WIDTH'(tile_rdata[last_read_tile]);

    for (genvar deep = 0; deep < TILES_DEEP; deep++) begin : g_deep
      logic write_enable;
      logic read_enable;

      assign write_enable = we && write_tile == TILE_WIDTH'(deep);
      assign read_enable  = re && read_tile == TILE_WIDTH'(deep);

      for (genvar wide = 0; wide < TILES_WIDE; wide++) begin : g_wide
        if (SHAPE == RF_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (write_enable),
              .waddr_in (write_row),
              .wdata_in (wide_wdata[wide*COLUMNS+:COLUMNS]),
              .wmask_in ('1),
              .rclk     (clk),
              .ren_in   (read_enable),
              .raddr_in (read_row),
              .rdata_out(tile_rdata[deep][wide*COLUMNS+:COLUMNS])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (write_enable),
              .waddr_in (write_row),
              .wdata_in (wide_wdata[wide*COLUMNS+:COLUMNS]),
              .wmask_in ('1),
              .rclk     (clk),
              .ren_in   (read_enable),
              .raddr_in (read_row),
              .rdata_out(tile_rdata[deep][wide*COLUMNS+:COLUMNS])
          );
        end
      end
    end
  end else if (DEPTH < MACRO_MIN_DEPTH && WIDTH * DEPTH > MACRO_MIN_BITS) begin : g_rows
    // A packed array, so that synthesis maps it to flops instead of refusing a large memory
    logic [DEPTH-1:0][WIDTH-1:0] rows;

    always_ff @(posedge clk) begin
      if (we) begin
        rows[waddr] <= wdata;
      end
      if (re) begin
        rdata <= rows[raddr];
      end
    end
  end else begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
      if (re) begin
        rdata <= mem[raddr];
      end
    end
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
