// Round-robin arbiter for wide request vectors, with the grant's index
//
// The grant goes to the lowest requester at or above the pointer, or to the lowest requester overall
// when none is at or above it, and advance moves the pointer just past the granted requester, exactly
// as in bcf_rr_arb. We find the lowest requester with a prefix OR of log2(N) levels instead of a carry
// chain, because a ripple over 64 sources took most of a cycle at 450 MHz.
module bcf_egr_arbiter #(
    parameter  int unsigned N       = 64,
    localparam int unsigned INDEX_W = N > 1 ? $clog2(N) : 1
) (
    input logic clk,
    input logic rst_n,

    input  logic [      N-1:0] req,
    input  logic               advance,
    output logic [      N-1:0] grant,
    output logic [INDEX_W-1:0] grant_index
);

  localparam int unsigned LEVELS = N > 1 ? $clog2(N) : 1;

  // Each bit is the OR of every bit below it
  function automatic logic [N-1:0] any_below(logic [N-1:0] value);
    logic [N-1:0] result;
    result = value << 1;
    for (int level = 0; level < LEVELS; level++) begin
      result = result | (result << (1 << level));
    end
    return result;
  endfunction

  logic [N-1:0] mask;
  logic [N-1:0] masked;
  logic         upper;
  logic [N-1:0] upper_below;
  logic [N-1:0] lower_below;
  logic [N-1:0] above;

  // Lowest set bit, above the pointer first
  assign masked      = req & mask;
  assign upper       = |masked;
  assign upper_below = any_below(masked);
  assign lower_below = any_below(req);
  assign grant       = upper ? masked & ~upper_below : req & ~lower_below;

  // Bits strictly above the grant
  assign above       = upper ? upper_below : lower_below;

  always_comb begin
    grant_index = '0;
    for (int index = 0; index < N; index++) begin
      grant_index = grant_index | (grant[index] ? INDEX_W'(index) : '0);
    end
  end

  // Pointer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask <= '1;
    end else if (advance && |req) begin
      mask <= above;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  grant_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);
  grant_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) |req |-> |grant);
  index_of_grant :
  assert property (@(posedge clk) disable iff (!rst_n) |grant |-> grant[grant_index]);
`endif

endmodule
