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
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1);

  // Same-cycle items of one row are combined first, in slot order, into the row's earliest slot,
  // its leader. Each field comes from the youngest item that carries it, and the two returns a row
  // can get in a cycle, one per lane, are combined by one merge. A fold over the slots would chain
  // seven merges in one cycle.
  bcf_credit_item_t [SLOTS-1:0]            slot_item;
  logic             [SLOTS-1:0]            slot_valid;
  logic             [SLOTS-1:0]            slot_stale;
  logic             [SLOTS-1:0][SLOTS-1:0] member;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      logic earliest;
      earliest = 1'b1;
      for (int j = 0; j < i; j++) begin
        if (item_valid[j] && item[j].row == item[i].row) begin
          earliest = 1'b0;
        end
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (s == i) begin
          member[i][s] = item_valid[i] && (earliest || item[i].restart);
        end else begin
          member[i][s] = earliest && item_valid[i] && item_valid[s] && s > i && !item[s].restart
              && item[s].row == item[i].row;
        end
      end
    end
  end

  always_comb begin
    slot_stale = '0;
    for (int i = 0; i < SLOTS; i++) begin
      bcf_credit_item_t sum;
      bcf_credit_item_t first_return;
      bcf_credit_item_t last_return;
      logic             returns;
      logic             two_returns;
      logic [SLOTS-1:0] last_slot;
      logic             closed;

      sum          = item[i];
      first_return = '0;
      last_return  = '0;
      returns      = 1'b0;
      two_returns  = 1'b0;
      last_slot    = '0;
      closed       = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        if (member[i][s]) begin
          sum.consumed = sum.consumed | item[s].consumed;
          if (item[s].msg_valid) begin
            sum.msg_valid   = 1'b1;
            sum.msg_status  = item[s].msg_status;
            sum.msg_backlog = item[s].msg_backlog;
          end
          if (item[s].msg_valid || item[s].vec_valid) begin
            sum.vec_valid  = item[s].vec_valid;
            sum.vec_status = item[s].vec_status;
          end
          if (item[s].report) begin
            sum.report   = 1'b1;
            sum.received = item[s].received;
          end
          if (item[s].packet) begin
            sum.packet = 1'b1;
            sum.opened = item[s].opened;
            closed     = closed || item[s].closed;
          end
          if (item[s].ret_valid) begin
            if (!returns) begin
              first_return = item[s];
            end
            two_returns = returns;
            returns     = 1'b1;
            last_return = item[s];
            last_slot   = SLOTS'(1) << s;
          end
        end
      end
      if (sum.packet) begin
        sum.closed = closed;
      end
      if (returns) begin
        sum.ret_valid = 1'b1;
        sum.ret_total = first_return.ret_total;
        sum.ret_cells = first_return.ret_cells;
      end
      if (two_returns) begin
        sum = merge_return(sum, first_return, last_return);
        slot_stale = slot_stale | (overtaken(first_return, last_return) ? last_slot : '0);
      end
      slot_item[i]  = sum;
      slot_valid[i] = member[i][i];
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

  // After the combining the valid slots hold different rows, so each entry takes at most one
  // slot, selected before the merge
  always_comb begin
    matched     = '0;
    merge_stale = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      bcf_credit_item_t selected;
      logic             hit;
      selected        = '0;
      hit             = 1'b0;
      merged_tail[i]  = tail[i];
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_valid[s] && i < 32'(count) && !(pop && i == 0) && entry[i].row == slot_item[s].row)
        begin
          if (slot_item[s].restart) begin
            merged_tail[i] = 1'b0;
          end else if (tail[i]) begin
            merge_stale[s] = merge_stale[s] | overtaken(entry[i], slot_item[s]);
            selected       = selected | slot_item[s];
            hit            = 1'b1;
            matched[s]     = 1'b1;
          end
        end
      end
      merged_entry[i] = hit ? merge_items(entry[i], selected) : entry[i];
    end
  end

  // New entries take the free places in slot order
  logic [SLOTS-1:0]                   fresh;
  logic [     QCOUNT_W:0]             count_left;
  logic [SLOTS-1:0][SLOT_COUNT_W-1:0] fresh_before;

  always_comb begin
    logic [SLOT_COUNT_W-1:0] earlier;
    count_left = (QCOUNT_W + 1)'(count) - (QCOUNT_W + 1)'(pop);
    earlier    = '0;
    for (int s = 0; s < SLOTS; s++) begin
      fresh[s]        = slot_valid[s] && !matched[s];
      fresh_before[s] = earlier;
      earlier         = earlier + SLOT_COUNT_W'(fresh[s]);
    end
    count_after = count_left;
    for (int s = 0; s < SLOTS; s++) begin
      push_slot[s] = count_left + (QCOUNT_W + 1)'(fresh_before[s]);
      push[s]      = fresh[s] && 32'(push_slot[s]) < QUEUE_DEPTH;
      dropped[s]   = fresh[s] && !push[s];
      count_after  = count_after + (QCOUNT_W + 1)'(push[s]);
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

  // The combining takes one return per lane, and leaves each row in one slot
  returns_per_lane :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(returning) <= MSG_LANES);
  logic [SLOTS-1:0] same_row;
  always_comb begin
    same_row = '0;
    for (int s = 1; s < SLOTS; s++) begin
      for (int i = 0; i < s; i++) begin
        if (slot_valid[i] && slot_valid[s] && slot_item[i].row == slot_item[s].row) begin
          same_row[s] = 1'b1;
        end
      end
    end
  end
  combined_rows_differ :
  assert property (@(posedge clk) disable iff (!rst_n) same_row == '0);
`endif

endmodule
