// Control cell intake and parsing
//
// Good control cells from the 12 links are taken one at a time by round robin, the next one in the
// cycle the last word of the previous one is done. The header is checked against our node and
// incarnation and against the incarnation recorded for the sender, and its announce bit with our
// hold and answering flag decides a restart. In the hold, an announcing cell of the incarnation we
// hold is a late cell, which keeps its messages. While we announce toward the sender, a cell without
// answer may be meant for an earlier incarnation of ours, so its messages are dropped. The cell
// is then walked one word of four messages at a time, and each cycle the first two grants and the
// first two other messages still waiting in the word go to the queues of the two lanes of each
// kind. A message that finds its queue full, or that reaches the front of it AGE_LIMIT cycles after
// its cell was taken, is dropped and counted. So is a message whose source has restarted since its
// cell was taken, because the units behind us clear that source's state at the restart notice.
module bcf_ctl_rx
  import bcf_pkg::*;
#(
    parameter int unsigned AGE_LIMIT = 32,
    parameter type msg_t = bcf_msg_t,
    parameter type cell_t = bcf_cell_t,
    parameter type restart_t = bcf_restart_t
) (
    input logic     clk,
    input logic     rst_n,
    input bcf_csr_t csr,

    input  logic  [LINKS-1:0] rx_ctl_valid,
    output logic  [LINKS-1:0] rx_ctl_ready,
    input  cell_t [LINKS-1:0] rx_ctl,

    // Grants to bcf_voq_ctl
    output logic [MSG_LANES-1:0] grant_valid,
    input  logic [MSG_LANES-1:0] grant_ready,
    output msg_t [MSG_LANES-1:0] grant,

    // Statuses, vectors and returns to bcf_egr_credit
    output logic [MSG_LANES-1:0] credit_msg_valid,
    input  logic [MSG_LANES-1:0] credit_msg_ready,
    output msg_t [MSG_LANES-1:0] credit_msg,

    output logic     restart_valid,
    output restart_t restart,

    output logic [NODES-1:0][INC_W-1:0] peer_inc,
    output logic [NODES-1:0]            peer_known,

    // Restart handshake flags per peer, sent in our control cells
    output logic [NODES-1:0] announcing,
    output logic [NODES-1:0] answering,
    // Peers whose data cells we drop until their first answer
    output logic [NODES-1:0] awaiting_answer,

    // Count events
    output logic cell_received,
    output logic cell_disabled,
    output logic cell_stale,
    output logic cell_wrong_inc,
    output logic cell_misrouted,
    output logic cell_malformed,
    output logic [1:0] msg_grant,
    output logic [1:0] msg_return,
    output logic [1:0] msg_status,
    output logic [1:0] msg_vector,
    output logic [2:0] msg_malformed,
    output logic [2:0] msg_full,
    output logic [2:0] msg_aged,
    output logic [3:0] msg_restarted
);

  localparam int unsigned LANES = 4;
  localparam int unsigned EPOCH_W = 2;

  // Link choice
  logic  [LINKS-1:0] link_grant;
  logic              take;
  cell_t             taken;
  logic              busy;
  logic              finishing;

  bcf_rr_arb #(
      .N(LINKS)
  ) u_link_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rx_ctl_valid),
      .advance(take),
      .grant  (link_grant)
  );

  // Nothing is taken in reset or in the first cycle after it
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  assign take = running && |link_grant && (!busy || finishing);
  assign rx_ctl_ready = take ? link_grant : '0;

  always_comb begin
    taken = '0;
    for (int link = 0; link < LINKS; link++) begin
      if (link_grant[link]) begin
        taken = rx_ctl[link];
      end
    end
  end

  // Header checks
  bcf_cell_hdr_t               header;
  logic          [ NODE_W-1:0] sender;
  logic                        known;
  logic          [  INC_W-1:0] recorded;
  logic          [EPOCH_W-1:0] cell_epoch;
  logic                        current;
  logic                        holding;
  logic                        renew;
  logic                        late;
  logic                        keep;
  logic                        settle;
  logic                        bad_shape;
  logic                        wrong_inc;
  logic                        answer_taken;
  logic          [  NODES-1:0] answered;
  logic                        learn;
  logic                        accept;

  assign header = taken.data[WORD_W-1:0];
  assign sender = header.src;
  assign known = peer_known[sender];
  assign recorded = peer_inc[sender];
  assign current = known && header.src_inc == recorded;
  // A peer that announces while we no longer answer it has restarted, even back to the value we hold
  assign renew = known && !holding && (!current || (header.announce && !answering[sender]));
  // An announcing cell overtaken by the peer's first cell without announce arrives in the hold
  // that this cell started. It changes no handshake state.
  assign late = current && header.announce && !answering[sender] && holding;
  assign keep = current && (!header.announce || answering[sender] || late);
  assign settle = keep && answering[sender] && !header.announce;
  assign bad_shape = header.kind != KIND_CONTROL || header.dst != csr.node || header.len[1:0] != 2'b00
      || header.len == 0 || header.len > PAYLOAD_W'(PAYLOAD_MAX)
      || taken.words != WORDS_W'((header.len + 8'd15) >> 4) + 1'b1;
  assign wrong_inc = header.dst_inc != csr.incarnation || (announcing[sender] && !header.answer);
  // A cell with a wrong dst_inc still teaches us the sender's incarnation and only its messages are
  // dropped, because a peer that has not heard from us yet sends 0 there.
  assign learn = take && csr.enable && !bad_shape && (!known || renew || keep);
  assign accept = learn && !wrong_inc;
  assign answer_taken = learn && header.answer && !wrong_inc && announcing[sender]
      && !answered[sender];

  // Peer incarnations, set only by control cells
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_inc <= '0;
      peer_known <= '0;
      restart_valid <= 1'b0;
      restart <= '0;
    end else begin
      restart_valid <= learn && renew;
      restart.node <= sender;
      restart.incarnation <= header.src_inc;
      if (learn && !keep) begin
        peer_inc[sender]   <= header.src_inc;
        peer_known[sender] <= 1'b1;
      end
    end
  end

  // Restarts taken per peer. Lane messages carry this count rather than the incarnation, because a
  // peer can come back at the value it had.
  logic [NODES-1:0][EPOCH_W-1:0] epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch <= '0;
    end else if (learn && renew) begin
      epoch[sender] <= epoch[sender] + 1'b1;
    end
  end

  // The messages of the restart cell itself belong to the new count
  assign cell_epoch = renew ? epoch[sender] + 1'b1 : epoch[sender];

  // Restart handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answering <= '0;
    end else if (learn && !late) begin
      answering[sender] <= header.announce;
    end
  end

  // Hold after a first contact, a restart, the end of our answer or the first answer to us
  localparam int unsigned BOUND_W = $bits(csr.control_bound);

  logic [NODES-1:0][BOUND_W-1:0] hold;
  logic [NODES-1:0]              held;

  assign holding = held[sender];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold <= '0;
      held <= '0;
    end else begin
      for (int node = 0; node < NODES; node++) begin
        if ((learn && (!keep || settle) || answer_taken) && sender == NODE_W'(node)) begin
          hold[node] <= csr.control_bound;
          held[node] <= csr.control_bound != '0;
        end else if (held[node]) begin
          hold[node] <= hold[node] - 1'b1;
          held[node] <= hold[node] != BOUND_W'(1);
        end
      end
    end
  end

  // We keep announcing for CONTROL_BOUND cycles after the first answer. An answer can overtake the
  // peer's cells without answer that are still meant for our earlier incarnation, and these must
  // still be dropped when they arrive. The end has its own count, because the hold starts again
  // when the peer stops announcing, and announcing must not last as long as that.
  logic [NODES-1:0][BOUND_W-1:0] announce_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      announcing    <= '1;
      answered      <= '0;
      announce_left <= '0;
    end else begin
      for (int node = 0; node < NODES; node++) begin
        if (answer_taken && sender == NODE_W'(node)) begin
          answered[node]      <= 1'b1;
          announce_left[node] <= csr.control_bound;
        end else if (answered[node] && announce_left[node] != '0) begin
          announce_left[node] <= announce_left[node] - 1'b1;
        end else if (answered[node]) begin
          answered[node]   <= 1'b0;
          announcing[node] <= 1'b0;
        end
      end
    end
  end

  assign awaiting_answer = announcing & ~answered;

  assign cell_received = take && csr.enable;
  assign cell_disabled = take && !csr.enable;
  assign cell_stale = take && csr.enable && !bad_shape && known && !renew && !keep;
  assign cell_wrong_inc = learn && wrong_inc;
  assign cell_misrouted = take && csr.enable && header.dst != csr.node;
  assign cell_malformed = take && csr.enable && header.dst == csr.node && bad_shape;

  // Message walk
  localparam int unsigned AGE_W = 8;
  localparam int unsigned PICKS = 2;

  if (AGE_LIMIT >= 2 ** (AGE_W - 1)) begin : g_bad_age
    $error("bcf_ctl_rx: AGE_LIMIT %0d does not fit the stamps", AGE_LIMIT);
  end

  typedef struct packed {
    logic [AGE_W-1:0]   stamp;
    logic [EPOCH_W-1:0] epoch;
    msg_t               msg;
  } entry_t;

  logic [CELL_W-WORD_W-1:0]            payload;
  logic [       NODE_W-1:0]            source;
  logic [      EPOCH_W-1:0]            source_epoch;
  logic [        AGE_W-1:0]            taken_at;
  logic [        AGE_W-1:0]            now;
  logic [        LANES-1:0]            waiting;
  logic [              5:0]            remaining;
  logic [        LANES-1:0][MSG_W-1:0] lanes;
  logic [        LANES-1:0]            is_grant;
  logic [        LANES-1:0]            is_credit;
  logic [        LANES-1:0]            is_bad;
  logic [        LANES-1:0]            is_filler;
  logic [        PICKS-1:0][LANES-1:0] pick_grant;
  logic [        PICKS-1:0][LANES-1:0] pick_credit;
  logic [        LANES-1:0]            done;
  logic                                word_done;
  logic [        LANES-1:0]            leaving;

  assign lanes = payload[WORD_W-1:0];

  // Messages of every class are sorted alike. A 4-class mode limits only what our own ingress
  // admits, so grants of classes 4 to 7 go on to bcf_voq_ctl, which drops and counts them. A status
  // of 3 makes a status message malformed, and a vector message too when either entry holds it.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_classify
    bcf_msg_grant_t as_grant;

    assign as_grant = lanes[lane];
    assign is_grant[lane] = !as_grant.vector && as_grant.kind == MSG_GRANT;
    assign is_credit[lane] = msg_status_legal(
        lanes[lane]
    ) && (as_grant.vector || as_grant.kind == MSG_RETURN || as_grant.kind == MSG_STATUS);
    assign is_filler[lane] = lanes[lane] == '0;
    assign is_bad[lane] = !is_grant[lane] && !is_credit[lane] && !is_filler[lane];
  end

  // First two waiting grants and first two waiting other messages
  always_comb begin
    pick_grant  = '0;
    pick_credit = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (waiting[lane] && is_grant[lane]) begin
        pick_grant[1] = pick_grant[0];
        pick_grant[0] = LANES'(1) << lane;
      end
      if (waiting[lane] && is_credit[lane]) begin
        pick_credit[1] = pick_credit[0];
        pick_credit[0] = LANES'(1) << lane;
      end
    end
  end

  // A pick leaves the word when it is placed in a queue or dropped (see the lane queues)
  assign done = (busy ? leaving : '0) | (waiting & (is_bad | is_filler));
  assign word_done = (waiting & ~done) == '0;
  assign finishing = busy && word_done && remaining <= 6'(LANES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      waiting <= '0;
      remaining <= '0;
      now <= '0;
    end else begin
      now <= now + 1'b1;
      if (!busy || finishing) begin
        busy <= accept;
        remaining <= accept ? 6'(header.len >> 2) : '0;
        waiting <= !accept ? '0 : header.len >= 8'd16 ? '1 : LANES'((1 << header.len[3:2]) - 1);
      end else if (word_done) begin
        remaining <= remaining - 6'(LANES);
        waiting   <= remaining >= 6'(2 * LANES) ? '1 : LANES'((1 << remaining[1:0]) - 1);
      end else begin
        waiting <= waiting & ~done;
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((!busy || finishing) && accept) begin
      payload      <= taken.data[CELL_W-1:WORD_W];
      source       <= sender;
      source_epoch <= cell_epoch;
      taken_at     <= now;
    end else if (busy && word_done) begin
      payload <= payload >> WORD_W;
    end
  end

  assign msg_malformed = busy ? 3'($countones(waiting & is_bad)) : 3'd0;

  // Lane queues, grants in 0 and 1 and the other messages in 2 and 3
  // The first pick of a kind goes to the emptier lane and the second to the other one. A second pick
  // that finds its lane full waits for the next cycle while the first lane has room, so a lane that
  // its consumer does not serve costs throughput but no message. A pick is dropped only when both
  // lanes of its kind are full, or lane 0 when lane 1 is not in use.
  localparam int unsigned KINDS = 2;
  localparam int unsigned KIND_GRANT = 0;
  localparam int unsigned KIND_CREDIT = 1;
  localparam int unsigned QUEUES = KINDS * MSG_LANES;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned FILL_W = $clog2(QUEUE_DEPTH + 2);

  logic   [QUEUES-1:0]                                       queue_push;
  logic   [QUEUES-1:0]                                       queue_room;
  entry_t [QUEUES-1:0]                                       queue_in;
  logic   [QUEUES-1:0][$clog2(QUEUE_DEPTH+1)-1:0]            queue_count;
  logic   [QUEUES-1:0][               FILL_W-1:0]            fill;
  logic   [QUEUES-1:0]                                       head_valid;
  entry_t [QUEUES-1:0]                                       head;
  logic   [QUEUES-1:0]                                       head_aged;
  logic   [QUEUES-1:0]                                       head_restarted;
  logic   [QUEUES-1:0]                                       head_pop;
  logic   [QUEUES-1:0]                                       head_load;
  logic   [QUEUES-1:0]                                       lane_valid;
  logic   [QUEUES-1:0]                                       lane_ready;
  logic   [QUEUES-1:0]                                       lane_restarted;
  logic   [QUEUES-1:0]                                       lane_offer;
  msg_t   [QUEUES-1:0]                                       lane_msg;
  logic   [QUEUES-1:0][              EPOCH_W-1:0]            lane_epoch;
  logic   [ KINDS-1:0][                PICKS-1:0][LANES-1:0] pick_slot;
  logic   [ KINDS-1:0][                PICKS-1:0]            picked;
  logic   [ KINDS-1:0][                PICKS-1:0][MSG_W-1:0] picked_word;
  logic   [ KINDS-1:0][                PICKS-1:0]            placed;
  logic   [ KINDS-1:0][                PICKS-1:0]            full_drop;
  logic   [ KINDS-1:0]                                       turn;
  logic   [QUEUES-1:0]                                       live;

  assign pick_slot[KIND_GRANT]  = pick_grant;
  assign pick_slot[KIND_CREDIT] = pick_credit;

  always_comb begin
    queue_push = '0;
    queue_in   = '0;
    placed     = '0;
    full_drop  = '0;
    leaving    = '0;
    for (int kind = 0; kind < KINDS; kind++) begin
      logic first;
      logic spread;
      int   first_queue;
      int   second_queue;
      for (int pick = 0; pick < PICKS; pick++) begin
        picked[kind][pick] = busy && |pick_slot[kind][pick];
        picked_word[kind][pick] = '0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (pick_slot[kind][pick][lane]) begin
            picked_word[kind][pick] = lanes[lane];
          end
        end
      end
      spread = live[kind*MSG_LANES+1];
      if (!spread) begin
        first = 1'b0;
      end else if (fill[kind*MSG_LANES] != fill[kind*MSG_LANES+1]) begin
        first = fill[kind*MSG_LANES] > fill[kind*MSG_LANES+1];
      end else begin
        first = turn[kind];
      end
      first_queue = kind * MSG_LANES + int'(first);
      second_queue = kind * MSG_LANES + int'(!first);
      queue_push[first_queue] = picked[kind][0];
      queue_in[first_queue] = '{
          stamp: taken_at,
          epoch: source_epoch,
          msg: '{node: source, msg: picked_word[kind][0]}
      };
      placed[kind][0] = picked[kind][0];
      full_drop[kind][0] = picked[kind][0] && !queue_room[first_queue];
      queue_push[second_queue] = spread && picked[kind][1] && queue_room[second_queue];
      queue_in[second_queue] = '{
          stamp: taken_at,
          epoch: source_epoch,
          msg: '{node: source, msg: picked_word[kind][1]}
      };
      placed[kind][1] = spread && picked[kind][1]
          && (queue_room[second_queue] || !queue_room[first_queue]);
      full_drop[kind][1] = placed[kind][1] && !queue_room[second_queue];
      for (int pick = 0; pick < PICKS; pick++) begin
        leaving |= placed[kind][pick] ? pick_slot[kind][pick] : '0;
      end
    end
  end

  // Lane 1 of a kind is used once its unit has raised its ready since reset, so a unit that
  // serves lane 0 alone loses nothing to the other lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= '0;
    end else begin
      live <= live | lane_ready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn <= '0;
    end else begin
      for (int kind = 0; kind < KINDS; kind++) begin
        turn[kind] <= turn[kind] ^ placed[kind][0];
      end
    end
  end

  for (genvar queue = 0; queue < QUEUES; queue++) begin : g_queue
    bcf_fifo #(
        .data_t(entry_t),
        .DEPTH (QUEUE_DEPTH)
    ) u_fifo (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (queue_push[queue] && queue_room[queue]),
        .in_ready   (queue_room[queue]),
        .in         (queue_in[queue]),
        .out_valid  (head_valid[queue]),
        .out_ready  (head_pop[queue]),
        .out        (head[queue]),
        .count      (queue_count[queue]),
        .almost_full()
    );

    // The age and the source's incarnation are checked as a message moves to the lane output,
    // which then holds it until taken
    assign head_aged[queue] = head_valid[queue] && now - head[queue].stamp >= AGE_W'(AGE_LIMIT);
    assign head_restarted[queue] = head_valid[queue] && !head_aged[queue]
        && head[queue].epoch != epoch[head[queue].msg.node];
    assign head_pop[queue] = head_valid[queue] && (head_aged[queue] || head_restarted[queue]
        || !lane_valid[queue] || lane_ready[queue] || lane_restarted[queue]);
    assign head_load[queue] = head_pop[queue] && !head_aged[queue] && !head_restarted[queue];

    // A restart notice takes back a message of the older incarnation still waiting at the output.
    // Valid falls without ready here, and both consumers hold ready low in the notice cycle.
    assign lane_restarted[queue] = lane_valid[queue] && restart_valid
        && restart.node == lane_msg[queue].node && epoch[restart.node] != lane_epoch[queue];
    assign lane_offer[queue] = lane_valid[queue] && !lane_restarted[queue];
    assign fill[queue] = FILL_W'(queue_count[queue]) + FILL_W'(lane_valid[queue]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_valid[queue] <= 1'b0;
      end else if (head_load[queue]) begin
        lane_valid[queue] <= 1'b1;
      end else if (lane_ready[queue] || lane_restarted[queue]) begin
        lane_valid[queue] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (head_load[queue]) begin
        lane_msg[queue]   <= head[queue].msg;
        lane_epoch[queue] <= head[queue].epoch;
      end
    end
  end

  for (genvar lane = 0; lane < MSG_LANES; lane++) begin : g_out
    assign grant_valid[lane] = lane_offer[lane];
    assign grant[lane] = lane_msg[lane];
    assign lane_ready[lane] = grant_ready[lane];
    assign credit_msg_valid[lane] = lane_offer[MSG_LANES+lane];
    assign credit_msg[lane] = lane_msg[MSG_LANES+lane];
    assign lane_ready[MSG_LANES+lane] = credit_msg_ready[lane];
  end

  // Counts of the messages handed on to the queues, whatever becomes of them there
  bcf_msg_grant_t [PICKS-1:0] as_credit;

  always_comb begin
    msg_grant  = '0;
    msg_vector = '0;
    msg_return = '0;
    msg_status = '0;
    for (int pick = 0; pick < PICKS; pick++) begin
      as_credit[pick] = picked_word[KIND_CREDIT][pick];
      msg_grant += 2'(placed[KIND_GRANT][pick]);
      msg_vector += 2'(placed[KIND_CREDIT][pick] && as_credit[pick].vector);
      msg_return += 2'(placed[KIND_CREDIT][pick] && !as_credit[pick].vector
          && as_credit[pick].kind == MSG_RETURN);
      msg_status += 2'(placed[KIND_CREDIT][pick] && !as_credit[pick].vector
          && as_credit[pick].kind == MSG_STATUS);
    end
  end

  assign msg_full = 3'($countones(full_drop));
  assign msg_aged = 3'($countones(head_aged));
  assign msg_restarted = 4'($countones(head_restarted)) + 4'($countones(lane_restarted));

  // Assertions
`ifndef SYNTHESIS
  one_link_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rx_ctl_ready));
  take_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) |(rx_ctl_ready & ~rx_ctl_valid) == 1'b0);
  restart_moves_on :
  assert property (@(posedge clk) disable iff (!rst_n)
    restart_valid |-> peer_known[restart.node] && peer_inc[restart.node] == restart.incarnation);
  restart_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) learn && renew |-> !held[sender]);
  answered_while_announcing :
  assert property (@(posedge clk) disable iff (!rst_n) (answered & ~announcing) == '0);

  late_only_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    learn && late |-> held[sender] && !answering[sender] && !renew);
  late_leaves_answer :
  assert property (@(posedge clk) disable iff (!rst_n) learn && late |=> !answering[$past(sender)]);
  stale_only_other_incarnation :
  assert property (@(posedge clk) disable iff (!rst_n) cell_stale |-> !current && holding);

  answer_needs_peer :
  assert property (@(posedge clk) disable iff (!rst_n) (answering & ~peer_known) == '0);
  for (genvar node = 0; node < NODES; node++) begin : g_hold_check
    held_tracks_hold :
    assert property (@(posedge clk) disable iff (!rst_n) held[node] == (hold[node] != '0));
    announcing_ends :
    assert property (@(posedge clk) disable iff (!rst_n)
      answered[node] && announce_left[node] == '0 && !(answer_taken && sender == NODE_W'(node))
      |=> !announcing[node]);
  end
  second_after_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    |pick_grant[1] |-> pick_grant[1] > pick_grant[0] && |pick_credit[1] |-> pick_credit[1] > pick_credit[0]);
  take_after_word :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !busy || finishing);
  for (genvar lane = 0; lane < MSG_LANES; lane++) begin : g_lane_check
    // Held until taken, or until a restart notice for the message's source
    grant_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid[lane] && !grant_ready[lane] |=> grant_valid[lane] && $stable(
        grant[lane]
    ) || restart_valid && restart.node == $past(
        grant[lane].node
    ));
    credit_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      credit_msg_valid[lane] && !credit_msg_ready[lane] |=> credit_msg_valid[lane] && $stable(
        credit_msg[lane]
    ) || restart_valid && restart.node == $past(
        credit_msg[lane].node
    ));

    // No status of 3 is handed on
    credit_status_good :
    assert property (@(posedge clk) disable iff (!rst_n)
      credit_msg_valid[lane] |-> msg_status_legal(
        credit_msg[lane].msg
    ));
  end
  // A cell's walk takes at most four cycles a word, so no stamp wraps before its message leaves
  for (genvar queue = 0; queue < QUEUES; queue++) begin : g_queue_check
    head_stamp_fresh :
    assert property (@(posedge clk) disable iff (!rst_n)
      head_valid[queue] |-> now - head[queue].stamp <= AGE_W'(AGE_LIMIT + 4 * CELL_WORDS));
    // Nothing of an older incarnation of its source is ever offered
    offer_current :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_offer[queue] |-> lane_epoch[queue] == epoch[lane_msg[queue].node]);
  end
`endif

endmodule
