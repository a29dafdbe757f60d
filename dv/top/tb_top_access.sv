// Register, table and counter access of the top-level tests
package tb_top_access_pkg;
  import bcf_pkg::*;
  import tb_top_pkg::*;

  typedef struct {
    bit          error;
    logic [63:0] data;
  } entry_t;

  // Counts taken at the start of a test, for its loss account
  typedef struct {
    longint unsigned dropped;
    longint unsigned flushed;
    longint unsigned discards;
    longint unsigned skips;
    longint unsigned link_flushed;
    int unsigned     lost;
    int unsigned     written_off;
    int unsigned     delivered;
  } account_t;

  function automatic logic [15:0] link_index(input int unsigned link, input logic [7:0] counter);
    return 16'(link * 256) | {8'h00, counter};
  endfunction

  // Module and interface tasks are inlined at every call by Verilator, while class methods stay
  // functions. The APB and table sequences live here, so that a test calls them instead of
  // carrying a copy of each.
  class tb_top_access;
    virtual tb_top_apb apb;
    virtual tb_top_core core;

    // Expected values of the writable registers
    logic [31:0] shadow[logic [15:0]];

    function new(virtual tb_top_apb apb, virtual tb_top_core core);
      this.apb  = apb;
      this.core = core;
    endfunction

    task wait_cycles(input int unsigned cycles);
      repeat (cycles) @(core.cb);
    endtask

    // APB
    task transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                  input logic [3:0] strb, output apb_result_t result);
      apb.transfer(write, addr, wdata, strb, result);
    endtask

    task read(input logic [15:0] addr, output logic [31:0] data);
      apb.read(addr, data);
    endtask

    task write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hF);
      apb.write(addr, data, strb);
    endtask

    task read_expect(input logic [15:0] addr, input logic [31:0] expected,
                     input string context_text = "");
      apb.read_expect(addr, expected, context_text);
    endtask

    task read_expect_error(input logic [15:0] addr, input string context_text = "");
      apb.read_expect_error(addr, context_text);
    endtask

    task write_expect_error(input logic [15:0] addr, input logic [31:0] data,
                            input string context_text = "");
      apb.write_expect_error(addr, data, context_text);
    endtask

    // Register model
    function void reset_shadow();
      shadow.delete();
      foreach (register_map[i]) begin
        if (register_map[i].access == ACCESS_RW && register_map[i].reset_known) begin
          shadow[register_map[i].addr] = register_map[i].reset;
        end
      end
    endfunction

    function logic [31:0] mask_of(input logic [15:0] addr);
      foreach (register_map[i]) if (register_map[i].addr == addr) return register_map[i].mask;
      return '0;
    endfunction

    task set_register(input logic [15:0] addr, input logic [31:0] value);
      apb.write(addr, value);
      shadow[addr] = value & mask_of(addr);
    endtask

    task wait_register(input logic [15:0] addr, input logic [31:0] mask, input logic [31:0] value,
                       input int unsigned cycles, output bit reached);
      logic [31:0] data;
      longint unsigned start;
      start   = core.cycle;
      reached = 1'b0;
      do begin
        apb.read(addr, data);
        reached = (data & mask) == value;
      end while (!reached && core.cycle - start < cycles);
    endtask

    // Returns the time of the last read that still saw CORE_READY at 0
    task wait_core_ready(input realtime limit, output realtime last_zero);
      logic [31:0] value;
      realtime start;
      start = $realtime;
      last_zero = 0;
      forever begin
        apb.read(REG_BRIDGE, value);
        if (value[0] === 1'b1) break;
        last_zero = $realtime;
        if ($realtime - start > limit) begin
          check(1'b0, "BRIDGE.CORE_READY stays 0");
          break;
        end
      end
    endtask

    // A read that starts after the bound and still sees INIT_DONE at 0 fails, whatever the poll rate
    task wait_init_done(input longint unsigned released_cycle);
      logic [31:0] value;
      longint unsigned read_start;
      longint unsigned last_zero;
      last_zero = 0;
      do begin
        read_start = core.cycle;
        apb.read(REG_STATUS, value);
        if (value[0] !== 1'b1) last_zero = read_start - released_cycle;
      end while (value[0] !== 1'b1 && core.cycle - released_cycle < 2 * INIT_CYCLES);
      check(value[0] === 1'b1 && last_zero <= INIT_CYCLES, $sformatf(
            "STATUS.INIT_DONE %0d, still 0 in a read started %0d cycles after the core reset, limit %0d",
            value[0],
            last_zero,
            INIT_CYCLES
            ));
      $display("[%0t] INIT_DONE seen %0d cycles after the core reset, last 0 at %0d", $realtime,
               core.cycle - released_cycle, last_zero);
    endtask

    task check_reset_values(input string when_text);
      logic [31:0] value;
      foreach (register_map[i]) begin
        if (!register_map[i].reset_known) continue;
        apb.read(register_map[i].addr, value);
        check(value == register_map[i].reset, $sformatf(
              "%s: %s reads 0x%08h, reset value 0x%08h",
              when_text,
              register_map[i].name,
              value,
              register_map[i].reset
              ));
      end
      apb.read(REG_TBL_CMD, value);
      check((value & ~TBL_CMD_WRITE) == 0, $sformatf("%s: TBL_CMD reads 0x%08h", when_text, value));
    endtask

    task check_configuration(input string when_text);
      logic [31:0] value;
      foreach (shadow[addr]) begin
        apb.read(addr, value);
        check(value == shadow[addr], $sformatf(
              "%s: %s reads 0x%08h, expected 0x%08h",
              when_text,
              register_name(
                  addr
              ),
              value,
              shadow[addr]
              ));
      end
    endtask

    // Table access
    task table_access(input logic [7:0] table_id, input logic [15:0] index, input bit write,
                      input logic [63:0] wdata, output entry_t entry);
      logic [31:0] command;
      logic [31:0] low;
      logic [31:0] high;
      int unsigned polls;
      set_register(REG_TBL_ID, {24'h0, table_id});
      set_register(REG_TBL_INDEX, {16'h0, index});
      if (write) begin
        apb.write(REG_TBL_DATA_LO, wdata[31:0]);
        apb.write(REG_TBL_DATA_HI, wdata[63:32]);
      end
      apb.write(REG_TBL_CMD, write ? (TBL_CMD_GO | TBL_CMD_WRITE) : TBL_CMD_GO);
      polls = 0;
      do begin
        apb.read(REG_TBL_CMD, command);
        polls++;
      end while ((command & TBL_CMD_BUSY) != 0 && polls < 64);
      check((command & TBL_CMD_BUSY) == 0, $sformatf(
            "table %0d index 0x%04h: BUSY stuck", table_id, index));
      check((command & TBL_CMD_GO) == 0, "TBL_CMD.GO read as 1");
      check((command & 32'hFFFF_FCFC) == 0, $sformatf("TBL_CMD reads 0x%08h", command));
      entry.error = (command & TBL_CMD_ERROR) != 0;
      apb.read(REG_TBL_DATA_LO, low);
      apb.read(REG_TBL_DATA_HI, high);
      entry.data = {high, low};
      if (entry.error) begin
        check(entry.data == '0, $sformatf(
              "table %0d index 0x%04h: ERROR with data 0x%016h", table_id, index, entry.data));
      end
    endtask

    task table_read(input logic [7:0] table_id, input logic [15:0] index, output logic [63:0] data);
      entry_t entry;
      table_access(table_id, index, 1'b0, '0, entry);
      check(!entry.error, $sformatf("table %0d index 0x%04h read: ERROR", table_id, index));
      data = entry.data;
    endtask

    task table_write(input logic [7:0] table_id, input logic [15:0] index, input logic [63:0] data,
                     input string name);
      entry_t entry;
      table_access(table_id, index, 1'b1, data, entry);
      check(!entry.error, $sformatf("%s write: ERROR", name));
    endtask

    task table_expect_error(input logic [7:0] table_id, input logic [15:0] index, input bit write,
                            input string reason);
      entry_t entry;
      apb.write(REG_TBL_DATA_LO, 32'hDEAD_BEEF);
      apb.write(REG_TBL_DATA_HI, 32'hCAFE_F00D);
      table_access(table_id, index, write, 64'h1111_2222_3333_4444, entry);
      check(entry.error, $sformatf(
            "table %0d index 0x%04h %s (%s): no ERROR",
            table_id,
            index,
            write ? string'("write") : string'("read"),
            reason
            ));
    endtask

    task read_counter(input logic [7:0] table_id, input logic [15:0] index,
                      output longint unsigned value);
      logic [63:0] data;
      table_read(table_id, index, data);
      check(data[63:32] == '0, $sformatf(
            "table %0d index 0x%04h: counter entry 0x%016h", table_id, index, data));
      value = data[31:0];
    endtask

    // Counters printed for the failure report
    task report_counters(input string when_text);
      logic [15:0] ing[$] = '{
          16'h0000, 16'h0001, 16'h0002, 16'h0003, 16'h0004, 16'h0005, 16'h0006, 16'h0007,
          16'h0008, 16'h0009, 16'h0100, 16'h0200, 16'h0201, 16'h0202, 16'h0203, 16'h0204,
          16'h0205, 16'h0300, 16'h0301, 16'h0302, 16'h0303
      };
      logic [15:0] link[$] = '{
          16'h0000, 16'h0001, 16'h0003, 16'h0004, 16'h0006, 16'h0007, 16'h0008, 16'h0009,
          16'h000A, 16'h000B, 16'h0C00, 16'h0C01, 16'h0C0C, 16'h0C0D, 16'h0C0E
      };
      logic [15:0] egr[$] = '{
          16'h0000, 16'h0001, 16'h0002, 16'h0003, 16'h0004, 16'h0005, 16'h0006, 16'h0007,
          16'h0008, 16'h0009, 16'h000A, 16'h0100, 16'h0102, 16'h0103, 16'h0104, 16'h0105,
          16'h0106, 16'h0200, 16'h0201, 16'h0202, 16'h0203, 16'h0204
      };
      entry_t entry;
      string line;
      line = "";
      foreach (ing[i]) begin
        table_access(TABLE_ING_COUNTERS, ing[i], 1'b0, '0, entry);
        if (entry.error || entry.data != 0)
          line = {line, $sformatf(" ING:%04h=%0d", ing[i], entry.data)};
      end
      foreach (link[i]) begin
        table_access(TABLE_LINK_COUNTERS, link[i], 1'b0, '0, entry);
        if (entry.error || entry.data != 0)
          line = {line, $sformatf(" LINK:%04h=%0d", link[i], entry.data)};
      end
      for (int index = 0; index <= 16'h0010; index++) begin
        table_access(TABLE_CTL_COUNTERS, 16'(index), 1'b0, '0, entry);
        if (entry.error || entry.data != 0)
          line = {line, $sformatf(" CTL:%04h=%0d", index, entry.data)};
      end
      foreach (egr[i]) begin
        table_access(TABLE_EGR_COUNTERS, egr[i], 1'b0, '0, entry);
        if (entry.error || entry.data != 0)
          line = {line, $sformatf(" EGR:%04h=%0d", egr[i], entry.data)};
      end
      $display("[%0t] counters %s:%s", $realtime, when_text, line);
    endtask

    // Counters that read 0 at the end of the run, so that a test can be found to reach each one
    task census_counters();
      logic [15:0] ing[$] = '{
          16'h0002, 16'h0003, 16'h0004, 16'h0005, 16'h0006, 16'h0007, 16'h0008, 16'h0009,
          16'h0030, 16'h0031, 16'h0032, 16'h0033, 16'h0034, 16'h0035, 16'h0100,
          16'h0200, 16'h0201, 16'h0202, 16'h0203, 16'h0204, 16'h0205, 16'h0206, 16'h0207,
          16'h0208, 16'h0209, 16'h020A, 16'h020B, 16'h020C, 16'h020D, 16'h020E,
          16'h0300, 16'h0301, 16'h0302, 16'h0303
      };
      logic [15:0] spray[$] = '{16'h0C00, 16'h0C01, 16'h0C0C, 16'h0C0D, 16'h0C0E};
      entry_t entry;
      string line;
      bit reached;
      line = "";
      foreach (ing[i]) begin
        table_access(TABLE_ING_COUNTERS, ing[i], 1'b0, '0, entry);
        if (entry.error || entry.data == 0) line = {line, $sformatf(" ING:%04h", ing[i])};
      end
      for (int k = 0; k <= 16'h0D; k++) begin
        reached = 1'b0;
        for (int link = 0; link < LINKS; link++) begin
          table_access(TABLE_LINK_COUNTERS, link_index(link, 8'(k)), 1'b0, '0, entry);
          if (!entry.error && entry.data != 0) reached = 1'b1;
        end
        if (!reached) line = {line, $sformatf(" LINK:xx%02h", k)};
      end
      foreach (spray[i]) begin
        table_access(TABLE_LINK_COUNTERS, spray[i], 1'b0, '0, entry);
        if (entry.error || entry.data == 0) line = {line, $sformatf(" LINK:%04h", spray[i])};
      end
      for (int index = 0; index <= 16'h0010; index++) begin
        table_access(TABLE_CTL_COUNTERS, 16'(index), 1'b0, '0, entry);
        if (entry.error || entry.data == 0) line = {line, $sformatf(" CTL:%04h", index)};
      end
      for (int index = 0; index <= 16'h000B; index++) begin
        table_access(TABLE_EGR_COUNTERS, 16'(index), 1'b0, '0, entry);
        if (entry.error || entry.data == 0) line = {line, $sformatf(" EGR:%04h", index)};
      end
      for (int index = 16'h0100; index <= 16'h0106; index++) begin
        table_access(TABLE_EGR_COUNTERS, 16'(index), 1'b0, '0, entry);
        if (entry.error || entry.data == 0) line = {line, $sformatf(" EGR:%04h", index)};
      end
      for (int index = 16'h0200; index <= 16'h0205; index++) begin
        table_access(TABLE_EGR_COUNTERS, 16'(index), 1'b0, '0, entry);
        if (entry.error || entry.data == 0) line = {line, $sformatf(" EGR:%04h", index)};
      end
      $display("[%0t] counters at 0 in this run:%s", $realtime, line);
    endtask

    // The snapshot holds all five credit values of every port from one instant
    task read_credit(input logic [15:0] base, input int unsigned port,
                     output longint unsigned values[5]);
      for (int k = 0; k < 5; k++) begin
        read_counter(TABLE_PORT_CREDIT, base | 16'(port * 8 + k), values[k]);
      end
    endtask

    task take_snapshot();
      entry_t entry;
      table_access(TABLE_PORT_CREDIT, PORT_CREDIT_TAKE, 1'b1, 64'h5A5A, entry);
      check(!entry.error, "PORT_CREDIT snapshot write: ERROR");
    endtask

    task check_conservation(input string when_text, output longint unsigned issued_total);
      longint unsigned values[5];
      issued_total = 0;
      take_snapshot();
      for (int port = 0; port < PORTS; port++) begin
        read_credit(PORT_CREDIT_SNAPSHOT, port, values);
        issued_total += values[CREDIT_ISSUED];
        check(
            values[CREDIT_ISSUED] == values[CREDIT_CONSUMED] + values[CREDIT_RETURNED] +
                  values[CREDIT_WRITTEN_OFF] + values[CREDIT_OUTSTANDING],
            $sformatf(
            "%s: port %0d snapshot issued %0d, consumed %0d returned %0d written off %0d outstanding %0d",
            when_text,
            port,
            values[CREDIT_ISSUED],
            values[CREDIT_CONSUMED],
            values[CREDIT_RETURNED],
            values[CREDIT_WRITTEN_OFF],
            values[CREDIT_OUTSTANDING]
            ));
      end
    endtask

    // Packets the ingress dropped for any reason, and those a mode change flushed
    task read_drops(output longint unsigned dropped, output longint unsigned flushed);
      longint unsigned value;
      dropped = 0;
      for (int index = ING_DROP_FIRST; index <= ING_DROP_LAST; index++) begin
        read_counter(TABLE_ING_COUNTERS, 16'(index), value);
        dropped += value;
      end
      read_counter(TABLE_ING_COUNTERS, ING_FLUSHED, flushed);
    endtask

    task read_egress_losses(output longint unsigned discards, output longint unsigned skips);
      longint unsigned value;
      discards = 0;
      for (int index = 16'h0103; index <= 16'h0106; index++) begin
        read_counter(TABLE_EGR_COUNTERS, 16'(index), value);
        discards += value;
      end
      skips = 0;
      for (int index = 16'h0007; index <= 16'h0008; index++) begin
        read_counter(TABLE_EGR_COUNTERS, 16'(index), value);
        skips += value;
      end
    endtask

    // Grant cells issued and grant messages sent, over all ports
    task grant_totals(output longint unsigned cells, output longint unsigned grants);
      longint unsigned value;
      cells = 0;
      for (int port = 0; port < PORTS; port++) begin
        read_counter(TABLE_PORT_CREDIT, 16'(port * 8 + CREDIT_ISSUED), value);
        cells += value;
      end
      read_counter(TABLE_EGR_COUNTERS, 16'h0200, grants);
    endtask
  endclass

endpackage
