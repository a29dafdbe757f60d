// RAM wrappers tiled from ASAP7 macro models against the behavioral wrappers
module bcf_ram_tb;

  localparam int unsigned BENCHES = 5;
  localparam int unsigned WATCHDOG_CYCLES = 40000;

  logic               clk;
  logic [BENCHES-1:0] done;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // fakeram7_256x256, two tiles deep and two wide, the last row tile partly used
  bcf_ram_bench #(
      .SINGLE_PORT(1'b1),
      .WIDTH      (512),
      .DEPTH      (300)
  ) u_sp_wide (
      .clk (clk),
      .done(done[0])
  );

  // fakeram7_256x32, three tiles deep and two wide, both partly used
  bcf_ram_bench #(
      .SINGLE_PORT(1'b1),
      .WIDTH      (40),
      .DEPTH      (700)
  ) u_sp_narrow (
      .clk (clk),
      .done(done[1])
  );

  // fakeregfile_128x64, two tiles deep and two wide
  bcf_ram_bench #(
      .SINGLE_PORT(1'b0),
      .WIDTH      (100),
      .DEPTH      (200)
  ) u_rf_wide (
      .clk (clk),
      .done(done[2])
  );

  // fakeregfile_32x46, three tiles deep
  bcf_ram_bench #(
      .SINGLE_PORT(1'b0),
      .WIDTH      (46),
      .DEPTH      (96)
  ) u_rf_narrow (
      .clk (clk),
      .done(done[3])
  );

  // One tile, shallower than the macro
  bcf_ram_bench #(
      .SINGLE_PORT(1'b0),
      .WIDTH      (64),
      .DEPTH      (100)
  ) u_rf_short (
      .clk (clk),
      .done(done[4])
  );

  always @(posedge clk) begin
    if ($time > WATCHDOG_CYCLES * 10) begin
      $fatal(1, "FAIL: watchdog after %0d cycles, done %b", WATCHDOG_CYCLES, done);
    end
    if (&done) begin
      $display("bcf_ram_tb: %0d tiled RAMs matched the behavioral model", BENCHES);
      $display("PASS");
      $finish;
    end
  end

endmodule
