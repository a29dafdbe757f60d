// Byte-deficit choice of one link per data cell, closed in one cycle
//
// Each link keeps a running count of the bytes put on it, compared modulo 2**DEFICIT_W, and
// the cell goes to the candidate with the smallest count (lowest index on a tie). We compare
// all pairs at once so that the count update and the next choice meet in one cycle. A link
// that falls more than LAG bytes behind the last choice, because it could not take the recent
// cells, is pulled up to that floor. An inactive link follows the smallest count among the active
// links, so a link that rejoins neither takes a run of cells nor waits for the others to catch up.
// A link more than LEAD ahead is held at that ceiling, which keeps all counts within half the
// modulus of each other.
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

    input logic [N-1:0] active,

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

  always_comb begin
    for (int link = 0; link < N; link++) begin
      winner[link] = valid && candidates[link] && &(beats[link] | ~candidates);
    end
  end

  // Smallest count among the active links, for the links that wait to rejoin
  logic     [N-1:0] lowest;
  deficit_t         lowest_deficit;
  deficit_t         rejoin;

  always_comb begin
    lowest_deficit = '0;
    for (int link = 0; link < N; link++) begin
      lowest[link] = active[link] && &(beats[link] | ~active);
      lowest_deficit |= lowest[link] ? deficit[link] : '0;
    end
  end

  assign rejoin = |active ? lowest_deficit : last;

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
      if (!active[link]) begin
        base = rejoin;
      end else if (below[DEFICIT_W-1]) begin
        base = floor;
      end else if (above[DEFICIT_W-1]) begin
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
      last    <= '0;
      floor   <= -DEFICIT_W'(LAG);
      ceiling <= DEFICIT_W'(LEAD);
    end else if (|winner) begin
      last    <= chosen;
      floor   <= chosen - DEFICIT_W'(LAG);
      ceiling <= chosen + DEFICIT_W'(LEAD);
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
  lowest_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lowest) && (|active == |lowest));
  // The floor and ceiling act a cycle late, so a link can sit up to LAG + LEAD plus two cells
  // away from the last choice, and never further.
  for (genvar link = 0; link < N; link++) begin : g_spread
    logic signed [DEFICIT_W-1:0] offset;

    assign offset = deficit[link] - last;

    spread_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
      active[link] |-> int'(offset) >= -int'(LAG + LEAD + 2 * CELL_BYTES)
                    && int'(offset) <= int'(LAG + LEAD + 2 * CELL_BYTES));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
