// Core clock, cycle count and interrupt pin as seen by the top-level tests
interface tb_top_core (
    input logic clk,
    input logic irq
);
  timeunit 1ns; timeprecision 1ps;

  longint unsigned cycle = 0;
  int unsigned irq_rises = 0;
  bit irq_was_low = 1'b1;

  clocking cb @(posedge clk);
    default input #1step;
    input irq;
  endclocking

  initial begin
    forever begin
      @(cb);
      cycle++;
      if (cb.irq === 1'b1 && irq_was_low) irq_rises++;
      irq_was_low = cb.irq !== 1'b1;
    end
  end

endinterface
