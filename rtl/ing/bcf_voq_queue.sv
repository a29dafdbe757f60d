// Event queue of one bcf_voq_bank. A new event for a row that already waits is added into
// that entry, so each row holds at most one entry and events of one VOQ keep their order.
// Up to three events enter per cycle and the head leaves when the bank issues it.
module bcf_voq_queue
  import bcf_pkg::*;
  import bcf_voq_pkg::*;
#(
    parameter int unsigned DEPTH = 12,
    parameter int unsigned GRANT_ROOM = 2 * ITEM_SLOTS,
    localparam int unsigned QCOUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic          [ITEM_SLOTS-1:0] item_valid,
    input bcf_voq_item_t [ITEM_SLOTS-1:0] item,

    input  logic                         pop,
    output bcf_voq_item_t                head,
    output logic          [QCOUNT_W-1:0] count,

    output logic accept_grant,
    output logic grant_queued,
    output logic overflow
);

  // Entries
  bcf_voq_item_t entry[DEPTH];
  logic [ITEM_SLOTS-1:0] matched;
  logic [ITEM_SLOTS-1:0] push;
  logic [ITEM_SLOTS-1:0][QCOUNT_W:0] push_slot;
  logic [QCOUNT_W:0] count_after;
  bcf_voq_item_t merged[DEPTH];
  bcf_voq_item_t entry_next[DEPTH];
  logic double_report;

  always_comb begin
    matched       = '0;
    double_report = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      merged[i] = entry[i];
      for (int s = 0; s < ITEM_SLOTS; s++) begin
        if (item_valid[s] && i < 32'(count) && !(pop && i == 0) && entry[i].row == item[s].row)
        begin
          merged[i]     = merge_items(merged[i], item[s]);
          matched[s]    = 1'b1;
          double_report = double_report || entry[i].report && item[s].report;
        end
      end
    end
  end

  always_comb begin
    count_after = (QCOUNT_W + 1)'(count) - (QCOUNT_W + 1)'(pop);
    for (int s = 0; s < ITEM_SLOTS; s++) begin
      push[s]      = item_valid[s] && !matched[s] && 32'(count_after) < DEPTH;
      push_slot[s] = count_after;
      if (push[s]) begin
        count_after = count_after + 1'b1;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      if (pop) begin
        entry_next[i] = i + 1 < DEPTH ? merged[(i+1)%DEPTH] : merged[i];
      end else begin
        entry_next[i] = merged[i];
      end
      for (int s = 0; s < ITEM_SLOTS; s++) begin
        if (push[s] && 32'(push_slot[s]) == i) begin
          entry_next[i] = item[s];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      entry[i] <= entry_next[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count        <= '0;
      accept_grant <= 1'b0;
    end else begin
      count        <= QCOUNT_W'(count_after);
      accept_grant <= 32'(count_after) + GRANT_ROOM <= DEPTH;
    end
  end

  assign overflow = |(item_valid & ~matched & ~push);

  always_comb begin
    grant_queued = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (i < 32'(count) && entry[i].grant) begin
        grant_queued = 1'b1;
      end
    end
  end

  assign head = entry[0];

  // Assertions
`ifndef SYNTHESIS
  // Lint takes disable iff for a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  // One job per VOQ at a time, so two reports never wait in one entry
  one_report_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !double_report);
  queue_not_overflowed :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow);
  for (genvar i = 0; i < DEPTH; i++) begin : g_distinct
    for (genvar j = i + 1; j < DEPTH; j++) begin : g_pair
      entries_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
        j < 32'(count) |-> entry[i].row != entry[j].row);
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
