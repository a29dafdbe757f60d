// Reset synchronizer, asynchronous assert and synchronous release
module bcf_rst_sync #(
    // Behavioral model
    parameter bit MODEL = 1'b1
) (
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_out_n
);

  if (MODEL) begin : g_model
    logic meta;

    always_ff @(posedge clk or negedge rst_in_n) begin
      if (!rst_in_n) begin
        meta      <= 1'b0;
        rst_out_n <= 1'b0;
      end else begin
        meta      <= 1'b1;
        rst_out_n <= meta;
      end
    end
  end else begin : g_cell
    $error("bcf_rst_sync: no ASAP7 synchronizer mapping");
  end

  // Assertions
`ifndef SYNTHESIS
  release_after_two :
  assert property (@(posedge clk) disable iff (!rst_in_n) $rose(rst_out_n) |-> $past(rst_in_n, 2));
`endif

endmodule
