// Top-level tests of mode changes under traffic, late credit, restarts, multicast, malformed
// messages and the other received control message forms, one per run
module tb_top_mode;
  `include "tb_top_bench.svh"

  localparam logic [NODE_W-1:0] REMOTE_NODE = 6'd1;

  bit mode_busy_seen = 1'b0;

  tb_top_remote #(
      .NODE(REMOTE_NODE)
  ) remote (
      .clk     (clk),
      .own_node(OWN_NODE)
  );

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

  // Clearing ENABLE holds the queues, so a class-count change must wait for its drain timeout and
  // flush. Writes to the shadows and a second REQUEST are refused meanwhile.
  task automatic test_mode_flush();
    logic [31:0] value;
    longint unsigned data;
    bit reached;
    bit busy;
    longint unsigned cleared;
    longint unsigned packet_end;
    longint unsigned backlog;
    logic [63:0] entry_data;
    $display("[%0t] mode change with a flush", $realtime);
    regs.set_register(REG_DRAIN_TIMEOUT, 32'd3000);
    regs.set_register(REG_IRQ_ENABLE, 32'(1) << IRQ_MODE_DONE);
    regs.write(REG_IRQ_CAUSE, 32'h1FF);
    stream.loss_allowed = 1'b1;
    stream.load_percent = 100;
    stream.run = 1'b1;
    core_wait(300);

    // XOFF on every link keeps the queues full
    hold_xoff_data = '1;
    core_wait(200);

    // Pause the node. TREADY falls at the end of the packet in progress.
    expect_tready = 1'b0;
    stream.run = 1'b0;
    regs.set_register(REG_CTRL, 32'h0);
    cleared = core.cycle;
    packet_end = core.cycle;
    $display("[%0t] ENABLE cleared", $realtime);
    fork
      begin
        core_wait(ENABLE_LATENCY);
        cells_allowed = '0;
      end
      while (core.cycle - cleared < 400) begin
        @(core_cb);
        if (stream.in_packet) packet_end = core.cycle;
        if (!stream.in_packet && core_cb.s_axis_tready === 1'b0) break;
      end
    join
    check(!stream.in_packet, "TREADY fell inside a packet after ENABLE was cleared");
    check(core.cycle - packet_end <= ENABLE_LATENCY, $sformatf(
          "TREADY fell %0d cycles after the ENABLE write and %0d after the packet in progress",
          core.cycle - cleared,
          core.cycle - packet_end
          ));
    hold_xoff_data = '0;
    stream.load_percent = 30;

    // Classes 4 to 7 go, with data held in their queues
    backlog = 0;
    for (int port = 0; port < 4; port++) begin
      for (int tc = 4; tc < CLASSES; tc++) begin
        regs.table_read(TABLE_VOQ_STATE, 16'(OWN_NODE * 128 + port * 8 + tc), entry_data);
        backlog += entry_data[23:0];
      end
    end
    regs.set_register(REG_MODE_SHADOW, 32'h8);
    regs.write(REG_MODE_CTRL, MODE_CTRL_REQUEST);
    regs.read(REG_MODE_CTRL, value);
    busy = (value & MODE_CTRL_BUSY) != 0;
    if (busy) begin
      regs.write_expect_error(REG_MODE_SHADOW, 32'h6, "MODE_CTRL.BUSY set: ");
      regs.write_expect_error(REG_LINK_MASK_SHADOW, 32'h0FF, "MODE_CTRL.BUSY set: ");
      regs.write_expect_error(REG_MODE_CTRL, MODE_CTRL_REQUEST, "MODE_CTRL.BUSY set: ");
      regs.read_expect(REG_MODE_SHADOW, 32'h8, "after writes refused while BUSY: ");
      regs.read_expect(REG_LINK_MASK_SHADOW, regs.shadow[REG_LINK_MASK_SHADOW],
                      "after writes refused while BUSY: ");
      regs.read_expect(REG_MODE, 32'hA, "while BUSY: ");
    end else begin
      check(backlog == 0, $sformatf(
            "class-count change finished at once with ENABLE clear and %0d bytes queued in classes 4 to 7 of ports 0 to 3 (MODE_CTRL 0x%08h)",
            backlog,
            value
            ));
      $display("[%0t] note: the class-count change finished before MODE_CTRL was read", $realtime);
    end
    mode_busy_seen = busy;
    regs.wait_register(REG_MODE_CTRL, MODE_CTRL_BUSY, 32'h0, 3000 + 20000, reached);
    check(reached, "MODE_CTRL.BUSY still set long after DRAIN_TIMEOUT");
    regs.read(REG_MODE_CTRL, value);
    resync_streams();
    regs.read_expect(REG_MODE, 32'h8, "after the class-count change: ");
    regs.read_counter(TABLE_ING_COUNTERS, ING_FLUSHED, data);
    if (busy) begin
      check((value & MODE_CTRL_FLUSHED) != 0, $sformatf(
            "MODE_CTRL 0x%08h after a drain that could not finish, expected FLUSHED", value));
    end
    if ((value & MODE_CTRL_FLUSHED) != 0) begin
      check(data != 0, $sformatf(
            "MODE_CTRL.FLUSHED set but ING:0100 is 0, with %0d bytes queued in classes 4 to 7 of ports 0 to 3 at the request",
            backlog));
    end
    regs.read(REG_IRQ_CAUSE, value);
    check(value[IRQ_MODE_DONE], $sformatf("IRQ_CAUSE 0x%03h after a flushed mode change", value));
    regs.write(REG_IRQ_CAUSE, 32'h1FF);

    // Back to eight classes and running
    regs.set_register(REG_MODE_SHADOW, 32'hA);
    regs.write(REG_MODE_CTRL, MODE_CTRL_REQUEST);
    regs.wait_register(REG_MODE_CTRL, MODE_CTRL_BUSY, 32'h0, 20000, reached);
    check(reached, "MODE_CTRL.BUSY still set after a change with nothing to drain");
    regs.read_expect(REG_MODE, 32'hA, "after the return to eight classes: ");
    cells_allowed = '1;
    regs.set_register(REG_CTRL, 32'h1);
    core_wait(8);
    expect_tready = 1'b1;
    stream.run = 1'b1;
    value = stream.delivered;
    core_wait(3000);
    check(stream.delivered > value, "no packet delivered after ENABLE was set again");
  endtask

  // One request to the mode sequencer. MODE and LINK_MASK are polled while BUSY is set: MODE reads its
  // old or its new value, and LINK_MASK its old value, the links still in use (old and new together)
  // or its new value. Once either reads a new value that the links in use do not explain, both must
  // read new, and BUSY must have cleared.
  task automatic mode_change(input string test_name, input logic [31:0] new_mode,
                             input logic [31:0] new_mask, input int unsigned limit,
                             output longint unsigned busy_cycles, output bit flushed,
                             output bit first_busy);
    logic [31:0] old_mode;
    logic [31:0] old_mask;
    logic [31:0] value;
    logic [31:0] mode_value;
    logic [31:0] mask_value;
    logic [31:0] kept_mask;
    longint unsigned requested;
    int unsigned rises;
    bit applied;
    bit busy;
    regs.read(REG_MODE, old_mode);
    regs.read(REG_LINK_MASK, old_mask);
    kept_mask = old_mask & new_mask;
    regs.set_register(REG_IRQ_ENABLE, 32'(1) << IRQ_MODE_DONE);
    regs.write(REG_IRQ_CAUSE, 32'h1FF);
    core_wait(4);
    regs.set_register(REG_MODE_SHADOW, new_mode);
    regs.set_register(REG_LINK_MASK_SHADOW, new_mask);
    rises = core.irq_rises;
    regs.write(REG_MODE_CTRL, MODE_CTRL_REQUEST);
    requested = core.cycle;
    applied = 1'b0;
    regs.read(REG_MODE_CTRL, value);
    first_busy = (value & MODE_CTRL_BUSY) != 0;
    do begin
      regs.read(REG_MODE_CTRL, value);
      busy = (value & MODE_CTRL_BUSY) != 0;
      regs.read(REG_MODE, mode_value);
      regs.read(REG_LINK_MASK, mask_value);
      check(mode_value == old_mode || mode_value == new_mode, $sformatf(
            "%s: MODE reads 0x%0h during the change from 0x%0h to 0x%0h", test_name, mode_value,
            old_mode, new_mode));
      check(mask_value == old_mask || mask_value == kept_mask || mask_value == new_mask, $sformatf(
            "%s: LINK_MASK reads 0x%03h during the change from 0x%03h to 0x%03h", test_name,
            mask_value, old_mask, new_mask));
      if (applied) begin
        check(mode_value == new_mode && mask_value == new_mask && !busy, $sformatf(
              "%s: after the new values were seen, MODE 0x%0h LINK_MASK 0x%03h BUSY %0d",
              test_name, mode_value, mask_value, busy));
      end
      if ((mode_value != old_mode || mask_value != old_mask && mask_value != kept_mask) &&
          (new_mode != old_mode || new_mask != old_mask)) begin
        applied = 1'b1;
      end
    end while (busy && core.cycle - requested < limit);
    busy_cycles = core.cycle - requested;
    flushed = (value & MODE_CTRL_FLUSHED) != 0;

    // A flush can cut the head packet of a VOQ, so the cell checker finds its place again in the
    // classes it touched. Other classes keep their place, because a VOQ that is still sending can
    // show a cell after a later one at the point where its stream restarts.
    if (flushed && new_mask == old_mask && new_mode[0] == old_mode[0]) resync_classes(8'hF0);
    else if (flushed) resync_classes('1);
    check(!busy, $sformatf("%s: MODE_CTRL.BUSY still set %0d cycles after the request", test_name,
                           busy_cycles));
    regs.read_expect(REG_MODE, new_mode, {test_name, ", after the change: "});
    regs.read_expect(REG_LINK_MASK, new_mask, {test_name, ", after the change: "});
    regs.read(REG_IRQ_CAUSE, value);
    check(value[IRQ_MODE_DONE], $sformatf("%s: IRQ_CAUSE 0x%03h after the change", test_name,
                                          value));
    core_wait(4);
    check(core.irq_rises == rises + 1, $sformatf(
          "%s: irq rose %0d times with only IRQ_MODE_DONE enabled", test_name, core.irq_rises - rises));
    regs.write(REG_IRQ_CAUSE, 32'(1) << IRQ_MODE_DONE);
    core_wait(500);
    check(core.irq_rises == rises + 1, $sformatf(
          "%s: irq rose %0d times with only IRQ_MODE_DONE enabled, 500 cycles after its W1C",
          test_name, core.irq_rises - rises));
    $display("[%0t] %s: MODE 0x%0h LINK_MASK 0x%03h after %0d cycles, FLUSHED %0d, first read BUSY %0d",
             $realtime, test_name, new_mode, new_mask, busy_cycles, flushed, first_busy);
  endtask

  // Cells flushed from a TX queue never leave, so the sequence check moves past the numbers they held.
  // Every cell that was not flushed must have left by then.
  function automatic int unsigned skip_flushed_seqs();
    int unsigned skipped;
    skipped = 0;
    foreach (seq_waiting[dst]) begin
      while (seq_waiting[dst].size() != 0) begin
        if (seq_waiting[dst].exists(int'(next_seq[dst]))) seq_waiting[dst].delete(int'(next_seq[dst]));
        else skipped++;
        next_seq[dst]++;
      end
    end
    return skipped;
  endfunction

  function automatic void resync_classes(input logic [CLASSES-1:0] classes);
    foreach (voq_streams[voq]) begin
      if (!classes[voq%CLASSES]) continue;
      voq_streams[voq].synced = 1'b0;
      voq_streams[voq].waiting.delete();
    end
  endfunction

  function automatic logic [31:0] with_classes8(input logic [31:0] mode, input bit classes8);
    return {mode[31:2], classes8, mode[0]};
  endfunction

  // Data cells that the scheduler sent and no link has sent or dropped yet. The links that are free
  // to send are given time to empty first, so with the stream stopped the rest sit in XOFF queues.
  task automatic count_held_data_cells(output longint unsigned held);
    longint unsigned scheduled;
    longint unsigned dropped;
    longint unsigned value;
    longint unsigned sent;
    longint unsigned last_sent;
    sent = 0;
    for (int step = 0; step < 40; step++) begin
      last_sent = sent;
      core_wait(100);
      sent = 0;
      foreach (data_cells_seen[link]) sent += data_cells_seen[link];
      if (step > 1 && sent == last_sent) break;
    end

    // Scheduled less sent and dropped
    regs.read_counter(TABLE_ING_COUNTERS, 16'h0030, scheduled);
    regs.read_counter(TABLE_LINK_COUNTERS, 16'h0C00, dropped);
    regs.read_counter(TABLE_LINK_COUNTERS, 16'h0C0C, value);
    dropped += value;
    regs.read_counter(TABLE_LINK_COUNTERS, 16'h0C0E, value);
    dropped += value;
    held = scheduled > sent + dropped ? scheduled - sent - dropped : 0;
  endtask

  // Links 10 and 11 leave the mask while traffic runs and their queues drain. Then link 9 leaves with
  // cells in its TX queue and XOFF held, so the drain times out and the queue is flushed.
  task automatic test_mode_link_mask();
    account_t account;
    longint unsigned busy_cycles;
    bit first_busy;
    longint unsigned link_flushed;
    longint unsigned link_flushed_after;
    longint unsigned flushed_before;
    longint unsigned flushed_after;
    int unsigned seen[LINKS];
    int unsigned skipped;
    longint unsigned held;
    bit flushed;
    $display("[%0t] link mask change under traffic", $realtime);
    stream.loss_allowed = 1'b1;
    stream.load_percent = 60;
    stream.run = 1'b1;
    regs.set_register(REG_DRAIN_TIMEOUT, 32'd100000);
    core_wait(2000);
    open_account(account);
    mode_change("link mask 0xFFF to 0x3FF", regs.shadow[REG_MODE_SHADOW], 32'h3FF, 20000, busy_cycles,
                flushed, first_busy);
    check(!flushed, "link mask 0xFFF to 0x3FF: FLUSHED set, the queues of links 10 and 11 can drain");
    regs.read_counter(TABLE_LINK_COUNTERS, 16'h0C0E, link_flushed);
    check(link_flushed == account.link_flushed, $sformatf(
          "link mask 0xFFF to 0x3FF: LINK:0C0E went from %0d to %0d without a flush",
          account.link_flushed, link_flushed));
    seen = data_cells_seen;
    core_wait(3000);
    check(data_cells_seen[10] == seen[10] && data_cells_seen[11] == seen[11], $sformatf(
          "data cells on links 10 and 11 after they left the mask: %0d and %0d",
          data_cells_seen[10] - seen[10], data_cells_seen[11] - seen[11]));
    check(data_cells_seen[0] != seen[0], "no data cell on link 0 after the link mask change");
    close_account("link mask 0xFFF to 0x3FF", account, 1'b0);

    // Link 9 keeps its cells. XOFF on every link for 100 cycles lets the TX queues fill, since spray
    // uses an XOFF link only when every link is under XOFF. Held much longer, the node reads unready
    // and the ingress drops its packets instead. Then XOFF stays on link 9 alone, and the stream stops
    // so that fewer than 256 later cells pass the held ones before they are flushed. The few late
    // cells can all land on lower links, so the pulse is repeated until link 9 is seen to hold some.
    open_account(account);
    regs.set_register(REG_DRAIN_TIMEOUT, 32'd3000);
    held = 0;
    for (int attempt = 0; attempt < 8 && held == 0; attempt++) begin
      stream.load_percent = 100;
      stream.run = 1'b1;
      core_wait(1000);
      hold_xoff_data = '1;
      core_wait(100);
      stream.run = 1'b0;
      hold_xoff_data = 12'h200;
      count_held_data_cells(held);
      $display("[%0t] XOFF pulse %0d: %0d data cells held on link 9", $realtime, attempt + 1, held);
    end
    check(held != 0, "no data cell held on link 9 after 8 XOFF pulses on every link");
    mode_change("link mask 0x3FF to 0x1FF with link 9 in XOFF", regs.shadow[REG_MODE_SHADOW], 32'h1FF,
                30000, busy_cycles, flushed, first_busy);
    regs.read_counter(TABLE_LINK_COUNTERS, 16'h0C0E, link_flushed_after);
    check(flushed, "link mask 0x3FF to 0x1FF with link 9 in XOFF: FLUSHED not set");
    check(link_flushed_after > account.link_flushed, $sformatf(
          "link 9 left the mask under XOFF and LINK:0C0E stayed at %0d", link_flushed_after));
    check(busy_cycles >= 3000, $sformatf(
          "a flushed link mask change took %0d cycles, DRAIN_TIMEOUT is 3,000", busy_cycles));
    check(link_flushed_after - account.link_flushed >= held, $sformatf(
          "%0d data cells held on link 9 at the request, LINK:0C0E rose by %0d", held,
          link_flushed_after - account.link_flushed));
    skipped = skip_flushed_seqs();
    check(skipped <= link_flushed_after - account.link_flushed, $sformatf(
          "%0d sequence numbers never left the links, %0d cells flushed", skipped,
          link_flushed_after - account.link_flushed));
    $display("[%0t] %0d cells flushed from the TX queue of link 9, %0d sequence numbers not sent",
             $realtime, link_flushed_after - account.link_flushed, skipped);
    hold_xoff_data = '0;
    stream.load_percent = 60;
    stream.run = 1'b1;
    seen = data_cells_seen;
    core_wait(3000);
    check(data_cells_seen[9] == seen[9], $sformatf(
          "%0d data cells on link 9 after it left the mask", data_cells_seen[9] - seen[9]));
    close_account("link mask 0x3FF to 0x1FF with link 9 in XOFF", account, 1'b1);

    // All links again, with nothing to drain
    open_account(account);
    stream.run = 1'b1;
    mode_change("link mask 0x1FF to 0xFFF", regs.shadow[REG_MODE_SHADOW], 32'hFFF, 2000, busy_cycles,
                flushed, first_busy);
    check(!flushed && !first_busy, $sformatf(
          "link mask 0x1FF to 0xFFF with nothing to drain: FLUSHED %0d, BUSY %0d at the first read",
          flushed, first_busy));
    seen = data_cells_seen;
    core_wait(3000);
    check(data_cells_seen[11] != seen[11], "no data cell on link 11 after it rejoined the mask");
    close_account("link mask 0x1FF to 0xFFF", account, 1'b0);
    regs.set_register(REG_DRAIN_TIMEOUT, 32'd262144);
  endtask

  // Classes 4 to 7 go while every class carries traffic and drain without a flush, then come back
  task automatic test_mode_classes();
    account_t account;
    longint unsigned busy_cycles;
    bit first_busy;
    longint unsigned changed;
    longint unsigned grants_dropped;
    longint unsigned after;
    longint unsigned closed_before;
    longint unsigned bad_class_before;
    bit flushed;
    $display("[%0t] classes 8 to 4 and back under traffic", $realtime);
    stream.loss_allowed = 1'b1;
    stream.load_percent = 50;
    stream.run = 1'b1;
    regs.set_register(REG_DRAIN_TIMEOUT, 32'd100000);
    core_wait(2000);
    open_account(account);
    regs.read_counter(TABLE_ING_COUNTERS, 16'h0005, closed_before);
    regs.read_counter(TABLE_ING_COUNTERS, 16'h0003, bad_class_before);
    regs.read_counter(TABLE_ING_COUNTERS, 16'h0201, grants_dropped);
    mode_change("classes 8 to 4", with_classes8(regs.shadow[REG_MODE_SHADOW], 1'b0), regs.shadow[REG_LINK_MASK_SHADOW],
                120000, busy_cycles, flushed, first_busy);
    changed = core.cycle;
    check(!flushed && busy_cycles < 100000, $sformatf(
          "classes 8 to 4 with traffic flowing: FLUSHED %0d after %0d cycles, the drain should end before DRAIN_TIMEOUT",
          flushed, busy_cycles));
    regs.read_counter(TABLE_ING_COUNTERS, ING_FLUSHED, after);
    check(after == account.flushed, $sformatf(
          "classes 8 to 4 drained without a flush, yet ING:0100 went from %0d to %0d",
          account.flushed, after));
    regs.read_counter(TABLE_ING_COUNTERS, 16'h0201, after);
    check(after == grants_dropped, $sformatf(
          "classes 8 to 4 drained without a flush, yet ING:0201 went from %0d to %0d",
          grants_dropped, after));
    core_wait(3000);
    for (int tc = 4; tc < CLASSES; tc++) begin
      check(last_class_cell[tc] <= changed, $sformatf(
            "class %0d data cell sent %0d cycles after classes 4 to 7 were disabled", tc,
            last_class_cell[tc] - changed));
    end
    regs.read_counter(TABLE_ING_COUNTERS, 16'h0003, after);
    check(after > bad_class_before, "classes 4 to 7 still admitted after the change to 4 classes");
    regs.read_counter(TABLE_ING_COUNTERS, 16'h0005, after);
    $display("[%0t] classes 8 to 4: %0d packets dropped as closed during the drain", $realtime,
             after - closed_before);
    close_account("classes 8 to 4", account, 1'b0);

    // Back to eight, with nothing to drain
    open_account(account);
    stream.run = 1'b1;
    mode_change("classes 4 to 8", with_classes8(regs.shadow[REG_MODE_SHADOW], 1'b1), regs.shadow[REG_LINK_MASK_SHADOW],
                2000, busy_cycles, flushed, first_busy);
    changed = core.cycle;
    check(!flushed && !first_busy, $sformatf(
          "classes 4 to 8 with nothing to drain: FLUSHED %0d, BUSY %0d at the first read", flushed,
          first_busy));
    core_wait(3000);
    for (int tc = 4; tc < CLASSES; tc++) begin
      check(last_class_cell[tc] > changed, $sformatf(
            "no class %0d data cell in 3,000 cycles after the return to 8 classes", tc));
    end
    close_account("classes 4 to 8", account, 1'b0);
    regs.set_register(REG_DRAIN_TIMEOUT, 32'd262144);
  endtask

  // 2 KB to 1 KB and back. Nothing drains, and no grant after the change is above 4 cells.
  task automatic test_mode_credit();
    account_t account;
    longint unsigned busy_cycles;
    bit first_busy;
    longint unsigned cells_before;
    longint unsigned grants_before;
    longint unsigned cells_after;
    longint unsigned grants_after;
    longint unsigned issued;
    bit flushed;
    $display("[%0t] credit size change under traffic", $realtime);
    stream.loss_allowed = 1'b1;
    stream.load_percent = 60;
    stream.run = 1'b1;
    core_wait(2000);
    open_account(account);
    mode_change("credit 2 KB to 1 KB", {regs.shadow[REG_MODE_SHADOW][31:4], 2'd0, regs.shadow[REG_MODE_SHADOW][1:0]},
                regs.shadow[REG_LINK_MASK_SHADOW], 2000, busy_cycles, flushed, first_busy);
    check(!flushed && !first_busy, $sformatf(
          "credit 2 KB to 1 KB with nothing to drain: FLUSHED %0d, BUSY %0d at the first read",
          flushed, first_busy));
    regs.grant_totals(cells_before, grants_before);
    core_wait(4000);
    regs.grant_totals(cells_after, grants_after);
    check(grants_after > grants_before, "no grant in 4,000 cycles after the change to 1 KB credit");
    check(cells_after - cells_before <= 4 * (grants_after - grants_before), $sformatf(
          "%0d cells issued in %0d grants after the change to 1 KB credit (4 cells each at most)",
          cells_after - cells_before, grants_after - grants_before));
    regs.check_conservation("after the change to 1 KB credit", issued);
    close_account("credit 2 KB to 1 KB", account, 1'b0);

    open_account(account);
    stream.run = 1'b1;
    mode_change("credit 1 KB to 2 KB", {regs.shadow[REG_MODE_SHADOW][31:4], 2'd1, regs.shadow[REG_MODE_SHADOW][1:0]},
                regs.shadow[REG_LINK_MASK_SHADOW], 2000, busy_cycles, flushed, first_busy);
    check(!flushed && !first_busy, $sformatf(
          "credit 1 KB to 2 KB with nothing to drain: FLUSHED %0d, BUSY %0d at the first read",
          flushed, first_busy));
    core_wait(2000);
    regs.check_conservation("after the return to 2 KB credit", issued);
    close_account("credit 1 KB to 2 KB", account, 1'b0);
  endtask

  // One data cell lost on link 3. The skip must come between REORDER_TIMEOUT and REORDER_TIMEOUT + 64
  // cycles after the next cell of the source arrives, and the polling adds at most a few hundred.
  task automatic lose_one_cell(input string test_name, input int unsigned timeout);
    logic [31:0] value;
    longint unsigned dropped_at;
    int unsigned dropped;
    int unsigned waited;
    regs.write(REG_IRQ_CAUSE, 32'(1) << IRQ_REORDER_SKIP);
    dropped = dropped_cells[3];
    drop_data[3] = 1'b1;
    while (dropped_cells[3] == dropped) @(core_cb);
    dropped_at = core.cycle;
    drop_data[3] = 1'b0;
    do begin
      regs.read(REG_IRQ_CAUSE, value);
    end while (!value[IRQ_REORDER_SKIP] && core.cycle - dropped_at < timeout + 4000);
    waited = int'(core.cycle - dropped_at);
    check(value[IRQ_REORDER_SKIP], $sformatf(
          "%s: no reorder skip %0d cycles after a lost cell, REORDER_TIMEOUT %0d", test_name,
          waited, timeout));
    check(waited >= timeout && waited <= timeout + 64 + 300, $sformatf(
          "%s: reorder skip seen %0d cycles after the lost cell, REORDER_TIMEOUT %0d", test_name,
          waited, timeout));
    $display("[%0t] %s: skip seen %0d cycles after the lost cell", $realtime, test_name, waited);
  endtask

  // REORDER_TIMEOUT takes effect at once, without the mode sequencer
  task automatic test_reorder_timeout();
    account_t account;
    logic [31:0] value;
    int unsigned rises;
    $display("[%0t] reorder timeout change under traffic", $realtime);
    stream.loss_allowed = 1'b1;
    stream.load_percent = 40;
    stream.run = 1'b1;
    core_wait(2000);
    open_account(account);
    regs.set_register(REG_IRQ_ENABLE, 32'(1) << IRQ_MODE_DONE);
    regs.write(REG_IRQ_CAUSE, 32'h1FF);
    rises = core.irq_rises;
    regs.set_register(REG_REORDER_TIMEOUT, 32'd400);
    regs.read_expect(REG_MODE_CTRL, 32'h0, "after a REORDER_TIMEOUT write: ");
    lose_one_cell("REORDER_TIMEOUT 400", 400);
    regs.set_register(REG_REORDER_TIMEOUT, 32'd1500);
    core_wait(3000);
    lose_one_cell("REORDER_TIMEOUT 1,500", 1500);
    regs.read(REG_IRQ_CAUSE, value);
    check(!value[IRQ_MODE_DONE] && core.irq_rises == rises, $sformatf(
          "IRQ_MODE_DONE after REORDER_TIMEOUT writes (IRQ_CAUSE 0x%03h)", value));
    regs.set_register(REG_REORDER_TIMEOUT, 32'd2048);
    close_account("reorder timeout", account, 1'b1);
  endtask

  // Fabric to mesh and back. In mesh mode the fabric's words give no reachability, so the own node
  // is not ready and its packets are dropped as unready. Peer words then make node 5 ready.
  task automatic test_mode_mesh();
    account_t account;
    longint unsigned busy_cycles;
    bit first_busy;
    longint unsigned unready_before;
    longint unsigned unready_after;
    longint unsigned backlog;
    logic [63:0] data;
    int unsigned delivered;
    bit flushed;
    bit reached;
    $display("[%0t] fabric to mesh and back under traffic", $realtime);
    stream.loss_allowed = 1'b1;
    stream.load_percent = 50;
    stream.run = 1'b1;
    regs.set_register(REG_DRAIN_TIMEOUT, 32'd100000);
    core_wait(2000);
    open_account(account);
    regs.read_counter(TABLE_ING_COUNTERS, 16'h0004, unready_before);

    // One-beat packets back to back put a first beat on every cycle around the apply step. Those
    // that start after it are for a node that mesh mode does not reach, so none may be queued.
    stream.length_max = BEAT_BYTES;
    stream.long_packets = 1'b0;
    stream.gap_percent = 0;
    stream.load_percent = 100;
    mode_change("fabric to mesh", {regs.shadow[REG_MODE_SHADOW][31:1], 1'b1}, regs.shadow[REG_LINK_MASK_SHADOW],
                120000, busy_cycles, flushed, first_busy);
    check(!flushed, $sformatf("fabric to mesh with traffic flowing: FLUSHED after %0d cycles",
                              busy_cycles));
    backlog = 0;
    for (int port = 0; port < PORTS; port++) begin
      for (int tc = 0; tc < CLASSES; tc++) begin
        regs.table_read(TABLE_VOQ_STATE, 16'(OWN_NODE * 128 + port * 8 + tc), data);
        backlog += data[23:0];
      end
    end
    check(backlog == 0, $sformatf(
          "%0d bytes queued for the own node after the change to mesh mode", backlog));
    stream.length_max = 700;
    stream.long_packets = 1'b1;
    stream.gap_percent = 10;
    stream.load_percent = 50;
    regs.wait_register(REG_READY_LO, 32'hFFFF_FFFF, 32'h0, 2000, reached);
    check(reached, "READY_LO not 0 in mesh mode with only fabric words on the links");
    regs.read_expect(REG_LINK_UP, 32'hFFF, "in mesh mode: ");
    core_wait(1000);
    regs.read_counter(TABLE_ING_COUNTERS, 16'h0004, unready_after);
    check(unready_after > unready_before, "packets for the own node not dropped as unready in mesh mode");

    // A peer adapter on every link
    peer_mode = 1'b1;
    regs.wait_register(REG_READY_LO, 32'hFFFF_FFFF, 32'(1) << peer_node, 4000, reached);
    check(reached, $sformatf("READY_LO not 0x%08h with node %0d on every link in mesh mode",
                             32'(1) << peer_node, peer_node));
    regs.table_read(TABLE_LINK_COUNTERS, link_index(0, 8'h80), data);
    check(data == 64'(1) << peer_node, $sformatf("LINK:0080 reach gauge 0x%016h in mesh mode", data));
    close_account("fabric to mesh", account, 1'b0);

    // Back to fabric mode
    open_account(account);
    stream.run = 1'b1;
    peer_mode = 1'b0;
    mode_change("mesh to fabric", {regs.shadow[REG_MODE_SHADOW][31:1], 1'b0}, regs.shadow[REG_LINK_MASK_SHADOW],
                120000, busy_cycles, flushed, first_busy);
    check(!flushed, $sformatf("mesh to fabric with nothing queued: FLUSHED after %0d cycles",
                              busy_cycles));
    regs.wait_register(REG_READY_LO, 32'hFFFF_FFFF, 32'(OWN_READY_BIT), 4000, reached);
    check(reached, "READY_LO not back to the own node after the return to fabric mode");
    delivered = stream.delivered;
    core_wait(4000);
    check(stream.delivered > delivered, "no packet delivered after the return to fabric mode");
    close_account("mesh to fabric", account, 1'b0);
    regs.set_register(REG_DRAIN_TIMEOUT, 32'd262144);
  endtask

  // Grants held in the fabric while classes 4 to 7 are flushed arrive for flushed VOQs
  task automatic test_flushed_credit();
    account_t account;
    longint unsigned busy_cycles;
    bit first_busy;
    longint unsigned dropped_grants;
    longint unsigned after;
    longint unsigned changed;
    longint unsigned issued;
    longint unsigned malformed_before;
    longint unsigned malformed_after;
    logic [63:0] data;
    int unsigned held;
    bit flushed;
    $display("[%0t] credit arriving for VOQs flushed by a mode change", $realtime);
    stream.loss_allowed = 1'b1;
    stream.load_percent = 60;
    stream.run = 1'b1;
    core_wait(2000);
    open_account(account);
    regs.read_counter(TABLE_ING_COUNTERS, 16'h0201, dropped_grants);
    hold_control = '1;
    core_wait(1500);
    held = 0;
    foreach (held_cells[link]) held += held_cells[link];
    check(held != 0, "no control cell held in 1,500 cycles of traffic");
    regs.set_register(REG_DRAIN_TIMEOUT, 32'd3000);
    mode_change("classes 8 to 4 with grants held", with_classes8(regs.shadow[REG_MODE_SHADOW], 1'b0),
                regs.shadow[REG_LINK_MASK_SHADOW], 30000, busy_cycles, flushed, first_busy);
    changed = core.cycle;
    check(flushed, "classes 8 to 4 with grants held: FLUSHED not set");
    regs.read_counter(TABLE_ING_COUNTERS, ING_FLUSHED, after);
    check(after > account.flushed, "classes 8 to 4 with grants held: ING:0100 did not move");
    regs.read_counter(TABLE_CTL_COUNTERS, 16'h000B, malformed_before);
    release_held = '1;
    core_wait(2);
    release_held = '0;
    hold_control = '0;
    core_wait(3000);
    regs.read_counter(TABLE_ING_COUNTERS, 16'h0201, after);
    regs.read_counter(TABLE_CTL_COUNTERS, 16'h000B, malformed_after);
    check(after > dropped_grants, $sformatf(
          "%0d held control cells released after the flush, ING:0201 stayed at %0d", held, after));
    check(malformed_after == malformed_before, $sformatf(
          "%0d held control cells released after the flush, CTL:000B went from %0d to %0d",
          held, malformed_before, malformed_after));
    for (int port = 0; port < PORTS; port++) begin
      for (int tc = 4; tc < CLASSES; tc++) begin
        regs.table_read(TABLE_VOQ_STATE, 16'(OWN_NODE * 128 + port * 8 + tc), data);
        check(data[33:24] == '0 && data[23:0] == '0, $sformatf(
              "VOQ %0d (port %0d class %0d) holds balance %0d and backlog %0d after its flush and late grants",
              OWN_NODE * 128 + port * 8 + tc, port, tc, data[33:24], data[23:0]));
      end
    end
    for (int tc = 4; tc < CLASSES; tc++) begin
      check(last_class_cell[tc] <= changed, $sformatf(
            "class %0d data cell sent after its VOQs were flushed", tc));
    end
    regs.check_conservation("after grants for flushed VOQs", issued);
    close_account("credit for flushed VOQs", account, 1'b0);

    open_account(account);
    mode_change("classes 4 to 8 after the flush", with_classes8(regs.shadow[REG_MODE_SHADOW], 1'b1),
                regs.shadow[REG_LINK_MASK_SHADOW], 2000, busy_cycles, flushed, first_busy);
    regs.set_register(REG_DRAIN_TIMEOUT, 32'd262144);
    stream.run = 1'b1;
    core_wait(3000);
    close_account("after the flush", account, 1'b0);
  endtask

  // Control cells held across a core reset reach the restarted node with the old incarnation. None
  // of their grants may be taken, and the node must work with new credit afterwards.
  task automatic test_restart_credit();
    longint unsigned stale;
    longint unsigned restarts;
    longint unsigned wrong_dst;
    longint unsigned accepted;
    longint unsigned issued;
    realtime ready_after;
    longint unsigned released_cycle;
    int unsigned held;
    int unsigned released;
    int unsigned seen;
    int unsigned seen_after;
    int unsigned released_before[LINKS];
    int unsigned delivered;
    $display("[%0t] credit arriving for VOQs flushed by a restart", $realtime);
    stream.load_percent = 60;
    stream.run = 1'b1;
    core_wait(2000);
    hold_control = '1;
    core_wait(1500);
    held = 0;
    foreach (held_cells[link]) held += held_cells[link];
    check(held != 0, "no control cell held in 1,500 cycles of traffic");

    // Core reset with the cells still held
    stream.run = 1'b0;
    stream.loss_allowed = 1'b1;
    cut_allowed = 1'b1;
    keepalive_limit = 0;
    rst_n = 1'b0;
    repeat (40) @(apb.cb);
    hold_control = '0;
    rst_n = 1'b1;
    released_cycle = core.cycle;
    regs.wait_core_ready(1us, ready_after);
    regs.wait_init_done(released_cycle);
    regs.reset_shadow();
    cut_allowed = 1'b0;
    stream.loss_allowed = 1'b0;
    configure_node(own_inc + 2'd1);
    seen = 0;
    foreach (data_cells_seen[link]) seen += data_cells_seen[link];

    // The held cells arrive now
    held = 0;
    foreach (held_cells[link]) held += held_cells[link];
    released = 0;
    released_before = released_cells;
    release_held = '1;
    core_wait(2);
    release_held = '0;
    foreach (released_cells[link]) released = released_cells[link] + released - released_before[link];
    check(released == held && held != 0, $sformatf("%0d held control cells, %0d released", held, released));
    core_wait(2000);
    regs.read_counter(TABLE_CTL_COUNTERS, 16'h0007, stale);
    regs.read_counter(TABLE_CTL_COUNTERS, 16'h0008, wrong_dst);
    regs.read_counter(TABLE_ING_COUNTERS, 16'h0200, accepted);
    check(stale + wrong_dst >= released, $sformatf(
          "%0d control cells from before the restart arrived, CTL:0007 %0d and CTL:0008 %0d",
          released, stale, wrong_dst));
    check(accepted == 0, $sformatf("ING:0200 is %0d with no traffic since the restart", accepted));
    regs.read_counter(TABLE_CTL_COUNTERS, 16'h000D, restarts);
    $display("[%0t] %0d held cells: CTL:0007 %0d, CTL:0008 %0d, peer restarts seen (CTL:000D) %0d",
             $realtime, released, stale, wrong_dst, restarts);
    seen_after = 0;
    foreach (data_cells_seen[link]) seen_after += data_cells_seen[link];
    check(seen_after == seen, $sformatf("%0d data cells sent with no traffic since the restart",
                                        seen_after - seen));
    regs.check_conservation("after control cells from before the restart", issued);

    // New credit works
    stream.run = 1'b1;
    delivered = stream.delivered;
    core_wait(5000);
    check(stream.delivered > delivered, "no packet delivered after the restart");
  endtask

  // Multicast groups of the own node alone, of all 64 nodes, of one unready node and of none
  typedef struct {
    logic [63:0] nodes;
    bit          to_self;
    int unsigned unready;
  } group_case_t;

  task automatic test_mcast();
    group_case_t cases[4];
    entry_t entry;
    longint unsigned copies_dropped;
    longint unsigned empty_groups;
    longint unsigned mcast_cells;
    longint unsigned mcast_sent;
    longint unsigned value;
    int unsigned sent;
    int unsigned delivered;
    $display("[%0t] multicast groups", $realtime);
    cases[0] = '{64'(1) << OWN_NODE, 1'b1, 0};
    cases[1] = '{'1, 1'b1, 63};
    cases[2] = '{64'(1) << 9, 1'b0, 1};
    cases[3] = '{64'h0, 1'b0, 0};
    for (int group = 0; group < 4; group++) begin
      regs.table_access(TABLE_GROUPS, 16'(100 + group), 1'b1, cases[group].nodes, entry);
      check(!entry.error, $sformatf("GROUPS[%0d] write: ERROR", 100 + group));
    end
    stream.run = 1'b1;
    core_wait(2000);
    stream.run = 1'b0;
    finish_drain();
    for (int group = 0; group < 4; group++) begin
      regs.read_counter(TABLE_ING_COUNTERS, 16'h0302, copies_dropped);
      regs.read_counter(TABLE_ING_COUNTERS, 16'h0303, empty_groups);
      regs.read_counter(TABLE_ING_COUNTERS, 16'h0301, mcast_cells);
      regs.read_counter(TABLE_EGR_COUNTERS, 16'h0102, mcast_sent);
      sent = stream.sent_mcast;
      delivered = stream.delivered_mcast;
      stream.mcast = 1'b1;
      stream.mcast_group = 12'(100 + group);
      stream.mcast_to_self = cases[group].to_self;
      stream.run = 1'b1;
      core_wait(1000);
      stream.run = 1'b0;
      mcast_drain(sent, copies_dropped, cases[group].unready);
      stream.mcast = 1'b0;
      sent = stream.sent_mcast - sent;
      delivered = stream.delivered_mcast - delivered;
      check(stream.pending() == 0, $sformatf(
            "group %0d: %0d of %0d multicast copies to the own node never came", 100 + group,
            stream.pending(), sent));
      void'(stream.write_off_pending());
      check(delivered == (cases[group].to_self ? sent : 0), $sformatf(
            "group %0d: %0d copies delivered for %0d packets", 100 + group, delivered, sent));
      regs.read_counter(TABLE_ING_COUNTERS, 16'h0302, value);
      check(value - copies_dropped == cases[group].unready * sent, $sformatf(
            "group %0d: ING:0302 went up by %0d for %0d packets, %0d unready nodes each",
            100 + group, value - copies_dropped, sent, cases[group].unready));
      regs.read_counter(TABLE_ING_COUNTERS, 16'h0303, value);
      check(value - empty_groups == (cases[group].nodes == 0 ? sent : 0), $sformatf(
            "group %0d: ING:0303 went up by %0d for %0d packets", 100 + group,
            value - empty_groups, sent));
      regs.read_counter(TABLE_ING_COUNTERS, 16'h0301, value);
      check((value > mcast_cells) == cases[group].to_self, $sformatf(
            "group %0d: ING:0301 went from %0d to %0d", 100 + group, mcast_cells, value));
      regs.read_counter(TABLE_EGR_COUNTERS, 16'h0102, value);
      check(value - mcast_sent == delivered, $sformatf(
            "group %0d: EGR:0102 went up by %0d, %0d copies delivered", 100 + group,
            value - mcast_sent, delivered));
      $display("[%0t] group %0d: %0d packets, %0d copies delivered", $realtime, 100 + group, sent,
               delivered);
    end
    stream.run = 1'b1;
  endtask

  // The engine takes one node of a group per cycle, so a group of 64 nodes needs 64 cycles a packet
  task automatic mcast_drain(input int unsigned sent_before, input longint unsigned dropped_before,
                             input int unsigned unready);
    longint unsigned dropped;
    longint unsigned start;
    int unsigned packets;
    start = core.cycle;
    do begin
      core_wait(500);
      packets = stream.sent_mcast - sent_before;
      regs.read_counter(TABLE_ING_COUNTERS, 16'h0302, dropped);
    end while ((stream.pending() != 0 || dropped - dropped_before < unready * packets) &&
               core.cycle - start < 64 * packets + 20000);
    core_wait(500);
  endtask

  task automatic finish_drain();
    for (int step = 0; step < 20 && stream.pending() != 0; step++) core_wait(500);
    core_wait(500);
  endtask

  // A remote adapter restarts while a vector pass of ours reads our VOQs toward it. Every report we
  // send under its new incarnation must count only the grants of that incarnation, none of them
  // before it grants again.
  task automatic wait_remote_settled(input string when_text);
    logic [63:0] data;
    longint unsigned start;
    bit settled;
    start = core.cycle;
    do begin
      core_wait(100);
      regs.table_read(TABLE_CTL_COUNTERS, CTL_PEER_INC + 16'(REMOTE_NODE), data);
      settled = data[2] && !data[3] && !data[4] && data[1:0] == remote.incarnation &&
          !remote.announcing && remote.quiet_since != 0;
    end while (!settled && core.cycle - start < 30000);
    check(settled, $sformatf(
          "%s: node %0d not settled after %0d cycles (gauge 0x%02h, its incarnation %0d, announcing %0d)",
          when_text, REMOTE_NODE, core.cycle - start, data[4:0], remote.incarnation,
          remote.announcing));

    // Our hold from the cell that ended our answering
    while (core.cycle < remote.quiet_since + remote.control_bound + 200) core_wait(10);
  endtask

  task automatic test_restart_counts();
    int unsigned targets[5] = '{16, 32, 40, 48, 56};
    longint unsigned restarts_before;
    longint unsigned restarts_after;
    longint unsigned start;
    logic [63:0] data;
    $display("[%0t] restarts of a remote adapter in the middle of a vector pass", $realtime);
    stream.run = 1'b0;
    finish_drain();
    regs.set_register(REG_REFRESH_PERIOD, 32'd3000);
    regs.set_register(REG_CONTROL_BOUND, 32'd2048);
    remote.control_bound = 2048;
    remote_nodes = NODES'(1) << REMOTE_NODE;
    remote.active = 1'b1;
    wait_remote_settled("first contact");
    remote.grant_all(2);
    core_wait(500);
    regs.table_read(TABLE_VOQ_STATE, 16'(REMOTE_NODE * 128 + 8 * CLASSES + 1), data);
    check(data[45:36] == 10'd2, $sformatf(
          "VOQ {%0d, port 8, class 1} received count %0d after a grant of 2 cells", REMOTE_NODE,
          data[45:36]));

    foreach (targets[attempt]) begin
      regs.read_counter(TABLE_CTL_COUNTERS, 16'h000D, restarts_before);
      remote.arm_restart(targets[attempt]);
      start = core.cycle;
      while (remote.restart_armed && core.cycle - start < 20000) core_wait(10);
      check(!remote.restart_armed, $sformatf(
            "no vector message with index %0d to %0d toward node %0d in 20,000 cycles",
            targets[attempt], targets[attempt] + 7, REMOTE_NODE));
      if (remote.restart_armed) break;
      start = core.cycle;
      do begin
        core_wait(50);
        regs.read_counter(TABLE_CTL_COUNTERS, 16'h000D, restarts_after);
      end while (restarts_after == restarts_before && core.cycle - start < 2000);
      check(restarts_after == restarts_before + 1, $sformatf(
            "restart %0d of node %0d: CTL:000D went from %0d to %0d", attempt + 1, REMOTE_NODE,
            restarts_before, restarts_after));

      // The vector that the restart calls for, then the new incarnation's own grants
      start = core.cycle;
      while (remote.vector_messages < VECTOR_MSGS && core.cycle - start < 6000) core_wait(10);
      check(remote.vector_messages >= VECTOR_MSGS, $sformatf(
            "restart %0d of node %0d: %0d vector messages under its new incarnation in 6,000 cycles",
            attempt + 1, REMOTE_NODE, remote.vector_messages));
      wait_remote_settled($sformatf("restart %0d", attempt + 1));
      $display("[%0t] restart %0d: %0d reports ahead of the grants so far", $realtime, attempt + 1,
               remote.reports_ahead);
      remote.grant_all(2);
      core_wait(500);
    end
    $display("[%0t] %0d restarts of node %0d, %0d reports counted grants from before the restart",
             $realtime, remote.restarts, REMOTE_NODE, remote.reports_ahead);
  endtask

  // Messages of the remote adapter toward our egress, built field by field
  function automatic logic [MSG_W-1:0] status_message(
      input int unsigned local_voq, input logic [1:0] status, input logic [GCOUNT_W-1:0] received,
      input int unsigned backlog);
    bcf_msg_status_t message;
    message = '0;
    message.kind = MSG_STATUS;
    message.port = PORT_W'(local_voq / CLASSES);
    message.tc = CLASS_W'(local_voq % CLASSES);
    message.status = bcf_status_e'(status);
    message.received = received;
    message.backlog = $bits(message.backlog)'(backlog);
    return message;
  endfunction

  function automatic logic [MSG_W-1:0] vector_message(
      input int unsigned index, input logic [1:0] even_status,
      input logic [GCOUNT_W-1:0] even_received, input logic [1:0] odd_status,
      input logic [GCOUNT_W-1:0] odd_received);
    bcf_msg_vector_t message;
    message = '0;
    message.vector = 1'b1;
    message.index = $bits(message.index)'(index);
    message.even.status = bcf_status_e'(even_status);
    message.even.received = even_received;
    message.odd.status = bcf_status_e'(odd_status);
    message.odd.received = odd_received;
    return message;
  endfunction

  // The messages leave together in the remote adapter's next cell
  task automatic send_remote_cell(input logic [MSG_W-1:0] messages[$]);
    foreach (messages[index]) remote.outgoing.push_back(messages[index]);
    while (remote.outgoing.size() != 0) @(core_cb);
  endtask

  // FLOW_STATE of a flow from the remote adapter, with the grant count in [21:12]
  task automatic read_remote_flow(input int unsigned local_voq, output logic [63:0] data);
    regs.table_read(TABLE_FLOW_STATE, 16'(int'(REMOTE_NODE) * (1 << LOCAL_VOQ_W) + local_voq),
                    data);
  endtask

  task automatic expect_malformed(input string step_text, input longint unsigned start,
                                  input longint unsigned added);
    longint unsigned value;
    regs.read_counter(TABLE_CTL_COUNTERS, 16'h000B, value);
    check(value == start + added, $sformatf(
          "%s: CTL:000B went from %0d to %0d, expected %0d more", step_text, start, value, added));
  endtask

  // A remote adapter sends messages of kinds 4 to 7 and messages with a status value of 3, a cell
  // at a time. Each is dropped and counted in CTL:000B, which raises IRQ_DROP, and leaves its flow
  // as it was. A vector message with one bad entry goes whole, while a legal status message in the
  // same cell as a bad one is taken.
  task automatic test_malformed_status();
    localparam int unsigned STATUS_VOQ = 3 * CLASSES + 3;
    localparam int unsigned EVEN_INDEX = 20;
    localparam int unsigned ODD_INDEX = 21;
    localparam int unsigned BAD_VOQ = 3 * CLASSES + 4;
    localparam int unsigned GOOD_VOQ = 3 * CLASSES + 5;
    localparam int unsigned BACKLOG = 5;
    localparam logic [1:0] SLOW = 2'd1;
    localparam logic [1:0] NORMAL = 2'd2;
    localparam logic [1:0] INVALID = 2'd3;
    logic [MSG_W-1:0] messages[$];
    logic [63:0] flow_before[4];
    logic [63:0] flow_after;
    logic [31:0] value;
    longint unsigned malformed_start;
    longint unsigned stale_start;
    longint unsigned wrong_inc_start;
    longint unsigned stale;
    longint unsigned wrong_inc;
    longint unsigned sent;
    $display("[%0t] malformed messages from node %0d", $realtime, REMOTE_NODE);
    stream.run = 1'b0;
    finish_drain();
    remote_nodes  = NODES'(1) << REMOTE_NODE;
    remote.active = 1'b1;
    wait_remote_settled("first contact");
    regs.read_counter(TABLE_CTL_COUNTERS, 16'h000B, malformed_start);
    regs.read_counter(TABLE_CTL_COUNTERS, 16'h0007, stale_start);
    regs.read_counter(TABLE_CTL_COUNTERS, 16'h0008, wrong_inc_start);
    regs.set_register(REG_IRQ_ENABLE, 32'(1) << IRQ_DROP);
    regs.write(REG_IRQ_CAUSE, 32'h1FF);

    // Kinds 4 to 7 and a filler
    messages.delete();
    for (int kind = 4; kind < 8; kind++) messages.push_back({1'b0, 3'(kind), 28'h0});
    messages.push_back('0);
    send_remote_cell(messages);
    core_wait(2000);
    expect_malformed("kinds 4 to 7 and a filler", malformed_start, 4);
    regs.read(REG_IRQ_CAUSE, value);
    check(value[IRQ_DROP], $sformatf("IRQ_CAUSE 0x%03h after messages of kinds 4 to 7", value));
    regs.write(REG_IRQ_CAUSE, 32'(1) << IRQ_DROP);
    regs.read(REG_IRQ_CAUSE, value);
    check(!value[IRQ_DROP], $sformatf(
          "IRQ_CAUSE 0x%03h after the W1C of IRQ_DROP, with no message of node %0d since",
          value,
          REMOTE_NODE
          ));

    // One status message with status 3 and the received count we granted
    read_remote_flow(STATUS_VOQ, flow_before[0]);
    messages = '{status_message(STATUS_VOQ, INVALID, flow_before[0][21:12], BACKLOG)};
    send_remote_cell(messages);
    core_wait(2000);
    expect_malformed("then a status message with status 3", malformed_start, 5);
    regs.read(REG_IRQ_STATUS, value);
    check(value[IRQ_DROP], $sformatf(
          "IRQ_STATUS 0x%03h after a status message with status 3, IRQ_DROP enabled", value));
    check(irq == 1'b1, "irq low after a status message with status 3, IRQ_DROP enabled");
    read_remote_flow(STATUS_VOQ, flow_after);
    check(flow_after[11:0] == flow_before[0][11:0], $sformatf(
          "flow of local VOQ %0d: status, known and backlog went from 0x%03h to 0x%03h after a status message with status 3",
          STATUS_VOQ,
          flow_before[0][11:0],
          flow_after[11:0]
          ));
    regs.write(REG_IRQ_CAUSE, 32'(1) << IRQ_DROP);

    // Two vector messages, each with one entry at status 3 and the other normal
    foreach (flow_before[entry]) read_remote_flow(2 * EVEN_INDEX + entry, flow_before[entry]);
    messages = '{
        vector_message(EVEN_INDEX, INVALID, flow_before[0][21:12], NORMAL, flow_before[1][21:12]),
        vector_message(ODD_INDEX, NORMAL, flow_before[2][21:12], INVALID, flow_before[3][21:12])
    };
    send_remote_cell(messages);
    core_wait(2000);
    expect_malformed("then two vector messages with an entry at status 3", malformed_start, 7);
    foreach (flow_before[entry]) begin
      read_remote_flow(2 * EVEN_INDEX + entry, flow_after);
      check(flow_after[2:0] == flow_before[entry][2:0], $sformatf(
            "flow of local VOQ %0d: status and known went from 0x%0h to 0x%0h after a vector message with an entry at status 3",
            2 * EVEN_INDEX + entry,
            flow_before[entry][2:0],
            flow_after[2:0]
            ));
    end

    // A bad status message beside a slow one, which must be taken. Its first grant covers the
    // backlog, and the timeout rule adds another every REORDER_TIMEOUT, so the count is polled.
    read_remote_flow(BAD_VOQ, flow_before[0]);
    read_remote_flow(GOOD_VOQ, flow_before[1]);
    messages = '{
        status_message(BAD_VOQ, INVALID, flow_before[0][21:12], BACKLOG),
        status_message(GOOD_VOQ, SLOW, flow_before[1][21:12], BACKLOG)
    };
    send_remote_cell(messages);
    sent = core.cycle;
    do begin
      read_remote_flow(GOOD_VOQ, flow_after);
    end while (flow_after[21:12] == flow_before[1][21:12] && core.cycle - sent < 2000);
    check(flow_after[11:0] == {9'(BACKLOG), 1'b1, SLOW}, $sformatf(
          "flow of local VOQ %0d: status, known and backlog 0x%03h after a slow status message with backlog %0d beside a bad one",
          GOOD_VOQ,
          flow_after[11:0],
          BACKLOG
          ));
    check(flow_after[21:12] == flow_before[1][21:12] + 10'(BACKLOG), $sformatf(
          "flow of local VOQ %0d: grant count went from %0d to %0d after a slow status message with backlog %0d",
          GOOD_VOQ,
          flow_before[1][21:12],
          flow_after[21:12],
          BACKLOG
          ));
    while (core.cycle - sent < 2000) @(core_cb);
    expect_malformed("then a status message with status 3 beside a slow one", malformed_start, 8);
    read_remote_flow(BAD_VOQ, flow_after);
    check(flow_after[11:0] == flow_before[0][11:0], $sformatf(
          "flow of local VOQ %0d: status, known and backlog went from 0x%03h to 0x%03h after a status message with status 3",
          BAD_VOQ,
          flow_before[0][11:0],
          flow_after[11:0]
          ));

    // None of the cells may have been lost to the incarnation checks
    regs.read_counter(TABLE_CTL_COUNTERS, 16'h0007, stale);
    regs.read_counter(TABLE_CTL_COUNTERS, 16'h0008, wrong_inc);
    check(stale == stale_start && wrong_inc == wrong_inc_start, $sformatf(
          "CTL:0007 went from %0d to %0d and CTL:0008 from %0d to %0d while node %0d was settled",
          stale_start,
          stale,
          wrong_inc_start,
          wrong_inc,
          REMOTE_NODE
          ));
    regs.write(REG_IRQ_CAUSE, 32'(1) << IRQ_DROP);
    regs.set_register(REG_IRQ_ENABLE, 32'h0);
  endtask

  // Picks held open by ENABLE while a flush takes their VOQs. No VOQ may send and return more
  // cells than it was granted, and the egress must see no excess return and no late cell.
  task automatic credit_faults(output longint unsigned excess, output longint unsigned late);
    longint unsigned value;
    regs.read_counter(TABLE_EGR_COUNTERS, 16'h0204, excess);
    late = 0;
    for (int port = 0; port < PORTS; port++) begin
      regs.read_counter(TABLE_PORT_CREDIT, 16'(port * 8 + 5), value);
      late += value;
    end
  endtask

  function automatic int unsigned data_cells_total();
    int unsigned total;
    total = 0;
    foreach (data_cells_seen[link]) total += data_cells_seen[link];
    return total;
  endfunction

  function automatic longint unsigned granted_in_classes(input int unsigned ports,
                                                         input int unsigned first_class);
    longint unsigned total;
    int unsigned voq;
    total = 0;
    for (int port = 0; port < ports; port++) begin
      for (int tc = first_class; tc < CLASSES; tc++) begin
        voq = int'(OWN_NODE) * 128 + port * CLASSES + tc;
        if (ledger.exists(voq)) total += ledger[voq].granted;
      end
    end
    return total;
  endfunction

  task automatic jobs_in_flight(output longint unsigned jobs);
    longint unsigned started;
    longint unsigned reported;
    regs.read_counter(TABLE_ING_COUNTERS, 16'h0032, started);
    regs.read_counter(TABLE_ING_COUNTERS, 16'h0035, reported);
    jobs = started > reported ? started - reported : 0;
  endtask

  // One round: 60 packets for classes 4 to 7 while our egress takes no status and so grants
  // nothing, then ENABLE falls the given cycles after the first grant for them leaves
  task automatic flush_open_picks(input int unsigned round, input int unsigned delay);
    longint unsigned busy_cycles;
    longint unsigned start;
    longint unsigned granted;
    longint unsigned jobs;
    int unsigned sent;
    int unsigned cells_before;
    bit first_busy;
    bit flushed;

    // The picks of the last round cut their packets where they closed
    resync_classes(8'hF0);
    hold_control = '1;
    stream.length_min = 1000;
    stream.length_max = 4000;
    stream.long_packets = 1'b0;
    stream.class_first = 4;
    stream.port_limit = 2;
    stream.gap_percent = 0;
    stream.load_percent = 100;
    sent = stream.sent;
    stream.run = 1'b1;
    while (stream.sent - sent < 60) @(core_cb);
    stream.run = 1'b0;
    core_wait(500);

    hold_control = '0;
    cells_before = data_cells_total();
    granted = granted_in_classes(2, 4);
    start = core.cycle;
    while (granted_in_classes(2, 4) == granted && core.cycle - start < 12000) @(core_cb);
    check(granted_in_classes(2, 4) != granted, $sformatf(
          "round %0d: no grant for classes 4 to 7 in 12,000 cycles after the hold ended", round));
    core_wait(delay);
    expect_tready = 1'b0;
    start = core.cycle;
    regs.set_register(REG_CTRL, 32'h0);
    core_wait(ENABLE_LATENCY);
    jobs_in_flight(jobs);
    $display("[%0t] round %0d: ENABLE cleared %0d cycles after the first grant, the write took %0d, %0d data cells sent, %0d jobs in flight",
             $realtime, round, delay, core.cycle - start - ENABLE_LATENCY,
             data_cells_total() - cells_before, jobs);
    core_wait(1000);
    mode_change($sformatf("round %0d, classes 8 to 4 with picks held open", round),
                with_classes8(regs.shadow[REG_MODE_SHADOW], 1'b0), regs.shadow[REG_LINK_MASK_SHADOW],
                30000, busy_cycles, flushed, first_busy);
    check(flushed, $sformatf("round %0d, classes 8 to 4 with ENABLE clear: FLUSHED not set", round));
    jobs_in_flight(jobs);
    $display("[%0t] round %0d: %0d jobs in flight after the flush", $realtime, round, jobs);

    core_wait(2000);
    regs.set_register(REG_CTRL, 32'h1);
    core_wait(ENABLE_LATENCY);
    expect_tready = 1'b1;

    // A refresh period and a lap bring the repeat of every return
    core_wait(6000);
    mode_change($sformatf("round %0d, classes 4 to 8", round),
                with_classes8(regs.shadow[REG_MODE_SHADOW], 1'b1), regs.shadow[REG_LINK_MASK_SHADOW],
                30000, busy_cycles, flushed, first_busy);
  endtask

  task automatic test_flush_job_credit();
    int unsigned delays[4] = '{48, 64, 80, 112};
    account_t account;
    longint unsigned excess_before;
    longint unsigned excess_after;
    longint unsigned late_before;
    longint unsigned late_after;
    longint unsigned accepted;
    longint unsigned sent_cells;
    longint unsigned returned;
    longint unsigned cleared;
    int unsigned voq;
    $display("[%0t] picks held open through the flush of their classes", $realtime);
    stream.run = 1'b0;
    finish_drain();
    core_wait(2000);
    stream.loss_allowed = 1'b1;
    open_account(account);
    regs.set_register(REG_DRAIN_TIMEOUT, 32'd3000);
    regs.set_register(REG_REFRESH_PERIOD, 32'd3000);
    credit_faults(excess_before, late_before);
    ledger_faults = 0;
    ledger_checked = 1'b1;
    foreach (delays[round]) flush_open_picks(round + 1, delays[round]);

    credit_faults(excess_after, late_after);
    check(excess_after == excess_before, $sformatf(
          "EGR:0204 excess returned cells went from %0d to %0d", excess_before, excess_after));
    check(late_after == late_before, $sformatf(
          "PORT_CREDIT late cells went from %0d to %0d", late_before, late_after));

    // With every VOQ idle, what was sent and returned cannot exceed what was accepted
    regs.read_counter(TABLE_ING_COUNTERS, 16'h0200, accepted);
    regs.read_counter(TABLE_ING_COUNTERS, 16'h0300, sent_cells);
    regs.read_counter(TABLE_ING_COUNTERS, 16'h0202, returned);
    regs.read_counter(TABLE_ING_COUNTERS, 16'h0203, cleared);
    check(sent_cells + returned + cleared <= accepted, $sformatf(
          "%0d unicast cells sent, %0d returned and %0d cleared of %0d grant cells accepted (ING:0300, ING:0202, ING:0203, ING:0200)",
          sent_cells, returned, cleared, accepted));
    for (int port = 0; port < 2; port++) begin
      for (int tc = 4; tc < CLASSES; tc++) begin
        voq = int'(OWN_NODE) * 128 + port * CLASSES + tc;
        if (!ledger.exists(voq)) continue;
        $display("[%0t] VOQ %0d (port %0d class %0d): %0d granted, %0d sent, %0d returned",
                 $realtime, voq, port, tc, ledger[voq].granted, ledger[voq].sent,
                 ledger[voq].returned);
      end
    end
    ledger_checked = 1'b0;
    $display("[%0t] %0d ledger faults, EGR:0204 +%0d, late cells +%0d, ING:0200 %0d against %0d sent and returned",
             $realtime, ledger_faults, excess_after - excess_before, late_after - late_before,
             accepted, sent_cells + returned + cleared);
    stream.length_min = PKT_MIN;
    stream.length_max = 700;
    stream.long_packets = 1'b1;
    stream.class_first = 0;
    stream.port_limit = PORTS;
    stream.gap_percent = 10;
    stream.load_percent = 30;
    close_account("picks held open through a flush", account, 1'b1);
  endtask

  // One multicast class alone, kept backlogged with 64-byte packets for a group of the own node.
  // Its copies must reach the configured rate and stay within the burst bound.
  task automatic test_mcast_class_rate();
    localparam int unsigned RATE = 8192;
    localparam int unsigned SPAN = 30000;
    localparam int unsigned COPY_BYTES = 68;
    localparam int unsigned BUCKET_BYTES = 4096;
    localparam int unsigned BACKLOG = 48;
    // Cycles by which the link sees a copy later than its charge, more for one copy than another
    localparam int unsigned LINK_SPREAD = 64;
    localparam logic [CLASS_W-1:0] TC = 3'd3;
    localparam logic [GROUP_W-1:0] GROUP = 12'd200;
    real rate;
    real excess;
    real lowest;
    real burst;
    longint unsigned bytes_start;
    longint unsigned cells_start;
    longint unsigned bytes;
    int unsigned sent_start;
    longint backlog;
    longint backlog_low;
    entry_t entry;
    $display("[%0t] one multicast class alone at MCAST_RATE %0d", $realtime, RATE);
    stream.run = 1'b0;
    finish_drain();
    regs.table_access(TABLE_GROUPS, GROUP, 1'b1, 64'(1) << OWN_NODE, entry);
    check(!entry.error, "GROUPS write: ERROR");
    regs.set_register(REG_MCAST_RATE + 16'(4 * TC), RATE);
    rate = real'(RATE) * BEAT_BYTES / 65536.0;

    // The class has been idle long enough to fill its bucket
    core_wait(1000);
    stream.mcast = 1'b1;
    stream.mcast_group = GROUP;
    stream.mcast_to_self = 1'b1;
    stream.length_min = PKT_MIN;
    stream.length_max = PKT_MIN;
    stream.long_packets = 1'b0;
    stream.class_first = int'(TC);
    stream.class_limit = int'(TC) + 1;
    stream.gap_percent = 0;
    stream.load_percent = 100;
    sent_start = stream.sent_mcast;
    cells_start = mcast_cells_seen;
    bytes_start = mcast_payload_seen;
    lowest = 0.0;
    burst = 0.0;
    bytes = 0;
    backlog_low = BACKLOG;
    for (int unsigned cycle = 1; cycle <= SPAN; cycle++) begin
      backlog = longint'(stream.sent_mcast - sent_start) - longint'(mcast_cells_seen - cells_start);
      stream.run = backlog < longint'(BACKLOG);
      if (cycle > 1000 && backlog < backlog_low) backlog_low = backlog;
      @(core_cb);
      bytes = mcast_payload_seen - bytes_start;
      excess = real'(bytes) - rate * cycle;
      if (excess - lowest > burst) burst = excess - lowest;
      if (excess < lowest) lowest = excess;
    end
    stream.run = 1'b0;
    $display("[%0t] class %0d: %0d copy bytes in %0d cycles, %.3f a cycle at a configured %.3f, burst %.0f bytes over the rate, at least %0d packets admitted and not yet copied",
             $realtime, TC, bytes, SPAN, real'(bytes) / SPAN, rate, burst, backlog_low);
    check(real'(bytes) >= rate * (SPAN - LINK_SPREAD) - BUCKET_BYTES - 2 * COPY_BYTES, $sformatf(
          "class %0d alone at MCAST_RATE %0d: %.3f copy bytes a cycle over %0d cycles, configured %.3f",
          TC, RATE, real'(bytes) / SPAN, SPAN, rate));
    check(burst <= BUCKET_BYTES + COPY_BYTES + rate * LINK_SPREAD, $sformatf(
          "class %0d alone at MCAST_RATE %0d: %.0f copy bytes above the rate from one moment on",
          TC, RATE, burst));

    finish_drain();
    check(stream.pending() == 0, $sformatf("%0d multicast copies to the own node never came",
                                           stream.pending()));
    stream.mcast = 1'b0;
    stream.mcast_to_self = 1'b0;
    stream.length_max = 700;
    stream.long_packets = 1'b1;
    stream.class_first = 0;
    stream.class_limit = CLASSES;
    stream.gap_percent = 10;
    stream.load_percent = 30;
  endtask

  // Counters that a received control message can move
  typedef enum int unsigned {
    FORM_GRANTS,
    FORM_RETURNS,
    FORM_STATUSES,
    FORM_MALFORMED,
    FORM_LANES_FULL,
    FORM_LANE_AGE,
    FORM_GRANT_CELLS,
    FORM_GRANTS_DISABLED,
    FORM_GRANTS_UNKNOWN,
    FORM_EXCESS,
    FORM_STALE,
    FORM_COUNTERS
  } form_counter_e;

  localparam int unsigned FORM_WORDS = 4;
  // Cycles from a form's cell to its counts, well past the 32-cycle receive lane age
  localparam int unsigned FORM_WAIT = 400;

  typedef struct {
    string name;
    logic [MSG_W-1:0] words[FORM_WORDS];
    int unsigned count;
    int expected[FORM_COUNTERS];
    bit drop;
  } message_form_t;

  function automatic string form_counter_name(input form_counter_e counter);
    case (counter)
      FORM_GRANTS: return "CTL:0003";
      FORM_RETURNS: return "CTL:0004";
      FORM_STATUSES: return "CTL:0005";
      FORM_MALFORMED: return "CTL:000B";
      FORM_LANES_FULL: return "CTL:0011";
      FORM_LANE_AGE: return "CTL:0012";
      FORM_GRANT_CELLS: return "ING:0200";
      FORM_GRANTS_DISABLED: return "ING:0201";
      FORM_GRANTS_UNKNOWN: return "ING:0206";
      FORM_EXCESS: return "EGR:0204";
      default: return "EGR:0207";
    endcase
  endfunction

  task automatic read_form_counters(output longint unsigned values[FORM_COUNTERS]);
    regs.read_counter(TABLE_CTL_COUNTERS, 16'h0003, values[FORM_GRANTS]);
    regs.read_counter(TABLE_CTL_COUNTERS, 16'h0004, values[FORM_RETURNS]);
    regs.read_counter(TABLE_CTL_COUNTERS, 16'h0005, values[FORM_STATUSES]);
    regs.read_counter(TABLE_CTL_COUNTERS, 16'h000B, values[FORM_MALFORMED]);
    regs.read_counter(TABLE_CTL_COUNTERS, 16'h0011, values[FORM_LANES_FULL]);
    regs.read_counter(TABLE_CTL_COUNTERS, 16'h0012, values[FORM_LANE_AGE]);
    regs.read_counter(TABLE_ING_COUNTERS, 16'h0200, values[FORM_GRANT_CELLS]);
    regs.read_counter(TABLE_ING_COUNTERS, 16'h0201, values[FORM_GRANTS_DISABLED]);
    regs.read_counter(TABLE_ING_COUNTERS, 16'h0206, values[FORM_GRANTS_UNKNOWN]);
    regs.read_counter(TABLE_EGR_COUNTERS, 16'h0204, values[FORM_EXCESS]);
    regs.read_counter(TABLE_EGR_COUNTERS, 16'h0207, values[FORM_STALE]);
  endtask

  function automatic logic [MSG_W-1:0] message_word(input int unsigned kind,
                                                    input int unsigned port, input int unsigned tc,
                                                    input logic [20:0] rest);
    return {1'b0, 3'(kind), 4'(port), 3'(tc), rest};
  endfunction

  function automatic logic [MSG_W-1:0] grant_word(input int unsigned port, input int unsigned tc,
                                                  input int unsigned cells,
                                                  input logic [16:0] reserved = '0);
    return message_word(int'(MSG_GRANT), port, tc, {4'(cells - 1), reserved});
  endfunction

  function automatic logic [MSG_W-1:0] return_word(
      input int unsigned port, input int unsigned tc, input int unsigned cells,
      input int unsigned total, input logic [1:0] reserved = '0);
    return message_word(int'(MSG_RETURN), port, tc, {9'(cells), 10'(total), reserved});
  endfunction

  // Counts of a form, every other counter unchanged
  function automatic message_form_t make_form(
      input string name, input int grants = 0, input int returns = 0, input int statuses = 0,
      input int malformed = 0, input int grant_cells = 0, input int disabled = 0,
      input int excess = 0, input int stale = 0);
    message_form_t form;
    form.name  = name;
    form.count = 0;
    foreach (form.expected[counter]) form.expected[counter] = 0;
    form.expected[FORM_GRANTS] = grants;
    form.expected[FORM_RETURNS] = returns;
    form.expected[FORM_STATUSES] = statuses;
    form.expected[FORM_MALFORMED] = malformed;
    form.expected[FORM_GRANT_CELLS] = grant_cells;
    form.expected[FORM_GRANTS_DISABLED] = disabled;
    form.expected[FORM_EXCESS] = excess;
    form.expected[FORM_STALE] = stale;
    form.drop = malformed != 0 || disabled != 0;
    return form;
  endfunction

  function automatic void add_word(inout message_form_t form, input logic [MSG_W-1:0] word);
    form.words[form.count] = word;
    form.count++;
  endfunction

  // One form in a cell of its own from the remote adapter. Grants also count as sent to the
  // remote's report check, which ignores a report that lags.
  task automatic send_form(input message_form_t form);
    longint unsigned counts_before[FORM_COUNTERS];
    longint unsigned counts_after[FORM_COUNTERS];
    longint unsigned delta;
    logic [31:0] cause;
    bit matched;
    string name;
    string seen_text;
    string expected_text;
    bcf_msg_grant_t grant;
    read_form_counters(counts_before);
    regs.write(REG_IRQ_CAUSE, 32'h1FF);
    for (int index = 0; index < int'(form.count); index++) begin
      grant = form.words[index];
      if (!grant.vector && grant.kind == MSG_GRANT) begin
        remote.granted[{grant.port, grant.tc}] += int'(grant.cells_m1) + 1;
      end
      remote.outgoing.push_back(form.words[index]);
    end
    core_wait(FORM_WAIT);
    read_form_counters(counts_after);
    regs.read(REG_IRQ_CAUSE, cause);

    matched = cause[IRQ_DROP] == form.drop;
    seen_text = $sformatf("IRQ_DROP %0d", cause[IRQ_DROP]);
    expected_text = $sformatf("IRQ_DROP %0d", form.drop);
    for (int counter = 0; counter < FORM_COUNTERS; counter++) begin
      name  = form_counter_name(form_counter_e'(counter));
      delta = counts_after[counter] - counts_before[counter];
      if (delta != longint'(form.expected[counter])) matched = 1'b0;
      if (delta != 0) seen_text = {seen_text, $sformatf(", %s +%0d", name, delta)};
      if (form.expected[counter] != 0) begin
        expected_text = {expected_text, $sformatf(", %s +%0d", name, form.expected[counter])};
      end
    end
    $display("[%0t] form '%s': expected %s, seen %s", $realtime, form.name, expected_text,
             seen_text);
    check(matched, $sformatf(
          "%s from node %0d: expected %s, seen %s", form.name, REMOTE_NODE, expected_text, seen_text
          ));
  endtask

  // Received count of our VOQ toward the remote adapter
  task automatic remote_voq_received(input int unsigned port, input int unsigned tc,
                                     output int unsigned received);
    logic [63:0] data;
    regs.table_read(TABLE_VOQ_STATE, 16'(REMOTE_NODE * 128 + port * 8 + tc), data);
    received = int'(data[45:36]);
  endtask

  // The remote adapter settles with our own traffic stopped. A low AGE_LIMIT lets our VOQs return
  // their unused balances to ourselves first, and the forms start once the counters have been still
  // for more than a walk lap, so that no return of ours lands among the counts of a form.
  task automatic start_forms();
    localparam int unsigned QUIET_CYCLES = 2500;
    longint unsigned counts[FORM_COUNTERS];
    longint unsigned last[FORM_COUNTERS];
    int unsigned polls;
    stream.run = 1'b0;
    finish_drain();
    regs.set_register(REG_AGE_LIMIT, 32'd2048);
    regs.set_register(REG_CONTROL_BOUND, 32'd2048);
    remote.control_bound = 2048;
    remote_nodes = NODES'(1) << REMOTE_NODE;
    remote.active = 1'b1;
    wait_remote_settled("first contact");
    read_form_counters(last);
    polls = 0;
    do begin
      core_wait(QUIET_CYCLES);
      counts = last;
      read_form_counters(last);
      polls++;
    end while (counts != last && polls < 8);
    check(counts == last, $sformatf(
          "control counters still moving %0d cycles after first contact", polls * QUIET_CYCLES));
  endtask

  task automatic fewer_classes();
    longint unsigned busy_cycles;
    bit first_busy;
    bit flushed;
    mode_change("classes 8 to 4", with_classes8(regs.shadow[REG_MODE_SHADOW], 1'b0),
                regs.shadow[REG_LINK_MASK_SHADOW], 20000, busy_cycles, flushed, first_busy);
  endtask

  // Malformed, repeated and filler messages from a settled peer, then a status of class 5 after a
  // change to 4 classes
  task automatic test_message_forms();
    message_form_t form;
    int unsigned received;
    longint unsigned grants_before;
    longint unsigned grants_after;
    $display("[%0t] message forms from a settled remote adapter", $realtime);
    start_forms();
    form = make_form("grant of 2 cells", 1, 0, 0, 0, 2);
    add_word(form, grant_word(0, 0, 2));
    send_form(form);

    // Malformed kinds
    form = make_form("three kind 0 messages that are not zero", 0, 0, 0, 3);
    add_word(form, 32'h0000_0001);
    add_word(form, 32'h0A40_0000);
    add_word(form, 32'h0FFF_FFFF);
    send_form(form);
    for (int kind = 4; kind < 8; kind++) begin
      form = make_form($sformatf("kind %0d", kind), 0, 0, 0, 1);
      add_word(form, message_word(kind, 2, 3, 21'h01_2345));
      send_form(form);
    end

    // Returns and repeats of one flow with nothing outstanding at our egress
    form = make_form("return of 2 cells, total 2", 0, 1, 0, 0, 0, 0, 2);
    add_word(form, return_word(3, 0, 2, 2));
    send_form(form);
    form = make_form("return of 2 cells, total 2, reserved bits 3", 0, 1, 0, 0, 0, 0, 2);
    add_word(form, return_word(3, 1, 2, 2, 2'b11));
    send_form(form);
    form = make_form("repeat (0 cells) at the flow's total 2", 0, 1);
    add_word(form, return_word(3, 0, 0, 2));
    send_form(form);
    form = make_form("repeat (0 cells) with total 5 against the flow's 2", 0, 1, 0, 0, 0, 0, 3);
    add_word(form, return_word(3, 0, 0, 5));
    send_form(form);
    form = make_form("repeat (0 cells) with total 1 against the flow's 5", 0, 1, 0, 0, 0, 0, 0, 1);
    add_word(form, return_word(3, 0, 0, 1));
    send_form(form);

    // Fillers among messages
    form = make_form("filler between two grants", 2, 0, 0, 0, 2);
    add_word(form, grant_word(0, 2, 1));
    add_word(form, '0);
    add_word(form, grant_word(0, 3, 1));
    send_form(form);
    form = make_form("grant after a filler, fillers after it", 1, 0, 0, 0, 4);
    add_word(form, '0);
    add_word(form, grant_word(1, 0, 4));
    add_word(form, '0);
    add_word(form, '0);
    send_form(form);
    remote_voq_received(1, 0, received);
    check(received == 4, $sformatf(
          "received count %0d after a grant of 4 cells behind a filler", received));

    // Class 5 with 4 classes
    fewer_classes();
    regs.read_counter(TABLE_EGR_COUNTERS, 16'h0200, grants_before);
    form = make_form("slow status of class 5 with 4 classes", 0, 0, 1);
    add_word(form, status_message(1 * CLASSES + 5, 2'd1, '0, 4));
    send_form(form);
    regs.read_counter(TABLE_EGR_COUNTERS, 16'h0200, grants_after);
    check(grants_after > grants_before, $sformatf(
          "no grant %0d cycles after a slow status of class 5 with a backlog of 4", FORM_WAIT));
  endtask

  // Grants whose reserved bits are set, which the receiver must ignore like every reserved field
  task automatic test_grant_reserved();
    message_form_t form;
    int unsigned   received;
    $display("[%0t] grants with reserved bits from a settled remote adapter", $realtime);
    start_forms();
    form = make_form("grant of 3 cells with reserved bit 0 set", 1, 0, 0, 0, 3);
    add_word(form, grant_word(0, 1, 3, 17'h0_0001));
    send_form(form);
    remote_voq_received(0, 1, received);
    check(received == 3, $sformatf(
          "received count %0d after a grant of 3 cells with reserved bit 0 set", received));
    form = make_form("grant of 5 cells with reserved bit 16 set", 1, 0, 0, 0, 5);
    add_word(form, grant_word(0, 2, 5, 17'h1_0000));
    send_form(form);
    remote_voq_received(0, 2, received);
    check(received == 5, $sformatf(
          "received count %0d after a grant of 5 cells with reserved bit 16 set", received));
  endtask

  // A grant for a disabled VOQ is dropped and counted, and raises IRQ_DROP
  task automatic test_disabled_grant();
    message_form_t form;
    $display("[%0t] a grant of class 6 after a change to 4 classes", $realtime);
    start_forms();
    fewer_classes();
    form = make_form("grant of class 6 with 4 classes", 1, 0, 0, 0, 0, 1);
    add_word(form, grant_word(1, 6, 2));
    send_form(form);
  endtask

  // One case after power-up and NODE_CFG, chosen by +test=
  // The flush case keeps no account of its own, so the run's account covers it
  initial begin
    string test_name;
    account_t run_account;
    power_up();
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    configure_node(2'd1);
    open_account(run_account);
    stream.run = 1'b1;
    core_wait(3000);
    case (test_name)
      "mode_flush": begin
        test_mode_done_irq();
        test_mode_flush();
        if (!mode_busy_seen)
          $display("MODE_CTRL.BUSY was never seen set, shadow writes while BUSY untested");
        close_account("mode change with a flush", run_account, 1'b0);
      end
      "mode_link_mask": test_mode_link_mask();
      "mode_classes": test_mode_classes();
      "mode_credit": test_mode_credit();
      "mode_mesh": test_mode_mesh();
      "reorder_timeout": test_reorder_timeout();
      "flushed_credit": test_flushed_credit();
      "restart_credit": test_restart_credit();
      "mcast": test_mcast();
      "restart_counts": test_restart_counts();
      "malformed_status": test_malformed_status();
      "flush_job_credit": test_flush_job_credit();
      "mcast_class_rate": test_mcast_class_rate();
      "message_forms": test_message_forms();
      "grant_reserved": test_grant_reserved();
      "disabled_grant": test_disabled_grant();
      default: check(1'b0, $sformatf("no case named '%s'", test_name));
    endcase
    stream.loss_allowed = 1'b0;
    finish_run(1'b1);
    finish_checks();
  end

endmodule
