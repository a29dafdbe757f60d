// Control-cell turn over the links, kept per link rather than as one pointer
//
// A link is marked when it takes a cell. A cell goes to its lowest unmarked candidate, and when
// every candidate is marked those marks are cleared and the lowest candidate starts a new round.
// Candidates that share no link keep separate rounds in this way, so the cells of each mesh group
// rotate over their own links whatever the order in which the groups' cells come.
module bcf_spray_turn #(
    parameter int unsigned N = 12
) (
    input logic clk,
    input logic rst_n,

    input  logic [N-1:0] req,
    input  logic         advance,
    output logic [N-1:0] grant
);

  logic [N-1:0] taken;
  logic [N-1:0] fresh;
  logic         round_over;

  // Lowest set bit, from a tree of ORs rather than the carry chain of an increment
  function automatic logic [N-1:0] lowest_one(logic [N-1:0] bits);
    logic [N-1:0] below;
    below = bits << 1;
    for (int span = 1; span < N; span *= 2) begin
      below |= below << span;
    end
    return bits & ~below;
  endfunction

  // Lowest unmarked candidate, else the lowest candidate
  assign fresh      = req & ~taken;
  assign round_over = fresh == '0;
  assign grant      = round_over ? lowest_one(req) : lowest_one(fresh);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken <= '0;
    end else if (advance && req != '0) begin
      taken <= (round_over ? taken & ~req : taken) | grant;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  grant_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);
  grant_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) req != '0 |-> $onehot(grant));
  // A candidate is passed over only for one that has not had its turn
  grant_unmarked_first :
  assert property (@(posedge clk) disable iff (!rst_n) !round_over |-> (grant & taken) == '0);
`endif

endmodule
