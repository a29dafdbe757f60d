// Merge of the bank outputs into the elig handshake and the two message lanes, and the vector
// builder. Each cycle up to two messages leave, one per lane with room. While statuses and other
// messages both wait, statuses take every other message, and the other turn goes to a waiting
// vector first and then to a waiting return. A message whose node is no longer reachable, or
// whose row has not had its restart step since the peer's latest restart, is discarded here
// rather than handed to bcf_ctl.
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

    input logic [ NODES-1:0][RESTARTS_W-1:0] peer_restarts,
    input logic                              restart_valid,
    input logic [NODE_W-1:0]                 restart_node,

    input  logic  [BANKS-1:0] bank_elig_valid,
    output logic  [BANKS-1:0] bank_elig_ready,
    input  elig_t             bank_elig        [BANKS],
    input  logic  [BANKS-1:0] bank_status_valid,
    output logic  [BANKS-1:0] bank_status_ready,
    input  msg_t              bank_status      [BANKS],
    input  logic  [BANKS-1:0][RESTARTS_W-1:0] bank_status_restarts,
    input  logic  [BANKS-1:0] bank_return_valid,
    output logic  [BANKS-1:0] bank_return_ready,
    input  msg_t              bank_return      [BANKS],
    input  logic  [BANKS-1:0][RESTARTS_W-1:0] bank_return_restarts,

    input  logic                          vector_valid,
    input  logic           [   ROW_W-1:0] vector_row,
    input  logic           [RESTARTS_W-1:0] vector_restarts,
    input  bcf_vec_entry_t                bank_vector   [BANKS],
    output logic           [QUEUED_W-1:0] vector_queued,
    output logic           [         1:0] elig_out_count,
    output logic                          vector_out,

    output logic [BANKS-1:0] status_discard,
    output logic [BANKS-1:0] return_discard,
    output logic             vector_discard,
    output logic [4:0] restarted,

    output logic  elig_valid,
    input  logic  elig_ready,
    output elig_t elig,

    output logic [MSG_LANES-1:0] msg_out_valid,
    input  logic [MSG_LANES-1:0] msg_out_ready,
    output msg_t [MSG_LANES-1:0] msg_out
);

  localparam int unsigned VECTOR_GROUP = BANKS / 2;

  typedef struct packed {
    logic [NODE_W-1:0]                  node;
    logic [RESTARTS_W-1:0]              restarts;
    logic [VECTOR_GROUP-1:0][MSG_W-1:0] msgs;
  } vector_group_t;

  // A message is current while its row's restart count is the peer's, and not in the cycle of a
  // new restart notice for the peer
  function automatic logic current(logic [NODE_W-1:0] node, logic [RESTARTS_W-1:0] restarts);
    return restarts == peer_restarts[node] && !(restart_valid && restart_node == node);
  endfunction

  // Vector messages, four per walk step
  vector_group_t       vector_in;
  logic                vector_in_ready;
  logic                vector_group_valid;
  logic                vector_group_take;
  vector_group_t       vector_group;
  logic          [1:0] vector_word;
  logic          [1:0] vector_taken;

  always_comb begin
    bcf_msg_vector_t body;
    logic [CLASS_W-1:0] even_class;
    logic [CLASS_W-1:0] odd_class;
    vector_in          = '0;
    vector_in.node     = vector_row[ROW_W-1-:NODE_W];
    vector_in.restarts = vector_restarts;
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

  logic vector_stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vector_word <= '0;
    end else if (vector_discard || vector_stale) begin
      vector_word <= '0;
    end else begin
      vector_word <= vector_word + vector_taken;
    end
  end

  assign vector_out = vector_valid;
  assign vector_discard = vector_group_valid && !reach_vec[vector_group.node];
  assign vector_stale = vector_group_valid && reach_vec[vector_group.node]
      && !current(vector_group.node, vector_group.restarts);
  assign vector_group_take = vector_discard || vector_stale
      || vector_taken != '0 && 3'(vector_word) + 3'(vector_taken) == 3'(VECTOR_GROUP);

  // Heads toward nodes that are not reachable, or read before their row's restart step
  logic [BANKS-1:0] status_live;
  logic [BANKS-1:0] return_live;
  logic [BANKS-1:0] status_stale;
  logic [BANKS-1:0] return_stale;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      status_discard[b] = bank_status_valid[b] && !reach_vec[bank_status[b].node];
      return_discard[b] = bank_return_valid[b] && !reach_vec[bank_return[b].node];
      status_stale[b] = bank_status_valid[b] && !status_discard[b]
          && !current(bank_status[b].node, bank_status_restarts[b]);
      return_stale[b] = bank_return_valid[b] && !return_discard[b]
          && !current(bank_return[b].node, bank_return_restarts[b]);
      status_live[b] = bank_status_valid[b] && !status_discard[b] && !status_stale[b];
      return_live[b] = bank_return_valid[b] && !return_discard[b] && !return_stale[b];
    end
  end

  // Candidates: two statuses from two banks, two words of the vector group or a word and a
  // return, or one return
  typedef enum logic [2:0] {
    PICK_NONE    = 3'd0,
    PICK_STATUS  = 3'd1,
    PICK_STATUS2 = 3'd2,
    PICK_VECTOR  = 3'd3,
    PICK_VECTOR2 = 3'd4,
    PICK_RETURN  = 3'd5
  } pick_e;

  logic [BANKS-1:0]     status_grant;
  logic [BANKS-1:0]     status2_grant;
  logic [BANKS-1:0]     return_grant;
  logic [MSG_LANES-1:0] lane_room;
  logic                 vector_live;
  logic                 have_status;
  logic                 have_status2;
  logic                 have_return;
  logic                 have_other;
  logic                 other_turn;
  pick_e                other_first;
  pick_e                other_second;
  pick_e                pick_first;
  pick_e                pick_second;
  pick_e [MSG_LANES-1:0] lane_pick;
  msg_t [MSG_LANES-1:0] lane_msg;
  logic [MSG_LANES-1:0] lane_push;
  logic                 status_taken;
  logic                 status2_taken;
  logic                 return_taken;
  logic                 other_taken;

  assign vector_live  = vector_group_valid && !vector_discard && !vector_stale;
  assign have_status  = |status_live;
  assign have_status2 = |(status_live & ~status_grant);
  assign have_return  = |return_live;
  assign have_other   = vector_live || have_return;

  always_comb begin
    other_first  = PICK_NONE;
    other_second = PICK_NONE;
    if (vector_live) begin
      other_first = PICK_VECTOR;
      if (32'(vector_word) + 2 <= VECTOR_GROUP) begin
        other_second = PICK_VECTOR2;
      end else if (have_return) begin
        other_second = PICK_RETURN;
      end
    end else if (have_return) begin
      other_first = PICK_RETURN;
    end
  end

  // With both lanes free a status and another message leave together. With one lane free the
  // turn decides between them.
  always_comb begin
    pick_first  = PICK_NONE;
    pick_second = PICK_NONE;
    if (&lane_room) begin
      if (have_status && have_other) begin
        pick_first  = PICK_STATUS;
        pick_second = other_first;
      end else if (have_status) begin
        pick_first  = PICK_STATUS;
        pick_second = have_status2 ? PICK_STATUS2 : PICK_NONE;
      end else begin
        pick_first  = other_first;
        pick_second = other_second;
      end
    end else if (|lane_room) begin
      if (have_status && (!other_turn || !have_other)) begin
        pick_first = PICK_STATUS;
      end else begin
        pick_first = other_first;
      end
    end
  end

  always_comb begin
    lane_pick = {MSG_LANES{PICK_NONE}};
    if (lane_room[0]) begin
      lane_pick[0] = pick_first;
      lane_pick[1] = pick_second;
    end else begin
      lane_pick[1] = pick_first;
    end
  end

  always_comb begin
    status_taken  = 1'b0;
    status2_taken = 1'b0;
    return_taken  = 1'b0;
    vector_taken  = '0;
    for (int l = 0; l < MSG_LANES; l++) begin
      lane_msg[l]  = '0;
      lane_push[l] = lane_pick[l] != PICK_NONE;
      case (lane_pick[l])
        PICK_STATUS: begin
          status_taken = 1'b1;
          for (int b = 0; b < BANKS; b++) begin
            if (status_grant[b]) lane_msg[l] = bank_status[b];
          end
        end
        PICK_STATUS2: begin
          status2_taken = 1'b1;
          for (int b = 0; b < BANKS; b++) begin
            if (status2_grant[b]) lane_msg[l] = bank_status[b];
          end
        end
        PICK_VECTOR: begin
          vector_taken = vector_taken + 1'b1;
          lane_msg[l].node = vector_group.node;
          lane_msg[l].msg = vector_group.msgs[vector_word];
        end
        PICK_VECTOR2: begin
          vector_taken = vector_taken + 1'b1;
          lane_msg[l].node = vector_group.node;
          lane_msg[l].msg = vector_group.msgs[vector_word+1'b1];
        end
        PICK_RETURN: begin
          return_taken = 1'b1;
          for (int b = 0; b < BANKS; b++) begin
            if (return_grant[b]) lane_msg[l] = bank_return[b];
          end
        end
        default: ;
      endcase
    end
    other_taken = return_taken || vector_taken != '0;
  end

  assign bank_status_ready = status_grant & {BANKS{status_taken}}
      | status2_grant & {BANKS{status2_taken}} | status_discard | status_stale;
  assign bank_return_ready = return_grant & {BANKS{return_taken}} | return_discard | return_stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      other_turn <= 1'b0;
    end else if (status_taken || other_taken) begin
      other_turn <= status_taken && !other_taken;
    end
  end

  bcf_rr_arb #(
      .N(BANKS)
  ) u_status_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (status_live),
      .advance(status_taken),
      .grant  (status_grant)
  );

  bcf_rr_arb #(
      .N(BANKS)
  ) u_status2_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (status_live & ~status_grant),
      .advance(status2_taken),
      .grant  (status2_grant)
  );

  bcf_rr_arb #(
      .N(BANKS)
  ) u_return_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (return_live),
      .advance(return_taken),
      .grant  (return_grant)
  );

  // Lane queues of two entries, the first one the output. An entry toward a peer is marked at the
  // peer's restart notice, and a marked entry leaves without being offered. The head is withdrawn in
  // the notice cycle itself, so nothing read before a notice is offered from that cycle on.
  logic [MSG_LANES-1:0] lane_dropped;

  for (genvar l = 0; l < MSG_LANES; l++) begin : g_lane
    logic [1:0] entry_valid;
    logic [1:0] entry_marked;
    logic [1:0] entry_noticed;
    msg_t       entry         [2];
    logic [1:0] count;
    logic [1:0] count_next;
    logic       head_dead;
    logic       head_leaves;

    always_comb begin
      for (int e = 0; e < 2; e++) begin
        entry_noticed[e] = entry_marked[e] || restart_valid && restart_node == entry[e].node;
      end
    end

    assign head_dead = entry_valid[0] && entry_noticed[0];
    assign head_leaves = entry_valid[0] && (msg_out_ready[l] || head_dead);
    assign count_next = count - 2'(head_leaves) + 2'(lane_push[l]);
    assign lane_dropped[l] = head_dead;
    assign msg_out_valid[l] = entry_valid[0] && !head_dead;
    assign msg_out[l] = entry[0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_valid  <= '0;
        entry_marked <= '0;
        count        <= '0;
        lane_room[l] <= 1'b0;
      end else begin
        count        <= count_next;
        lane_room[l] <= count_next != 2'd2;
        entry_marked <= entry_noticed;
        if (head_leaves) begin
          entry_valid[0]  <= entry_valid[1] || lane_push[l];
          entry_marked[0] <= entry_valid[1] && entry_noticed[1];
          entry_valid[1]  <= entry_valid[1] && lane_push[l];
          entry_marked[1] <= 1'b0;
        end else if (lane_push[l]) begin
          entry_valid[0] <= 1'b1;
          entry_valid[1] <= entry_valid[0];
          if (!entry_valid[0]) begin
            entry_marked[0] <= 1'b0;
          end else begin
            entry_marked[1] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (head_leaves) begin
        entry[0] <= entry_valid[1] ? entry[1] : lane_msg[l];
        entry[1] <= lane_msg[l];
      end else if (lane_push[l]) begin
        if (!entry_valid[0]) begin
          entry[0] <= lane_msg[l];
        end else begin
          entry[1] <= lane_msg[l];
        end
      end
    end

`ifndef SYNTHESIS
    // Lint takes disable iff for a synchronous use of the asynchronous reset
    /* verilator lint_off SYNCASYNCNET */
    lane_count_matches :
    assert property (@(posedge clk) disable iff (!rst_n)
      32'(count) == 32'(entry_valid[0]) + 32'(entry_valid[1]) && !(entry_valid[1] && !entry_valid[0]));
    lane_push_has_room :
    assert property (@(posedge clk) disable iff (!rst_n) lane_push[l] |-> lane_room[l]);
    /* verilator lint_on SYNCASYNCNET */
`endif
  end

  always_comb begin
    restarted = 5'($countones(status_stale)) + 5'($countones(return_stale)) +
        5'($countones(lane_dropped));
    if (vector_stale) begin
      restarted = restarted + 5'(VECTOR_GROUP) - 5'(vector_word);
    end
  end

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
  for (genvar l = 0; l < MSG_LANES; l++) begin : g_lane_rules
    msg_out_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      msg_out_valid[l] && !msg_out_ready[l] |=> msg_out_valid[l] && $stable(
        msg_out[l]
    ) || restart_valid && restart_node == $past(
        msg_out[l].node
    ));
    only_reachable_nodes :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_push[l] |-> lane_room[l] && reach_vec[lane_msg[l].node]);
    nothing_offered_at_notice :
    assert property (@(posedge clk) disable iff (!rst_n)
      msg_out_valid[l] && restart_valid |-> msg_out[l].node != restart_node);
  end
  one_bank_served :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      bank_elig_ready
  ) && $countones(
      bank_status_ready & ~status_discard & ~status_stale
  ) <= 2 && $onehot0(
      bank_return_ready & ~return_discard & ~return_stale
  ));
  two_statuses_from_two_banks :
  assert property (@(posedge clk) disable iff (!rst_n) (status_grant & status2_grant) == '0);
  vector_words_in_group :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(vector_word) + 32'(vector_taken) <= VECTOR_GROUP);
  // While the picker takes eligs, one bank elig moves on every cycle, whichever bank holds it
  elig_every_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) elig_ready |=> elig_in_ready);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
