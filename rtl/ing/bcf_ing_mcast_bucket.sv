// Token bucket of one multicast class
//
// The level is kept in rate units (1/512 byte), gains the rate every cycle up to the cap and loses
// the charged bytes at once, so it can go well below zero while a packet's copies are issued.
// ok says that the level covers held_bytes, the copies issued and not charged yet.
module bcf_ing_mcast_bucket #(
    parameter int unsigned CAP_BYTES = 4096,
    parameter int unsigned CHARGE_W  = 15,
    parameter int unsigned LEVEL_W   = 32
) (
    input logic clk,
    input logic rst_n,

    input logic [15:0] rate,

    input logic                charge_valid,
    input logic [CHARGE_W-1:0] charge_bytes,
    input logic [  CHARGE_W:0] held_bytes,

    output logic ok
);

  localparam int unsigned FRACTION_W = 9;
  localparam logic signed [LEVEL_W-1:0] CAP = LEVEL_W'(CAP_BYTES) <<< FRACTION_W;

  logic signed [LEVEL_W-1:0] level;
  logic signed [LEVEL_W-1:0] gained;
  logic signed [LEVEL_W-1:0] capped;
  logic signed [LEVEL_W-1:0] charge;
  logic signed [LEVEL_W-1:0] held;

  assign gained = level + LEVEL_W'(rate);
  assign capped = gained > CAP ? CAP : gained;
  assign charge = charge_valid ? LEVEL_W'(charge_bytes) <<< FRACTION_W : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level <= '0;
    end else begin
      level <= capped - charge;
    end
  end

  assign held = LEVEL_W'(held_bytes) <<< FRACTION_W;
  assign ok   = level >= held;

  // Assertions
`ifndef SYNTHESIS
  level_within_cap :
  assert property (@(posedge clk) disable iff (!rst_n) level <= CAP);
  no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) level[LEVEL_W-1-:2] != 2'b10);
`endif

endmodule
