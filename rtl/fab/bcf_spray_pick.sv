// Byte-deficit choice of one link per data cell, closed in one cycle
//
// Each link keeps a running count of the bytes put on it, compared modulo 2**DEFICIT_W, and
// the cell goes to the candidate with the smallest count (lowest index on a tie). We compare
// all pairs at once so that the count update and the next choice meet in one cycle. A link that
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

    input  logic               valid,
    input  logic [      N-1:0] preferred,
    input  logic [      N-1:0] allowed,
    input  logic [BYTES_W-1:0] bytes,
    output logic [      N-1:0] winner,

    input logic [      N-1:0] ctl_target,
    input logic [BYTES_W-1:0] ctl_bytes
);

  localparam int unsigned CELL_BYTES = CELL_WORDS * WORD_BYTES;

  // The spread between active links must stay below half the modulus
  if (2 * (LAG + LEAD + 2 * CELL_BYTES) > 2 ** (DEFICIT_W - 1)) begin : g_bad_width
    $error("bcf_spray_pick: DEFICIT_W %0d is too narrow for LAG and LEAD", DEFICIT_W);
  end

  typedef logic [DEFICIT_W-1:0] deficit_t;

  deficit_t [N-1:0]        deficit;
  deficit_t                last;
  deficit_t                floor;
  deficit_t                ceiling;

  // All-pair order
  logic     [N-1:0]        candidates;
  logic     [N-1:0][N-1:0] beats;

  assign candidates = |preferred ? preferred : allowed;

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
  logic [N-1:0] smallest;

  always_comb begin
    for (int link = 0; link < N; link++) begin
      smallest[link] = candidates[link] && &(beats[link] | ~candidates);
    end
  end

  assign winner = !valid ? '0 : |smallest ? smallest & (~smallest + 1'b1)
                                          : candidates & (~candidates + 1'b1);

  // Links that moved to another group
  logic [N-1:0] regroup;

  assign regroup = mesh ? moved : '0;

  // Smallest count in each link's scope, for the links that wait to rejoin or have moved
  logic     [N-1:0][N-1:0] scope;
  deficit_t [N-1:0]        rejoin;
  logic     [N-1:0]        has_lowest;
  logic     [N-1:0][N-1:0] lowest;

  always_comb begin
    for (int link = 0; link < N; link++) begin
      scope[link] = mesh ? related[link] : '1;
    end
  end

  always_comb begin
    for (int link = 0; link < N; link++) begin
      logic     [N-1:0] peers;
      logic     [N-1:0] below_all;
      deficit_t         found;
      peers = active & scope[link] & ~regroup;
      for (int other = 0; other < N; other++) begin
        below_all[other] = peers[other] && &(beats[other] | ~peers);
      end
      lowest[link] = |below_all ? below_all & (~below_all + 1'b1) : peers & (~peers + 1'b1);
      found = '0;
      for (int other = 0; other < N; other++) begin
        found |= lowest[link][other] ? deficit[other] : '0;
      end
      has_lowest[link] = |peers;
      rejoin[link] = has_lowest[link] ? found : deficit[link];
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
  deficit_t chosen;

  always_comb begin
    chosen = '0;
    for (int link = 0; link < N; link++) begin
      chosen |= winner[link] ? deficit[link] : '0;
    end
  end

  deficit_t [N-1:0] deficit_next;

  always_comb begin
    for (int link = 0; link < N; link++) begin
      deficit_t below;
      deficit_t above;
      deficit_t base;
      below = deficit[link] - floor;
      above = ceiling - deficit[link];
      if (!active[link] || regroup[link]) begin
        base = rejoin[link];
      end else if (zone[link] && below[DEFICIT_W-1]) begin
        base = floor;
      end else if (zone[link] && above[DEFICIT_W-1]) begin
        base = ceiling;
      end else begin
        base = deficit[link];
      end
      deficit_next[link] = base + DEFICIT_W'(winner[link] ? bytes : '0)
                         + DEFICIT_W'(ctl_target[link] ? ctl_bytes : '0);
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
      floor       <= chosen - DEFICIT_W'(LAG);
      ceiling     <= chosen + DEFICIT_W'(LEAD);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Lint takes disable iff for a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  winner_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(winner));
  winner_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) (winner & ~allowed) == '0);
  winner_found :
  assert property (@(posedge clk) disable iff (!rst_n) valid && |allowed |-> |winner);
  winner_preferred :
  assert property (@(posedge clk) disable iff (!rst_n) |preferred |-> (winner & ~preferred) == '0);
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

  for (genvar link = 0; link < N; link++) begin : g_spread
    logic signed [DEFICIT_W-1:0] offset;

    assign offset = deficit[link] - last;

    lowest_one_hot :
    assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(lowest[link]) && has_lowest[link] == |lowest[link]);
    // Links within that bound compare consistently, so one of them is the smallest
    smallest_found :
    assert property (@(posedge clk) disable iff (!rst_n)
      !mesh && &fabric_before && valid && |candidates |-> |smallest);
    spread_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
      !mesh && &fabric_before && active[link] |-> int'(offset) >= -int'(LAG + LEAD + 2 * CELL_BYTES)
       && int'(offset) <= int'(LAG + LEAD + 2 * CELL_BYTES));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
