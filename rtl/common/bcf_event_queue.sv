// Event queue of one bank of a table pipeline. An item whose key already waits is added into that
// entry by the merge the user supplies (merge_match in, merged out), so a key holds one live entry
// and its events keep their order. A fence item never merges, starts a new entry, and the older
// entries of its key take no more merges. Up to SLOTS items enter per cycle, and the head leaves on pop.
module bcf_event_queue #(
    parameter type item_t = logic [31:0],
    parameter int unsigned KEY_W = 10,
    parameter int unsigned SLOTS = 4,
    parameter int unsigned DEPTH = 12,
    parameter int unsigned MARGIN = 2 * SLOTS,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic  [SLOTS-1:0]            item_valid,
    input logic  [SLOTS-1:0][KEY_W-1:0] item_key,
    input logic  [SLOTS-1:0]            item_fence,
    input item_t                        item       [SLOTS],

    output item_t                        entry      [DEPTH],
    output logic  [DEPTH-1:0][SLOTS-1:0] merge_match,
    input  item_t                        merged     [DEPTH],

    input  logic               pop,
    output item_t              head,
    output logic [COUNT_W-1:0] count,
    output logic               room,
    output logic [SLOTS-1:0]   dropped
);

  // Entries, their keys, and which entry of a key takes merges
  logic [DEPTH-1:0][KEY_W-1:0] key;
  logic [DEPTH-1:0]            tail;
  logic [SLOTS-1:0]            matched;
  logic [DEPTH-1:0]            fenced;
  logic [SLOTS-1:0]            push;
  logic [SLOTS-1:0][COUNT_W:0] push_slot;
  logic [COUNT_W:0]            count_after;
  item_t                       entry_next [DEPTH];
  logic [DEPTH-1:0][KEY_W-1:0] key_next;
  logic [DEPTH-1:0]            tail_next;

  // Matches
  always_comb begin
    matched = '0;
    fenced  = '0;
    for (int i = 0; i < DEPTH; i++) begin
      for (int s = 0; s < SLOTS; s++) begin
        merge_match[i][s] = 1'b0;
        if (item_valid[s] && i < 32'(count) && !(pop && i == 0) && key[i] == item_key[s]) begin
          if (item_fence[s]) begin
            fenced[i] = 1'b1;
          end else if (tail[i]) begin
            merge_match[i][s] = 1'b1;
            matched[s]        = 1'b1;
          end
        end
      end
    end
  end

  // New entries
  always_comb begin
    count_after = (COUNT_W + 1)'(count) - (COUNT_W + 1)'(pop);
    for (int s = 0; s < SLOTS; s++) begin
      push[s]      = item_valid[s] && !matched[s] && 32'(count_after) < DEPTH;
      dropped[s]   = item_valid[s] && !matched[s] && !push[s];
      push_slot[s] = count_after;
      if (push[s]) begin
        count_after = count_after + 1'b1;
      end
    end
  end

  // Shift on pop, then place the new entries
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      if (pop) begin
        entry_next[i] = i + 1 < DEPTH ? merged[(i+1)%DEPTH] : merged[i];
        key_next[i]   = i + 1 < DEPTH ? key[(i+1)%DEPTH] : key[i];
        tail_next[i]  = i + 1 < DEPTH ? tail[(i+1)%DEPTH] && !fenced[(i+1)%DEPTH] : 1'b0;
      end else begin
        entry_next[i] = merged[i];
        key_next[i]   = key[i];
        tail_next[i]  = tail[i] && !fenced[i];
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (push[s] && 32'(push_slot[s]) == i) begin
          entry_next[i] = item[s];
          key_next[i]   = item_key[s];
          tail_next[i]  = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      entry[i] <= entry_next[i];
    end
    key <= key_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
      tail  <= '0;
      room  <= 1'b0;
    end else begin
      count <= COUNT_W'(count_after);
      tail  <= tail_next;
      room  <= 32'(count_after) + MARGIN <= DEPTH;
    end
  end

  assign head = entry[0];

  // Assertions
`ifndef SYNTHESIS
  // Lint takes disable iff for a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  queue_not_overflowed :
  assert property (@(posedge clk) disable iff (!rst_n) dropped == '0);
  one_merge_per_item :
  assert property (@(posedge clk) disable iff (!rst_n)
    $countones(merge_match) <= SLOTS);
  for (genvar i = 0; i < DEPTH; i++) begin : g_distinct
    for (genvar j = i + 1; j < DEPTH; j++) begin : g_pair
      live_keys_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
        j < 32'(count) && tail[i] && tail[j] |-> key[i] != key[j]);
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
