// Control cell unit: message gathering toward each node and parsing of received control cells
//
// The transmit half packs grants, statuses, vectors and returns into control cells per destination node.
// The receive half checks incarnations, announces peer restarts and hands grants to bcf_voq_ctl and
// everything else to bcf_egr_credit. Both halves count into one small counter table.
module bcf_ctl
  import bcf_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter type msg_t = bcf_msg_t,
    parameter type cell_t = bcf_cell_t,
    parameter type restart_t = bcf_restart_t,
    parameter type tbl_req_t = bcf_tbl_req_t,
    parameter type tbl_rsp_t = bcf_tbl_rsp_t
) (
    input logic     clk,
    input logic     rst_n,
    input bcf_csr_t csr,

    input  logic [MSG_LANES-1:0] status_msg_valid,
    output logic [MSG_LANES-1:0] status_msg_ready,
    input  msg_t [MSG_LANES-1:0] status_msg,
    input  logic grant_msg_valid,
    output logic grant_msg_ready,
    input  msg_t grant_msg,

    input logic [NODES-1:0] reach_vec,

    output logic  ctl_cell_valid,
    input  logic  ctl_cell_ready,
    output cell_t ctl_cell,

    input  logic  [LINKS-1:0] rx_ctl_valid,
    output logic  [LINKS-1:0] rx_ctl_ready,
    input  cell_t [LINKS-1:0] rx_ctl,

    output logic [MSG_LANES-1:0] grant_valid,
    input  logic [MSG_LANES-1:0] grant_ready,
    output msg_t [MSG_LANES-1:0] grant,

    output logic [MSG_LANES-1:0] credit_msg_valid,
    input  logic [MSG_LANES-1:0] credit_msg_ready,
    output msg_t [MSG_LANES-1:0] credit_msg,

    output logic     restart_valid,
    output restart_t restart,

    output logic [NODES-1:0][INC_W-1:0] peer_inc,
    output logic [NODES-1:0]            peer_known,
    output logic [NODES-1:0]            awaiting_answer,

    input  logic                     tbl_req_valid,
    input  tbl_req_t                 tbl_req,
    output logic                     tbl_rsp_valid,
    output tbl_rsp_t                 tbl_rsp,
    output logic     [IRQ_COUNT-1:0] irq_event
);

  // Counter indices in TABLE_CTL_COUNTERS
  typedef enum int unsigned {
    COUNT_CELLS_SENT      = 'h0,
    COUNT_MSGS_SENT       = 'h1,
    COUNT_CELLS_RECEIVED  = 'h2,
    COUNT_GRANTS          = 'h3,
    COUNT_RETURNS         = 'h4,
    COUNT_STATUSES        = 'h5,
    COUNT_VECTORS         = 'h6,
    COUNT_CELLS_STALE     = 'h7,
    COUNT_CELLS_WRONG_INC = 'h8,
    COUNT_CELLS_MISROUTED = 'h9,
    COUNT_CELLS_BAD_LEN   = 'hA,
    COUNT_MSGS_MALFORMED  = 'hB,
    COUNT_MSGS_FULL       = 'hC,
    COUNT_RESTARTS        = 'hD,
    COUNT_MSGS_DISCARDED  = 'hE,
    COUNT_CELLS_DISABLED  = 'hF,
    COUNT_MSGS_AGED       = 'h10,
    COUNT_RX_FULL         = 'h11,
    COUNT_RX_AGED         = 'h12,
    COUNTERS              = 19
  } counter_e;

  localparam int unsigned GAUGE_BASE = 'h100;
  localparam int unsigned STEP_W = 8;
  localparam int unsigned GATHER_W = 6;

  logic                cell_sent;
  logic [GATHER_W-1:0] msg_sent;
  logic [         1:0] msg_dropped;
  logic [  GATHER_W:0] msg_discarded;
  logic [GATHER_W-1:0] msg_aged;
  logic              cell_received;
  logic              cell_disabled;
  logic              cell_stale;
  logic              cell_wrong_inc;
  logic              cell_misrouted;
  logic              cell_malformed;
  logic [       1:0] msg_grant;
  logic [       1:0] msg_return;
  logic [       1:0] msg_status;
  logic [       1:0] msg_vector;
  logic [       2:0] msg_malformed;
  logic [       2:0] msg_full;
  logic [       2:0] msg_rx_aged;
  logic [       3:0] msg_restarted;
  logic [ NODES-1:0] announcing;
  logic [ NODES-1:0] answering;

  bcf_ctl_tx #(
      .COUNT_W(GATHER_W),
      .msg_t  (msg_t),
      .cell_t (cell_t)
  ) u_tx (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr             (csr),
      .status_msg_valid(status_msg_valid),
      .status_msg_ready(status_msg_ready),
      .status_msg      (status_msg),
      .grant_msg_valid (grant_msg_valid),
      .grant_msg_ready (grant_msg_ready),
      .grant_msg       (grant_msg),
      .reach_vec       (reach_vec),
      .peer_inc        (peer_inc),
      .announcing      (announcing),
      .answering       (answering),
      .ctl_cell_valid  (ctl_cell_valid),
      .ctl_cell_ready  (ctl_cell_ready),
      .ctl_cell        (ctl_cell),
      .cell_sent       (cell_sent),
      .msg_sent        (msg_sent),
      .msg_dropped     (msg_dropped),
      .msg_discarded   (msg_discarded),
      .msg_aged        (msg_aged),
      .restart_valid   (restart_valid),
      .restart_node    (restart.node)
  );

  bcf_ctl_rx #(
      .msg_t    (msg_t),
      .cell_t   (cell_t),
      .restart_t(restart_t)
  ) u_rx (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr             (csr),
      .rx_ctl_valid    (rx_ctl_valid),
      .rx_ctl_ready    (rx_ctl_ready),
      .rx_ctl          (rx_ctl),
      .grant_valid     (grant_valid),
      .grant_ready     (grant_ready),
      .grant           (grant),
      .credit_msg_valid(credit_msg_valid),
      .credit_msg_ready(credit_msg_ready),
      .credit_msg      (credit_msg),
      .restart_valid   (restart_valid),
      .restart         (restart),
      .peer_inc        (peer_inc),
      .peer_known      (peer_known),
      .announcing      (announcing),
      .answering       (answering),
      .awaiting_answer (awaiting_answer),
      .cell_received   (cell_received),
      .cell_disabled   (cell_disabled),
      .cell_stale      (cell_stale),
      .cell_wrong_inc  (cell_wrong_inc),
      .cell_misrouted  (cell_misrouted),
      .cell_malformed  (cell_malformed),
      .msg_grant       (msg_grant),
      .msg_return      (msg_return),
      .msg_status      (msg_status),
      .msg_vector      (msg_vector),
      .msg_malformed   (msg_malformed),
      .msg_full        (msg_full),
      .msg_aged        (msg_rx_aged),
      .msg_restarted   (msg_restarted)
  );

  // Counters
  logic [COUNTERS-1:0][      31:0] counter;
  logic [COUNTERS-1:0][STEP_W-1:0] increment;

  always_comb begin
    increment = '0;
    increment[COUNT_CELLS_SENT] = STEP_W'(cell_sent);
    increment[COUNT_MSGS_SENT] = STEP_W'(msg_sent);
    increment[COUNT_CELLS_RECEIVED] = STEP_W'(cell_received);
    increment[COUNT_GRANTS] = STEP_W'(msg_grant);
    increment[COUNT_RETURNS] = STEP_W'(msg_return);
    increment[COUNT_STATUSES] = STEP_W'(msg_status);
    increment[COUNT_VECTORS] = STEP_W'(msg_vector);
    increment[COUNT_CELLS_STALE] = STEP_W'(cell_stale);
    increment[COUNT_CELLS_WRONG_INC] = STEP_W'(cell_wrong_inc);
    increment[COUNT_CELLS_MISROUTED] = STEP_W'(cell_misrouted);
    increment[COUNT_CELLS_BAD_LEN] = STEP_W'(cell_malformed);
    increment[COUNT_MSGS_MALFORMED] = STEP_W'(msg_malformed);
    increment[COUNT_MSGS_FULL] = STEP_W'(msg_dropped);
    increment[COUNT_RESTARTS] = STEP_W'(restart_valid);
    increment[COUNT_MSGS_DISCARDED] = STEP_W'(msg_discarded) + STEP_W'(msg_restarted);
    increment[COUNT_CELLS_DISABLED] = STEP_W'(cell_disabled);
    increment[COUNT_MSGS_AGED] = STEP_W'(msg_aged);
    increment[COUNT_RX_FULL] = STEP_W'(msg_full);
    increment[COUNT_RX_AGED] = STEP_W'(msg_rx_aged);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter <= '0;
    end else begin
      for (int index = 0; index < COUNTERS; index++) begin
        counter[index] <= counter[index] + 32'(increment[index]);
      end
    end
  end

  // Table port, answered the next cycle
  logic counter_hit;
  logic gauge_hit;

  assign counter_hit = 32'(tbl_req.index) < COUNTERS;
  assign gauge_hit   = 32'(tbl_req.index) >= GAUGE_BASE && 32'(tbl_req.index) < GAUGE_BASE + NODES;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp_valid <= 1'b0;
      tbl_rsp <= '0;
    end else begin
      tbl_rsp_valid <= tbl_req_valid && tbl_req.table_id == TABLE_CTL_COUNTERS;
      tbl_rsp.error <= tbl_req.write || !(counter_hit || gauge_hit);
      if (counter_hit) begin
        tbl_rsp.rdata <= 64'(counter[tbl_req.index[4:0]]);
      end else if (gauge_hit) begin
        tbl_rsp.rdata <= 64'({
          answering[tbl_req.index[NODE_W-1:0]],
          announcing[tbl_req.index[NODE_W-1:0]],
          peer_known[tbl_req.index[NODE_W-1:0]],
          peer_inc[tbl_req.index[NODE_W-1:0]]
        });
      end else begin
        tbl_rsp.rdata <= '0;
      end
    end
  end

  always_comb begin
    irq_event = '0;
    irq_event[IRQ_PEER_RESTART] = restart_valid;
    irq_event[IRQ_DROP] = msg_dropped != '0 || msg_aged != '0 || cell_stale || cell_wrong_inc
        || cell_misrouted || cell_malformed || |msg_malformed || |msg_full || |msg_rx_aged;
  end

  // Assertions
`ifndef SYNTHESIS
  // Lint takes disable iff for a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  for (genvar lane = 0; lane < MSG_LANES; lane++) begin : g_lane_check
    // The grant and credit lanes out are checked where bcf_ctl_rx drives them
    // bcf_voq_ctl withdraws a message toward a peer at the peer's restart notice
    status_held :
    assume property (@(posedge clk) disable iff (!rst_n)
      status_msg_valid[lane] && !status_msg_ready[lane] |=> status_msg_valid[lane] && $stable(
        status_msg[lane]
    ) || restart_valid && restart.node == $past(
        status_msg[lane].node
    ));
  end
  grant_in_held :
  assume property (@(posedge clk) disable iff (!rst_n)
    grant_msg_valid && !grant_msg_ready |=> grant_msg_valid && $stable(
      grant_msg
  ));
  cell_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_cell_valid && !ctl_cell_ready |=> ctl_cell_valid && $stable(
      ctl_cell
  ));
  bcf_cell_hdr_t out_header;

  assign out_header = ctl_cell.data[WORD_W-1:0];

  cell_well_formed :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_cell_valid |-> out_header.kind == KIND_CONTROL && out_header.len != 0
    && out_header.len[1:0] == 2'b00 && 32'(out_header.len) <= PAYLOAD_MAX
    && ctl_cell.words == WORDS_W'((out_header.len + 8'd15) >> 4) + 1'b1);
  rx_take_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(rx_ctl_ready) && (rx_ctl_ready & ~rx_ctl_valid) == '0);
  // Counters only count up, and a table answer follows each request of the table
  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter_check
    counter_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n)
      counter[index] != '1 |=> counter[index] >= $past(counter[index]));
  end
  table_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    tbl_req_valid && tbl_req.table_id == TABLE_CTL_COUNTERS |=> tbl_rsp_valid);
  sent_within_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(msg_sent) <= MSGS_PER_CELL && 32'(msg_aged) <= MSGS_PER_CELL);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
