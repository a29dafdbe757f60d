// Two-flop synchronizer, every bit on its own
module bcf_sync2 #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0,
    // Behavioral model
    parameter bit MODEL = 1'b1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  if (MODEL) begin : g_model
    logic [WIDTH-1:0] meta;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        meta <= RESET_VALUE;
        q    <= RESET_VALUE;
      end else begin
        meta <= d;
        q    <= meta;
      end
    end
  end else begin : g_cell
    $error("bcf_sync2: no ASAP7 synchronizer mapping");
  end

  // Assertions
`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking

  two_cycle_delay :
  assert property (disable iff (!rst_n) $past(rst_n) && $past(rst_n, 2) |-> q == $past(d, 2));
`endif

endmodule
