// Start-up of the synthesized bcf_top from unknown state, with every control output watched for X
`timescale 1ns / 1ps

module tb_gate_reset;

  // Port widths of the reduced build
  localparam int unsigned DATA_W = 1024;
  localparam int unsigned KEEP_W = 128;
  localparam int unsigned IN_USER_W = 28;
  localparam int unsigned OUT_USER_W = 10;
  localparam int unsigned PORT_W = 4;
  localparam int unsigned LINKS = 12;
  localparam int unsigned WORD_W = 128;

  // Both resets are held for this many cycles of clk, then released apart from any clock edge.
  // STATUS.INIT_DONE must rise within INIT_CYCLES clk cycles of the release, and the outputs are
  // then watched for WATCH_CYCLES more with the inputs idle.
  parameter int unsigned RESET_CYCLES = 32;
  parameter int unsigned INIT_CYCLES = 16_384;
  parameter int unsigned WATCH_CYCLES = 2_048;
  localparam int unsigned POLL_CYCLES = 64;
  localparam int unsigned READY_WAIT = 64;

  // Registers and fields read during the start-up
  localparam logic [15:0] REG_BRIDGE = 16'h0004;
  localparam logic [15:0] REG_STATUS = 16'h0014;
  localparam int unsigned CORE_READY_BIT = 0;
  localparam int unsigned INIT_DONE_BIT = 0;

  // 450 MHz core clock and 200 MHz APB clock, out of phase
  localparam realtime CLK_HALF = 1.111ns;
  localparam realtime PCLK_HALF = 2.5ns;
  localparam realtime PCLK_OFFSET = 0.73ns;

  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'b0;
  logic presetn = 1'b0;

  always #(CLK_HALF) clk = !clk;
  initial begin
    #(PCLK_OFFSET);
    forever #(PCLK_HALF) pclk = !pclk;
  end

  // Inputs at idle: no packet offered, egress always ready, PCS aligned with no word received, and
  // no APB transfer but the start-up reads
  logic s_axis_tvalid = 1'b0;
  logic [DATA_W-1:0] s_axis_tdata = '0;
  logic [KEEP_W-1:0] s_axis_tkeep = '0;
  logic s_axis_tlast = 1'b0;
  logic [IN_USER_W-1:0] s_axis_tuser = '0;
  logic m_axis_tready = 1'b1;
  logic [LINKS-1:0] rx_valid = '0;
  logic [LINKS-1:0] rx_start = '0;
  logic [LINKS-1:0] rx_pcs_ok = '1;
  logic [LINKS*WORD_W-1:0] rx_data = '0;
  logic [15:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;

  wire s_axis_tready;
  wire m_axis_tvalid;
  wire [DATA_W-1:0] m_axis_tdata;
  wire [KEEP_W-1:0] m_axis_tkeep;
  wire m_axis_tlast;
  wire [PORT_W-1:0] m_axis_tdest;
  wire [OUT_USER_W-1:0] m_axis_tuser;
  wire [LINKS-1:0] tx_valid;
  wire [LINKS-1:0] tx_start;
  wire [LINKS*WORD_W-1:0] tx_data;
  wire pready;
  wire [31:0] prdata;
  wire pslverr;
  wire irq;

  bcf_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .pclk         (pclk),
      .presetn      (presetn),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tdest (m_axis_tdest),
      .m_axis_tuser (m_axis_tuser),
      .tx_valid     (tx_valid),
      .tx_start     (tx_start),
      .tx_data      (tx_data),
      .rx_valid     (rx_valid),
      .rx_start     (rx_start),
      .rx_pcs_ok    (rx_pcs_ok),
      .rx_data      (rx_data),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // Run state, for the verdict
  int unsigned clk_cycles = 0;
  int unsigned released_at = 0;
  bit released = 1'b0;
  bit watching = 1'b0;
  bit failed = 1'b0;

  function automatic string phase_text();
    if (!released) return $sformatf("clk cycle %0d of the reset", clk_cycles);
    return $sformatf("clk cycle %0d after the release", clk_cycles - released_at);
  endfunction

  function automatic bit known(input logic value);
    return value === 1'b0 || value === 1'b1;
  endfunction

  function automatic void fail(input string text);
    if (failed) return;
    failed = 1'b1;
    $display("gate-reset: FAIL: %s at %0.3f ns, %s", text, $realtime, phase_text());
    $fatal(1);
  endfunction

  function automatic void unknown(input string name, input int index, input logic value);
    if (index < 0) fail($sformatf("%s is %b", name, value));
    else fail($sformatf("%s[%0d] is %b", name, index, value));
  endfunction

  // One APB read. Inputs change after the pclk edge and PREADY is sampled at the falling edge.
  task automatic apb_read(input logic [15:0] address, output logic [31:0] data);
    int unsigned waited;
    @(posedge pclk);
    #0.1ns;
    paddr = address;
    pwrite = 1'b0;
    psel = 1'b1;
    @(posedge pclk);
    #0.1ns;
    penable = 1'b1;
    waited = 0;
    do begin
      @(negedge pclk);
      waited++;
    end while (pready !== 1'b1 && waited < READY_WAIT);
    if (pready !== 1'b1) fail($sformatf("no PREADY within %0d pclk cycles of a read of 0x%04h",
                                        READY_WAIT, address));
    data = prdata;
    if ((^data) === 1'bx) fail($sformatf("prdata is %b in a read of 0x%04h", data, address));
    @(posedge pclk);
    #0.1ns;
    psel = 1'b0;
    penable = 1'b0;
    paddr = '0;
  endtask

  // Core outputs are sampled at the falling edge, half a cycle after the rising edge that set them.
  // The watch starts halfway through the reset, once every flop behind it has been cleared.
  always @(negedge clk) begin
    clk_cycles++;
    if (watching) begin
      if (!known(s_axis_tready)) unknown("s_axis_tready", -1, s_axis_tready);
      if (!known(m_axis_tvalid)) unknown("m_axis_tvalid", -1, m_axis_tvalid);
      if (!known(m_axis_tlast)) unknown("m_axis_tlast", -1, m_axis_tlast);
      if (!known(irq)) unknown("irq", -1, irq);
      for (int link = 0; link < LINKS; link++) begin
        if (!known(tx_valid[link])) unknown("tx_valid", link, tx_valid[link]);
        if (!known(tx_start[link])) unknown("tx_start", link, tx_start[link]);
      end
    end
  end

  always @(negedge pclk) begin
    if (watching) begin
      if (!known(pready)) unknown("pready", -1, pready);
      if (!known(pslverr)) unknown("pslverr", -1, pslverr);
    end
  end

  initial begin
    logic [31:0] value;
    $display("[%0.3f ns] resets low, every flop unknown", $realtime);
    repeat (RESET_CYCLES / 2) @(posedge clk);
    watching = 1'b1;
    repeat (RESET_CYCLES / 2) @(posedge clk);

    // Released apart from the edges of either clock
    #0.37ns;
    presetn = 1'b1;
    #0.29ns;
    rst_n = 1'b1;
    released = 1'b1;
    released_at = clk_cycles;
    $display("[%0.3f ns] resets released", $realtime);

    // BRIDGE.CORE_READY, then STATUS.INIT_DONE within its bound
    do begin
      apb_read(REG_BRIDGE, value);
    end while (value[CORE_READY_BIT] !== 1'b1 && clk_cycles - released_at < INIT_CYCLES);
    if (value[CORE_READY_BIT] !== 1'b1) fail("BRIDGE.CORE_READY still 0");
    $display("[%0.3f ns] CORE_READY %0d clk cycles after the release", $realtime,
             clk_cycles - released_at);
    do begin
      apb_read(REG_STATUS, value);
      if (value[INIT_DONE_BIT] !== 1'b1) repeat (POLL_CYCLES) @(posedge clk);
    end while (value[INIT_DONE_BIT] !== 1'b1 && clk_cycles - released_at < INIT_CYCLES);
    if (value[INIT_DONE_BIT] !== 1'b1) fail($sformatf("STATUS.INIT_DONE still 0 after %0d cycles",
                                                   INIT_CYCLES));
    $display("[%0.3f ns] INIT_DONE seen %0d clk cycles after the release, watching %0d more cycles",
             $realtime, clk_cycles - released_at, WATCH_CYCLES);
    repeat (WATCH_CYCLES) @(posedge clk);
    @(negedge clk);
    #0.1ns;
    $display("[%0.3f ns] s_axis_tready %b m_axis_tvalid %b m_axis_tlast %b tx_valid %03h tx_start %03h irq %b pready %b pslverr %b",
             $realtime, s_axis_tready, m_axis_tvalid, m_axis_tlast, tx_valid, tx_start, irq, pready,
             pslverr);
    $display("gate-reset: PASS, every control output known from clk cycle %0d of the reset to %0d cycles after the release",
             RESET_CYCLES / 2, clk_cycles - released_at);
    $finish;
  end

endmodule
