// One RAM wrapper tiled from macros, run beside the behavioral wrapper on the same random accesses
module bcf_ram_bench #(
    parameter bit SINGLE_PORT = 1'b1,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 256,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned ADDR_WIDTH = DEPTH > 1 ? $clog2(DEPTH) : 1;

  logic                  write;
  logic                  read;
  logic [ADDR_WIDTH-1:0] write_addr;
  logic [ADDR_WIDTH-1:0] read_addr;
  logic [     WIDTH-1:0] write_data;
  logic [     WIDTH-1:0] model_rdata;
  logic [     WIDTH-1:0] macro_rdata;

  if (SINGLE_PORT) begin : g_sp
    logic [ADDR_WIDTH-1:0] addr;

    assign addr = write ? write_addr : read_addr;

    bcf_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .MACRO(1'b0)
    ) u_model (
        .clk  (clk),
        .req  (write || read),
        .we   (write),
        .addr (addr),
        .wdata(write_data),
        .rdata(model_rdata)
    );

    bcf_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .MACRO(1'b1)
    ) u_macro (
        .clk  (clk),
        .req  (write || read),
        .we   (write),
        .addr (addr),
        .wdata(write_data),
        .rdata(macro_rdata)
    );
  end else begin : g_1r1w
    bcf_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .MACRO(1'b0)
    ) u_model (
        .clk  (clk),
        .we   (write),
        .waddr(write_addr),
        .wdata(write_data),
        .re   (read),
        .raddr(read_addr),
        .rdata(model_rdata)
    );

    bcf_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .MACRO(1'b1)
    ) u_macro (
        .clk  (clk),
        .we   (write),
        .waddr(write_addr),
        .wdata(write_data),
        .re   (read),
        .raddr(read_addr),
        .rdata(macro_rdata)
    );
  end

  // Stimulus: every row written once, then random reads and writes
  int unsigned cycle;
  logic        checking;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = WIDTH'({word, $urandom()});
    end
    return word;
  endfunction

  initial begin
    cycle = 0;
    checking = 1'b0;
    done = 1'b0;
    write = 1'b0;
    read = 1'b0;
    write_addr = '0;
    read_addr = '0;
    write_data = '0;
  end

  always @(posedge clk) begin
    logic next_write;
    logic next_read;
    if (!done) begin
      if (checking && model_rdata !== macro_rdata) begin
        $fatal(1, "FAIL: %s %0d x %0d cycle %0d: macro read %h, model read %h",
               SINGLE_PORT ? "single-port" : "1r1w", DEPTH, WIDTH, cycle, macro_rdata, model_rdata);
      end
      cycle <= cycle + 1;
      checking <= checking || read;
      write_data <= random_word();
      if (cycle < DEPTH) begin
        write <= 1'b1;
        read <= 1'b0;
        write_addr <= ADDR_WIDTH'(cycle);
      end else if (cycle < DEPTH + CYCLES) begin
        next_write = $urandom_range(3) == 0;
        next_read  = $urandom_range(2) != 0 && !(SINGLE_PORT && next_write);
        write <= next_write;
        read <= next_read;
        write_addr <= ADDR_WIDTH'($urandom_range(DEPTH - 1));
        // A quarter of the reads go to the row last written
        read_addr <= $urandom_range(3) == 0 ? write_addr : ADDR_WIDTH'($urandom_range(DEPTH - 1));
      end else begin
        write <= 1'b0;
        read  <= 1'b0;
        done  <= 1'b1;
      end
    end
  end

endmodule
