// Unit test of bcf_fifo, flop and RAM storage, against a queue model
module bcf_fifo_tb;

  localparam int unsigned BENCHES = 9;
  localparam int unsigned WATCHDOG_CYCLES = 40000;

  logic clk;
  logic [BENCHES-1:0] done;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Flop storage
  bcf_fifo_bench #(
      .DEPTH  (1),
      .USE_RAM(1'b0)
  ) u_flops_1 (
      .clk (clk),
      .done(done[0])
  );

  bcf_fifo_bench #(
      .DEPTH  (2),
      .USE_RAM(1'b0)
  ) u_flops_2 (
      .clk (clk),
      .done(done[1])
  );

  bcf_fifo_bench #(
      .DEPTH      (5),
      .ALMOST_FULL(3),
      .USE_RAM    (1'b0)
  ) u_flops_5 (
      .clk (clk),
      .done(done[2])
  );

  bcf_fifo_bench #(
      .DEPTH      (8),
      .ALMOST_FULL(6),
      .USE_RAM    (1'b0)
  ) u_flops_8 (
      .clk (clk),
      .done(done[3])
  );

  // RAM storage
  bcf_fifo_bench #(
      .DEPTH  (4),
      .USE_RAM(1'b1)
  ) u_ram_4 (
      .clk (clk),
      .done(done[4])
  );

  bcf_fifo_bench #(
      .DEPTH      (5),
      .ALMOST_FULL(1),
      .USE_RAM    (1'b1)
  ) u_ram_5 (
      .clk (clk),
      .done(done[5])
  );

  bcf_fifo_bench #(
      .DEPTH      (7),
      .ALMOST_FULL(5),
      .USE_RAM    (1'b1)
  ) u_ram_7 (
      .clk (clk),
      .done(done[6])
  );

  bcf_fifo_bench #(
      .DEPTH      (16),
      .ALMOST_FULL(12),
      .USE_RAM    (1'b1)
  ) u_ram_16 (
      .clk (clk),
      .done(done[7])
  );

  bcf_fifo_bench #(
      .DEPTH      (33),
      .ALMOST_FULL(30),
      .USE_RAM    (1'b1)
  ) u_ram_33 (
      .clk (clk),
      .done(done[8])
  );

  always @(posedge clk) begin
    if ($time > WATCHDOG_CYCLES * 10) begin
      $fatal(1, "FAIL: watchdog after %0d cycles, done %b", WATCHDOG_CYCLES, done);
    end
    if (&done) begin
      $display("bcf_fifo_tb: %0d FIFOs in %0d cycles", BENCHES, $time / 10);
      $display("PASS");
      $finish;
    end
  end

endmodule
