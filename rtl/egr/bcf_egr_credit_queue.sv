// Event queue of one bcf_egr_credit_bank. Items of one cycle for the same row are combined in slot
// order, and an item for a row that already waits is added into that row's youngest entry, so a
// row waits in at most one entry between restarts. The head leaves when the bank issues it. A
// return that is behind the one it is combined with is counted as stale in that cycle.
module bcf_egr_credit_queue
  import bcf_pkg::*;
  import bcf_egr_credit_pkg::*;
#(
    parameter int unsigned DEPTH  = 32,
    parameter int unsigned MARGIN = 2 * SLOTS
) (
    input logic clk,
    input logic rst_n,

    input logic             [SLOTS-1:0] item_valid,
    input bcf_credit_item_t [SLOTS-1:0] item,

    input  logic             pop,
    output bcf_credit_item_t head,
    output logic             waiting,
    output logic             room,
    output logic             overflow,

    output logic [STALE_W-1:0] stale
);

  localparam int unsigned QUEUE_DEPTH = DEPTH;
  localparam int unsigned QUEUE_MARGIN = MARGIN;
  localparam int unsigned QCOUNT_W = $clog2(QUEUE_DEPTH + 1);

  // Same-cycle items of one row are combined first, in slot order
  bcf_credit_item_t [SLOTS-1:0] slot_item;
  logic             [SLOTS-1:0] slot_valid;
  logic             [SLOTS-1:0] slot_stale;

  always_comb begin
    logic merged;
    slot_item  = item;
    slot_valid = item_valid;
    slot_stale = '0;
    for (int s = 1; s < SLOTS; s++) begin
      merged = 1'b0;
      for (int i = 0; i < s; i++) begin
        if (!merged && slot_valid[i] && slot_valid[s] && !slot_item[s].restart
            && slot_item[i].row == slot_item[s].row) begin
          slot_stale[s] = overtaken(slot_item[i], slot_item[s]);
          slot_item[i]  = combine_items(slot_item[i], slot_item[s]);
          slot_valid[s] = 1'b0;
          merged        = 1'b1;
        end
      end
    end
  end

  // Entries. tail marks the youngest entry of a row, the only one that takes merges.
  bcf_credit_item_t                               entry       [QUEUE_DEPTH];
  logic             [QUEUE_DEPTH-1:0]             tail;
  logic             [   QCOUNT_W-1:0]             count;
  logic             [      SLOTS-1:0]             matched;
  logic             [      SLOTS-1:0]             merge_stale;
  logic             [      SLOTS-1:0]             push;
  logic             [      SLOTS-1:0]             dropped;
  logic             [      SLOTS-1:0][QCOUNT_W:0] push_slot;
  logic             [     QCOUNT_W:0]             count_after;
  bcf_credit_item_t                               merged_entry[QUEUE_DEPTH];
  logic             [QUEUE_DEPTH-1:0]             merged_tail;
  bcf_credit_item_t                               entry_next  [QUEUE_DEPTH];
  logic             [QUEUE_DEPTH-1:0]             tail_next;

  always_comb begin
    matched     = '0;
    merge_stale = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      merged_entry[i] = entry[i];
      merged_tail[i]  = tail[i];
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_valid[s] && i < 32'(count) && !(pop && i == 0) && entry[i].row == slot_item[s].row)
        begin
          if (slot_item[s].restart) begin
            merged_tail[i] = 1'b0;
          end else if (tail[i]) begin
            merge_stale[s]  = merge_stale[s] | overtaken(merged_entry[i], slot_item[s]);
            merged_entry[i] = merge_items(merged_entry[i], slot_item[s]);
            matched[s]      = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    count_after = (QCOUNT_W + 1)'(count) - (QCOUNT_W + 1)'(pop);
    for (int s = 0; s < SLOTS; s++) begin
      push[s]      = slot_valid[s] && !matched[s] && 32'(count_after) < QUEUE_DEPTH;
      dropped[s]   = slot_valid[s] && !matched[s] && !push[s];
      push_slot[s] = count_after;
      if (push[s]) begin
        count_after = count_after + 1'b1;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (pop) begin
        entry_next[i] = i + 1 < QUEUE_DEPTH ? merged_entry[(i+1)%QUEUE_DEPTH] : merged_entry[i];
        tail_next[i]  = i + 1 < QUEUE_DEPTH ? merged_tail[(i+1)%QUEUE_DEPTH] : 1'b0;
      end else begin
        entry_next[i] = merged_entry[i];
        tail_next[i]  = merged_tail[i];
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (push[s] && 32'(push_slot[s]) == i) begin
          entry_next[i] = slot_item[s];
          tail_next[i]  = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      entry[i] <= entry_next[i];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      tail  <= '0;
      room  <= 1'b0;
    end else begin
      count <= QCOUNT_W'(count_after);
      tail  <= tail_next;
      room  <= 32'(count_after) + QUEUE_MARGIN <= QUEUE_DEPTH;
    end
  end

  assign overflow = |dropped;

  // Stale count
  logic [STALE_W-1:0] stale_found;

  always_comb begin
    stale_found = '0;
    for (int s = 0; s < SLOTS; s++) begin
      stale_found = stale_found + STALE_W'(slot_stale[s] | merge_stale[s]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale <= '0;
    end else begin
      stale <= stale_found;
    end
  end

  assign head    = entry[0];
  assign waiting = count != '0;

  // Assertions
`ifndef SYNTHESIS
  pop_only_when_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);
  no_item_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow);

  // A slot is combined into an earlier slot or into an entry, never both, and only returns go stale
  logic [SLOTS-1:0] returning;
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      returning[s] = item_valid[s] && item[s].ret_valid;
    end
  end
  stale_once_per_return :
  assert property (@(posedge clk) disable iff (!rst_n)
    (slot_stale & merge_stale) == '0 && ((slot_stale | merge_stale) & ~returning) == '0);
`endif

endmodule
