// Merge of the bank outputs into the elig and msg_out handshakes, and the vector builder.
// Statuses take every other message, and the other turn goes to a waiting vector first and
// then to a waiting return. A message whose node is no longer ready is discarded here rather
// than handed to bcf_ctl.
module bcf_voq_merge
  import bcf_pkg::*;
  import bcf_voq_pkg::*;
#(
    parameter int unsigned VECTOR_GROUPS = 2,
    parameter type elig_t = bcf_elig_t,
    parameter type msg_t = bcf_msg_t,
    localparam int unsigned QUEUED_W = $clog2(VECTOR_GROUPS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [NODES-1:0] reach_vec,

    input  logic  [BANKS-1:0] bank_elig_valid,
    output logic  [BANKS-1:0] bank_elig_ready,
    input  elig_t             bank_elig        [BANKS],
    input  logic  [BANKS-1:0] bank_status_valid,
    output logic  [BANKS-1:0] bank_status_ready,
    input  msg_t              bank_status      [BANKS],
    input  logic  [BANKS-1:0] bank_return_valid,
    output logic  [BANKS-1:0] bank_return_ready,
    input  msg_t              bank_return      [BANKS],

    input  logic                          vector_valid,
    input  logic           [   ROW_W-1:0] vector_row,
    input  bcf_vec_entry_t                bank_vector   [BANKS],
    output logic           [QUEUED_W-1:0] vector_queued,
    output logic           [         1:0] elig_out_count,
    output logic                          vector_out,

    output logic [BANKS-1:0] status_discard,
    output logic [BANKS-1:0] return_discard,
    output logic             vector_discard,

    output logic  elig_valid,
    input  logic  elig_ready,
    output elig_t elig,

    output logic msg_out_valid,
    input  logic msg_out_ready,
    output msg_t msg_out
);

  localparam int unsigned VECTOR_GROUP = BANKS / 2;

  typedef struct packed {
    logic [NODE_W-1:0]                  node;
    logic [VECTOR_GROUP-1:0][MSG_W-1:0] msgs;
  } vector_group_t;

  // Vector messages, four per walk step
  vector_group_t       vector_in;
  logic                vector_in_ready;
  logic                vector_group_valid;
  logic                vector_group_take;
  vector_group_t       vector_group;
  logic          [1:0] vector_word;
  msg_t                vector_msg;
  logic                vector_msg_take;

  always_comb begin
    bcf_msg_vector_t body;
    logic [CLASS_W-1:0] even_class;
    logic [CLASS_W-1:0] odd_class;
    vector_in      = '0;
    vector_in.node = vector_row[ROW_W-1-:NODE_W];
    for (int j = 0; j < VECTOR_GROUP; j++) begin
      even_class        = CLASS_W'(2 * j);
      odd_class         = CLASS_W'(2 * j + 1);
      body              = '0;
      body.vector       = 1'b1;
      body.index        = {vector_row[PORT_W-1:0], 2'(j)};
      body.even         = bank_vector[even_class^row_hash(vector_row)];
      body.odd          = bank_vector[odd_class^row_hash(vector_row)];
      vector_in.msgs[j] = body;
    end
  end

  bcf_fifo #(
      .data_t(vector_group_t),
      .DEPTH (VECTOR_GROUPS)
  ) u_vector (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (vector_valid),
      .in_ready   (vector_in_ready),
      .in         (vector_in),
      .out_valid  (vector_group_valid),
      .out_ready  (vector_group_take),
      .out        (vector_group),
      .count      (vector_queued),
      .almost_full()
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vector_word <= '0;
    end else if (vector_discard) begin
      vector_word <= '0;
    end else if (vector_msg_take) begin
      vector_word <= vector_word + 1'b1;
    end
  end

  assign vector_out = vector_valid;
  assign vector_msg.node = vector_group.node;
  assign vector_msg.msg = vector_group.msgs[vector_word];
  assign vector_discard = vector_group_valid && !reach_vec[vector_group.node];
  assign vector_group_take = vector_discard
      || vector_msg_take && vector_word == 2'(VECTOR_GROUP - 1);

  // Heads toward nodes that are not reachable
  logic [BANKS-1:0] status_live;
  logic [BANKS-1:0] return_live;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      status_live[b]    = bank_status_valid[b] && reach_vec[bank_status[b].node];
      return_live[b]    = bank_return_valid[b] && reach_vec[bank_return[b].node];
      status_discard[b] = bank_status_valid[b] && !reach_vec[bank_status[b].node];
      return_discard[b] = bank_return_valid[b] && !reach_vec[bank_return[b].node];
    end
  end

  // Message merge: a steady stream of status changes still leaves every other message to a
  // vector pass or to the returns, and the statuses keep half of the messages
  logic [BANKS-1:0] status_grant;
  logic [BANKS-1:0] return_grant;
  logic             msg_in_ready;
  logic             msg_in_valid;
  logic             vector_live;
  logic             other_turn;
  logic             vector_pick;
  logic             status_pick;
  logic             return_pick;
  msg_t             msg_in;

  assign vector_live = vector_group_valid && !vector_discard;

  always_comb begin
    vector_pick = 1'b0;
    status_pick = 1'b0;
    return_pick = 1'b0;
    if (other_turn || !(|status_live)) begin
      if (vector_live) begin
        vector_pick = 1'b1;
      end else if (|return_live) begin
        return_pick = 1'b1;
      end else begin
        status_pick = |status_live;
      end
    end else begin
      status_pick = 1'b1;
    end
  end

  assign msg_in_valid = vector_pick || status_pick || return_pick;

  always_comb begin
    msg_in = vector_msg;
    if (!vector_pick) begin
      msg_in = '0;
      for (int b = 0; b < BANKS; b++) begin
        if (status_pick && status_grant[b]) begin
          msg_in = bank_status[b];
        end
        if (return_pick && return_grant[b]) begin
          msg_in = bank_return[b];
        end
      end
    end
  end

  assign bank_status_ready = status_grant & {BANKS{msg_in_ready && status_pick}} | status_discard;
  assign bank_return_ready = return_grant & {BANKS{msg_in_ready && return_pick}} | return_discard;
  assign vector_msg_take   = vector_pick && msg_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      other_turn <= 1'b0;
    end else if (msg_in_valid && msg_in_ready) begin
      other_turn <= status_pick;
    end
  end

  bcf_rr_arb #(
      .N(BANKS)
  ) u_status_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (status_live),
      .advance(msg_in_ready && status_pick),
      .grant  (status_grant)
  );

  bcf_rr_arb #(
      .N(BANKS)
  ) u_return_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (return_live),
      .advance(msg_in_ready && return_pick),
      .grant  (return_grant)
  );

  bcf_fifo #(
      .data_t(msg_t),
      .DEPTH (2)
  ) u_msg_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (msg_in_valid),
      .in_ready   (msg_in_ready),
      .in         (msg_in),
      .out_valid  (msg_out_valid),
      .out_ready  (msg_out_ready),
      .out        (msg_out),
      .count      (),
      .almost_full()
  );

  // Eligibility merge
  logic  [BANKS-1:0] elig_grant;
  logic              elig_in_ready;
  elig_t             elig_in;

  always_comb begin
    elig_in = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (elig_grant[b]) begin
        elig_in = bank_elig[b];
      end
    end
  end

  assign bank_elig_ready = elig_grant & {BANKS{elig_in_ready}};

  bcf_rr_arb #(
      .N(BANKS)
  ) u_elig_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (bank_elig_valid),
      .advance(elig_in_ready),
      .grant  (elig_grant)
  );

  bcf_fifo #(
      .data_t(elig_t),
      .DEPTH (2)
  ) u_elig_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (|bank_elig_valid),
      .in_ready   (elig_in_ready),
      .in         (elig_in),
      .out_valid  (elig_valid),
      .out_ready  (elig_ready),
      .out        (elig),
      .count      (elig_out_count),
      .almost_full()
  );

  // Assertions
`ifndef SYNTHESIS
  // Lint takes disable iff for a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  vector_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) vector_valid |-> vector_in_ready);
  elig_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    elig_valid && !elig_ready |=> elig_valid && $stable(
      elig
  ));
  msg_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    msg_out_valid && !msg_out_ready |=> msg_out_valid && $stable(
      msg_out
  ));
  one_bank_served :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {bank_elig_ready}
  ) && $onehot0(
      {bank_status_ready & ~status_discard, bank_return_ready & ~return_discard}
  ));
  only_reachable_nodes :
  assert property (@(posedge clk) disable iff (!rst_n)
    msg_in_valid && msg_in_ready |-> reach_vec[msg_in.node]);
  // While the picker takes eligs, one bank elig moves on every cycle, whichever bank holds it
  elig_every_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) elig_ready |=> elig_in_ready);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
