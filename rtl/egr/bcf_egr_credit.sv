// Egress credit scheduler: grants store cells to source flows and accounts for them per port.
// Statuses, vectors, returns, consumed cells, packet events and peer restarts become events on
// the flow's row in one of eight bcf_egr_credit_bank pipelines, chosen by a hash of the flow
// number. bcf_egr_credit_sched picks one flow per cycle from a flop mirror of the rows and the
// picked flow's bank sizes the grant. bcf_egr_credit_ledger keeps the store gate and PORT_CREDIT.
module bcf_egr_credit
  import bcf_pkg::*;
  import bcf_egr_credit_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter int unsigned QUEUE_DEPTH = 32,
    parameter int unsigned WAKE_DEPTH = 1024,
    parameter int unsigned OUT_DEPTH = 16,
    parameter type msg_t = bcf_msg_t,
    parameter type consume_t = bcf_consume_t,
    parameter type cell_free_t = bcf_cell_free_t,
    parameter type pkt_event_t = bcf_pkt_event_t,
    parameter type restart_t = bcf_restart_t,
    parameter type tbl_req_t = bcf_tbl_req_t,
    parameter type tbl_rsp_t = bcf_tbl_rsp_t
) (
    input logic     clk,
    input logic     rst_n,
    input bcf_csr_t csr,

    input  logic     tbl_req_valid,
    input  tbl_req_t tbl_req,
    output logic     tbl_rsp_valid,
    output tbl_rsp_t tbl_rsp,

    output logic [IRQ_COUNT-1:0] irq_event,

    input  logic [MSG_LANES-1:0] credit_msg_valid,
    output logic [MSG_LANES-1:0] credit_msg_ready,
    input  msg_t [MSG_LANES-1:0] credit_msg,

    input logic     consume_valid,
    input consume_t consume,

    input logic       free_valid,
    // The slot is for bcf_egr_reord
    /* verilator lint_off UNUSEDSIGNAL */
    input cell_free_t free,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic       pkt_event_valid,
    input pkt_event_t pkt_event,

    input logic     restart_valid,
    // Any new incarnation clears the same state
    /* verilator lint_off UNUSEDSIGNAL */
    input restart_t restart,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic grant_msg_valid,
    input  logic grant_msg_ready,
    output msg_t grant_msg,

    output logic [CFG.flows-1:0] flow_waiting,
    output logic                 init_done
);

  localparam int unsigned ROWS = CFG.flows / BANKS;
  localparam int unsigned ADDR_W = $clog2(ROWS);
  localparam int unsigned SOURCES = CFG.flows / SOURCE_FLOWS;
  localparam int unsigned DRAIN_CYCLES = 2 * QUEUE_DEPTH + 8;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned INFLIGHT_W = 4;
  localparam int unsigned RESTART_COUNT_W = 2;

  typedef enum logic [1:0] {
    RESTART_IDLE  = 2'd0,
    RESTART_SWEEP = 2'd1,
    RESTART_DRAIN = 2'd2
  } restart_state_e;

  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    logic [GRANT_STAMP_W-1:0] stamp;
  } wake_t;

  typedef struct packed {
    msg_t msg;
    logic [RESTART_COUNT_W-1:0] restarts;
  } queued_grant_t;

  function automatic logic in_table(logic [FLOW_W-1:0] flow);
    return 32'(flow) < CFG.flows;
  endfunction

  // Time, copy epochs and settings in the units the banks use
  logic [        TIME_W-1:0] now;
  logic [              15:0] bound_count;
  logic [       EPOCH_W-1:0] epoch;
  logic [ GRANT_STAMP_W-1:0] timeout_units;
  logic [ACTIVE_STAMP_W-1:0] writeoff_units;
  logic [       GRANT_W-1:0] credit_cells;

  // Stamps are coarse, so one unit more makes sure the full time has passed
  logic [   GRANT_STAMP_W:0] timeout_sum;
  logic [  ACTIVE_STAMP_W:0] writeoff_sum;

  assign timeout_sum = (GRANT_STAMP_W + 1)'((20'(csr.reorder_timeout) + 20'd15) >> GRANT_SHIFT) + 1'b1;
  assign writeoff_sum = (ACTIVE_STAMP_W + 1)'((21'(csr.writeoff_limit) + 21'd4095) >> ACTIVE_SHIFT)
      + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now            <= '0;
      bound_count    <= '0;
      epoch          <= '0;
      timeout_units  <= '0;
      writeoff_units <= '0;
      credit_cells   <= GRANT_W'(8);
    end else begin
      now <= now + 1'b1;
      if (bound_count + 1'b1 >= csr.control_bound) begin
        bound_count <= '0;
        epoch       <= epoch + 1'b1;
      end else begin
        bound_count <= bound_count + 1'b1;
      end
      timeout_units  <= timeout_sum[GRANT_STAMP_W] ? '1 : timeout_sum[GRANT_STAMP_W-1:0];
      writeoff_units <= writeoff_sum[ACTIVE_STAMP_W] ? '1 : writeoff_sum[ACTIVE_STAMP_W-1:0];
      case (csr.credit)
        CREDIT_1K: credit_cells <= GRANT_W'(4);
        CREDIT_4K: credit_cells <= GRANT_W'(16);
        default:   credit_cells <= GRANT_W'(8);
      endcase
    end
  end

  // Bank status
  logic [BANKS-1:0] bank_ready;
  logic [BANKS-1:0] bank_room;
  logic [BANKS-1:0] bank_overflow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= &bank_ready;
    end
  end

  // Peer restarts: one control item per bank and cycle, for rows {node, port}. Messages of other
  // peers keep coming in meanwhile, and a message for a row not yet cleared brings that row's
  // step forward. Picks stay off until the last step has left the bank pipelines.
  restart_state_e                             restart_state;
  logic           [    NODES-1:0]             restart_pending;
  logic           [   NODE_W-1:0]             restart_node;
  logic           [    PORTS-1:0]             restart_swept;
  logic           [  DRAIN_W-1:0]             restart_wait;
  logic                                       restart_busy;
  logic           [   NODE_W-1:0]             restart_first;
  logic                                       restart_any;
  logic                                       restart_begin;
  logic           [   NODE_W-1:0]             restart_begin_node;
  logic                                       restart_notice;
  logic                                       sweep_step;
  logic                                       sweep_last;
  logic           [   PORT_W-1:0]             sweep_port;
  logic           [   PORT_W-1:0]             sweep_next;
  logic           [MSG_LANES-1:0]             lane_unswept;
  logic           [MSG_LANES-1:0]             lane_pending;
  logic           [MSG_LANES-1:0][PORT_W-1:0] lane_port;
  logic                                       lane_demand;
  logic                                       lane_hold;

  assign restart_notice = restart_valid && 32'(restart.node) < SOURCES;
  assign restart_busy   = restart_state != RESTART_IDLE || |restart_pending;

  always_comb begin
    restart_first = '0;
    restart_any   = 1'b0;
    for (int n = NODES - 1; n >= 0; n--) begin
      if (restart_pending[n]) begin
        restart_first = NODE_W'(n);
        restart_any   = 1'b1;
      end
    end
  end

  // A waiting restart goes first, and a notice with none waiting starts in the next cycle
  assign restart_begin = (restart_state != RESTART_SWEEP || sweep_last) && init_done
      && (restart_any || restart_notice);
  assign restart_begin_node = restart_any ? restart_first : restart.node;

  // Lanes that carry a message of the peer being cleared, or of one waiting for its turn
  always_comb begin
    for (int l = 0; l < MSG_LANES; l++) begin
      bcf_msg_status_t as_status;
      bcf_msg_vector_t as_vector;
      as_status = bcf_msg_status_t'(credit_msg[l].msg);
      as_vector = bcf_msg_vector_t'(credit_msg[l].msg);
      lane_port[l] = as_vector.vector ? as_vector.index[CLASS_W-1+:PORT_W] : as_status.port;
      lane_unswept[l] = credit_msg_valid[l] && restart_state == RESTART_SWEEP
          && credit_msg[l].node == restart_node && !restart_swept[lane_port[l]];
      lane_pending[l] = credit_msg_valid[l] && restart_pending[credit_msg[l].node];
    end
  end

  // Only one row can be cleared a cycle, so a second uncleared row waits for the next cycle
  assign lane_demand = |lane_unswept;
  assign lane_hold   = |lane_pending || &lane_unswept && lane_port[0] != lane_port[1];

  always_comb begin
    sweep_next = '0;
    for (int p = PORTS - 1; p >= 0; p--) begin
      if (!restart_swept[p]) begin
        sweep_next = PORT_W'(p);
      end
    end
  end

  assign sweep_step = restart_state == RESTART_SWEEP && &bank_room;
  assign sweep_port = !lane_demand ? sweep_next : lane_unswept[0] ? lane_port[0] : lane_port[1];
  assign sweep_last = sweep_step && (restart_swept | (PORTS'(1) << sweep_port)) == '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_state   <= RESTART_IDLE;
      restart_pending <= '0;
      restart_node    <= '0;
      restart_swept   <= '0;
      restart_wait    <= '0;
    end else begin
      case (restart_state)
        RESTART_SWEEP: begin
          if (sweep_step) begin
            restart_swept[sweep_port] <= 1'b1;
            if (sweep_last) begin
              restart_state <= RESTART_DRAIN;
              restart_wait  <= DRAIN_W'(DRAIN_CYCLES);
            end
          end
        end
        RESTART_DRAIN: begin
          restart_wait <= restart_wait - 1'b1;
          if (restart_wait == '0) begin
            restart_state <= RESTART_IDLE;
          end
        end
        default: restart_state <= RESTART_IDLE;
      endcase

      if (restart_begin) begin
        restart_state                       <= RESTART_SWEEP;
        restart_node                        <= restart_begin_node;
        restart_swept                       <= '0;
        restart_pending[restart_begin_node] <= 1'b0;
      end

      // A notice that cannot start now waits, and so does a second one for the peer just started
      if (restart_notice && (!restart_begin || restart_any)) begin
        restart_pending[restart.node] <= 1'b1;
      end
    end
  end

  // Timeout wakes for slow flows, oldest grant first
  logic wake_in_valid;
  // A wake that finds the queue full is dropped, and the bank scan reaches the flow later
  /* verilator lint_off UNUSEDSIGNAL */
  logic wake_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wake_t wake_in;
  logic wake_valid;
  logic wake_take;
  wake_t wake_head;
  logic wake_due;
  logic [BANK_W-1:0] wake_bank;

  bcf_fifo #(
      .data_t (wake_t),
      .DEPTH  (WAKE_DEPTH),
      .USE_RAM(1'b1)
  ) u_wake (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (wake_in_valid),
      .in_ready   (wake_in_ready),
      .in         (wake_in),
      .out_valid  (wake_valid),
      .out_ready  (wake_take),
      .out        (wake_head),
      .count      (),
      .almost_full()
  );

  assign wake_bank = bank_of(wake_head.flow);
  assign wake_due  = now[GRANT_SHIFT+:GRANT_STAMP_W] - wake_head.stamp >= timeout_units;
  assign wake_take = wake_valid && wake_due && !restart_busy && bank_room[wake_bank];

  // Intake of messages, two lanes of up to two flow entries each
  logic                                       msg_ready;
  logic             [ENTRIES-1:0]             entry_valid;
  logic             [ENTRIES-1:0][FLOW_W-1:0] entry_flow;
  bcf_credit_item_t [ENTRIES-1:0]             entry_item;

  assign msg_ready = init_done && !restart_valid && &bank_room && !lane_hold;
  assign credit_msg_ready = {MSG_LANES{msg_ready}};

  always_comb begin
    entry_valid = '0;
    entry_item  = '0;
    for (int l = 0; l < MSG_LANES; l++) begin
      bcf_msg_status_t as_status;
      bcf_msg_return_t as_return;
      bcf_msg_vector_t as_vector;
      int unsigned     even;
      int unsigned     odd;
      as_status = bcf_msg_status_t'(credit_msg[l].msg);
      as_return = bcf_msg_return_t'(credit_msg[l].msg);
      as_vector = bcf_msg_vector_t'(credit_msg[l].msg);
      even = 2 * l;
      odd = 2 * l + 1;
      entry_flow[even] = {credit_msg[l].node, as_status.port, as_status.tc};
      entry_flow[odd] = {credit_msg[l].node, as_vector.index, 1'b1};
      if (as_vector.vector) begin
        entry_flow[even] = {credit_msg[l].node, as_vector.index, 1'b0};
        entry_valid[even] = 1'b1;
        entry_valid[odd] = 1'b1;
        entry_item[even].vec_valid = 1'b1;
        entry_item[even].vec_status = as_vector.even.status;
        entry_item[even].report = 1'b1;
        entry_item[even].received = as_vector.even.received;
        entry_item[odd].vec_valid = 1'b1;
        entry_item[odd].vec_status = as_vector.odd.status;
        entry_item[odd].report = 1'b1;
        entry_item[odd].received = as_vector.odd.received;
      end else if (as_status.kind == MSG_STATUS) begin
        entry_valid[even] = 1'b1;
        entry_item[even].msg_valid = 1'b1;
        entry_item[even].msg_status = as_status.status;
        entry_item[even].msg_backlog = as_status.status == STATUS_OFF ? '0 : as_status.backlog;
        entry_item[even].report = 1'b1;
        entry_item[even].received = as_status.received;
      end else if (as_return.kind == MSG_RETURN) begin
        entry_valid[even] = 1'b1;
        entry_item[even].ret_valid = 1'b1;
        entry_item[even].ret_total = as_return.total;
        entry_item[even].ret_cells = RETURN_TOTAL_W'(as_return.cells);
      end
      for (int e = 0; e < 2; e++) begin
        entry_valid[2*l+e] = entry_valid[2*l+e] && credit_msg_valid[l] && msg_ready &&
            in_table(entry_flow[2*l+e]);
        entry_item[2*l+e].row = entry_flow[2*l+e][FLOW_W-1:BANK_W];
      end
    end
  end

  // Consumed cells and packet events
  logic             [FLOW_W-1:0] consume_flow;
  logic             [FLOW_W-1:0] packet_flow;
  logic                          consume_take;
  logic                          packet_take;
  bcf_credit_item_t              consume_item;
  bcf_credit_item_t              packet_item;

  assign consume_flow = {consume.flow.src, consume.flow.port, consume.flow.tc};
  assign packet_flow  = {pkt_event.flow.src, pkt_event.flow.port, pkt_event.flow.tc};
  assign consume_take = consume_valid && !consume.mcast && in_table(consume_flow);
  assign packet_take  = pkt_event_valid && in_table(packet_flow);

  always_comb begin
    consume_item          = '0;
    consume_item.row      = consume_flow[FLOW_W-1:BANK_W];
    consume_item.consumed = MERGE_W'(1);
    packet_item           = '0;
    packet_item.row       = packet_flow[FLOW_W-1:BANK_W];
    packet_item.packet    = 1'b1;
    packet_item.closed    = !pkt_event.open || pkt_event.discard;
    packet_item.opened    = pkt_event.open;
  end

  // Item slots toward the banks, one register stage
  logic             [SLOTS-1:0]             slot_valid_q;
  logic             [SLOTS-1:0][BANK_W-1:0] slot_bank_q;
  bcf_credit_item_t [SLOTS-1:0]             slot_item_q;
  logic             [BANKS-1:0]             control_valid_q;
  bcf_credit_item_t                         control_item_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q    <= '0;
      control_valid_q <= '0;
    end else begin
      slot_valid_q[SLOT_CONTROL] <= 1'b0;
      slot_valid_q[SLOT_MSG+:ENTRIES] <= entry_valid;
      slot_valid_q[SLOT_CONSUME] <= consume_take;
      slot_valid_q[SLOT_PACKET] <= packet_take;
      control_valid_q <= '0;
      if (sweep_step) begin
        control_valid_q <= '1;
      end else if (wake_take) begin
        control_valid_q[wake_bank] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    slot_bank_q[SLOT_CONTROL] <= '0;
    slot_item_q[SLOT_CONTROL] <= '0;
    for (int e = 0; e < ENTRIES; e++) begin
      slot_bank_q[SLOT_MSG+e] <= bank_of(entry_flow[e]);
      slot_item_q[SLOT_MSG+e] <= entry_item[e];
    end
    slot_bank_q[SLOT_CONSUME] <= bank_of(consume_flow);
    slot_item_q[SLOT_CONSUME] <= consume_item;
    slot_bank_q[SLOT_PACKET] <= bank_of(packet_flow);
    slot_item_q[SLOT_PACKET] <= packet_item;
    control_item_q <= '0;
    control_item_q.row <= sweep_step ? {restart_node, sweep_port} : wake_head.flow[FLOW_W-1:BANK_W];
    control_item_q.restart <= sweep_step;
  end

  // Scheduler picks toward the banks
  logic                                                       sched_enable;
  logic                                                       pick_fire;
  logic               [   PORT_W-1:0]                         pick_port;
  logic               [   FLOW_W-1:0]                         pick_flow;
  logic               [PENDING_W-1:0]                         pick_held;
  logic               [  GRANT_W-1:0]                         pick_drawn;
  logic                                                       pick_reserve;
  logic                                                       pick_valid;
  bcf_credit_pick_t                                           pick;

  // Bank outputs
  logic               [    BANKS-1:0]                         bank_mirror_valid;
  logic               [    BANKS-1:0][  ROW_W-1:0]            bank_mirror_row;
  bcf_credit_mirror_t [    BANKS-1:0]                         bank_mirror;
  logic               [    BANKS-1:0]                         bank_result_valid;
  bcf_credit_result_t [    BANKS-1:0]                         bank_result;
  logic               [    BANKS-1:0][STALE_W-1:0]            bank_stale;
  logic               [    BANKS-1:0][        1:0]            bank_busy_valid;
  logic               [    BANKS-1:0][        1:0][ROW_W-1:0] bank_busy_row;

  // Table peeks
  logic                                                       peek_pending;
  logic                                                       peek_issued;
  logic               [   BANK_W-1:0]                         peek_bank;
  logic               [   ADDR_W-1:0]                         peek_row;
  logic               [    BANKS-1:0]                         bank_peek_taken;
  logic               [    BANKS-1:0]                         bank_peek_done;
  bcf_flow_row_t                                              bank_peek_data    [BANKS];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic             [SLOTS-1:0] item_valid;
    bcf_credit_item_t [SLOTS-1:0] item;
    logic                         peek_valid;

    always_comb begin
      item = slot_item_q;
      item[SLOT_CONTROL] = control_item_q;
      item_valid[SLOT_CONTROL] = control_valid_q[b];
      for (int s = 1; s < SLOTS; s++) begin
        item_valid[s] = slot_valid_q[s] && slot_bank_q[s] == BANK_W'(b);
      end
    end

    assign peek_valid = peek_pending && !peek_issued && peek_bank == BANK_W'(b);

    bcf_egr_credit_bank #(
        .CFG        (CFG),
        .BANK       (b),
        .QUEUE_DEPTH(QUEUE_DEPTH)
    ) u_bank (
        .clk           (clk),
        .rst_n         (rst_n),
        .csr           (csr),
        .grant_time    (now[GRANT_SHIFT+:GRANT_STAMP_W]),
        .active_time   (now[ACTIVE_SHIFT+:ACTIVE_STAMP_W]),
        .epoch         (epoch),
        .timeout_units (timeout_units),
        .writeoff_units(writeoff_units),
        .credit_cells  (credit_cells),
        .item_valid    (item_valid),
        .item          (item),
        .room          (bank_room[b]),
        .overflow      (bank_overflow[b]),
        .stale         (bank_stale[b]),
        .pick_valid    (pick_valid && bank_of(pick.flow) == BANK_W'(b)),
        .pick          (pick),
        .peek_valid    (peek_valid),
        .peek_row      (peek_row),
        .peek_taken    (bank_peek_taken[b]),
        .peek_done     (bank_peek_done[b]),
        .peek_data     (bank_peek_data[b]),
        .busy_valid    (bank_busy_valid[b]),
        .busy_row      (bank_busy_row[b]),
        .mirror_valid  (bank_mirror_valid[b]),
        .mirror_row    (bank_mirror_row[b]),
        .mirror        (bank_mirror[b]),
        .result_valid  (bank_result_valid[b]),
        .result        (bank_result[b]),
        .ready         (bank_ready[b])
    );
  end

  // Port accounting
  logic [ PORTS-1:0][  HEAD_W-1:0] headroom;
  logic [ PORTS-1:0][CLAIMS_W-1:0] claims;
  logic [ PORTS-1:0][  NEED_W-1:0] reserve;
  logic [ PORTS-1:0]               holder_valid;
  logic [ PORTS-1:0][  FLOW_W-1:0] holder_flow;
  logic [ PORTS-1:0]               bucket_ok;
  logic [HEAD_W-1:0]               global_headroom;
  logic                            snapshot;
  logic                            read_snapshot;
  logic [PORT_W-1:0]               read_port;
  logic [       2:0]               read_index;
  logic [      31:0]               read_value;

  bcf_egr_credit_ledger #(
      .CFG(CFG)
  ) u_ledger (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr            (csr),
      .use_valid      (consume_valid && !consume.mcast && consume.stored),
      .use_port       (consume.flow.port),
      .free_valid     (free_valid && !free.mcast),
      .free_port      (free.port),
      .pick_fire      (pick_fire),
      .pick_port      (pick_port),
      .pick_flow      (pick_flow),
      .pick_held      (pick_held),
      .pick_drawn     (pick_drawn),
      .pick_reserve   (pick_reserve),
      .credit_cells   (credit_cells),
      .result_valid   (bank_result_valid),
      .result         (bank_result),
      .headroom       (headroom),
      .claims         (claims),
      .reserve        (reserve),
      .holder_valid   (holder_valid),
      .holder_flow    (holder_flow),
      .bucket_ok      (bucket_ok),
      .global_headroom(global_headroom),
      .snapshot       (snapshot),
      .read_snapshot  (read_snapshot),
      .read_port      (read_port),
      .read_index     (read_index),
      .read_value     (read_value)
  );

  // Grant messages
  logic                   grant_in_valid;
  logic                   grant_in_ready;
  msg_t                   grant_in;
  logic [OUT_COUNT_W-1:0] grant_count;
  logic [ INFLIGHT_W-1:0] inflight;
  logic                   grant_back;
  logic                   pass_valid;
  logic [LOCAL_VOQ_W-1:0] pass_group;

  always_comb begin
    bcf_msg_grant_t body;
    grant_in_valid = 1'b0;
    grant_back     = 1'b0;
    pass_valid     = 1'b0;
    pass_group     = '0;
    grant_in       = '0;
    body           = '0;
    body.kind      = MSG_GRANT;
    for (int b = 0; b < BANKS; b++) begin
      if (bank_result_valid[b] && bank_result[b].grant) begin
        grant_back = 1'b1;
        pass_valid = bank_result[b].pass;
        pass_group = bank_result[b].flow[LOCAL_VOQ_W-1:0];
        if (bank_result[b].issued != '0) begin
          grant_in_valid = 1'b1;
          grant_in.node  = bank_result[b].flow[FLOW_W-1-:NODE_W];
          body.port      = bank_result[b].flow[CLASS_W+:PORT_W];
          body.tc        = bank_result[b].flow[CLASS_W-1:0];
          body.cells_m1  = 4'(bank_result[b].issued - 1'b1);
        end
      end
    end
    grant_in.msg = body;
  end

  // Restarts taken per peer. A grant is queued with its peer's count and dropped at the head if
  // the peer has restarted since, because bcf_ctl drops only the grant it is offered in the notice
  // cycle. Its cells are part of the flow's restart write-off. A grant that comes back from the
  // banks while its peer's restart is under way was picked before the notice, so it is not queued.
  logic          [NODES-1:0][RESTART_COUNT_W-1:0] restart_count;
  logic                                           grant_restarting;
  logic                                           queue_in_valid;
  queued_grant_t                                  queue_in;
  logic                                           queue_out_valid;
  logic                                           queue_out_ready;
  queued_grant_t                                  queue_out;
  logic                                           head_stale;
  logic                                           head_offered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_count <= '0;
    end else if (restart_notice) begin
      restart_count[restart.node] <= restart_count[restart.node] + 1'b1;
    end
  end

  assign grant_restarting = restart_pending[grant_in.node]
      || restart_state == RESTART_SWEEP && restart_node == grant_in.node
      || restart_notice && restart.node == grant_in.node;
  assign queue_in_valid = grant_in_valid && !grant_restarting;
  assign queue_in.msg = grant_in;
  assign queue_in.restarts = restart_count[grant_in.node];

  bcf_fifo #(
      .data_t(queued_grant_t),
      .DEPTH (OUT_DEPTH)
  ) u_grants (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (queue_in_valid),
      .in_ready   (grant_in_ready),
      .in         (queue_in),
      .out_valid  (queue_out_valid),
      .out_ready  (queue_out_ready),
      .out        (queue_out),
      .count      (grant_count),
      .almost_full()
  );

  // A grant once offered stays offered until bcf_ctl takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_offered <= 1'b0;
    end else begin
      head_offered <= grant_msg_valid && !grant_msg_ready;
    end
  end

  assign head_stale = queue_out.restarts != restart_count[queue_out.msg.node];
  assign grant_msg_valid = queue_out_valid && (head_offered || !head_stale);
  assign grant_msg = queue_out.msg;
  assign queue_out_ready = grant_msg_ready || queue_out_valid && !head_offered && head_stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight     <= '0;
      sched_enable <= 1'b0;
    end else begin
      inflight <= inflight + INFLIGHT_W'(pick_fire) - INFLIGHT_W'(grant_back);
      // One pick a cycle can still be on its way when this is seen
      sched_enable <= init_done && !restart_busy && !restart_valid
          && 32'(grant_count) + 32'(inflight) + 32'(pick_fire) + 2 <= OUT_DEPTH;
    end
  end

  bcf_egr_credit_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr            (csr),
      .enable         (sched_enable && !restart_busy),
      .credit_cells   (credit_cells),
      .mirror_valid   (bank_mirror_valid),
      .mirror_row     (bank_mirror_row),
      .mirror         (bank_mirror),
      .busy_valid     (bank_busy_valid),
      .busy_row       (bank_busy_row),
      .pass_valid     (pass_valid),
      .pass_group     (pass_group),
      .headroom       (headroom),
      .claims         (claims),
      .reserve        (reserve),
      .holder_valid   (holder_valid),
      .holder_flow    (holder_flow),
      .bucket_ok      (bucket_ok),
      .global_headroom(global_headroom),
      .pick_fire      (pick_fire),
      .pick_port      (pick_port),
      .pick_flow      (pick_flow),
      .pick_held      (pick_held),
      .pick_drawn     (pick_drawn),
      .pick_reserve   (pick_reserve),
      .pick_valid     (pick_valid),
      .pick           (pick),
      .flow_waiting   (flow_waiting)
  );

  // Every slow grant comes back through the wake queue once it is older than the reorder timeout
  always_comb begin
    wake_in_valid = 1'b0;
    wake_in       = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (bank_result_valid[b] && bank_result[b].grant && bank_result[b].issued != '0
          && bank_result[b].slow) begin
        wake_in_valid = 1'b1;
        wake_in.flow  = bank_result[b].flow;
        wake_in.stamp = now[GRANT_SHIFT+:GRANT_STAMP_W];
      end
    end
  end

  // Counters, interrupt and table port
  bcf_egr_credit_table #(
      .CFG      (CFG),
      .tbl_req_t(tbl_req_t),
      .tbl_rsp_t(tbl_rsp_t)
  ) u_table (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .tbl_req_valid  (tbl_req_valid),
      .tbl_req        (tbl_req),
      .tbl_rsp_valid  (tbl_rsp_valid),
      .tbl_rsp        (tbl_rsp),
      .irq_event      (irq_event),
      .result_valid   (bank_result_valid),
      .result         (bank_result),
      .stale          (bank_stale),
      .snapshot       (snapshot),
      .read_snapshot  (read_snapshot),
      .read_port      (read_port),
      .read_index     (read_index),
      .read_value     (read_value),
      .peek_pending   (peek_pending),
      .peek_issued    (peek_issued),
      .peek_bank      (peek_bank),
      .peek_row       (peek_row),
      .bank_peek_taken(bank_peek_taken),
      .bank_peek_done (bank_peek_done),
      .bank_peek_data (bank_peek_data)
  );

  // Assertions
`ifndef SYNTHESIS
  for (genvar l = 0; l < MSG_LANES; l++) begin : g_lane_input
    // bcf_ctl_rx withdraws a held message of a peer's older incarnation at the peer's restart notice
    credit_msg_held :
    assume property (@(posedge clk) disable iff (!rst_n)
      credit_msg_valid[l] && !credit_msg_ready[l] |=> credit_msg_valid[l] && $stable(
        credit_msg[l]
    ) || restart_valid && restart.node == $past(
        credit_msg[l].node
    ));
    // bcf_ctl drops and counts a status of 3 as malformed, so none reaches the intake
    credit_status_defined :
    assume property (@(posedge clk) disable iff (!rst_n)
      credit_msg_valid[l] && credit_msg_ready[l] |-> msg_status_legal(credit_msg[l].msg));
  end
  grant_msg_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_msg_valid && !grant_msg_ready |=> grant_msg_valid && $stable(
      grant_msg
  ));
  grant_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) queue_in_valid |-> grant_in_ready);
  grant_of_current_incarnation :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_msg_valid && !head_offered |-> !head_stale);
  for (genvar l = 0; l < MSG_LANES; l++) begin : g_lane_restart
    // A message of a restarted peer is applied only behind its row's clearing
    message_after_clearing :
    assert property (@(posedge clk) disable iff (!rst_n)
      credit_msg_valid[l] && credit_msg_ready[l] |-> !restart_pending[credit_msg[l].node]
      && (!lane_unswept[l] || sweep_step && sweep_port == lane_port[l]));
  end
  logic [BANKS-1:0] grant_results;
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      grant_results[b] = bank_result_valid[b] && bank_result[b].grant;
    end
  end
  one_grant_back :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_results));
  inflight_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(inflight) <= OUT_DEPTH);
  no_event_lost :
  assert property (@(posedge clk) disable iff (!rst_n) bank_overflow == '0);
  no_message_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !msg_ready);
  // Only a grant that was written off as lost and then arrived makes a report run ahead. The
  // testbench sets resync_allowed in the case that provokes it.
  bit resync_allowed = 1'b0;
  logic [BANKS-1:0] resync_results;
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      resync_results[b] = bank_result_valid[b] && bank_result[b].resync;
    end
  end
  no_resync :
  assert property (@(posedge clk) disable iff (!rst_n) !resync_allowed |-> resync_results == '0);
  no_pick_during_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
    restart_state != RESTART_IDLE |-> !pick_fire);
`endif

endmodule
