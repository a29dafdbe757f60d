// Short top-level test for the synthesized netlist: reset values, a register written and read
// back, first configuration and a few packets through. The end skips the counter census of the
// longer tests, which takes most of their cycles.
module tb_top_gate;
  `include "tb_top_bench.svh"

  // Packets we wait for before the drain, and the core cycles we give them
  localparam int unsigned PACKETS_WANTED = 8;
  localparam int unsigned TRAFFIC_CYCLES = 6000;

  task automatic test_write_read();
    $display("[%0t] DRAIN_TIMEOUT written and read back", $realtime);
    regs.write(REG_DRAIN_TIMEOUT, 32'h1122_3344);
    regs.read_expect(REG_DRAIN_TIMEOUT, 32'h1122_3344, "write and read back: ");
    regs.write(REG_DRAIN_TIMEOUT, 32'hAABB_CCDD, 4'b0101);
    regs.read_expect(REG_DRAIN_TIMEOUT, 32'h11BB_33DD, "PSTRB 0101: ");
    regs.set_register(REG_DRAIN_TIMEOUT, regs.shadow[REG_DRAIN_TIMEOUT]);
  endtask

  task automatic test_packets();
    int unsigned waited;
    $display("[%0t] packets through", $realtime);
    stream.run = 1'b1;
    waited = 0;
    while (stream.delivered < PACKETS_WANTED && waited < TRAFFIC_CYCLES) begin
      core_wait(100);
      waited += 100;
    end
    check(stream.delivered >= PACKETS_WANTED, $sformatf(
          "%0d packets delivered in %0d cycles (%0d sent)", stream.delivered, waited, stream.sent));
    $display("[%0t] %0d packets sent and %0d delivered after %0d cycles", $realtime, stream.sent,
             stream.delivered, waited);
  endtask

  task automatic test_drain();
    longint unsigned value;
    $display("[%0t] drain", $realtime);
    stream.run = 1'b0;
    for (int wait_step = 0; wait_step < 20 && stream.pending() != 0; wait_step++) core_wait(200);
    check(stream.pending() == 0, $sformatf(
          "%0d accepted packets never left the egress", stream.pending()));
    for (int index = ING_DROP_FIRST; index <= ING_DROP_LAST; index++) begin
      regs.read_counter(TABLE_ING_COUNTERS, 16'(index), value);
      check(value == 0, $sformatf("ING:%04h is %0d at the end", index, value));
    end
  endtask

  initial begin
    power_up();
    test_write_read();
    configure_node(2'd1);
    test_packets();
    test_drain();
    finish_checks();
  end

endmodule
