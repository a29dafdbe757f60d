// APB4 master of the top-level testbench
interface tb_top_apb (
    input logic pclk
);
  import tb_top_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  logic               presetn;
  logic        [15:0] paddr;
  logic               psel;
  logic               penable;
  logic               pwrite;
  logic        [31:0] pwdata;
  logic        [ 3:0] pstrb;
  logic        [ 2:0] pprot;
  logic        [31:0] prdata;
  logic               pready;
  logic               pslverr;

  // A transfer that waits longer than this is stuck
  int unsigned        wait_limit = 2000;

  // Inputs are sampled just before each edge. Outputs are driven 100 ps after an edge by one
  // driver process, because two clocking drives of psel in one cycle are not resolved reliably.
  clocking cb @(posedge pclk);
    default input #1step;
    input prdata, pready, pslverr, presetn;
  endclocking

  localparam realtime DRIVE_DELAY = 0.1ns;

  typedef struct {
    bit          write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
  } request_t;

  // One request slot between the callers and the driver process. Its fields are plain variables,
  // because a test may call through a virtual interface, and Verilator cannot wait on a queue or
  // struct member there.
  bit          slot_write;
  logic [15:0] slot_addr;
  logic [31:0] slot_wdata;
  logic [ 3:0] slot_strb;
  bit          slot_done;
  bit          slot_error;
  logic [31:0] slot_rdata;
  int unsigned slot_waits;
  int unsigned issued = 0;
  int unsigned served = 0;

  task automatic sync();
    @(cb);
  endtask

  function automatic void drive_idle();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  endfunction

  // One transfer. Called on a clock edge, its setup phase is seen at the next edge, and it returns
  // on the edge that completes it. An APB reset ends it early with done clear. It must not be
  // started while presetn is low.
  task automatic transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output apb_result_t result);
    int unsigned ticket;
    wait (issued == served);
    slot_write = write;
    slot_addr = addr;
    slot_wdata = wdata;
    slot_strb = strb;
    ticket = ++issued;
    wait (served >= ticket);
    result.done  = slot_done;
    result.error = slot_error;
    result.rdata = slot_rdata;
    result.waits = slot_waits;
  endtask

  task automatic serve(input request_t request, output apb_result_t result);
    result.done  = 1'b0;
    result.error = 1'b0;
    result.rdata = '0;
    result.waits = 0;

    // Setup
    #(DRIVE_DELAY);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = request.write;
    paddr = request.addr;
    pwdata = request.write ? request.wdata : '0;
    pstrb = request.write ? request.strb : '0;
    pprot = '0;
    @(cb);

    // Access
    if (presetn === 1'b1) begin
      #(DRIVE_DELAY);
      penable = 1'b1;
      forever begin
        @(cb);
        if (cb.presetn !== 1'b1) break;
        if (cb.pready === 1'b1) begin
          result.done  = 1'b1;
          result.error = cb.pslverr;
          result.rdata = cb.prdata;
          break;
        end
        result.waits++;
        if (result.waits > wait_limit) begin
          check(1'b0, $sformatf(
                "APB %s %s: PREADY low for %0d cycles",
                request.write ? string'("write") : string'("read"),
                register_name(
                    request.addr
                ),
                result.waits
                ));
          break;
        end
      end
    end
    if (result.done && !request.write && result.error) begin
      check(result.rdata == '0, $sformatf(
            "read %s answered PSLVERR with data 0x%08h, expected 0",
            register_name(
                request.addr
            ),
            result.rdata
            ));
    end
    if (result.done && is_apb_domain(request.addr) && result.waits != 0) begin
      fail_once($sformatf("%s wait states", register_name(request.addr)), $sformatf(
                "%s answered after %0d wait states, expected none",
                register_name(
                    request.addr
                ),
                result.waits
                ));
    end
  endtask

  initial begin
    request_t request;
    apb_result_t result;
    drive_idle();
    forever begin
      wait (issued > served);
      request = '{slot_write, slot_addr, slot_wdata, slot_strb};
      serve(request, result);
      slot_done  = result.done;
      slot_error = result.error;
      slot_rdata = result.rdata;
      slot_waits = result.waits;
      served++;

      // Back-to-back transfers keep psel high
      #(DRIVE_DELAY);
      if (issued == served) drive_idle();
      else penable = 1'b0;
    end
  end

  task automatic read(input logic [15:0] addr, output logic [31:0] data);
    apb_result_t result;
    transfer(1'b0, addr, '0, '0, result);
    check(result.done && !result.error, $sformatf(
          "read %s: done %0d PSLVERR %0d, expected OKAY",
          register_name(
              addr
          ),
          result.done,
          result.error
          ));
    data = result.rdata;
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF);
    apb_result_t result;
    transfer(1'b1, addr, data, strb, result);
    check(result.done && !result.error, $sformatf(
          "write %s = 0x%08h: done %0d PSLVERR %0d, expected OKAY",
          register_name(
              addr
          ),
          data,
          result.done,
          result.error
          ));
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] expected,
                             input string context_text = "");
    logic [31:0] data;
    read(addr, data);
    check(data == expected, $sformatf(
          "%s%s read 0x%08h, expected 0x%08h", context_text, register_name(addr), data, expected));
  endtask

  task automatic read_expect_error(input logic [15:0] addr, input string context_text = "");
    apb_result_t result;
    transfer(1'b0, addr, '0, '0, result);
    check(result.done && result.error, $sformatf(
          "%sread %s: done %0d PSLVERR %0d, expected PSLVERR",
          context_text,
          register_name(
              addr
          ),
          result.done,
          result.error
          ));
  endtask

  task automatic write_expect_error(input logic [15:0] addr, input logic [31:0] data,
                                    input string context_text = "");
    apb_result_t result;
    transfer(1'b1, addr, data, 4'hF, result);
    check(result.done && result.error, $sformatf(
          "%swrite %s = 0x%08h: done %0d PSLVERR %0d, expected PSLVERR",
          context_text,
          register_name(
              addr
          ),
          data,
          result.done,
          result.error
          ));
  endtask

endinterface
