// Two-entry message intake of bcf_ctl_tx, with a registered ready
//
// A message waits at the head until the gathering takes or drops it, and one more can wait behind
// it. Ready comes from a flop, so the gathering stays off the ready output. Each message carries
// the cycles it has waited since it was first offered, at the port included, so that the wait
// for a full node still counts from the offer. In a restart notice cycle a message toward the
// restarted peer is taken and discarded whether or not there is room, as the gathering did when it
// drove ready itself, and a waiting message toward it is discarded.
module bcf_ctl_intake
  import bcf_pkg::*;
#(
    parameter int unsigned FULL_WAIT = 64,
    parameter type msg_t = bcf_msg_t,
    localparam int unsigned WAIT_W = $clog2(FULL_WAIT + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic in_valid,
    output logic in_ready,
    input  msg_t in,

    input logic              restart_valid,
    input logic [NODE_W-1:0] restart_node,

    output logic              out_valid,
    input  logic              out_ready,
    output msg_t              out,
    output logic [WAIT_W-1:0] out_wait,

    output logic [1:0] discarded
);

  logic              room;
  logic              notice;
  logic              keep;
  logic              spare_valid;
  msg_t              spare;
  logic [WAIT_W-1:0] spare_wait;
  logic [WAIT_W-1:0] port_wait;
  logic              spare_kill;
  logic              head_free;
  logic              spare_next;

  assign notice = restart_valid && restart_node == in.node;
  assign in_ready = room || notice;
  assign keep = in_valid && room && !notice;
  assign spare_kill = spare_valid && restart_valid && restart_node == spare.node;
  assign head_free = !out_valid || out_ready;
  assign spare_next = head_free ? 1'b0 : spare_valid ? !spare_kill : keep;
  assign discarded = 2'(in_valid && notice) + 2'(spare_kill);

  // Waits, held at FULL_WAIT
  function automatic logic [WAIT_W-1:0] waited(input logic [WAIT_W-1:0] wait_so_far);
    return 32'(wait_so_far) < FULL_WAIT ? wait_so_far + 1'b1 : wait_so_far;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room        <= 1'b0;
      out_valid   <= 1'b0;
      spare_valid <= 1'b0;
      port_wait   <= '0;
      out_wait    <= '0;
      spare_wait  <= '0;
    end else begin
      room        <= !spare_next;
      spare_valid <= spare_next;
      port_wait   <= in_valid && !in_ready ? waited(port_wait) : '0;
      if (head_free) begin
        out_valid <= spare_valid ? !spare_kill : keep;
        out_wait  <= waited(spare_valid ? spare_wait : port_wait);
      end else begin
        out_wait <= waited(out_wait);
      end
      if (!head_free && !spare_valid && keep) begin
        spare_wait <= waited(port_wait);
      end else begin
        spare_wait <= waited(spare_wait);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_free) begin
      out <= spare_valid ? spare : in;
    end else if (!spare_valid && keep) begin
      spare <= in;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Lint takes disable iff for a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  // Room is low only in the first cycle after reset and while the spare entry is taken
  room_tracks_spare :
  assert property (@(posedge clk) disable iff (!rst_n) room != spare_valid || $past(!rst_n));
  spare_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> out_valid);
  head_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out
  ));
  // The head has waited longer than the spare, and both no longer than FULL_WAIT
  spare_younger :
  assert property (@(posedge clk) disable iff (!rst_n)
    spare_valid |-> spare_wait < out_wait || 32'(out_wait) == FULL_WAIT);
  wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> 32'(out_wait) <= FULL_WAIT && out_wait != '0);
  // Nothing kept in a notice cycle is meant for the restarted peer
  spare_after_notice :
  assert property (@(posedge clk) disable iff (!rst_n)
    restart_valid |=> !(spare_valid && spare.node == $past(
      restart_node
  )));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
