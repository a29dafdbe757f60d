// Peer sequencer of bcf_voq_ctl. A restart of a peer holds that peer's grants, waits for the
// ones already taken to land, steps the peer's 16 rows with restart ops that clear them and send
// the vector, then lets every offer queued before the last op leave before it reports done.
// Grants of the other peers keep flowing. A node whose reach bit rises, or that becomes known
// while reachable, gets the same 16 row steps as plain vector ops, because statuses toward it
// were held back or dropped for want of its incarnation.
module bcf_voq_restart
  import bcf_pkg::*;
  import bcf_voq_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter int unsigned PIPE_DEPTH = 8,
    parameter int unsigned FIFO_DEPTH = 8,
    parameter type restart_t = bcf_restart_t,
    localparam int unsigned ELIG_COUNT_W = $clog2(FIFO_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic                 restart_valid,
    // Any new incarnation clears the same state
    /* verilator lint_off UNUSEDSIGNAL */
    input restart_t             restart,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [NODES-1:0] reach_vec,
    input logic     [NODES-1:0] peer_known,
    input logic                 peer_grants_drained,

    output logic                    step_request,
    output bcf_voq_op_e             step_kind,
    output logic        [ROW_W-1:0] step_row,
    input  logic                    step_taken,

    input logic [BANKS-1:0][ELIG_COUNT_W-1:0] bank_elig_count,
    input logic [BANKS-1:0]                   bank_elig_valid,
    input logic [BANKS-1:0]                   bank_elig_ready,
    input logic [      1:0]                   elig_out_count,
    input logic                               elig_valid,
    input logic                               elig_ready,

    output logic     [     NODES-1:0]                 grant_hold,
    output logic     [     NODES-1:0][RESTARTS_W-1:0] peer_restarts,
    output logic     [RESTARTS_W-1:0]                 step_restarts,
    output logic                                      restart_done_valid,
    output restart_t                                  restart_done
);

  localparam int unsigned ROWS = CFG.voqs / BANKS;
  localparam int unsigned PORT_ROWS = 1 << PORT_W;
  localparam int unsigned TABLE_NODES = ROWS / PORT_ROWS;

  typedef enum logic [2:0] {
    RESTART_IDLE  = 3'd0,
    RESTART_DRAIN = 3'd1,
    RESTART_STEP  = 3'd2,
    RESTART_LAND  = 3'd3,
    RESTART_BANKS = 3'd4,
    RESTART_OUT   = 3'd5
  } restart_state_e;

  function automatic logic [NODE_W-1:0] first_set(logic [NODES-1:0] set);
    logic [NODE_W-1:0] node = '0;
    for (int n = NODES - 1; n >= 0; n--) begin
      if (set[n]) begin
        node = NODE_W'(n);
      end
    end
    return node;
  endfunction

  restart_state_e              restart_state;
  logic           [ NODES-1:0] restart_pending;
  logic           [ NODES-1:0] vector_owed;
  logic           [ NODES-1:0] reach_q;
  logic           [ NODES-1:0] known_q;
  logic           [ NODES-1:0] in_table;
  logic                        restart_any;
  logic                        vector_any;
  logic           [NODE_W-1:0] restart_first;
  logic           [NODE_W-1:0] vector_first;
  logic           [NODE_W-1:0] step_node;
  logic           [PORT_W-1:0] step_port;
  logic                        step_restart;
  logic                        step_held;
  logic           [ NODES-1:0] peer_in_restart;

  always_comb begin
    for (int n = 0; n < NODES; n++) begin
      in_table[n] = n < TABLE_NODES;
    end
  end

  assign restart_any   = |restart_pending;
  assign vector_any    = |vector_owed;
  assign restart_first = first_set(restart_pending);
  assign vector_first  = first_set(vector_owed);
  assign step_held     = 32'(step_node) < TABLE_NODES;
  assign grant_hold    = restart_pending | peer_in_restart;

  assign step_request  = restart_state == RESTART_STEP;
  assign step_kind     = step_restart ? OP_RESTART : OP_VECTOR;
  assign step_row      = {step_node, step_port};
  assign step_restarts = peer_restarts[step_node];

  // Restarts taken per peer. A restart step stamps its row with the count it finds, and a message
  // leaves only while its row's stamp still matches, so anything read from a row before its
  // restart step is dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_restarts <= '0;
    end else if (restart_valid) begin
      peer_restarts[restart.node] <= peer_restarts[restart.node] + 1'b1;
    end
  end

  // After the last restart op, every elig that was queued before it must leave before the
  // picker may trust eligs toward that peer again
  logic [      3:0]                   land_count;
  logic [BANKS-1:0][ELIG_COUNT_W-1:0] stale_bank;
  logic [BANKS-1:0]                   stale_bank_busy;
  logic [      1:0]                   stale_out;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      stale_bank_busy[b] = stale_bank[b] != '0;
    end
  end

  // A restart sends the vector too, so it also settles a vector owed to that node
  logic [NODES-1:0] vector_clear;

  always_comb begin
    vector_clear = '0;
    if (restart_state == RESTART_IDLE && init_done) begin
      if (restart_any) begin
        vector_clear[restart_first] = 1'b1;
      end else if (vector_any) begin
        vector_clear[vector_first] = 1'b1;
      end
    end
  end

  // Reach and first-contact edges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reach_q <= '1;
      known_q <= '1;
    end else begin
      reach_q <= reach_vec;
      known_q <= peer_known;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_state      <= RESTART_IDLE;
      restart_pending    <= '0;
      vector_owed        <= '0;
      step_node          <= '0;
      step_port          <= '0;
      step_restart       <= 1'b0;
      land_count         <= '0;
      stale_bank         <= '0;
      stale_out          <= '0;
      restart_done_valid <= 1'b0;
      restart_done       <= '0;
      peer_in_restart    <= '0;
    end else begin
      restart_done_valid <= 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        if (stale_bank[b] != '0 && bank_elig_valid[b] && bank_elig_ready[b]) begin
          stale_bank[b] <= stale_bank[b] - 1'b1;
        end
      end
      if (stale_out != '0 && elig_valid && elig_ready) begin
        stale_out <= stale_out - 1'b1;
      end
      case (restart_state)
        RESTART_IDLE: begin
          if (restart_any && init_done) begin
            restart_state                  <= RESTART_DRAIN;
            step_node                      <= restart_first;
            step_port                      <= '0;
            step_restart                   <= 1'b1;
            restart_pending[restart_first] <= 1'b0;
            peer_in_restart[restart_first] <= 1'b1;
          end else if (vector_any && init_done) begin
            restart_state <= RESTART_STEP;
            step_node     <= vector_first;
            step_port     <= '0;
            step_restart  <= 1'b0;
          end
        end
        RESTART_DRAIN: begin
          if (peer_grants_drained) begin
            restart_state <= step_held ? RESTART_STEP : RESTART_LAND;
          end
          land_count <= 4'(PIPE_DEPTH);
        end
        RESTART_STEP: begin
          if (step_taken) begin
            step_port <= step_port + 1'b1;
            if (step_port == PORT_W'(PORT_ROWS - 1)) begin
              restart_state <= step_restart ? RESTART_LAND : RESTART_IDLE;
            end
          end
        end
        RESTART_LAND: begin
          land_count <= land_count - 1'b1;
          if (land_count == '0) begin
            restart_state <= RESTART_BANKS;
            for (int b = 0; b < BANKS; b++) begin
              stale_bank[b] <= bank_elig_count[b] - ELIG_COUNT_W'(bank_elig_valid[b]
                  && bank_elig_ready[b]);
            end
          end
        end
        RESTART_BANKS: begin
          if (stale_bank_busy == '0) begin
            restart_state <= RESTART_OUT;
            stale_out     <= elig_out_count - 2'(elig_valid && elig_ready);
          end
        end
        RESTART_OUT: begin
          if (stale_out == '0) begin
            restart_state            <= RESTART_IDLE;
            peer_in_restart          <= '0;
            restart_done_valid       <= 1'b1;
            restart_done.node        <= step_node;
            restart_done.incarnation <= '0;
          end
        end
        default: restart_state <= RESTART_IDLE;
      endcase
      if (restart_valid) begin
        restart_pending[restart.node] <= 1'b1;
      end
      vector_owed <= vector_owed & ~vector_clear
          | (reach_vec & ~reach_q | reach_vec & peer_known & ~known_q) & in_table;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Lint takes disable iff for a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  no_grant_during_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
    restart_state == RESTART_STEP && step_restart |-> peer_grants_drained);
  restarting_peer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    restart_state != RESTART_IDLE && step_restart |-> grant_hold[step_node]);
  one_peer_in_restart :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(peer_in_restart));
  vector_steps_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
    restart_state == RESTART_STEP && !step_restart |-> step_held);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
