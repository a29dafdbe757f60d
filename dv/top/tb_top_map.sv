// Top-level test of the register map, the register header and table access
module tb_top_map;
  `include "tb_top_bench.svh"

  int unsigned busy_refusals = 0;

  // The register header must give the map's offsets, reset values and writable bits
  task automatic test_header();
    string name;
    int addr;
    int reset;
    int mask;
    int value;
    bit found;
    bit listed[logic [15:0]];
    logic [31:0] fields[] = '{
        CORE_READY,
        STATUS_INIT_DONE,
        STATUS_CONFIGURED,
        32'h1,
        MODE_CTRL_REQUEST,
        MODE_CTRL_BUSY,
        MODE_CTRL_FLUSHED,
        TBL_CMD_GO,
        TBL_CMD_WRITE,
        TBL_CMD_BUSY,
        TBL_CMD_ERROR,
        32'h1FF,
        32'(TABLE_ING_COUNTERS),
        32'(TABLE_VOQ_STATE),
        32'(TABLE_GROUPS),
        32'(TABLE_LINK_COUNTERS),
        32'(TABLE_CTL_COUNTERS),
        32'(TABLE_EGR_COUNTERS),
        32'(TABLE_PORT_CREDIT),
        32'(TABLE_FLOW_STATE)
    };
    $display("[%0t] register header", $realtime);
    for (int index = 0; tb_top_header_register(index, name, addr, reset, mask) != 0; index++) begin
      found = 1'b0;
      foreach (register_map[i]) begin
        if (register_map[i].name != name) continue;
        found = 1'b1;
        listed[register_map[i].addr] = 1'b1;
        check(32'(addr) == 32'(register_map[i].addr), $sformatf(
              "header: %s at 0x%04h, map 0x%04h", name, addr, register_map[i].addr));
        if (register_map[i].reset_known) begin
          check(32'(reset) == register_map[i].reset, $sformatf(
                "header: %s reset value 0x%08h, map 0x%08h", name, reset, register_map[i].reset));
        end
        if (mask != 0) begin
          check(32'(mask) == register_map[i].mask, $sformatf(
                "header: %s writable bits 0x%08h, map 0x%08h", name, mask, register_map[i].mask));
        end
      end
      check(found, $sformatf("header: %s is not in the register map", name));
    end
    foreach (register_map[i]) begin
      check(listed.exists(register_map[i].addr), $sformatf(
            "header: %s missing", register_map[i].name));
    end
    foreach (fields[i]) begin
      check(tb_top_header_field(i, value) != 0 && 32'(value) == fields[i], $sformatf(
            "header: field value %0d is 0x%08h, map 0x%08h", i, value, fields[i]));
    end
  endtask

  // Every byte lane of every writable register, on its own and with other lanes
  task automatic test_register_strobes();
    logic [31:0] expected;
    logic [31:0] mask;
    $display("[%0t] byte strobes of every writable register", $realtime);
    foreach (register_map[i]) begin
      if (register_map[i].access != ACCESS_RW) continue;
      mask = register_map[i].mask;
      regs.write(register_map[i].addr, 32'h0);
      expected = '0;
      for (int lane = 0; lane < 4; lane++) begin
        regs.write(register_map[i].addr, 32'hFFFF_FFFF, 4'(1 << lane));
        expected[8*lane+:8] = 8'hFF;
        regs.read_expect(register_map[i].addr, expected & mask, $sformatf("PSTRB lane %0d: ", lane));
      end
      regs.write(register_map[i].addr, 32'h0, 4'b0101);
      regs.read_expect(register_map[i].addr, 32'hFF00_FF00 & mask, "PSTRB 0101 after ones: ");
      regs.write(register_map[i].addr, 32'h0, 4'b0000);
      regs.read_expect(register_map[i].addr, 32'hFF00_FF00 & mask, "PSTRB 0000: ");
      regs.write(register_map[i].addr, register_map[i].reset);
    end
  endtask

  task automatic test_address_map();
    apb_result_t result;
    logic [15:0] far[$] = '{16'h0400, 16'h0440, 16'h0800, 16'h1000, 16'h4018, 16'h8040, 16'hFFFC};
    $display("[%0t] address map", $realtime);
    for (int addr = 0; addr < 16'h0400; addr += 4) begin
      regs.transfer(1'b0, 16'(addr), '0, '0, result);
      if (is_mapped(16'(addr))) begin
        check(result.done && !result.error, $sformatf("read %s: PSLVERR", register_name(16'(addr))
              ));
      end else begin
        check(result.done && result.error, $sformatf("read of unmapped 0x%04h: no PSLVERR", addr));
      end
    end
    foreach (far[i]) begin
      regs.read_expect_error(far[i], "unmapped: ");
      regs.write_expect_error(far[i], 32'h0000_1234, "unmapped: ");
    end
    regs.read_expect(REG_CTRL, regs.shadow[REG_CTRL], "after unmapped writes: ");
    foreach (far[i]) regs.write_expect_error(far[i] | 16'h0002, 32'h0000_0777, "unmapped: ");
    regs.write_expect_error(16'h0008, 32'hFFFF_FFFF, "unmapped: ");
    regs.write_expect_error(16'h0220, 32'hFFFF_FFFF, "unmapped: ");
    regs.write_expect_error(16'h0314, 32'hFFFF_FFFF, "unmapped: ");
    regs.read_expect(REG_REORDER_TIMEOUT, regs.shadow[REG_REORDER_TIMEOUT], "after unmapped writes: ");

    // paddr[1:0] is ignored
    regs.read_expect(REG_ID | 16'h0003, ID_VALUE, "paddr[1:0] = 3: ");
    regs.read_expect(REG_GATHER_WAIT | 16'h0002, regs.shadow[REG_GATHER_WAIT], "paddr[1:0] = 2: ");
    regs.read_expect(REG_STATUS | 16'h0001, STATUS_INIT_DONE, "paddr[1:0] = 1: ");
  endtask

  task automatic test_read_only();
    logic [31:0] original;
    $display("[%0t] read-only registers", $realtime);
    foreach (register_map[i]) begin
      if (register_map[i].access != ACCESS_RO) continue;
      regs.read(register_map[i].addr, original);
      regs.write(register_map[i].addr, 32'hFFFF_FFFF);
      regs.read_expect(register_map[i].addr, original, "after a write to a read-only register: ");
      regs.write(register_map[i].addr, 32'h0000_0000);
      regs.read_expect(register_map[i].addr, original, "after a write to a read-only register: ");
    end
  endtask

  task automatic test_read_write();
    logic [31:0] patterns[4] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'h5A5A_5A5A, 32'hA5A5_A5A5};
    logic [31:0] value;
    $display("[%0t] read and write masks", $realtime);
    foreach (register_map[i]) begin
      if (register_map[i].access != ACCESS_RW) continue;
      foreach (patterns[k]) begin
        regs.write(register_map[i].addr, patterns[k]);
        regs.read_expect(register_map[i].addr, patterns[k] & register_map[i].mask, $sformatf(
                        "pattern 0x%08h: ", patterns[k]));
      end
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        if (!register_map[i].mask[bit_index]) continue;
        regs.write(register_map[i].addr, 32'(1) << bit_index);
        regs.read_expect(register_map[i].addr, 32'(1) << bit_index, "walking one: ");
      end
      regs.write(register_map[i].addr, register_map[i].reset);
      regs.read_expect(register_map[i].addr, register_map[i].reset, "restored: ");
    end

    // Mixed and write-one registers
    regs.write(REG_MODE_CTRL, 32'hFFFF_FFFE);
    regs.read_expect(REG_MODE_CTRL, 32'h0, "MODE_CTRL without REQUEST: ");
    regs.write(REG_TBL_CMD, 32'hFFFF_FFFE);
    regs.read_expect(REG_TBL_CMD, TBL_CMD_WRITE, "TBL_CMD without GO: ");
    regs.write(REG_TBL_CMD, 32'h0);
    regs.read_expect(REG_TBL_CMD, 32'h0, "TBL_CMD cleared: ");
    regs.write(REG_IRQ_CAUSE, 32'hFFFF_FFFF);
    regs.read_expect(REG_IRQ_CAUSE, 32'h0, "IRQ_CAUSE after W1C of all ones: ");
    regs.read(REG_STATUS, value);
    check(value == STATUS_INIT_DONE, $sformatf("STATUS 0x%08h after the pattern test", value));
  endtask

  task automatic test_strobes();
    $display("[%0t] byte strobes", $realtime);
    regs.write(REG_DRAIN_TIMEOUT, 32'h1122_3344);
    regs.write(REG_DRAIN_TIMEOUT, 32'hAABB_CCDD, 4'b0001);
    regs.read_expect(REG_DRAIN_TIMEOUT, 32'h1122_33DD, "PSTRB 0001: ");
    regs.write(REG_DRAIN_TIMEOUT, 32'hAABB_CCDD, 4'b0010);
    regs.read_expect(REG_DRAIN_TIMEOUT, 32'h1122_CCDD, "PSTRB 0010: ");
    regs.write(REG_DRAIN_TIMEOUT, 32'hAABB_CCDD, 4'b0100);
    regs.read_expect(REG_DRAIN_TIMEOUT, 32'h11BB_CCDD, "PSTRB 0100: ");
    regs.write(REG_DRAIN_TIMEOUT, 32'h5566_7788, 4'b0000);
    regs.read_expect(REG_DRAIN_TIMEOUT, 32'h11BB_CCDD, "PSTRB 0000: ");
    regs.write(REG_DRAIN_TIMEOUT, 32'hAABB_CCDD, 4'b1000);
    regs.read_expect(REG_DRAIN_TIMEOUT, 32'hAABB_CCDD, "PSTRB 1000: ");
    regs.write(REG_DRAIN_TIMEOUT, 32'h1122_3344, 4'b1010);
    regs.read_expect(REG_DRAIN_TIMEOUT, 32'h11BB_33DD, "PSTRB 1010: ");
    regs.set_register(REG_DRAIN_TIMEOUT, regs.shadow[REG_DRAIN_TIMEOUT]);

    regs.write(REG_LINK_MASK_SHADOW, 32'h0000_0000, 4'b0001);
    regs.read_expect(REG_LINK_MASK_SHADOW, 32'h0000_0F00, "PSTRB 0001: ");
    regs.write(REG_LINK_MASK_SHADOW, 32'h0000_0A00, 4'b0010);
    regs.read_expect(REG_LINK_MASK_SHADOW, 32'h0000_0A00, "PSTRB 0010: ");
    regs.set_register(REG_LINK_MASK_SHADOW, regs.shadow[REG_LINK_MASK_SHADOW]);

    regs.write(REG_TBL_DATA_LO, 32'h0102_0304);
    regs.write(REG_TBL_DATA_LO, 32'hF0F0_F0F0, 4'b0110);
    regs.read_expect(REG_TBL_DATA_LO, 32'h01F0_F004, "PSTRB 0110: ");

    // TBL_CMD.GO with its byte off starts nothing
    regs.write(REG_TBL_CMD, TBL_CMD_GO, 4'b0010);
    regs.read_expect(REG_TBL_CMD, 32'h0, "GO with PSTRB 0010: ");
    regs.read_expect(REG_TBL_DATA_LO, 32'h01F0_F004, "GO with PSTRB 0010: ");
  endtask

  // Table access before NODE_CFG
  task automatic test_tables_idle();
    logic [63:0] data;
    entry_t entry;
    $display("[%0t] tables after reset", $realtime);
    for (int index = 0; index <= 9; index++) begin
      regs.table_read(TABLE_ING_COUNTERS, 16'(index), data);
      check(data == '0, $sformatf("ING:%04h is 0x%016h after reset", index, data));
    end
    regs.table_read(TABLE_ING_COUNTERS, ING_BUFFER_GAUGE, data);
    check(data[15:0] == 16'(BUFFERS) && data[47:32] == '0, $sformatf(
          "ING:0101 is 0x%016h after reset, expected %0d free and 0 used", data, BUFFERS));
    regs.table_read(TABLE_EGR_COUNTERS, 16'h000C, data);
    check(data[15:0] == 16'(STORE_CELLS) && data[47:32] == '0, $sformatf(
          "EGR:000C is 0x%016h after reset, expected %0d free and 0 used", data, STORE_CELLS));
    // Only the announcing bit is set, toward every node
    regs.table_read(TABLE_CTL_COUNTERS, CTL_PEER_INC + 16'(OWN_NODE), data);
    check(data == 64'h8, $sformatf("CTL:%04h is 0x%016h after reset", CTL_PEER_INC + OWN_NODE, data));
    regs.table_read(TABLE_VOQ_STATE, 16'(OWN_NODE * 128), data);
    check(data == '0, $sformatf(
          "VOQ_STATE of queue %0d is 0x%016h after reset", OWN_NODE * 128, data));
    regs.table_read(TABLE_FLOW_STATE, 16'(OWN_NODE * 128), data);
    check(data == '0, $sformatf(
          "FLOW_STATE of flow %0d is 0x%016h after reset", OWN_NODE * 128, data));
    regs.table_read(TABLE_PORT_CREDIT, 16'h0000, data);
    check(data == '0, $sformatf("PORT_CREDIT:0000 is 0x%016h after reset", data));
    for (int link = 0; link < LINKS; link++) begin
      regs.table_read(TABLE_LINK_COUNTERS, link_index(link, LINK_LCW_RECEIVED), data);
      check(data == '0, $sformatf(
            "link %0d received %0d link-control words before NODE_CFG", link, data));
    end
    regs.table_read(TABLE_LINK_COUNTERS, link_index(0, LINK_LCW_SENT), data);
    check(data == '0, $sformatf("link 0 sent %0d link-control words before NODE_CFG", data));

    // Groups start empty and take writes
    regs.table_read(TABLE_GROUPS, 16'd5, data);
    check(data == '0, $sformatf("GROUPS[5] is 0x%016h after reset", data));
    regs.table_access(TABLE_GROUPS, 16'd5, 1'b1, 64'h0123_4567_89AB_CDEF, entry);
    check(!entry.error, "GROUPS[5] write: ERROR");
    regs.table_access(TABLE_GROUPS, 16'd4095, 1'b1, '1, entry);
    check(!entry.error, "GROUPS[4095] write: ERROR");
    regs.table_read(TABLE_GROUPS, 16'd5, data);
    check(data == 64'h0123_4567_89AB_CDEF, $sformatf("GROUPS[5] reads 0x%016h", data));
    regs.table_read(TABLE_GROUPS, 16'd4095, data);
    check(data == '1, $sformatf("GROUPS[4095] reads 0x%016h", data));
    regs.table_read(TABLE_GROUPS, 16'd6, data);
    check(data == '0, $sformatf("GROUPS[6] reads 0x%016h after writes to 5", data));
    regs.table_access(TABLE_GROUPS, 16'd4095, 1'b1, '0, entry);

    // Errors
    regs.table_expect_error(8'h00, 16'h0000, 1'b0, "table id 0");
    regs.table_expect_error(8'h09, 16'h0000, 1'b0, "table id 9");
    regs.table_expect_error(8'hFF, 16'h0000, 1'b0, "table id 0xFF");
    regs.table_expect_error(8'h00, 16'h0000, 1'b1, "table id 0");
    regs.table_expect_error(TABLE_ING_COUNTERS, 16'h000A, 1'b0, "no ING entry 0x000A");
    regs.table_expect_error(TABLE_ING_COUNTERS, 16'h0304, 1'b0, "no ING entry 0x0304");
    regs.table_expect_error(TABLE_ING_COUNTERS, 16'h0210, 1'b0, "no ING entry 0x0210");
    for (int index = 16'h0206; index <= 16'h020F; index++) begin
      regs.table_read(TABLE_ING_COUNTERS, 16'(index), data);
      check(data == '0, $sformatf("ING:%04h is 0x%016h after reset", index, data));
    end
    regs.table_expect_error(TABLE_GROUPS, 16'd4096, 1'b0, "group 4096");
    regs.table_expect_error(TABLE_LINK_COUNTERS, 16'h0D00, 1'b0, "link 13");
    regs.table_expect_error(TABLE_LINK_COUNTERS, 16'h0C02, 1'b0, "no spray entry 0x02");
    regs.table_expect_error(TABLE_LINK_COUNTERS, 16'h000F, 1'b0, "no link entry 0x0F");
    regs.table_expect_error(TABLE_CTL_COUNTERS, 16'h0013, 1'b0, "no CTL entry 0x0013");
    regs.table_expect_error(TABLE_CTL_COUNTERS, 16'h0140, 1'b0, "node 64");
    regs.table_expect_error(TABLE_EGR_COUNTERS, 16'h000D, 1'b0, "no EGR entry 0x000D");
    regs.table_expect_error(TABLE_EGR_COUNTERS, 16'h0208, 1'b0, "no EGR entry 0x0208");
    regs.table_expect_error(TABLE_PORT_CREDIT, 16'h0080, 1'b0, "port 16");
    regs.table_expect_error(TABLE_ING_COUNTERS, ING_PACKETS, 1'b1, "read-only counter");
    regs.table_expect_error(TABLE_LINK_COUNTERS, 16'h0000, 1'b1, "read-only counter");
    regs.table_expect_error(TABLE_CTL_COUNTERS, 16'h0000, 1'b1, "read-only counter");
    regs.table_expect_error(TABLE_EGR_COUNTERS, 16'h0000, 1'b1, "read-only counter");
    regs.table_expect_error(TABLE_VOQ_STATE, 16'h0000, 1'b1, "read-only table");
    regs.table_expect_error(TABLE_FLOW_STATE, 16'h0000, 1'b1, "read-only table");
    regs.table_expect_error(TABLE_PORT_CREDIT, 16'h0000, 1'b1, "read-only entry");

    // A good access after an error clears ERROR
    regs.table_read(TABLE_ING_COUNTERS, ING_PACKETS, data);
  endtask

  task automatic test_traffic_counters();
    longint unsigned first;
    longint unsigned second;
    longint unsigned lcw_sent;
    logic [63:0] data;
    int unsigned delivered;
    int unsigned sent;
    $display("[%0t] traffic and counters", $realtime);
    stream.run = 1'b1;
    core_wait(6000);
    check(stream.delivered > 0, $sformatf(
          "no packet delivered in 6,000 cycles (%0d sent)", stream.sent));
    sent = stream.sent;
    regs.read_counter(TABLE_ING_COUNTERS, ING_PACKETS, first);
    check(first >= sent, $sformatf("ING:0000 is %0d, %0d packets were sent", first, sent));
    delivered = stream.delivered;
    regs.read_counter(TABLE_EGR_COUNTERS, EGR_PACKETS_SENT, first);
    check(first >= delivered && first > 0, $sformatf(
          "EGR:0100 is %0d, %0d packets were delivered", first, delivered));
    regs.read_counter(TABLE_LINK_COUNTERS, link_index(0, LINK_LCW_SENT), lcw_sent);
    check(lcw_sent > 0, "LINK:0002 is 0 with the link running");
    regs.read_counter(TABLE_ING_COUNTERS, ING_UNICAST_CELLS, first);
    check(first > 0, "ING:0300 is 0 after data cells were sent");
    // Bits 3 and 4 follow the handshake with ourselves, which needs three of our own cells to ourselves
    regs.table_read(TABLE_CTL_COUNTERS, CTL_PEER_INC + 16'(OWN_NODE), data);
    check(data[63:5] == '0 && data[2:0] == {1'b1, own_inc}, $sformatf(
          "CTL:%04h is 0x%016h, expected known with incarnation %0d",
          CTL_PEER_INC + OWN_NODE,
          data,
          own_inc
          ));
    core_wait(500);
    regs.read_counter(TABLE_LINK_COUNTERS, link_index(0, LINK_LCW_SENT), second);
    check(second > lcw_sent, $sformatf(
          "LINK:0002 went from %0d to %0d in 500 cycles", lcw_sent, second));
    for (int index = ING_DROP_FIRST; index <= ING_DROP_LAST; index++) begin
      regs.read_counter(TABLE_ING_COUNTERS, 16'(index), first);
      check(first == 0, $sformatf("ING:%04h is %0d under light traffic", index, first));
    end
    delivered = stream.delivered;
    core_wait(1000);
    check(stream.delivered > delivered, "traffic stopped during the counter reads");
    regs.report_counters("under traffic");
  endtask

  task automatic test_port_credit_snapshot();
    longint unsigned snapshot[5];
    longint unsigned again[5];
    longint unsigned live;
    longint unsigned total;
    int unsigned busiest;
    longint unsigned most;
    $display("[%0t] PORT_CREDIT snapshot", $realtime);
    regs.check_conservation("under traffic", total);
    check(total > 0, "PORT_CREDIT snapshot shows no issued credit under traffic");

    // Find a busy port and watch its snapshot stay put while the live count moves
    busiest = 0;
    most = 0;
    for (int port = 0; port < PORTS; port++) begin
      regs.read_counter(TABLE_PORT_CREDIT, PORT_CREDIT_SNAPSHOT | 16'(port * 8), live);
      if (live > most) begin
        most = live;
        busiest = port;
      end
    end
    regs.read_credit(PORT_CREDIT_SNAPSHOT, busiest, snapshot);
    core_wait(3000);
    regs.read_credit(PORT_CREDIT_SNAPSHOT, busiest, again);
    check(again == snapshot, $sformatf(
          "port %0d snapshot changed without a new snapshot write", busiest));
    regs.read_counter(TABLE_PORT_CREDIT, 16'(busiest * 8), live);
    check(live > snapshot[CREDIT_ISSUED], $sformatf(
          "port %0d live issued %0d not above the snapshot %0d after 3,000 cycles of traffic",
          busiest,
          live,
          snapshot[CREDIT_ISSUED]
          ));
    regs.take_snapshot();
    regs.read_credit(PORT_CREDIT_SNAPSHOT, busiest, again);
    check(again[CREDIT_ISSUED] >= live, $sformatf(
          "port %0d new snapshot issued %0d below the live value %0d read before it",
          busiest,
          again[CREDIT_ISSUED],
          live
          ));
  endtask

  // A TBL write that lands while TBL_CMD.BUSY is set is refused. We try several tables and run
  // pclk faster than clk, so that some writes land inside the busy window, and every outcome must
  // match its answer.
  task automatic test_table_busy();
    apb_result_t result;
    logic [31:0] value;
    logic [31:0] index;
    logic [7:0] tables[6] = '{
        TABLE_ING_COUNTERS,
        TABLE_VOQ_STATE,
        TABLE_LINK_COUNTERS,
        TABLE_CTL_COUNTERS,
        TABLE_EGR_COUNTERS,
        TABLE_FLOW_STATE
    };
    int unsigned refused;
    int unsigned busy_reads;
    realtime saved_half;
    $display("[%0t] TBL writes while BUSY", $realtime);
    refused = 0;
    busy_reads = 0;
    saved_half = pclk_half;
    for (int attempt = 0; attempt < 36; attempt++) begin
      pclk_half = attempt % 3 == 0 ? saved_half : (attempt % 3 == 1 ? 0.5ns : 0.25ns);
      regs.set_register(REG_TBL_ID, {24'h0, tables[attempt%6]});
      regs.set_register(REG_TBL_INDEX, 32'h0);
      regs.write(REG_TBL_CMD, TBL_CMD_GO);
      if (attempt % 2 == 0) begin
        regs.read(REG_TBL_CMD, value);
        if ((value & TBL_CMD_BUSY) != 0) busy_reads++;
      end
      index = 32'(16'h0100 + attempt);
      regs.transfer(1'b1, REG_TBL_INDEX, index, 4'hF, result);
      check(result.done, "TBL_INDEX write after GO did not complete");
      if (result.error) refused++;
      else regs.shadow[REG_TBL_INDEX] = index;
      do regs.read(REG_TBL_CMD, value); while ((value & TBL_CMD_BUSY) != 0);
      regs.read_expect(
          REG_TBL_INDEX, regs.shadow[REG_TBL_INDEX], $sformatf(
          "TBL_INDEX write %s after GO: ", result.error ? string'("refused") : string'("taken")));
    end
    pclk_half = saved_half;
    @(apb.cb);
    $display("[%0t] %0d of 36 TBL_INDEX writes refused, BUSY read %0d times", $realtime, refused,
             busy_reads);
    busy_refusals = refused;
  endtask

  initial begin
    power_up();
    test_header();
    test_address_map();
    test_read_only();
    test_read_write();
    test_strobes();
    test_register_strobes();
    test_tables_idle();
    core_wait(500);

    configure_node(2'd1);
    test_traffic_counters();
    test_port_credit_snapshot();
    test_table_busy();
    finish_run(1'b0);
    $display("%0d TBL writes refused while BUSY", busy_refusals);
    finish_checks();
  end

endmodule
