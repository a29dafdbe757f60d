// Top-level test of the interrupt causes, IRQ_ENABLE, W1C and the irq pin
module tb_top_irq;
  `include "tb_top_bench.svh"

  // Interrupt of a link coming up, then enable gating, W1C and strobes
  task automatic test_link_up_irq();
    logic [31:0] cause;
    $display("[%0t] IRQ_LINK_UP", $realtime);
    regs.read(REG_IRQ_CAUSE, cause);
    check(cause[IRQ_LINK_UP], $sformatf("IRQ_CAUSE 0x%03h after the links came up", cause));
    regs.read_expect(REG_IRQ_STATUS, 32'h0, "causes set, none enabled: ");
    core_wait(4);
    check(irq == 1'b0, "irq high with IRQ_ENABLE clear");

    regs.set_register(REG_IRQ_ENABLE, 32'(1) << IRQ_LINK_UP);
    regs.read_expect(REG_IRQ_STATUS, 32'(1) << IRQ_LINK_UP, "IRQ_LINK_UP enabled: ");
    core_wait(4);
    check(irq == 1'b1, "irq low with IRQ_LINK_UP set and enabled");

    regs.write(REG_IRQ_CAUSE, 32'h1FF, 4'b0000);
    regs.read(REG_IRQ_CAUSE, cause);
    check(cause[IRQ_LINK_UP], "IRQ_CAUSE cleared by a W1C write with PSTRB 0000");
    regs.write(REG_IRQ_CAUSE, 32'h1FF & ~(32'(1) << IRQ_LINK_UP));
    regs.read(REG_IRQ_CAUSE, cause);
    check(cause[IRQ_LINK_UP], "IRQ_CAUSE.LINK_UP cleared by a W1C write of other bits");
    regs.write(REG_IRQ_CAUSE, 32'h1FF, 4'b0001);
    regs.read(REG_IRQ_CAUSE, cause);
    check(!cause[IRQ_LINK_UP], "IRQ_CAUSE.LINK_UP not cleared by W1C");
    core_wait(4);
    check(irq == 1'b0, "irq still high after W1C");
    regs.write(REG_IRQ_CAUSE, 32'h1FF);
  endtask

  // A cause seen, enabled, driving irq and cleared by W1C
  task automatic expect_cause(input int unsigned cause, input string event_text);
    logic [31:0] value;
    regs.read(REG_IRQ_CAUSE, value);
    check(value[cause], $sformatf("IRQ_CAUSE 0x%03h after %s, bit %0d clear", value, event_text,
                                  cause));
    regs.set_register(REG_IRQ_ENABLE, 32'(1) << cause);
    regs.read(REG_IRQ_STATUS, value);
    check(value == 32'(1) << cause, $sformatf(
          "IRQ_STATUS 0x%03h after %s with only bit %0d enabled", value, event_text, cause));
    core_wait(4);
    check(irq == 1'b1, $sformatf("irq low after %s with its cause enabled", event_text));
    regs.set_register(REG_IRQ_ENABLE, 32'h0);
    core_wait(4);
    check(irq == 1'b0, $sformatf("irq high after %s with IRQ_ENABLE clear", event_text));
    regs.set_register(REG_IRQ_ENABLE, 32'(1) << cause);
    regs.write(REG_IRQ_CAUSE, 32'(1) << cause);
    regs.read(REG_IRQ_CAUSE, value);
    check(!value[cause], $sformatf("IRQ_CAUSE bit %0d not cleared by W1C after %s", cause,
                                   event_text));
    core_wait(4);
    check(irq == 1'b0, $sformatf("irq high after the W1C of the cause of %s", event_text));
    regs.set_register(REG_IRQ_ENABLE, 32'h0);
  endtask

  // A dropped ingress packet and a link-control word with a bad CRC
  task automatic test_error_irqs();
    logic [31:0] value;
    longint unsigned count_before;
    longint unsigned after;
    int unsigned corrupted;
    $display("[%0t] IRQ_DROP and IRQ_CRC_ERROR", $realtime);
    regs.write(REG_IRQ_CAUSE, 32'h1FF);
    core_wait(2000);
    regs.read(REG_IRQ_CAUSE, value);
    check(!value[IRQ_DROP] && !value[IRQ_CRC_ERROR], $sformatf(
          "IRQ_CAUSE 0x%03h under clean loopback traffic, expected no drop or CRC error", value));
    if (value[IRQ_DROP]) regs.report_counters("with IRQ_DROP set under clean traffic");
    regs.write(REG_IRQ_CAUSE, 32'h1FF);

    // 63 bytes is one short of the minimum
    regs.read_counter(TABLE_ING_COUNTERS, ING_DROP_BAD_LENGTH, count_before);
    stream.next_length = PKT_MIN - 1;
    wait (stream.sent_bad_length != 0);
    core_wait(50);
    regs.read_counter(TABLE_ING_COUNTERS, ING_DROP_BAD_LENGTH, after);
    check(after == count_before + 1, $sformatf("ING:0007 went from %0d to %0d after a 63-byte packet",
                                         count_before, after));
    expect_cause(IRQ_DROP, "a 63-byte packet");

    // One bad link-control word on link 5 leaves the link up
    regs.read_counter(TABLE_LINK_COUNTERS, link_index(5, LINK_LCW_CRC_ERRORS), count_before);
    corrupted = lcw_corrupted[5];
    corrupt_lcw[5] = 1'b1;
    wait (lcw_corrupted[5] != corrupted);
    corrupt_lcw[5] = 1'b0;
    core_wait(50);
    regs.read_counter(TABLE_LINK_COUNTERS, link_index(5, LINK_LCW_CRC_ERRORS), after);
    check(after == count_before + 1, $sformatf(
          "LINK:0507 went from %0d to %0d after one bad link-control word", count_before, after));
    regs.read_expect(REG_LINK_UP, 32'hFFF, "after one bad link-control word: ");
    expect_cause(IRQ_CRC_ERROR, "a bad link-control word");
  endtask

  // Mode change with nothing to drain, and W1S with its strobe off
  task automatic test_mode_done_irq();
    logic [31:0] value;
    bit reached;
    $display("[%0t] IRQ_MODE_DONE", $realtime);
    regs.set_register(REG_IRQ_ENABLE, 32'(1) << IRQ_MODE_DONE);
    regs.write(REG_IRQ_CAUSE, 32'h1FF);
    regs.write(REG_MODE_CTRL, MODE_CTRL_REQUEST, 4'b0000);
    core_wait(2000);
    regs.read(REG_IRQ_CAUSE, value);
    check(!value[IRQ_MODE_DONE], "IRQ_MODE_DONE after a REQUEST write with PSTRB 0000");
    regs.read_expect(REG_MODE_CTRL, 32'h0, "REQUEST with PSTRB 0000: ");

    regs.set_register(REG_MODE_SHADOW, 32'hA);
    regs.write(REG_MODE_CTRL, MODE_CTRL_REQUEST);
    regs.wait_register(REG_MODE_CTRL, MODE_CTRL_BUSY | MODE_CTRL_REQUEST, 32'h0, 20000, reached);
    check(reached, "MODE_CTRL.BUSY still set 20,000 cycles after a credit-size change");
    regs.read_expect(REG_MODE, 32'hA, "after the credit-size change: ");
    regs.read_expect(REG_MODE_CTRL, 32'h0, "after a change with nothing to drain: ");
    regs.read(REG_IRQ_CAUSE, value);
    check(value[IRQ_MODE_DONE], $sformatf("IRQ_CAUSE 0x%03h after a mode change", value));
    if (value != 32'(1) << IRQ_MODE_DONE) $display("[%0t] IRQ_CAUSE 0x%03h", $realtime, value);
    core_wait(4);
    check(irq == 1'b1, "irq low with IRQ_MODE_DONE set and enabled");
    regs.write(REG_IRQ_CAUSE, 32'(1) << IRQ_MODE_DONE);
    regs.read(REG_IRQ_CAUSE, value);
    check(!value[IRQ_MODE_DONE], "IRQ_MODE_DONE not cleared by W1C");
    regs.read_expect(REG_IRQ_STATUS, 32'h0, "only IRQ_MODE_DONE enabled, after its W1C: ");
    core_wait(4);
    check(irq == 1'b0, "irq high after W1C of IRQ_MODE_DONE");
  endtask

  // Link 11 loses its partner and comes back
  task automatic test_link_down_irq();
    logic [31:0] value;
    logic [63:0] data;
    longint unsigned last_word;
    longint unsigned before_start;
    longint unsigned read_start;
    bit reached;
    int unsigned keepalive;
    $display("[%0t] IRQ_LINK_DOWN", $realtime);
    stream.run = 1'b0;
    core_wait(3000);
    regs.set_register(REG_IRQ_ENABLE, (32'(1) << IRQ_LINK_DOWN) | (32'(1) << IRQ_LINK_UP));
    regs.write(REG_IRQ_CAUSE, 32'h1FF);
    keepalive = regs.shadow[REG_KEEPALIVE_INTERVAL];

    @(core_cb);
    link_cut[11] = 1'b1;
    last_word = last_out_lcw[11];
    before_start = core.cycle;
    do begin
      read_start = core.cycle;
      regs.read(REG_LINK_UP, value);
      if (value[11]) before_start = read_start;
    end while (value[11] && core.cycle - last_word < 8 * keepalive);
    check(!value[11], "link 11 still up long after its partner went silent");
    check(
        core.cycle + 2 >= last_word + 3 * keepalive &&
              before_start <= last_word + 3 * keepalive + 18,
        $sformatf(
        "link 11 went down between cycles %0d and %0d after the last link-control word, expected %0d to %0d",
        before_start - last_word,
        core.cycle - last_word,
        3 * keepalive,
        3 * keepalive + 16
        ));
    regs.read(REG_IRQ_CAUSE, value);
    check(value[IRQ_LINK_DOWN], $sformatf("IRQ_CAUSE 0x%03h after link 11 went down", value));
    core_wait(4);
    check(irq == 1'b1, "irq low with IRQ_LINK_DOWN set and enabled");
    regs.table_read(TABLE_LINK_COUNTERS, link_index(11, LINK_DOWN_EVENTS), data);
    check(data == 1, $sformatf("LINK:0B0B is %0d after one link-down", data));
    regs.write(REG_IRQ_CAUSE, 32'(1) << IRQ_LINK_DOWN);
    regs.read(REG_IRQ_CAUSE, value);
    check(!value[IRQ_LINK_DOWN], "IRQ_LINK_DOWN not cleared by W1C");

    link_cut[11] = 1'b0;
    regs.wait_register(REG_LINK_UP, 32'hFFF, 32'hFFF, 4000, reached);
    check(reached, "link 11 not up again 4,000 cycles after its partner returned");
    regs.read(REG_IRQ_CAUSE, value);
    check(value[IRQ_LINK_UP], $sformatf("IRQ_CAUSE 0x%03h after link 11 came back", value));
    regs.write(REG_IRQ_CAUSE, 32'h1FF);
    core_wait(4);
    check(irq == 1'b0, "irq high after all causes were cleared");
    stream.run = 1'b1;
  endtask

  // The 63-byte packet of the drop test stays counted, so the end allows drops
  initial begin
    power_up();
    configure_node(2'd1);
    test_link_up_irq();
    stream.run = 1'b1;
    core_wait(3000);
    test_error_irqs();
    test_mode_done_irq();
    test_link_down_irq();
    finish_run(1'b1);
    finish_checks();
  end

endmodule
