// bcf_ctl instance, its signals, clock, reset and error count, shared by both bcf_ctl testbenches
  logic clk = 1'b0;
  logic rst_n;
  bcf_csr_t csr;

  logic status_msg_valid, status_msg_ready;
  bcf_msg_t status_msg;
  logic grant_msg_valid, grant_msg_ready;
  bcf_msg_t grant_msg;
  logic [NODES-1:0] reach_vec;
  logic ctl_cell_valid, ctl_cell_ready;
  bcf_cell_t ctl_cell;
  logic [LINKS-1:0] rx_ctl_valid, rx_ctl_ready;
  bcf_cell_t [LINKS-1:0] rx_ctl;
  logic grant_valid, grant_ready;
  bcf_msg_t grant;
  logic credit_msg_valid, credit_msg_ready;
  bcf_msg_t credit_msg;
  // Second message lanes
  logic lane_status_valid, lane_status_ready;
  bcf_msg_t lane_status_msg;
  logic lane_grant_valid, lane_grant_ready;
  bcf_msg_t lane_grant;
  logic lane_credit_valid, lane_credit_ready;
  bcf_msg_t lane_credit_msg;
  logic restart_valid;
  bcf_restart_t restart;
  logic [NODES-1:0][INC_W-1:0] peer_inc;
  logic [NODES-1:0] peer_known;
  logic [NODES-1:0] awaiting_answer;
  logic tbl_req_valid, tbl_rsp_valid;
  bcf_tbl_req_t tbl_req;
  bcf_tbl_rsp_t tbl_rsp;
  logic [IRQ_COUNT-1:0] irq_event;

  bcf_ctl dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr             (csr),
      .status_msg_valid({lane_status_valid, status_msg_valid}),
      .status_msg_ready({lane_status_ready, status_msg_ready}),
      .status_msg      ({lane_status_msg, status_msg}),
      .grant_msg_valid (grant_msg_valid),
      .grant_msg_ready (grant_msg_ready),
      .grant_msg       (grant_msg),
      .reach_vec       (reach_vec),
      .ctl_cell_valid  (ctl_cell_valid),
      .ctl_cell_ready  (ctl_cell_ready),
      .ctl_cell        (ctl_cell),
      .rx_ctl_valid    (rx_ctl_valid),
      .rx_ctl_ready    (rx_ctl_ready),
      .rx_ctl          (rx_ctl),
      .grant_valid     ({lane_grant_valid, grant_valid}),
      .grant_ready     ({lane_grant_ready, grant_ready}),
      .grant           ({lane_grant, grant}),
      .credit_msg_valid({lane_credit_valid, credit_msg_valid}),
      .credit_msg_ready({lane_credit_ready, credit_msg_ready}),
      .credit_msg      ({lane_credit_msg, credit_msg}),
      .restart_valid   (restart_valid),
      .restart         (restart),
      .peer_inc        (peer_inc),
      .peer_known      (peer_known),
      .awaiting_answer (awaiting_answer),
      .tbl_req_valid   (tbl_req_valid),
      .tbl_req         (tbl_req),
      .tbl_rsp_valid   (tbl_rsp_valid),
      .tbl_rsp         (tbl_rsp),
      .irq_event       (irq_event)
  );

  timeunit 1ns; timeprecision 100ps;
  always #1 clk = !clk;

  int unsigned errors = 0;
  int unsigned cycle = 0;

  task automatic fail(input string text);
    errors++;
    $display("[%0d] ERROR %s", cycle, text);
    if (errors > 10) begin
      $display("FAIL too many errors");
      $fatal(1);
    end
  endtask
