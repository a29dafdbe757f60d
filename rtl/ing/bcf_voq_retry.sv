// Retry queues of one bcf_voq_bank. A status that a full FIFO turned away waits in the resend
// queue, and an offer or a return in the retry queue. A row enters each queue only while its
// flag for that queue is clear in the row, so neither holds more than ROWS entries. A resend
// goes out only with room in the status FIFO for itself and every op ahead of it, so a status
// is turned away at most once, and a retry waits the same way for room for an offer and a return.
module bcf_voq_retry
  import bcf_pkg::*;
  import bcf_voq_pkg::*;
#(
    parameter int unsigned ROWS = 1024,
    parameter int unsigned FIFO_DEPTH = 8,
    localparam int unsigned COUNT_W = $clog2(ROWS + 1),
    localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic ready,

    input logic [             2:0] inflight,
    input logic [FIFO_COUNT_W-1:0] status_count,
    input logic [FIFO_COUNT_W-1:0] elig_count,
    input logic [FIFO_COUNT_W-1:0] return_count,

    input logic [ROW_W-1:0] row_in,
    input logic             resend_in_valid,
    input logic             retry_in_valid,

    output logic               resend_ok,
    input  logic               resend_take,
    output logic [  ROW_W-1:0] resend_row,
    output logic [COUNT_W-1:0] resend_count,

    output logic             retry_ok,
    input  logic             retry_take,
    output logic [ROW_W-1:0] retry_row
);

  logic               resend_in_ready;
  logic               resend_valid;
  logic               retry_in_ready;
  logic               retry_valid;
  logic [COUNT_W-1:0] retry_count;

  bcf_fifo #(
      .data_t (logic [ROW_W-1:0]),
      .DEPTH  (ROWS),
      .USE_RAM(1'b1)
  ) u_resend (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (resend_in_valid),
      .in_ready   (resend_in_ready),
      .in         (row_in),
      .out_valid  (resend_valid),
      .out_ready  (resend_take),
      .out        (resend_row),
      .count      (resend_count),
      .almost_full()
  );

  bcf_fifo #(
      .data_t (logic [ROW_W-1:0]),
      .DEPTH  (ROWS),
      .USE_RAM(1'b1)
  ) u_retry (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (retry_in_valid),
      .in_ready   (retry_in_ready),
      .in         (row_in),
      .out_valid  (retry_valid),
      .out_ready  (retry_take),
      .out        (retry_row),
      .count      (retry_count),
      .almost_full()
  );

  // Room for the op and everything ahead of it
  assign resend_ok = ready && resend_valid && 32'(status_count) + 32'(inflight) < FIFO_DEPTH;
  assign retry_ok = ready && retry_valid && 32'(elig_count) + 32'(inflight) < FIFO_DEPTH
      && 32'(return_count) + 32'(inflight) < FIFO_DEPTH;

  // Assertions
`ifndef SYNTHESIS
  // Lint takes disable iff for a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  retry_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) retry_in_valid |-> retry_in_ready);
  resend_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) resend_in_valid |-> resend_in_ready);
  retry_within_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(retry_count) <= ROWS && 32'(resend_count) <= ROWS);
  taken_when_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    (resend_take -> resend_ok) && (retry_take -> retry_ok));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
