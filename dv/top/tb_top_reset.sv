// Top-level test of each reset alone in mid-traffic
module tb_top_reset;
  `include "tb_top_bench.svh"

  // Non-default settings that leave the adapter working, so that resets can show what they keep
  task automatic apply_settings(input int unsigned step);
    entry_t entry;
    regs.set_register(REG_GATHER_WAIT, 32'(48 + step));
    regs.set_register(REG_REFRESH_PERIOD, 32'(12000 + step));
    regs.set_register(REG_DRAIN_TIMEOUT, 32'(200000 + step));
    regs.set_register(REG_AGE_LIMIT, 32'(60000 + step));
    regs.set_register(REG_IDLE_LIMIT, 32'(120000 + step));
    regs.set_register(REG_CLASS_WEIGHT + 16'd12, 32'(5 + step));
    regs.set_register(REG_MCAST_SHARE, 32'(1000 + step));
    regs.set_register(REG_LINK_MASK_SHADOW, 32'h7FF);
    regs.set_register(REG_SHARED_THRESHOLD + 16'd20, 32'(20000 + step));
    regs.set_register(REG_IRQ_ENABLE, 32'h1FF);
    regs.table_access(TABLE_GROUPS, 16'd7, 1'b1, 64'hFEDC_BA98_7654_3210, entry);
    check(!entry.error, "GROUPS[7] write: ERROR");
  endtask

  // What the request and answer registers of the crossing take at the next pclk edge
  typedef struct packed {
    logic        launch;
    logic        ack;
    logic        core_ready;
    logic [31:0] ack_rdata;
    logic        ack_error;
  } crossing_t;

  function automatic crossing_t crossing();
    crossing_t now;
    now.launch = dut.u_regs.u_apb.launch;
    now.ack = dut.u_regs.u_apb.ack;
    now.core_ready = dut.u_regs.u_apb.core_ready;
    now.ack_rdata = dut.u_regs.ack_rdata;
    now.ack_error = dut.u_regs.ack_error;
    return now;
  endfunction

  // Either reset may fall between pclk edges. The request and answer registers of the crossing must
  // then see the same inputs at the next edge as they would have without it, or a flop of one reset
  // domain could resolve differently from its neighbours. The answer fields count only while the
  // acknowledge is high, since the core may load them at any clk edge before that.
  task automatic cut_between_edges(input bit core_side, input realtime after_edge,
                                   output crossing_t prior);
    crossing_t later;
    string side;
    side = core_side ? "core" : "APB";
    #(after_edge - 0.1ns);
    prior = crossing();
    #0.1ns;
    if (core_side) rst_n = 1'b0;
    else apb.presetn = 1'b0;
    #0.1ns;
    later = crossing();
    check(later.launch == prior.launch, $sformatf(
          "%s reset between pclk edges moved the launch of a request from %0d to %0d",
          side,
          prior.launch,
          later.launch
          ));
    check(later.ack == prior.ack && later.core_ready == prior.core_ready, $sformatf(
          "%s reset between pclk edges moved the acknowledge from %0d to %0d, CORE_READY from %0d to %0d",
          side,
          prior.ack,
          later.ack,
          prior.core_ready,
          later.core_ready
          ));
    if (prior.ack) begin
      check(later.ack_rdata == prior.ack_rdata && later.ack_error == prior.ack_error, $sformatf(
            "%s reset between pclk edges moved the answer from 0x%08h error %0d to 0x%08h error %0d",
            side,
            prior.ack_rdata,
            prior.ack_error,
            later.ack_rdata,
            later.ack_error
            ));
    end
  endtask

  // APB reset alone, in the middle of a core access and of traffic. In the setup phase the request
  // is being launched, so the write must still reach the core.
  task automatic test_apb_reset(input bit during_write, input bit in_setup);
    apb_result_t result;
    crossing_t cut;
    logic [31:0] value;
    int unsigned delivered;
    int unsigned delivered_during;
    int unsigned normal_waits;
    int unsigned extra_waits;
    logic [15:0] target;
    logic [31:0] new_value;
    $display("[%0t] APB reset during the %s phase of a %s", $realtime,
             in_setup ? string'("setup") : string'("access"),
             during_write ? string'("write") : string'("read"));
    target = during_write ? REG_GATHER_WAIT : REG_TBL_INDEX;
    new_value = during_write ? (in_setup ? 32'd41 : 32'd40) : 32'h0;
    apply_settings(1);
    regs.write(REG_IRQ_CAUSE, 32'h1FF);
    stream.loss_allowed = 1'b0;
    core_wait(1000);
    delivered = stream.delivered;
    regs.transfer(1'b0, REG_GATHER_WAIT, '0, '0, result);
    normal_waits = result.waits;
    // Let the acknowledge of that read fall, so that the next request is launched in its setup phase
    repeat (20) @(apb.cb);

    fork
      regs.transfer(during_write, target, new_value, 4'hF, result);
      begin
        if (in_setup) begin
          wait (apb.psel === 1'b1);
          cut_between_edges(1'b0, 1.2ns, cut);
          check(cut.launch,
                "no request was being launched when the APB reset fell in the setup phase");
        end else begin
          @(apb.cb);
          while (!(apb.psel && apb.penable && apb.cb.pready !== 1'b1)) @(apb.cb);
          cut_between_edges(1'b0, 1.3ns, cut);
        end
      end
    join
    check(!result.done, $sformatf(
          "the %s cut by the APB reset completed", during_write ? string'("write") : string'("read")
          ));
    if (during_write) regs.shadow[target] = new_value;
    delivered_during = stream.delivered;
    repeat (100) @(apb.cb);
    check(stream.delivered > delivered_during, "no packet delivered during the APB reset");

    // First access in the first pclk cycle after the release
    apb.presetn <= 1'b1;
    regs.transfer(!during_write, REG_GATHER_WAIT, 32'd44, 4'hF, result);
    check(result.done && !result.error, $sformatf(
          "first access after the APB reset: done %0d PSLVERR %0d", result.done, result.error));

    // The dropped access may hold PREADY low for 16 clk plus 8 pclk cycles on top of the usual wait
    extra_waits = int'($ceil(16.0 * clk_half / pclk_half)) + 8;
    check(result.waits <= normal_waits + extra_waits, $sformatf(
          "first access after the APB reset waited %0d pclk cycles, usual %0d, allowance %0d",
          result.waits,
          normal_waits,
          extra_waits
          ));
    if (during_write) begin
      check(result.rdata == new_value, $sformatf(
            "GATHER_WAIT reads %0d after a write cut by the APB reset, expected %0d",
            result.rdata,
            new_value
            ));
    end else begin
      regs.shadow[REG_GATHER_WAIT] = 32'd44;
    end
    check(stream.delivered > delivered, "no packet delivered across the APB reset");
    regs.check_configuration("after the APB reset");
    regs.read_expect(REG_LINK_UP, 32'hFFF, "after the APB reset: ");
    regs.read(REG_IRQ_CAUSE, value);
    check(!value[IRQ_LINK_DOWN] && !value[IRQ_CRC_ERROR], $sformatf(
          "IRQ_CAUSE 0x%03h after the APB reset, a link was disturbed", value));
    regs.read_expect(REG_NODE_CFG, {22'h0, own_inc, 2'b00, OWN_NODE}, "after the APB reset: ");
    regs.read_expect(REG_STATUS, STATUS_INIT_DONE | STATUS_CONFIGURED, "after the APB reset: ");
  endtask

  // Core reset alone, in the middle of a core access and of traffic. The reset falls either while
  // the access waits for the core or once the core's answer has crossed back and is being taken.
  task automatic test_core_reset(input bit during_write, input logic [INC_W-1:0] next_inc,
                                 input bit answered);
    apb_result_t result;
    crossing_t cut;
    logic [31:0] value;
    logic [63:0] data;
    realtime released;
    realtime ready_after;
    longint unsigned released_cycle;
    $display("[%0t] core reset during a %s, %s", $realtime,
             during_write ? string'("write") : string'("read"),
             answered ? string'("answer taken") : string'("waiting for the core"));
    apply_settings(2);
    stream.run = 1'b1;
    core_wait(2000);
    check(s_axis_tvalid == 1'b1 || stream.sent > 0, "no ingress traffic before the core reset");

    // Reset while a core access waits for its answer
    stream.loss_allowed = 1'b1;
    cut_allowed = 1'b1;
    fork
      regs.transfer(during_write, REG_CLASS_WEIGHT, 32'd9, 4'hF, result);
      begin
        @(apb.cb);
        while (!(apb.psel && apb.penable && apb.cb.pready !== 1'b1)) @(apb.cb);
        if (answered) begin
          while (dut.u_regs.u_apb.ack !== 1'b1) begin
            @(posedge pclk);
            #0.2ns;
          end
          cut_between_edges(1'b1, 0.5ns, cut);
        end else begin
          cut_between_edges(1'b1, 0.7ns, cut);
        end
      end
    join
    if (answered) begin
      // An answer already on its way back may be taken whole or refused whole
      check(result.done, "core access answered before the core reset did not complete");
      if (!during_write && !result.error) begin
        check(result.rdata == regs.shadow[REG_CLASS_WEIGHT], $sformatf(
              "CLASS_WEIGHT read answered across the core reset: 0x%08h, expected 0x%08h",
              result.rdata,
              regs.shadow[REG_CLASS_WEIGHT]
              ));
      end
    end else begin
      check(result.done && result.error, $sformatf(
            "core %s cut by the core reset: done %0d PSLVERR %0d, expected PSLVERR",
            during_write ? string'("write") : string'("read"),
            result.done,
            result.error
            ));
    end
    stream.run = 1'b0;
    stream.loss_allowed = 1'b0;
    expect_tready = 1'b0;
    keepalive_limit = 0;

    // During the reset
    repeat (4) @(apb.cb);
    regs.read_expect(REG_BRIDGE, 32'h0, "4 pclk cycles into the core reset: ");
    regs.read_expect(REG_ID, ID_VALUE, "during the core reset: ");
    regs.read_expect_error(REG_CTRL, "during the core reset: ");
    regs.write_expect_error(REG_GATHER_WAIT, 32'd33, "during the core reset: ");
    regs.read_expect_error(REG_STATUS, "during the core reset: ");
    regs.read_expect_error(16'h0038, "during the core reset, unmapped: ");
    repeat (40) @(apb.cb);

    // First access in the first pclk cycle after the release
    rst_n <= 1'b1;
    released = $realtime;
    released_cycle = core.cycle;
    regs.transfer(during_write, REG_NODE_CFG, {22'h0, next_inc, 2'b00, OWN_NODE}, 4'hF, result);
    check(result.done && result.error, $sformatf(
          "NODE_CFG %s in the first pclk cycle after the core reset: done %0d PSLVERR %0d, expected PSLVERR",
          during_write ? string'("write") : string'("read"),
          result.done,
          result.error
          ));
    regs.wait_core_ready(1us, ready_after);
    check(ready_after == 0 || ready_after - released <= 8 * pclk_half + 8 * clk_half, $sformatf(
          "BRIDGE.CORE_READY still 0 at %0t after the core reset ended, limit 4 pclk + 4 clk",
          ready_after - released
          ));
    regs.read_expect(REG_CTRL, 32'h1, "first access once CORE_READY is 1: ");
    regs.wait_init_done(released_cycle);
    regs.reset_shadow();
    regs.check_reset_values("after the core reset");
    cut_allowed = 1'b0;

    // Tables and counters start over, and received words are ignored until NODE_CFG
    regs.table_read(TABLE_GROUPS, 16'd7, data);
    check(data == '0, $sformatf("GROUPS[7] is 0x%016h after the core reset", data));
    regs.table_read(TABLE_GROUPS, 16'd5, data);
    check(data == '0, $sformatf("GROUPS[5] is 0x%016h after the core reset", data));
    regs.table_read(TABLE_ING_COUNTERS, ING_PACKETS, data);
    check(data == '0, $sformatf("ING:0000 is %0d after the core reset", data));
    // Only the announcing bit is set, toward every node
    regs.table_read(TABLE_CTL_COUNTERS, CTL_PEER_INC + 16'(OWN_NODE), data);
    check(data == 64'h8, $sformatf(
          "CTL:%04h is 0x%016h after the core reset", CTL_PEER_INC + OWN_NODE, data));
    regs.table_read(TABLE_PORT_CREDIT, 16'h0000, data);
    check(data == '0, $sformatf("PORT_CREDIT:0000 is %0d after the core reset", data));
    regs.table_read(TABLE_ING_COUNTERS, ING_BUFFER_GAUGE, data);
    check(data[15:0] == 16'(BUFFERS) && data[47:32] == '0, $sformatf(
          "ING:0101 is 0x%016h after the core reset", data));
    regs.table_read(TABLE_EGR_COUNTERS, 16'h000C, data);
    check(data[15:0] == 16'(STORE_CELLS) && data[47:32] == '0, $sformatf(
          "EGR:000C is 0x%016h after the core reset", data));
    for (int link = 0; link < LINKS; link += 11) begin
      regs.table_read(TABLE_LINK_COUNTERS, link_index(link, LINK_LCW_RECEIVED), data);
      check(data == '0, $sformatf(
            "link %0d received %0d link-control words before NODE_CFG", link, data));
    end

    // Back to work
    configure_node(next_inc);
    stream.run = 1'b1;
    value = stream.delivered;
    core_wait(5000);
    check(stream.delivered > value, "traffic did not resume after the core reset and NODE_CFG");
  endtask

  // Short core resets while software keeps polling a core register, as a node does after a restart.
  // pclk runs at 100 MHz here, so that CORE_READY is seen up to two pclk edges before the request
  // flop leaves its reset. Each release is moved one clk period later against pclk.
  task automatic test_core_reset_polled(input logic [INC_W-1:0] next_inc);
    apb_result_t result;
    realtime saved_half;
    longint unsigned released_cycle;
    int unsigned polls;
    logic [31:0] value;
    $display("[%0t] core resets while STATUS is polled", $realtime);
    stream.loss_allowed = 1'b1;
    cut_allowed = 1'b1;
    saved_half = pclk_half;
    pclk_half = 5ns;
    for (int attempt = 0; attempt < 5; attempt++) begin
      @(posedge clk);
      #0.3ns;
      rst_n = 1'b0;
      stream.run = 1'b0;
      stream.loss_allowed = 1'b0;
      keepalive_limit = 0;

      // Release
      repeat (24) @(posedge clk);
      @(posedge pclk);
      repeat (attempt) @(posedge clk);
      #0.3ns;
      rst_n = 1'b1;
      released_cycle = core.cycle;

      // Poll until the core answers
      polls = 0;
      do begin
        regs.transfer(1'b0, REG_STATUS, '0, '0, result);
        polls++;
        check(result.done, $sformatf(
              "STATUS poll %0d after core reset release %0d did not complete", polls, attempt));
        // A stuck crossing holds every later core access, so the run ends here
        if (!result.done) finish_checks();
      end while (result.done && result.error && polls < 64);
      check(result.done && !result.error, $sformatf(
            "STATUS still answered PSLVERR %0d polls after core reset release %0d", polls, attempt
            ));
    end
    pclk_half = saved_half;

    regs.wait_init_done(released_cycle);
    regs.reset_shadow();
    regs.check_reset_values("after the polled core resets");
    cut_allowed = 1'b0;

    configure_node(next_inc);
    stream.run = 1'b1;
    value = stream.delivered;
    core_wait(5000);
    check(stream.delivered > value, "traffic did not resume after the polled core resets");
  endtask

  initial begin
    power_up();
    configure_node(2'd1);
    stream.run = 1'b1;
    core_wait(3000);
    test_apb_reset(1'b1, 1'b0);
    test_apb_reset(1'b0, 1'b0);
    test_apb_reset(1'b1, 1'b1);
    test_core_reset(1'b0, 2'd2, 1'b0);
    test_core_reset(1'b1, 2'd3, 1'b0);
    test_core_reset(1'b0, 2'd0, 1'b1);
    test_core_reset_polled(2'd1);
    finish_run(1'b0);
    finish_checks();
  end

endmodule
