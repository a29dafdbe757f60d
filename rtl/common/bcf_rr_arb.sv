// Round-robin arbiter with a combinational one-hot grant.
//
// The grant goes to the lowest requester at or above the pointer, or to the
// lowest requester overall when none is at or above it. The pointer is kept as
// a mask of the requesters at or above it. advance moves it just past the
// granted requester, so a requester that keeps asking is served again only
// after every other requester has had a turn.
module bcf_rr_arb #(
    parameter int unsigned N = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic [N-1:0] req,
    input  logic         advance,
    output logic [N-1:0] grant
);

  logic [N-1:0] mask;
  logic [N-1:0] masked;
  logic [N-1:0] upper_grant;
  logic [N-1:0] lower_grant;

  // Lowest set bit, above the pointer first
  assign masked      = req & mask;
  assign upper_grant = masked & (~masked + N'(1));
  assign lower_grant = req & (~req + N'(1));
  assign grant       = |masked ? upper_grant : lower_grant;

  // Pointer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask <= '1;
    end else if (advance && |req) begin
      mask <= ~(grant | (grant - N'(1)));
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
`endif

endmodule
