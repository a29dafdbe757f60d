// Eligible-VOQ picker
//
// We keep an eligible bit and an in-flight bit per VOQ in flops and the allowance in a RAM. A pick
// runs in four stages: a round robin over the ready destination nodes (the multicast class queues
// are one more slot), a fetch of that slot's 128 eligible bits, a round robin within them, and the
// allowance read, in which the picked VOQ's bits and pointer are written. Bits that changed after
// the fetch are patched in before the second round robin, so a new pick can start every cycle.
// A peer restart drops the peer's eligible bits and cuts the picks already made toward it, and the
// peer is not picked again until those picks have ended.
module bcf_ing_pick
  import bcf_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter type elig_t = bcf_elig_t,
    parameter int unsigned PICK_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    input logic  elig_valid,
    input elig_t elig,

    // A build with fewer destinations than NODES never reads the upper bits
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  NODES-1:0] ready_vec,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [CLASSES-1:0] mcast_req,

    output logic               pick_valid,
    input  logic               pick_ready,
    output logic [QUEUE_W-1:0] pick_queue,
    output logic [CELLS_W-1:0] pick_allowance,

    output logic             release_valid,
    output logic [VOQ_W-1:0] release_voq,

    input logic              restart_valid,
    input logic [NODE_W-1:0] restart_node,
    input logic              restart_done_valid,
    input logic [NODE_W-1:0] restart_done_node,

    input  logic              pick_end_valid,
    input  logic [NODE_W-1:0] pick_end_node,
    output logic [ NODES-1:0] cut_vec
);

  localparam int unsigned VOQS = CFG.voqs;
  localparam int unsigned ROW_VOQS = 1 << LOCAL_VOQ_W;
  localparam int unsigned NODE_SLOTS = VOQS / ROW_VOQS;
  localparam int unsigned SLOTS = NODE_SLOTS + 1;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned MCAST_SLOT = NODE_SLOTS;
  localparam int unsigned ADDR_W = $clog2(VOQS);
  localparam int unsigned COUNT_W = $clog2(PICK_DEPTH + 1);
  localparam int unsigned STAGES = 4;
  localparam int unsigned NODE_INDEX_W = $clog2(NODE_SLOTS);
  localparam int unsigned OPEN_LIMIT = 32;
  localparam int unsigned OPEN_W = $clog2(OPEN_LIMIT + 1);

  if (VOQS % ROW_VOQS != 0 || NODE_SLOTS < 2 || NODE_SLOTS > NODES) begin : g_bad_voqs
    $error("bcf_ing_pick: CFG.voqs %0d is not 2 to 64 nodes of 128 VOQs", VOQS);
  end
  if (PICK_DEPTH <= STAGES) begin : g_bad_depth
    $error("bcf_ing_pick: PICK_DEPTH %0d cannot cover the pipeline", PICK_DEPTH);
  end

  typedef logic [ROW_VOQS-1:0] row_t;

  typedef struct packed {
    logic [QUEUE_W-1:0] id;
    logic [CELLS_W-1:0] allowance;
  } pick_t;

  function automatic logic [LOCAL_VOQ_W-1:0] row_index(row_t one_hot);
    logic [LOCAL_VOQ_W-1:0] index = '0;
    for (int bit_index = 0; bit_index < ROW_VOQS; bit_index++) begin
      index |= one_hot[bit_index] ? LOCAL_VOQ_W'(bit_index) : '0;
    end
    return index;
  endfunction

  function automatic logic [SLOT_W-1:0] slot_index(logic [SLOTS-1:0] one_hot);
    logic [SLOT_W-1:0] index = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      index |= one_hot[slot] ? SLOT_W'(slot) : '0;
    end
    return index;
  endfunction

  // Peer restarts
  // From a peer's restart notice until bcf_voq_ctl reports the restart done, an event toward the
  // peer may still carry an allowance of the cleared balance, so its allowance is taken as 0.
  logic [NODE_SLOTS-1:0] restart_hit;
  logic [NODE_SLOTS-1:0] restart_wait;
  logic [NODE_SLOTS-1:0] cut;

  always_comb begin
    for (int node = 0; node < NODE_SLOTS; node++) begin
      restart_hit[node] = restart_valid && restart_node == NODE_W'(node);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_wait <= '0;
    end else begin
      for (int node = 0; node < NODE_SLOTS; node++) begin
        if (restart_hit[node]) begin
          restart_wait[node] <= 1'b1;
        end else if (restart_done_valid && restart_done_node == NODE_W'(node)) begin
          restart_wait[node] <= 1'b0;
        end
      end
    end
  end

  // Eligibility events
  logic               event_valid;
  elig_t              event_q;
  logic  [SLOT_W-1:0] event_slot;
  row_t               event_row;
  logic               event_set;
  logic               event_offer;
  logic               event_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid <= 1'b0;
    end else begin
      event_valid <= elig_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (elig_valid) begin
      event_q <= elig;
    end
  end

  assign event_slot = SLOT_W'(event_q.voq[VOQ_W-1-:NODE_W]);
  assign event_row = row_t'(1) << event_q.voq[LOCAL_VOQ_W-1:0];
  assign event_set = event_q.allowance != '0;
  assign event_offer = event_set && !restart_wait[NODE_INDEX_W'(event_slot)]
      && !restart_hit[NODE_INDEX_W'(event_slot)];

  // Pick made last cycle, applied to the bits and pointers this cycle
  logic                                take_valid;
  logic [    SLOT_W-1:0]               take_slot;
  row_t                                take_grant;

  // Eligible and in-flight bits
  // An event and a pick of the same VOQ in one cycle resolve as if the event came first, and its
  // allowance is in the RAM before the pick reads it. A restart clears the row after both.
  logic [NODE_SLOTS-1:0][ROW_VOQS-1:0] eligible;
  logic [NODE_SLOTS-1:0][ROW_VOQS-1:0] busy;
  logic [NODE_SLOTS-1:0][ROW_VOQS-1:0] eligible_next;
  logic [NODE_SLOTS-1:0][ROW_VOQS-1:0] busy_next;

  always_comb begin
    for (int node = 0; node < NODE_SLOTS; node++) begin
      row_t hit;
      row_t applied;
      row_t taken;
      hit = event_valid && event_slot == SLOT_W'(node) ? event_row : '0;
      applied = hit & (event_q.settle ? '1 : ~busy[node]);
      taken = take_valid && take_slot == SLOT_W'(node) ? take_grant : '0;
      eligible_next[node] = (eligible[node] & ~applied | (event_offer ? applied : '0)) & ~taken;
      if (restart_hit[node]) begin
        eligible_next[node] = '0;
      end
      busy_next[node] = busy[node] & ~(event_q.settle ? hit : '0) | taken;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible <= '0;
      busy     <= '0;
    end else begin
      eligible <= eligible_next;
      busy     <= busy_next;
    end
  end

  assign event_busy = busy[NODE_INDEX_W'(event_slot)][event_q.voq[LOCAL_VOQ_W-1:0]];

  // Slot summaries, a cycle behind the bits
  logic [NODE_SLOTS-1:0] summary;
  logic                  mcast_summary;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      summary       <= '0;
      mcast_summary <= 1'b0;
    end else begin
      for (int node = 0; node < NODE_SLOTS; node++) begin
        summary[node] <= |eligible[node];
      end
      mcast_summary <= |mcast_req;
    end
  end

  // Pick queue space
  logic               queue_in_ready;
  logic [COUNT_W-1:0] queue_count;
  logic               slot_valid;
  logic               fetch_valid;
  logic               read_valid;
  logic               start_ok;

  assign start_ok = enable && 32'(queue_count) + 32'(slot_valid) + 32'(fetch_valid)
                  + 32'(take_valid) + 32'(read_valid) < PICK_DEPTH;

  // Stage 1: slot round robin
  logic [SLOTS-1:0] slot_req;
  logic [SLOTS-1:0] slot_grant;

  assign slot_req = start_ok ? {mcast_summary, summary & ready_vec[NODE_SLOTS-1:0] & ~cut} : '0;

  bcf_rr_arb #(
      .N(SLOTS)
  ) u_slot_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (slot_req),
      .advance(1'b1),
      .grant  (slot_grant)
  );

  logic [SLOT_W-1:0] slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= 1'b0;
    end else begin
      slot_valid <= |slot_req;
    end
  end

  always_ff @(posedge clk) begin
    slot_q <= slot_index(slot_grant);
  end

  // Stage 2: fetch the slot's bits and round-robin pointer
  // The fetch misses this cycle's event and the two picks whose bits are written a cycle after
  // they are made, so we note here which of them fall in the fetched slot.
  logic [ SLOTS-1:0][LOCAL_VOQ_W-1:0] pointer;
  logic [SLOT_W-1:0]                  fetch_slot;
  row_t                               fetch_row;
  row_t                               fetch_above;
  logic                               event_match;
  logic                               read_match;
  logic                               take_match;
  logic                               restart_match;
  logic                               take_now;
  row_t                               event_patch;
  logic                               event_patch_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid   <= 1'b0;
      event_match   <= 1'b0;
      read_match    <= 1'b0;
      take_match    <= 1'b0;
      restart_match <= 1'b0;
    end else begin
      fetch_valid <= slot_valid;
      event_match <= event_valid && (event_q.settle || !event_busy) && event_slot == slot_q;
      read_match <= take_valid && take_slot == slot_q;
      take_match <= take_now && fetch_slot == slot_q;
      restart_match <= restart_valid && 32'(restart_node) < NODE_SLOTS
          && SLOT_W'(restart_node) == slot_q;
    end
  end

  always_ff @(posedge clk) begin
    fetch_slot <= slot_q;
    fetch_row <= slot_q == SLOT_W'(MCAST_SLOT) ? row_t'(mcast_req)
                                               : eligible[NODE_INDEX_W'(slot_q)];
    fetch_above <= row_t'('1) << pointer[slot_q];
    event_patch <= event_row;
    event_patch_set <= event_offer;
  end

  // Stage 3: patch the fetched bits, then round robin within the slot
  // One decrement of the chosen vector gives both its lowest bit and the mask above it.
  row_t read_grant;
  row_t read_above;
  row_t take_above;
  row_t candidates;
  row_t above;
  row_t masked;
  row_t masked_less;
  row_t candidates_less;
  row_t take_next;
  row_t take_next_above;

  always_comb begin
    candidates = fetch_row;
    if (event_match) begin
      candidates = event_patch_set ? candidates | event_patch : candidates & ~event_patch;
    end
    if (read_match) begin
      candidates = candidates & ~read_grant;
    end
    if (take_match) begin
      candidates = candidates & ~take_grant;
    end
    if (restart_match) begin
      candidates = '0;
    end
    if (take_match) begin
      above = take_above;
    end else if (read_match) begin
      above = read_above;
    end else begin
      above = fetch_above;
    end
    masked = candidates & above;
    masked_less = masked - 1'b1;
    candidates_less = candidates - 1'b1;
    if (|masked) begin
      take_next = masked & ~masked_less;
      take_next_above = ~(masked ^ masked_less);
    end else begin
      take_next = candidates & ~candidates_less;
      take_next_above = ~(candidates ^ candidates_less);
    end
  end

  assign take_now = fetch_valid && |candidates;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_valid <= 1'b0;
    end else begin
      take_valid <= take_now;
    end
  end

  always_ff @(posedge clk) begin
    take_slot  <= fetch_slot;
    take_grant <= take_next;
    take_above <= take_next_above;
  end

  // Open picks per node, from the take until the packer reports the pick
  // A restart cuts every pick toward the peer that was taken up to the notice cycle. The stage 3
  // patch keeps the peer's bits out of later takes, and the slot mask keeps the peer out until the
  // count of its open picks, all of them cut, is back to 0. A take of the notice cycle is counted a
  // cycle late, so the cut also waits for it.
  logic [NODE_SLOTS-1:0][OPEN_W-1:0] open_picks;
  logic [NODE_SLOTS-1:0]             take_hit;

  always_comb begin
    for (int node = 0; node < NODE_SLOTS; node++) begin
      take_hit[node] = take_valid && take_slot == SLOT_W'(node);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_picks <= '0;
      cut        <= '0;
    end else begin
      for (int node = 0; node < NODE_SLOTS; node++) begin
        open_picks[node] <= open_picks[node] + OPEN_W'(take_hit[node])
            - OPEN_W'(pick_end_valid && pick_end_node == NODE_W'(node));
        cut[node] <= restart_hit[node] || cut[node] && (open_picks[node] != '0 || take_hit[node]);
      end
    end
  end

  assign cut_vec = NODES'(cut);

  // Stage 4: advance the pointer and read the allowance
  logic [LOCAL_VOQ_W-1:0] take_index;
  logic [    QUEUE_W-1:0] take_queue;
  logic [    QUEUE_W-1:0] read_queue;
  logic [    CELLS_W-1:0] allowance_rdata;

  assign take_index = row_index(take_grant);

  always_comb begin
    if (take_slot == SLOT_W'(MCAST_SLOT)) begin
      take_queue = QUEUE_W'(MCAST_QUEUE_BASE) + QUEUE_W'(take_index);
    end else begin
      take_queue = {1'b0, NODE_W'(take_slot), take_index};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer    <= '0;
      read_valid <= 1'b0;
    end else begin
      if (take_valid) begin
        pointer[take_slot] <= take_index + 1'b1;
      end
      read_valid <= take_valid;
    end
  end

  always_ff @(posedge clk) begin
    read_grant <= take_grant;
    read_above <= take_above;
    read_queue <= take_queue;
  end

  bcf_ram_1r1w #(
      .WIDTH(CELLS_W),
      .DEPTH(VOQS)
  ) u_allowance (
      .clk  (clk),
      .we   (event_valid),
      .waddr(event_q.voq[ADDR_W-1:0]),
      .wdata(event_q.allowance),
      .re   (take_valid && !take_queue[VOQ_W]),
      .raddr(take_queue[ADDR_W-1:0]),
      .rdata(allowance_rdata)
  );

  // Pick queue
  pick_t result;
  pick_t pick;

  assign result.id = read_queue;
  assign result.allowance = read_queue[VOQ_W] ? '0 : allowance_rdata;

  bcf_fifo #(
      .data_t(pick_t),
      .DEPTH (PICK_DEPTH)
  ) u_pick_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (read_valid),
      .in_ready   (queue_in_ready),
      .in         (result),
      .out_valid  (pick_valid),
      .out_ready  (pick_ready),
      .out        (pick),
      .count      (queue_count),
      .almost_full()
  );

  assign pick_queue     = pick.id;
  assign pick_allowance = pick.allowance;

  // Releases
  // A withdrawal that finds the VOQ idle is answered with a release. One that meets a pick
  // already made is answered by that pick's job report instead, even when the pick reads the
  // new allowance of 0, so every withdrawal gets exactly one answer.
  logic                   check_valid;
  logic [      VOQ_W-1:0] check_voq;
  logic [     SLOT_W-1:0] check_slot;
  logic [LOCAL_VOQ_W-1:0] check_index;
  logic                   check_picked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid   <= 1'b0;
      release_valid <= 1'b0;
    end else begin
      check_valid   <= event_valid && !event_q.settle && !event_set && !event_busy;
      release_valid <= check_valid && !check_picked;
    end
  end

  always_ff @(posedge clk) begin
    check_voq   <= event_q.voq;
    release_voq <= check_voq;
  end

  assign check_slot = SLOT_W'(check_voq[VOQ_W-1-:NODE_W]);
  assign check_index = check_voq[LOCAL_VOQ_W-1:0];
  assign check_picked = take_valid && take_slot == check_slot && take_grant[check_index]
      || read_valid && read_queue == QUEUE_W'(check_voq);

  // Assertions
`ifndef SYNTHESIS
  event_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) event_valid |-> 32'(event_q.voq) < VOQS);
  settle_only_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    event_valid && event_q.settle |-> event_busy);
  pick_is_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_now && fetch_slot != SLOT_W'(MCAST_SLOT)
    |-> (eligible[NODE_INDEX_W'(fetch_slot)] & take_next) != '0
     && (busy[NODE_INDEX_W'(fetch_slot)] & take_next) == '0);
  pick_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) take_now |-> $onehot(take_next));
  pick_queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> queue_in_ready);
  release_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid
    |-> !busy[NODE_INDEX_W'(release_voq[VOQ_W-1-:NODE_W])][release_voq[LOCAL_VOQ_W-1:0]]);
  no_pick_toward_cut_peer :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_now && fetch_slot != SLOT_W'(MCAST_SLOT) |-> !cut[NODE_INDEX_W'(fetch_slot)]);
  pick_end_was_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_end_valid
    |-> 32'(pick_end_node) < NODE_SLOTS && open_picks[NODE_INDEX_W'(pick_end_node)] != '0);
  open_picks_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_valid && take_slot != SLOT_W'(MCAST_SLOT)
    |-> 32'(open_picks[NODE_INDEX_W'(take_slot)]) < OPEN_LIMIT);
  picked_voq_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_valid && !read_queue[VOQ_W]
    |-> busy[NODE_INDEX_W'(read_queue[VOQ_W-1-:NODE_W])][read_queue[LOCAL_VOQ_W-1:0]]);
`endif

endmodule
