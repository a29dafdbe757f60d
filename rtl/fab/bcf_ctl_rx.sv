// Control cell intake and parsing
//
// Good control cells from the 12 links are taken one at a time by round robin. The header is checked
// against our node and incarnation and against the newest incarnation seen from the sender, and a sender
// that moved to the successor incarnation is announced as a restart. The cell is then walked one word of
// four messages at a time, and each cycle the first grant and the first two other messages still waiting
// in the word go to their own output queues.
module bcf_ctl_rx
  import bcf_pkg::*;
#(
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
    output logic grant_valid,
    input  logic grant_ready,
    output msg_t grant,

    // Statuses, vectors and returns to bcf_egr_credit
    output logic credit_msg_valid,
    input  logic credit_msg_ready,
    output msg_t credit_msg,

    output logic     restart_valid,
    output restart_t restart,

    output logic [NODES-1:0][INC_W-1:0] peer_inc,
    output logic [NODES-1:0]            peer_known,

    // Count events
    output logic cell_received,
    output logic cell_disabled,
    output logic cell_stale,
    output logic cell_wrong_inc,
    output logic cell_misrouted,
    output logic cell_malformed,
    output logic msg_grant,
    output logic [1:0] msg_return,
    output logic [1:0] msg_status,
    output logic [1:0] msg_vector,
    output logic [2:0] msg_malformed
);

  localparam int unsigned LANES = 4;
  localparam int unsigned FIFO_DEPTH = 8;

  // Link choice
  logic  [LINKS-1:0] link_grant;
  logic              take;
  cell_t             taken;
  logic              busy;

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

  assign take = running && |link_grant && !busy;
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
  bcf_cell_hdr_t              header;
  logic          [NODE_W-1:0] sender;
  logic                       known;
  logic          [ INC_W-1:0] newest;
  logic                       successor;
  logic                       current;
  logic                       bad_shape;
  logic                       wrong_inc;
  logic                       learn;
  logic                       accept;

  assign header = taken.data[WORD_W-1:0];
  assign sender = header.src;
  assign known = peer_known[sender];
  assign newest = peer_inc[sender];
  assign current = known && header.src_inc == newest;
  assign successor = known && header.src_inc == newest + 1'b1;
  assign bad_shape = header.kind != KIND_CONTROL || header.dst != csr.node || header.len[1:0] != 2'b00
      || header.len == 0 || header.len > PAYLOAD_W'(PAYLOAD_MAX)
      || taken.words != WORDS_W'((header.len + 8'd15) >> 4) + 1'b1;
  assign wrong_inc = header.dst_inc != csr.incarnation;
  // A cell with a wrong dst_inc still teaches us the sender's incarnation and only its messages are
  // dropped, because a peer that has not heard from us yet sends 0 there.
  assign learn = take && csr.enable && !bad_shape && (!known || current || successor);
  assign accept = learn && !wrong_inc;

  // Peer incarnations, set only by control cells
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_inc <= '0;
      peer_known <= '0;
      restart_valid <= 1'b0;
      restart <= '0;
    end else begin
      restart_valid <= learn && successor;
      restart.node <= sender;
      restart.incarnation <= header.src_inc;
      if (learn && !current) begin
        peer_inc[sender]   <= header.src_inc;
        peer_known[sender] <= 1'b1;
      end
    end
  end

  assign cell_received = take && csr.enable;
  assign cell_disabled = take && !csr.enable;
  assign cell_stale = take && csr.enable && !bad_shape && known && !current && !successor;
  assign cell_wrong_inc = learn && wrong_inc;
  assign cell_misrouted = take && csr.enable && header.dst != csr.node;
  assign cell_malformed = take && csr.enable && header.dst == csr.node && bad_shape;

  // Message walk
  logic [CELL_W-WORD_W-1:0]            payload;
  logic [       NODE_W-1:0]            source;
  logic [        LANES-1:0]            waiting;
  logic [              5:0]            remaining;
  logic [        LANES-1:0][MSG_W-1:0] lanes;
  logic [        LANES-1:0]            is_grant;
  logic [        LANES-1:0]            is_credit;
  logic [        LANES-1:0]            is_bad;
  logic [        LANES-1:0]            pick_grant;
  logic [        LANES-1:0]            pick_credit;
  logic [        LANES-1:0]            pick_second;
  logic                                grant_fifo_ready;
  logic                                grant_push;
  logic                                credit_push;
  logic                                second_push;
  logic [        LANES-1:0]            done;
  logic                                word_done;
  logic [        CLASS_W:0]            classes;

  assign lanes   = payload[WORD_W-1:0];
  assign classes = csr.classes8 ? (CLASS_W + 1)'(8) : (CLASS_W + 1)'(4);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_classify
    bcf_msg_grant_t  as_grant;
    bcf_msg_status_t as_status;

    assign as_grant = lanes[lane];
    assign as_status = lanes[lane];
    assign is_grant[lane] = !as_grant.vector && as_grant.kind == MSG_GRANT
        && {1'b0, as_grant.tc} < classes && as_grant.rsvd == '0;
    assign is_credit[lane] = as_grant.vector
        || ((as_grant.kind == MSG_RETURN || as_grant.kind == MSG_STATUS) && {1'b0, as_status.tc} < classes);
    assign is_bad[lane] = !is_grant[lane] && !is_credit[lane];
  end

  // First waiting grant and first two waiting other messages
  always_comb begin
    pick_grant  = '0;
    pick_credit = '0;
    pick_second = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (waiting[lane] && is_grant[lane]) begin
        pick_grant = LANES'(1) << lane;
      end
      if (waiting[lane] && is_credit[lane]) begin
        pick_second = pick_credit;
        pick_credit = LANES'(1) << lane;
      end
    end
  end

  assign grant_push = |pick_grant && grant_fifo_ready;
  assign done = (grant_push ? pick_grant : '0) | (credit_push ? pick_credit : '0)
      | (second_push ? pick_second : '0) | (waiting & is_bad);
  assign word_done = (waiting & ~done) == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      waiting <= '0;
      remaining <= '0;
    end else if (!busy) begin
      if (accept) begin
        busy <= 1'b1;
        remaining <= 6'(header.len >> 2);
        waiting <= header.len >= 8'd16 ? '1 : LANES'((1 << header.len[3:2]) - 1);
      end
    end else if (word_done) begin
      if (remaining <= 6'(LANES)) begin
        busy <= 1'b0;
        waiting <= '0;
        remaining <= '0;
      end else begin
        remaining <= remaining - 6'(LANES);
        waiting   <= remaining >= 6'(2 * LANES) ? '1 : LANES'((1 << remaining[1:0]) - 1);
      end
    end else begin
      waiting <= waiting & ~done;
    end
  end

  always_ff @(posedge clk) begin
    if (!busy && accept) begin
      payload <= taken.data[CELL_W-1:WORD_W];
      source  <= sender;
    end else if (busy && word_done) begin
      payload <= payload >> WORD_W;
    end
  end

  assign msg_malformed = busy ? 3'($countones(waiting & is_bad)) : 3'd0;

  // Output queues
  msg_t grant_in;
  msg_t credit_in;
  msg_t second_in;

  always_comb begin
    grant_in = '0;
    credit_in = '0;
    second_in = '0;
    grant_in.node = source;
    credit_in.node = source;
    second_in.node = source;
    for (int lane = 0; lane < LANES; lane++) begin
      if (pick_grant[lane]) begin
        grant_in.msg = lanes[lane];
      end
      if (pick_credit[lane]) begin
        credit_in.msg = lanes[lane];
      end
      if (pick_second[lane]) begin
        second_in.msg = lanes[lane];
      end
    end
  end

  bcf_fifo #(
      .data_t(msg_t),
      .DEPTH (FIFO_DEPTH)
  ) u_grant_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (busy && |pick_grant),
      .in_ready   (grant_fifo_ready),
      .in         (grant_in),
      .out_valid  (grant_valid),
      .out_ready  (grant_ready),
      .out        (grant),
      .count      (),
      .almost_full()
  );

  // The other messages enter two a cycle and leave one a cycle toward bcf_egr_credit, so the walk
  // stalls while fewer than two places are free rather than split a pair.
  localparam int unsigned SPOT_W = $clog2(FIFO_DEPTH);

  msg_t [FIFO_DEPTH-1:0] credit_queue;
  logic [    SPOT_W-1:0] queue_write;
  logic [    SPOT_W-1:0] queue_read;
  logic [      SPOT_W:0] queue_count;
  logic                  queue_pop;

  assign credit_push = busy && |pick_credit && queue_count <= (SPOT_W + 1)'(FIFO_DEPTH - 2);
  assign second_push = credit_push && |pick_second;
  assign queue_pop = credit_msg_valid && credit_msg_ready;
  assign credit_msg_valid = queue_count != 0;
  assign credit_msg = credit_queue[queue_read];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write <= '0;
      queue_read  <= '0;
      queue_count <= '0;
    end else begin
      queue_write <= queue_write + SPOT_W'(credit_push) + SPOT_W'(second_push);
      queue_read <= queue_read + SPOT_W'(queue_pop);
      queue_count <= queue_count + (SPOT_W + 1)'(credit_push) + (SPOT_W + 1)'(second_push)
          - (SPOT_W + 1)'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (credit_push) begin
      credit_queue[queue_write] <= credit_in;
    end
    if (second_push) begin
      credit_queue[queue_write+1'b1] <= second_in;
    end
  end

  bcf_msg_grant_t as_credit;
  bcf_msg_grant_t as_second;

  assign as_credit = credit_in.msg;
  assign as_second = second_in.msg;
  assign msg_grant = busy && grant_push;
  assign msg_vector = 2'(credit_push && as_credit.vector) + 2'(second_push && as_second.vector);
  assign msg_return = 2'(credit_push && !as_credit.vector && as_credit.kind == MSG_RETURN)
      + 2'(second_push && !as_second.vector && as_second.kind == MSG_RETURN);
  assign msg_status = 2'(credit_push && !as_credit.vector && as_credit.kind == MSG_STATUS)
      + 2'(second_push && !as_second.vector && as_second.kind == MSG_STATUS);

  // Assertions
`ifndef SYNTHESIS
  one_link_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rx_ctl_ready));
  take_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) |(rx_ctl_ready & ~rx_ctl_valid) == 1'b0);
  restart_moves_on :
  assert property (@(posedge clk) disable iff (!rst_n)
    restart_valid |-> peer_known[restart.node] && peer_inc[restart.node] == restart.incarnation);
  grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid && !grant_ready |=> grant_valid && $stable(
      grant
  ));
  queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= (SPOT_W + 1)'(FIFO_DEPTH));
  second_after_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    |pick_second |-> |pick_credit && pick_second > pick_credit);
  credit_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    credit_msg_valid && !credit_msg_ready |=> credit_msg_valid && $stable(
      credit_msg
  ));
`endif

endmodule
