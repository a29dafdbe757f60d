// Byte-deficit choice of one link per data cell, closed in one cycle
//
// Each link keeps a running count of the bytes put on it, compared modulo 2**DEFICIT_W, and
// the cell goes to the candidate with the smallest count (lowest index on a tie) in the first
// tier of candidates that holds any. We compare all pairs at once and search every tier in
// parallel, so that the count update and the next choice meet in one cycle. A link that
// falls more than LAG bytes behind the last choice, because it could not take the recent cells,
// is pulled up to that floor, and one more than LEAD ahead is held at that ceiling. In mesh mode
// this applies only within the last choice's group, the links that reach its peer, so that each
// group keeps its own balance. An inactive link follows the smallest count among the active links
// of its scope (all of them, or its group in mesh mode), so a link that rejoins neither takes a run
// of cells nor waits for the others to catch up. A link that moves to another group in mesh mode
// starts again from the smallest count of the group's other links in the same way.
module bcf_spray_pick
  import bcf_pkg::*;
#(
    parameter int unsigned N = LINKS,
    parameter int unsigned TIERS = 3,
    parameter int unsigned BYTES_W = 9,
    parameter int unsigned DEFICIT_W = 13,
    parameter int unsigned LAG = 512,
    parameter int unsigned LEAD = 768
) (
    input logic clk,
    input logic rst_n,

    input logic                mesh,
    input logic [N-1:0]        active,
    input logic [N-1:0][N-1:0] related,
    input logic [N-1:0]        moved,

    input  logic                      valid,
    input  logic [  TIERS-1:0][N-1:0] tiers,
    input  logic [BYTES_W-1:0]        bytes,
    output logic [      N-1:0]        winner,

    input logic [      N-1:0] ctl_target,
    input logic [BYTES_W-1:0] ctl_bytes
);

  localparam int unsigned CELL_BYTES = CELL_WORDS * WORD_BYTES;

  // The spread between active links must stay below half the modulus
  if (2 * (LAG + LEAD + 2 * CELL_BYTES) > 2 ** (DEFICIT_W - 1)) begin : g_bad_width
    $error("bcf_spray_pick: DEFICIT_W %0d is too narrow for LAG and LEAD", DEFICIT_W);
  end

  typedef logic [DEFICIT_W-1:0] deficit_t;

  // Lowest set bit, from a tree of ORs rather than the carry chain of an increment
  function automatic logic [N-1:0] lowest_one(logic [N-1:0] bits);
    logic [N-1:0] below;
    below = bits << 1;
    for (int span = 1; span < N; span *= 2) begin
      below |= below << span;
    end
    return bits & ~below;
  endfunction

  deficit_t [N-1:0]        deficit;
  deficit_t                last;
  deficit_t                floor;
  deficit_t                ceiling;

  // All-pair order
  logic     [N-1:0][N-1:0] beats;

  always_comb begin
    beats = '1;
    for (int first = 0; first < N; first++) begin
      for (int second = first + 1; second < N; second++) begin
        deficit_t diff;
        diff = deficit[second] - deficit[first];
        beats[second][first] = diff[DEFICIT_W-1];
        beats[first][second] = !diff[DEFICIT_W-1];
      end
    end
  end

  // Counts that drifted more than half the modulus apart, as links that shared no destination
  // can before they are grouped anew, may leave no candidate beating all others. The lowest
  // candidate then takes the cell, so that a cell is never left without a link.
  logic [TIERS-1:0][N-1:0] smallest;
  logic [TIERS-1:0][N-1:0] tier_winner;
  logic [    N-1:0]        candidates;

  always_comb begin
    for (int tier = 0; tier < TIERS; tier++) begin
      for (int link = 0; link < N; link++) begin
        smallest[tier][link] = tiers[tier][link] && &(beats[link] | ~tiers[tier]);
      end
      tier_winner[tier] = |smallest[tier] ? lowest_one(smallest[tier]) : lowest_one(tiers[tier]);
    end
  end

  // First tier that holds a candidate
  always_comb begin
    candidates = '0;
    winner     = '0;
    for (int tier = TIERS - 1; tier >= 0; tier--) begin
      if (tiers[tier] != '0) begin
        candidates = tiers[tier];
        winner     = tier_winner[tier];
      end
    end
    if (!valid) begin
      winner = '0;
    end
  end

  // Links that moved to another group
  logic [N-1:0] regroup;

  assign regroup = mesh ? moved : '0;

  // Each count with the bytes that this cycle's cells can add to it: nothing, the control cell,
  // the data cell, and both. The winner and the control target come late in the cycle and only
  // select among these sums.
  typedef deficit_t [3:0] sums_t;

  function automatic sums_t sums_of(deficit_t count, logic [BYTES_W-1:0] data_bytes,
                                    logic [BYTES_W-1:0] control_bytes);
    return {
      count + DEFICIT_W'(data_bytes) + DEFICIT_W'(control_bytes),
      count + DEFICIT_W'(data_bytes),
      count + DEFICIT_W'(control_bytes),
      count
    };
  endfunction

  sums_t [N-1:0] own_sums;
  sums_t         floor_sums;
  sums_t         ceiling_sums;

  always_comb begin
    for (int link = 0; link < N; link++) begin
      own_sums[link] = sums_of(deficit[link], bytes, ctl_bytes);
    end
    floor_sums   = sums_of(floor, bytes, ctl_bytes);
    ceiling_sums = sums_of(ceiling, bytes, ctl_bytes);
  end

  // Smallest count in each link's scope, for the links that wait to rejoin or have moved
  logic  [N-1:0][N-1:0] scope;
  sums_t [N-1:0]        rejoin_sums;
  logic  [N-1:0]        has_lowest;
  logic  [N-1:0][N-1:0] lowest;

  always_comb begin
    for (int link = 0; link < N; link++) begin
      scope[link] = mesh ? related[link] : '1;
    end
  end

  always_comb begin
    for (int link = 0; link < N; link++) begin
      logic  [N-1:0] peers;
      logic  [N-1:0] below_all;
      sums_t         found;
      peers = active & scope[link] & ~regroup;
      for (int other = 0; other < N; other++) begin
        below_all[other] = peers[other] && &(beats[other] | ~peers);
      end
      lowest[link] = |below_all ? lowest_one(below_all) : lowest_one(peers);
      found = '0;
      for (int other = 0; other < N; other++) begin
        found |= lowest[link][other] ? own_sums[other] : '0;
      end
      has_lowest[link] = |peers;
      rejoin_sums[link] = has_lowest[link] ? found : own_sums[link];
    end
  end

  // Links that share a destination with the last choice. In fabric mode that is every link from
  // reset on, because control cells placed before the first data cell would otherwise carry the
  // counts away from the floor and ceiling without limit.
  logic [N-1:0] last_winner;
  logic [N-1:0] zone;

  always_comb begin
    for (int link = 0; link < N; link++) begin
      zone[link] = !mesh || |(scope[link] & last_winner);
    end
  end

  // Deficit update
  // The floor and ceiling that each link would set as the choice are formed ahead of the winner
  // in the same way as the sums.
  deficit_t chosen;
  deficit_t floor_next;
  deficit_t ceiling_next;

  always_comb begin
    chosen       = '0;
    floor_next   = '0;
    ceiling_next = '0;
    for (int link = 0; link < N; link++) begin
      chosen |= winner[link] ? deficit[link] : '0;
      floor_next |= winner[link] ? deficit[link] - DEFICIT_W'(LAG) : '0;
      ceiling_next |= winner[link] ? deficit[link] + DEFICIT_W'(LEAD) : '0;
    end
  end

  deficit_t [N-1:0] deficit_next;

  always_comb begin
    for (int link = 0; link < N; link++) begin
      deficit_t below;
      deficit_t above;
      sums_t    sums;
      below = deficit[link] - floor;
      above = ceiling - deficit[link];
      if (!active[link] || regroup[link]) begin
        sums = rejoin_sums[link];
      end else if (zone[link] && below[DEFICIT_W-1]) begin
        sums = floor_sums;
      end else if (zone[link] && above[DEFICIT_W-1]) begin
        sums = ceiling_sums;
      end else begin
        sums = own_sums[link];
      end
      // Selected by AND-OR, because synthesis shares adders behind a mux and would put one adder
      // after the late selects
      deficit_next[link] = {DEFICIT_W{!winner[link] && !ctl_target[link]}} & sums[0]
                         | {DEFICIT_W{!winner[link] && ctl_target[link]}} & sums[1]
                         | {DEFICIT_W{winner[link] && !ctl_target[link]}} & sums[2]
                         | {DEFICIT_W{winner[link] && ctl_target[link]}} & sums[3];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deficit <= '0;
    end else begin
      deficit <= deficit_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last        <= '0;
      last_winner <= '0;
      floor       <= -DEFICIT_W'(LAG);
      ceiling     <= DEFICIT_W'(LEAD);
    end else if (|winner) begin
      last        <= chosen;
      last_winner <= winner;
      floor       <= floor_next;
      ceiling     <= ceiling_next;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Lint takes disable iff for a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  winner_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(winner));
  winner_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) (winner & ~candidates) == '0);
  winner_found :
  assert property (@(posedge clk) disable iff (!rst_n) valid && |candidates |-> |winner);
  ctl_target_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctl_target));
  // The floor and ceiling act a cycle late, so in fabric mode an active link sits up to LAG + LEAD
  // plus two cells away from the last choice, and never further. In mesh mode a group that forms
  // anew may hold counts from other groups until its first choices, which the lowest-candidate
  // rule covers, so the bound is checked from the second cycle in fabric mode on.
  logic [1:0] fabric_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fabric_before <= '0;
    end else begin
      fabric_before <= {fabric_before[0], !mesh};
    end
  end

  // Links within that bound compare consistently, so every tier has a smallest
  for (genvar tier = 0; tier < TIERS; tier++) begin : g_tier
    smallest_found :
    assert property (@(posedge clk) disable iff (!rst_n)
      !mesh && &fabric_before && valid && |tiers[tier] |-> |smallest[tier]);
  end

  for (genvar link = 0; link < N; link++) begin : g_spread
    logic signed [DEFICIT_W-1:0] offset;

    assign offset = deficit[link] - last;

    lowest_one_hot :
    assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(lowest[link]) && has_lowest[link] == |lowest[link]);
    spread_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
      !mesh && &fabric_before && active[link] |-> int'(offset) >= -int'(LAG + LEAD + 2 * CELL_BYTES)
       && int'(offset) <= int'(LAG + LEAD + 2 * CELL_BYTES));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
