// Credit scheduler of bcf_egr_credit: ports in turn, classes by strict priority and DRR, flows
// round-robin, with open packets served alone only while the store gate refuses the others.
// Grants made while served alone become a debt in the flow's row, which its turns in the round
// robin pay off, so the round robin acts as a deficit round robin with the credit size as quantum.
// We keep four mirror bits per flow in flops, written by the bank pipelines. A pick takes four
// cycles: per {port, class} summaries of the mirror, per port eligibility against the store gate,
// the port and class choice, and the flow choice from the live mirror with the gate checked again.
// The pick clears the flow's request bit at once, and the bank that applies it sets it again.
module bcf_egr_credit_sched
  import bcf_pkg::*;
  import bcf_egr_credit_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    localparam int unsigned FLOWS = CFG.flows,
    localparam int unsigned SOURCES = CFG.flows / SOURCE_FLOWS,
    localparam int unsigned SOURCE_W = SOURCES > 1 ? $clog2(SOURCES) : 1
) (
    input logic     clk,
    input logic     rst_n,
    input bcf_csr_t csr,

    input logic               enable,
    input logic [GRANT_W-1:0] credit_cells,

    input logic               [BANKS-1:0]            mirror_valid,
    input logic               [BANKS-1:0][ROW_W-1:0] mirror_row,
    input bcf_credit_mirror_t [BANKS-1:0]            mirror,

    input logic [BANKS-1:0][1:0]            busy_valid,
    input logic [BANKS-1:0][1:0][ROW_W-1:0] busy_row,

    input logic                   pass_valid,
    input logic [LOCAL_VOQ_W-1:0] pass_group,

    input logic [ PORTS-1:0][  HEAD_W-1:0] headroom,
    input logic [ PORTS-1:0][CLAIMS_W-1:0] claims,
    input logic [ PORTS-1:0][  NEED_W-1:0] reserve,
    input logic [ PORTS-1:0]               holder_valid,
    input logic [ PORTS-1:0][  FLOW_W-1:0] holder_flow,
    input logic [ PORTS-1:0]               bucket_ok,
    input logic [HEAD_W-1:0]               global_headroom,

    output logic                 pick_fire,
    output logic [   PORT_W-1:0] pick_port,
    output logic [   FLOW_W-1:0] pick_flow,
    output logic [PENDING_W-1:0] pick_held,
    output logic [  GRANT_W-1:0] pick_drawn,
    output logic                 pick_reserve,

    output logic             pick_valid,
    output bcf_credit_pick_t pick,

    output logic [FLOWS-1:0] flow_waiting
);

  localparam int unsigned GROUPS = PORTS * CLASSES;
  localparam int unsigned DEFICIT_W = 14;
  localparam int unsigned RECENT = 3;
  localparam logic signed [HEAD_W+1:0] ROOM_CELLS = (HEAD_W + 2)'(RESERVE_CELLS);

  // Gate arithmetic is signed, since headroom goes below zero
  function automatic logic signed [HEAD_W+1:0] wide(logic [CLAIMS_W-1:0] value);
    return $signed({{(HEAD_W + 2 - CLAIMS_W) {1'b0}}, value});
  endfunction

  // Mirror, one word per {port, class} with a bit per source, and the waiting flags in flow order
  logic [     GROUPS-1:0][    SOURCES-1:0] request;
  logic [     GROUPS-1:0][    SOURCES-1:0] open;
  logic [     GROUPS-1:0][    SOURCES-1:0] room;
  logic [    SOURCES-1:0][     GROUPS-1:0] waiting;
  logic [LOCAL_VOQ_W-1:0]                  clear_group;
  logic [   SOURCE_W-1:0]                  clear_source;

  logic [      BANKS-1:0][     FLOW_W-1:0] write_flow;
  logic [      BANKS-1:0][ (1<<ROW_W)-1:0] write_hit;

  // A flow's bit is written only by its own bank, from a decode of that bank's row
  always_comb begin
    write_hit = '0;
    for (int b = 0; b < BANKS; b++) begin
      write_flow[b] = flow_of(BANK_W'(b), mirror_row[b]);
      if (mirror_valid[b]) begin
        write_hit[b][mirror_row[b]] = 1'b1;
      end
    end
  end

  logic [ GROUPS-1:0][SOURCES-1:0] mirror_write;
  logic [ GROUPS-1:0][SOURCES-1:0] request_in;
  logic [ GROUPS-1:0][SOURCES-1:0] open_in;
  logic [ GROUPS-1:0][SOURCES-1:0] room_in;
  logic [SOURCES-1:0][ GROUPS-1:0] waiting_write;
  logic [SOURCES-1:0][ GROUPS-1:0] waiting_in;

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    for (genvar s = 0; s < SOURCES; s++) begin : g_source
      localparam logic [FLOW_W-1:0] FLOW = {NODE_W'(s), LOCAL_VOQ_W'(g)};
      localparam logic [BANK_W-1:0] BANK = bank_of(FLOW);

      assign mirror_write[g][s]  = write_hit[BANK][FLOW[FLOW_W-1:BANK_W]];
      assign request_in[g][s]    = mirror[BANK].request;
      assign open_in[g][s]       = mirror[BANK].open;
      assign room_in[g][s]       = mirror[BANK].room;
      assign waiting_write[s][g] = mirror_write[g][s];
      assign waiting_in[s][g]    = mirror[BANK].waiting;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request <= '0;
      open    <= '0;
      room    <= '0;
      waiting <= '1;
    end else begin
      request <= request & ~mirror_write | request_in & mirror_write;
      open    <= open & ~mirror_write | open_in & mirror_write;
      room    <= room & ~mirror_write | room_in & mirror_write;
      waiting <= waiting & ~waiting_write | waiting_in & waiting_write;
      // The pick's clear comes last, so it wins over a bank write of the same cycle
      if (pick_fire) begin
        request[clear_group][clear_source] <= 1'b0;
      end
    end
  end

  // Flow numbers are {source, port, class}, the order of the flags
  assign flow_waiting = waiting;

  // Stage A: summaries per {port, class}
  logic [GROUPS-1:0] any_open;
  logic [GROUPS-1:0] any_room;
  logic [GROUPS-1:0] any_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_open <= '0;
      any_room <= '0;
      any_new  <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        any_open[g] <= |(request[g] & open[g]);
        any_room[g] <= |(request[g] & ~open[g] & room[g]);
        any_new[g]  <= |(request[g] & ~open[g] & ~room[g]);
      end
    end
  end

  // Stage B: per port, the classes that a pick could serve now
  logic [PORTS-1:0][CLASSES-1:0] class_ok;
  logic [PORTS-1:0][CLASSES-1:0] class_open;
  logic [PORTS-1:0]              port_ok;

  logic [PORTS-1:0][CLASSES-1:0] class_ok_next;
  logic [PORTS-1:0][CLASSES-1:0] class_open_next;
  logic                          global_ok;

  // Waiting flow of each port and its claim, see stage D
  logic [PORTS-1:0]              waiting_valid;
  logic [PORTS-1:0][ FLOW_W-1:0] waiting_flow;
  logic [PORTS-1:0][ NEED_W-1:0] waiting_claim;

  always_comb begin
    global_ok = $signed(global_headroom) >= $signed(HEAD_W'(credit_cells) + HEAD_W'(RESERVE_CELLS));
    for (int p = 0; p < PORTS; p++) begin
      logic signed [HEAD_W+1:0] whole;
      logic signed [HEAD_W+1:0] head;
      logic signed [HEAD_W+1:0] free_room;
      logic                     basic;
      logic                     draw;
      logic                     fresh_ok;
      logic                     waiting_ok;
      whole = (HEAD_W + 2)'($signed(headroom[p]));
      head = whole - wide(CLAIMS_W'(waiting_claim[p]));
      free_room = head > 0 ? head : '0;
      basic = head >= wide(CLAIMS_W'(credit_cells));
      draw = whole >= 0 && free_room + wide(CLAIMS_W'(reserve[p])) >= wide(CLAIMS_W'(credit_cells));
      fresh_ok = head - wide(claims[p]) >= ROOM_CELLS;
      waiting_ok = waiting_valid[p] &&
          (whole >= wide(CLAIMS_W'(credit_cells)) && whole - wide(claims[p]) >= ROOM_CELLS ||
           !holder_valid[p] && whole >= 0 &&
           whole + wide(CLAIMS_W'(reserve[p])) >= wide(CLAIMS_W'(credit_cells)));
      for (int c = 0; c < CLASSES; c++) begin
        class_open_next[p][c] = any_open[p*CLASSES+c] && (basic || draw
            && (!holder_valid[p] || holder_flow[p][CLASS_W-1:0] == CLASS_W'(c)));
        class_ok_next[p][c] = class_open_next[p][c]
            || basic && (any_room[p*CLASSES+c] || any_new[p*CLASSES+c] && fresh_ok)
            || waiting_ok && waiting_flow[p][CLASS_W-1:0] == CLASS_W'(c);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_ok   <= '0;
      class_open <= '0;
      port_ok    <= '0;
    end else begin
      class_ok   <= class_ok_next;
      class_open <= class_open_next;
      for (int p = 0; p < PORTS; p++) begin
        port_ok[p] <= |class_ok_next[p] && bucket_ok[p] && global_ok;
      end
    end
  end

  // Stage C: port in turn, then class
  logic [  PORTS-1:0]                             port_grant;
  logic                                           c_take;
  logic [ PORT_W-1:0]                             c_port_next;
  logic [CLASS_W-1:0]                             c_class_next;
  logic                                           c_strict;
  logic                                           c_continue;
  logic [  PORTS-1:0]                             yield;
  logic                                           turn_busy;
  logic [CLASSES-1:0]                             c_eligible;

  logic [  PORTS-1:0][CLASS_W-1:0]                drr_class;
  logic [  PORTS-1:0][CLASSES-1:0][DEFICIT_W-1:0] deficit;

  assign c_take = enable && |port_ok;

  bcf_rr_arb #(
      .N(PORTS)
  ) u_ports (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (port_ok & {PORTS{enable}}),
      .advance(c_take),
      .grant  (port_grant)
  );

  always_comb begin
    c_port_next = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (port_grant[p]) begin
        c_port_next = PORT_W'(p);
      end
    end
  end

  // A flow drops out of the mirror while its pick is on the way to its bank. A class whose flows
  // are all in flight keeps its DRR turn, and loses what is left of it only when it has
  // neither requests nor picks in flight.
  localparam int unsigned FLIGHT = 6;
  localparam logic [DEFICIT_W-1:0] DEFICIT_CAP = DEFICIT_W'(2 * 255 * 16);

  logic [ FLIGHT-1:0]                  flight_valid;
  logic [ FLIGHT-1:0][LOCAL_VOQ_W-1:0] flight_group;
  logic [CLASSES-1:0]                  c_flying;
  logic                                c_idle;

  always_comb begin
    c_flying = '0;
    for (int i = 0; i < FLIGHT; i++) begin
      if (flight_valid[i] && flight_group[i][LOCAL_VOQ_W-1:CLASS_W] == c_port_next) begin
        c_flying[flight_group[i][CLASS_W-1:0]] = 1'b1;
      end
    end
  end

  always_comb begin
    logic [CLASSES-1:0] strict;
    logic [CLASSES-1:0] shared;
    logic [CLASS_W-1:0] current;
    logic               found;
    c_eligible = class_ok[c_port_next];
    strict = c_eligible & csr.class_strict;
    shared = (c_eligible | c_flying) & ~csr.class_strict;
    current = drr_class[c_port_next];
    c_class_next = current;
    c_strict = |strict;
    c_continue = shared[current] && !deficit[c_port_next][current][DEFICIT_W-1]
        && deficit[c_port_next][current] != '0 && !yield[c_port_next];
    c_idle = !c_eligible[current] && !c_flying[current];
    found = 1'b0;
    if (|strict) begin
      for (int c = 0; c < CLASSES; c++) begin
        if (strict[c]) begin
          c_class_next = CLASS_W'(c);
        end
      end
    end else if (c_continue) begin
      c_class_next = current;
    end else begin
      for (int step = 1; step <= CLASSES; step++) begin
        if (!found && shared[CLASS_W'(32'(current)+step)]) begin
          c_class_next = CLASS_W'(32'(current) + step);
          found        = 1'b1;
        end
      end
    end
  end

  function automatic logic [DEFICIT_W-1:0] quantum(logic [7:0] weight);
    return DEFICIT_W'(weight == '0 ? 8'd1 : weight) << 4;
  endfunction

  // A class takes its quantum when its turn starts and pays for the picks actually made
  logic                                           c_shared;

  logic                                           c_valid;
  logic [ PORT_W-1:0]                             c_port;
  logic [CLASS_W-1:0]                             c_class;
  logic                                           c_open;

  logic [  PORTS-1:0][CLASSES-1:0][DEFICIT_W-1:0] deficit_next;

  always_comb begin
    deficit_next = deficit;
    if (c_take && !c_strict && !c_continue) begin
      if (c_idle) begin
        deficit_next[c_port_next][drr_class[c_port_next]] = '0;
      end
      deficit_next[c_port_next][c_class_next] = deficit_next[c_port_next][c_class_next] +
          quantum(csr.class_weight[c_class_next]);
      if (!deficit_next[c_port_next][c_class_next][DEFICIT_W-1]
          && deficit_next[c_port_next][c_class_next] > DEFICIT_CAP) begin
        deficit_next[c_port_next][c_class_next] = DEFICIT_CAP;
      end
    end
    if (pick_fire && c_shared) begin
      deficit_next[c_port][c_class] = deficit_next[c_port][c_class] - DEFICIT_W'(credit_cells);
    end
    // A pass issued nothing, so its class gets the charge back
    if (pass_valid && !csr.class_strict[pass_group[CLASS_W-1:0]]) begin
      deficit_next[pass_group[LOCAL_VOQ_W-1:CLASS_W]][pass_group[CLASS_W-1:0]] =
          deficit_next[pass_group[LOCAL_VOQ_W-1:CLASS_W]][pass_group[CLASS_W-1:0]]
          + DEFICIT_W'(credit_cells);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drr_class <= '0;
      deficit   <= '0;
      yield     <= '0;
    end else begin
      deficit <= deficit_next;
      if (c_take && !c_strict && !c_continue) begin
        drr_class[c_port_next] <= c_class_next;
        yield[c_port_next]     <= 1'b0;
      end
      // A try whose flows are all busy in their banks ends the class's turn and keeps its deficit.
      // Otherwise a flow that takes a cell every cycle keeps its row busy and its class holds the
      // port's turn without being charged.
      if (turn_busy) begin
        yield[c_port] <= 1'b1;
      end
    end
  end


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid  <= 1'b0;
      c_port   <= '0;
      c_class  <= '0;
      c_open   <= 1'b0;
      c_shared <= 1'b0;
    end else begin
      c_valid  <= c_take;
      c_port   <= c_port_next;
      c_class  <= c_class_next;
      c_open   <= class_open[c_port_next][c_class_next];
      c_shared <= !c_strict;
    end
  end

  // Stage D: flow choice and store gate
  logic        [  RECENT-1:0]                              recent_valid;
  logic        [  PORT_W-1:0]                              recent_port;
  logic        [  RECENT-1:0][PENDING_W-1:0]               recent_net;
  logic signed [  HEAD_W+1:0]                              head_now;
  logic signed [  HEAD_W+1:0]                              global_now;
  logic                                                    basic_now;
  logic                                                    draw_now;
  logic                                                    fresh_now;
  logic                                                    waiting_room;
  logic                                                    waiting_draw;
  logic                                                    waiting_now;
  logic        [ SOURCES-1:0]                              candidates;
  logic        [ SOURCES-1:0]                              eligible;
  logic        [ SOURCES-1:0]                              upper;
  logic        [   PORTS-1:0][  CLASSES-1:0][SOURCE_W-1:0] pointer;
  logic                                                    d_found;
  logic        [SOURCE_W-1:0]                              d_source;
  logic        [  FLOW_W-1:0]                              d_flow;
  logic                                                    d_fresh;
  logic                                                    d_round;
  logic                                                    d_alone;
  logic        [ GRANT_W-1:0]                              d_drawn;
  logic                                                    d_reserve;

  // The gate of every port is worked out from registers alongside the port choice, and the
  // chosen port's flags are selected after it
  logic signed [PORTS-1:0][HEAD_W+1:0] port_head;
  logic        [PORTS-1:0][GRANT_W-1:0] port_open_draw;
  logic        [PORTS-1:0][GRANT_W-1:0] port_waiting_draw;
  logic        [PORTS-1:0]              port_basic;
  logic        [PORTS-1:0]              port_draw;
  logic        [PORTS-1:0]              port_fresh;
  logic        [PORTS-1:0]              port_waiting_room;
  logic        [PORTS-1:0]              port_waiting_draw_ok;
  logic                                 global_fire_ok;
  logic        [ GRANT_W-1:0]           open_draw;
  logic        [ GRANT_W-1:0]           waiting_draw_cells;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      logic signed [HEAD_W+1:0] head;
      logic signed [HEAD_W+1:0] other;
      logic signed [HEAD_W+1:0] room_left;
      head = (HEAD_W + 2)'($signed(headroom[p]));
      if (recent_valid[0] && recent_port == PORT_W'(p)) begin
        head = head - wide(CLAIMS_W'(recent_net[0]));
      end
      // Every grant but the waiting flow's own leaves the waiting flow's claim untouched
      other = head - wide(CLAIMS_W'(waiting_claim[p]));
      room_left = other > 0 ? other : '0;
      port_head[p] = head;
      port_basic[p] = other >= wide(CLAIMS_W'(credit_cells));
      port_draw[p] = head >= 0
          && room_left + wide(CLAIMS_W'(reserve[p])) >= wide(CLAIMS_W'(credit_cells));
      port_fresh[p] = other - wide(claims[p]) >= ROOM_CELLS;
      port_waiting_room[p] = head >= wide(CLAIMS_W'(credit_cells)) &&
          head - wide(claims[p]) >= ROOM_CELLS;
      port_waiting_draw_ok[p] = !holder_valid[p] && head >= 0 &&
          head + wide(CLAIMS_W'(reserve[p])) >= wide(CLAIMS_W'(credit_cells));
      port_open_draw[p] = GRANT_W'(wide(CLAIMS_W'(credit_cells)) - room_left);
      port_waiting_draw[p] = head < wide(CLAIMS_W'(credit_cells)) ?
          GRANT_W'(wide(CLAIMS_W'(credit_cells)) - head) : '0;
    end
  end

  always_comb begin
    global_now = (HEAD_W + 2)'($signed(global_headroom));
    for (int r = 0; r < RECENT; r++) begin
      if (recent_valid[r]) begin
        global_now = global_now - wide(CLAIMS_W'(recent_net[r]));
      end
    end
    global_fire_ok = global_now >= wide(CLAIMS_W'(credit_cells)) + ROOM_CELLS;
  end

  assign head_now           = port_head[c_port];
  assign basic_now          = port_basic[c_port];
  assign draw_now           = port_draw[c_port];
  assign fresh_now          = port_fresh[c_port];
  assign waiting_room       = port_waiting_room[c_port];
  assign waiting_draw       = port_waiting_draw_ok[c_port];
  assign waiting_now        = waiting_room || waiting_draw;
  assign open_draw          = port_open_draw[c_port];
  assign waiting_draw_cells = port_waiting_draw[c_port];

  logic [LOCAL_VOQ_W-1:0] c_group;
  logic [SOURCES-1:0] conflict;
  logic [SOURCES-1:0] holder_mask;

  assign c_group = {c_port, c_class};

  always_comb begin
    logic [FLOW_W-1:0] flow;
    logic [BANK_W-1:0] bank;
    for (int s = 0; s < SOURCES; s++) begin
      flow = {NODE_W'(s), c_group};
      bank = bank_of(flow);
      conflict[s] = busy_valid[bank][0] && busy_row[bank][0] == flow[FLOW_W-1:BANK_W]
          || busy_valid[bank][1] && busy_row[bank][1] == flow[FLOW_W-1:BANK_W];
    end
  end

  // Without room for a credit, only the reserve holder, or any open flow while there is none
  always_comb begin
    holder_mask = '1;
    if (holder_valid[c_port]) begin
      holder_mask = '0;
      if (holder_flow[c_port][LOCAL_VOQ_W-1:0] == c_group) begin
        holder_mask[SOURCE_W'(holder_flow[c_port][FLOW_W-1:LOCAL_VOQ_W])] = 1'b1;
      end
    end
  end

  // While the gate takes flows without an open packet, every requesting flow is in one round robin.
  // Open packets are served alone only when it refuses them, so that a flow whose cells end on packet
  // boundaries is not starved.
  // The port's waiting flow goes first once the room it claims is there.
  logic [SOURCES-1:0] waiting_mask;
  logic               waiting_pick;
  logic               open_only;

  always_comb begin
    waiting_mask = '0;
    if (waiting_valid[c_port] && waiting_flow[c_port][LOCAL_VOQ_W-1:0] == c_group) begin
      waiting_mask[SOURCE_W'(waiting_flow[c_port][FLOW_W-1:LOCAL_VOQ_W])] = 1'b1;
    end
    waiting_pick = waiting_now && |(waiting_mask & request[c_group] & ~conflict);
    open_only = 1'b0;
    if (waiting_pick) begin
      candidates = waiting_mask;
    end else if (basic_now && fresh_now) begin
      candidates = request[c_group] & ~waiting_mask;
    end else if (c_open) begin
      open_only  = 1'b1;
      candidates = request[c_group] & open[c_group]
          & (basic_now ? '1 : draw_now ? holder_mask : '0);
    end else begin
      candidates = basic_now ? request[c_group] & ~open[c_group] & room[c_group] : '0;
    end
    eligible   = candidates;
    candidates = candidates & ~conflict;
  end

  // A flow whose row is busy at its turn makes the pick wait up to three tries rather than lose the
  // turn, since a lost turn is never paid back. The try after that takes the next flow.
  localparam int unsigned DEFER_TRIES = 3;

  logic [PORTS-1:0][1:0] deferred;
  logic                  defer;

  always_comb begin
    logic [SOURCE_W-1:0] at;
    logic [SOURCE_W-1:0] first;
    at    = pointer[c_port][c_class];
    first = '0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (eligible[s]) begin
        first = SOURCE_W'(s);
      end
    end
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (eligible[s] && SOURCE_W'(s) >= at) begin
        first = SOURCE_W'(s);
      end
    end
    defer = |eligible && conflict[first] && 32'(deferred[c_port]) < DEFER_TRIES;
  end

  // Round-robin from the group pointer
  always_comb begin
    logic [SOURCE_W-1:0] at;
    upper    = '0;
    d_found  = 1'b0;
    d_source = '0;
    at       = pointer[c_port][c_class];
    for (int s = 0; s < SOURCES; s++) begin
      upper[s] = candidates[s] && SOURCE_W'(s) >= at;
    end
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (candidates[s]) begin
        d_found  = 1'b1;
        d_source = SOURCE_W'(s);
      end
    end
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (upper[s]) begin
        d_source = SOURCE_W'(s);
      end
    end
  end

  assign turn_busy = enable && c_valid && c_shared && !d_found && |eligible;

  always_comb begin
    d_flow  = {NODE_W'(d_source), c_group};
    d_fresh = !open[c_group][d_source] && !room[c_group][d_source];
    d_alone = open_only;
    d_round = !waiting_pick && !open_only;
    d_drawn = '0;
    d_reserve = 1'b0;
    if (open_only && !basic_now) begin
      d_drawn = open_draw;
    end
    // Without room for a maximum-size packet, the waiting flow takes the free reserve for the
    // packet it will open, which keeps its place against open packets that chain one into the next
    if (waiting_pick && !waiting_room) begin
      d_reserve = 1'b1;
      d_drawn = waiting_draw_cells;
    end
  end

  // Waiting flow. When the gate refuses flows without an open packet, the first of them in turn
  // becomes its port's waiting flow, if the port has none, and its claim lets room build up for it.
  // It stops waiting once it is granted, opens a packet, or stops asking.
  logic [ SOURCES-1:0] refused;
  logic                refused_found;
  logic [SOURCE_W-1:0] refused_source;
  logic                waiting_set;
  logic [  FLOW_W-1:0] refused_flow;
  logic                refused_written;

  always_comb begin
    logic [SOURCE_W-1:0] at;
    refused        = request[c_group] & ~open[c_group] & ~room[c_group] & ~conflict;
    refused_found  = 1'b0;
    refused_source = '0;
    at             = pointer[c_port][c_class];
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (refused[s]) begin
        refused_found  = 1'b1;
        refused_source = SOURCE_W'(s);
      end
    end
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (refused[s] && SOURCE_W'(s) >= at) begin
        refused_source = SOURCE_W'(s);
      end
    end
    // A flow whose row reports back in this cycle is left for the next try, since its new state
    // is not in the mirror yet
    refused_flow = {NODE_W'(refused_source), c_group};
    refused_written = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if (mirror_valid[b] && write_flow[b] == refused_flow) begin
        refused_written = 1'b1;
      end
    end
    waiting_set = enable && c_valid && !waiting_valid[c_port] && !(basic_now && fresh_now)
        && refused_found && !refused_written;
  end

  // The claim is a maximum-size packet less the waiting flow's outstanding cells. It starts at a
  // whole packet and follows the flow's row from its next write.
  function automatic logic [NEED_W-1:0] claim_less(logic [OUT_W-1:0] outstanding);
    return outstanding >= OUT_W'(RESERVE_CELLS) ? '0 :
        NEED_W'(RESERVE_CELLS) - NEED_W'(outstanding);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_valid <= '0;
      waiting_flow  <= '0;
      waiting_claim <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        for (int b = 0; b < BANKS; b++) begin
          if (waiting_valid[p] && mirror_valid[b] && write_flow[b] == waiting_flow[p]) begin
            if (!mirror[b].request || mirror[b].open || mirror[b].room) begin
              waiting_valid[p] <= 1'b0;
              waiting_claim[p] <= '0;
            end else begin
              waiting_claim[p] <= claim_less(mirror[b].outstanding);
            end
          end
        end
      end
      if (pick_fire && waiting_pick) begin
        waiting_valid[c_port] <= 1'b0;
        waiting_claim[c_port] <= '0;
      end
      if (waiting_set) begin
        waiting_valid[c_port] <= 1'b1;
        waiting_flow[c_port]  <= refused_flow;
        waiting_claim[c_port] <= NEED_W'(RESERVE_CELLS);
      end
    end
  end

  assign pick_fire = enable && c_valid && d_found && !defer && global_fire_ok;
  assign pick_port = c_port;
  assign pick_flow = d_flow;
  assign pick_held = PENDING_W'(credit_cells) + (d_fresh ? PENDING_W'(RESERVE_CELLS) : '0);
  assign pick_drawn = d_drawn;
  assign pick_reserve = d_reserve;

  assign clear_group = c_group;
  assign clear_source = d_source;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer      <= '0;
      recent_valid <= '0;
      recent_port  <= '0;
      recent_net   <= '0;
      flight_valid <= '0;
      flight_group <= '0;
      pick_valid   <= 1'b0;
      deferred     <= '0;
    end else begin
      if (enable && c_valid) begin
        deferred[c_port] <= defer ? deferred[c_port] + 1'b1 : '0;
      end
      pick_valid   <= pick_fire;
      recent_valid <= {recent_valid[RECENT-2:0], pick_fire};
      recent_port  <= c_port;
      flight_valid <= {flight_valid[FLIGHT-2:0], pick_fire};
      flight_group <= {flight_group[FLIGHT-2:0], c_group};
      recent_net   <= {recent_net[RECENT-2:0], pick_held - PENDING_W'(d_drawn)};
      if (pick_fire) begin
        pointer[c_port][c_class] <= d_source + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    pick.flow  <= d_flow;
    pick.cells <= credit_cells;
    pick.drawn <= d_drawn;
    pick.fresh <= d_fresh;
    pick.round <= d_round;
    pick.alone <= d_alone;
  end

  // Assertions
`ifndef SYNTHESIS
  pick_requested :
  assert property (@(posedge clk) disable iff (!rst_n) pick_fire |-> request[c_group][d_source]);
  pick_draws_within_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_fire |-> 32'(d_drawn) <= 32'(reserve[c_port]) && d_drawn <= credit_cells);
  draw_only_for_open_or_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_fire && d_drawn != '0 |-> c_open || d_reserve);
  reserve_taken_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_fire && d_reserve |-> !holder_valid[c_port] && waiting_pick);
  draw_only_by_holder :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_fire && d_drawn != '0 && holder_valid[c_port] |-> holder_flow[c_port] == d_flow);
  waiting_claim_only_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    !waiting_valid[c_port] |-> waiting_claim[c_port] == '0);
  waiting_pick_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) pick_fire && waiting_pick |-> waiting_now);
  pick_within_share :
  assert property (@(posedge clk) disable iff (!rst_n) pick_fire |-> head_now + wide(
      CLAIMS_W'(d_drawn)
  ) >= wide(
      CLAIMS_W'(credit_cells)
  ));

  // Round robin within a group, kept apart from the pointers: picks of a flow's group that passed
  // it over while it was a candidate
  logic [GROUPS-1:0][SOURCES-1:0][SOURCE_W:0] check_passed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < GROUPS; g++) begin
        check_passed[g] <= '0;
      end
    end else if (pick_fire) begin
      for (int s = 0; s < SOURCES; s++) begin
        if (!candidates[s] || SOURCE_W'(s) == d_source) begin
          check_passed[c_group][s] <= '0;
        end else begin
          check_passed[c_group][s] <= check_passed[c_group][s] + 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < SOURCES; s++) begin : g_check_turn
    candidate_picked_in_turn :
    assert property (@(posedge clk) disable iff (!rst_n)
      pick_fire && candidates[s] && SOURCE_W'(s) != d_source |->
        32'(check_passed[c_group][s]) < SOURCES - 1);
  end
`endif

endmodule
