// Per-port credit accounting of bcf_egr_credit: store gate, reserve, grant buckets and the
// PORT_CREDIT counters with their snapshot.
// Bank results are summed per port in one stage and applied in the next, while picks, consumed
// cells and freed cells apply at once. Delayed bank results only ever lower what the gate counts,
// so the gate stays on the safe side. The headroom we hand the scheduler is one cycle old and the
// store-wide one three cycles old, and the scheduler takes its own recent picks off them.
module bcf_egr_credit_ledger
  import bcf_pkg::*;
  import bcf_egr_credit_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL
) (
    input logic     clk,
    input logic     rst_n,
    input bcf_csr_t csr,

    input logic              use_valid,
    input logic [PORT_W-1:0] use_port,
    input logic              free_valid,
    input logic [PORT_W-1:0] free_port,

    input logic                 pick_fire,
    input logic [   PORT_W-1:0] pick_port,
    input logic [   FLOW_W-1:0] pick_flow,
    input logic [PENDING_W-1:0] pick_held,
    input logic [  GRANT_W-1:0] pick_drawn,
    input logic                 pick_reserve,
    input logic [  GRANT_W-1:0] credit_cells,

    input logic               [BANKS-1:0] result_valid,
    input bcf_credit_result_t [BANKS-1:0] result,

    output logic [ PORTS-1:0][  HEAD_W-1:0] headroom,
    output logic [ PORTS-1:0][CLAIMS_W-1:0] claims,
    output logic [ PORTS-1:0][  NEED_W-1:0] reserve,
    output logic [ PORTS-1:0]               holder_valid,
    output logic [ PORTS-1:0][  FLOW_W-1:0] holder_flow,
    output logic [ PORTS-1:0]               bucket_ok,
    output logic [HEAD_W-1:0]               global_headroom,

    input  logic              snapshot,
    input  logic              read_snapshot,
    input  logic [PORT_W-1:0] read_port,
    input  logic [       2:0] read_index,
    output logic [      31:0] read_value
);

  localparam int unsigned ISSUED_W = 8;
  localparam int unsigned CONSUMED_W = MERGE_W + 3;
  localparam int unsigned RETURNS_W = RETURNED_W + 3;
  localparam int unsigned WRITES_W = WRITTEN_W + 3;
  localparam int unsigned HELD_W = PENDING_W;
  localparam int unsigned CLAIM_SUM_W = CLAIM_W + 3;
  localparam int unsigned REFUND_W = GRANT_W + 3;
  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUPS = PORTS / GROUP;
  localparam logic [NEED_W-1:0] RESERVE_FULL = NEED_W'(RESERVE_CELLS);
  localparam logic signed [BUCKET_W-1:0] BUCKET_TOP = BUCKET_W'(BUCKET_MAX);
  localparam logic signed [BUCKET_W-1:0] BUCKET_FLOOR = {1'b1, {(BUCKET_W - 1) {1'b0}}};

  typedef enum int unsigned {
    VALUE_ISSUED      = 0,
    VALUE_CONSUMED    = 1,
    VALUE_RETURNED    = 2,
    VALUE_WRITTEN     = 3,
    VALUE_OUTSTANDING = 4,
    VALUE_LATE        = 5,
    VALUE_USED        = 6,
    VALUE_RESERVE     = 7,
    VALUES            = 8
  } value_e;

  // Bank results summed per port
  logic [PORTS-1:0][   ISSUED_W-1:0] sum_issued;
  logic [PORTS-1:0][ CONSUMED_W-1:0] sum_consumed;
  logic [PORTS-1:0][ CONSUMED_W-1:0] sum_late;
  logic [PORTS-1:0][  RETURNS_W-1:0] sum_returned;
  logic [PORTS-1:0][   WRITES_W-1:0] sum_written;
  logic [PORTS-1:0][     HELD_W-1:0] sum_released;
  logic [PORTS-1:0][   ISSUED_W-1:0] sum_back;
  logic [PORTS-1:0][CLAIM_SUM_W-1:0] sum_claim;
  logic [PORTS-1:0][   REFUND_W-1:0] sum_refund;
  logic [PORTS-1:0]                  release_holder;

  logic [PORTS-1:0][   ISSUED_W-1:0] bank_issued;
  logic [PORTS-1:0][ CONSUMED_W-1:0] bank_consumed;
  logic [PORTS-1:0][ CONSUMED_W-1:0] bank_late;
  logic [PORTS-1:0][  RETURNS_W-1:0] bank_returned;
  logic [PORTS-1:0][   WRITES_W-1:0] bank_written;
  logic [PORTS-1:0][     HELD_W-1:0] bank_released;
  logic [PORTS-1:0][   ISSUED_W-1:0] bank_back;
  logic [PORTS-1:0][CLAIM_SUM_W-1:0] bank_claim;
  logic [PORTS-1:0][   REFUND_W-1:0] bank_refund;
  logic [PORTS-1:0]                  bank_release;

  always_comb begin
    bank_issued   = '0;
    bank_consumed = '0;
    bank_late     = '0;
    bank_returned = '0;
    bank_written  = '0;
    bank_released = '0;
    bank_back     = '0;
    bank_claim    = '0;
    bank_refund   = '0;
    bank_release  = '0;
    for (int p = 0; p < PORTS; p++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (result_valid[b] && result[b].flow[CLASS_W+:PORT_W] == PORT_W'(p)) begin
          bank_issued[p] = bank_issued[p] + ISSUED_W'(result[b].issued);
          bank_consumed[p] = bank_consumed[p] + CONSUMED_W'(result[b].consumed);
          bank_late[p] = bank_late[p] + CONSUMED_W'(result[b].late);
          bank_returned[p] = bank_returned[p] + RETURNS_W'(result[b].returned);
          bank_written[p] = bank_written[p] + WRITES_W'(result[b].written);
          bank_released[p] = bank_released[p] + HELD_W'(result[b].held)
              + (result[b].fresh ? HELD_W'(RESERVE_CELLS) : '0);
          bank_back[p] = bank_back[p] + ISSUED_W'(result[b].given_back);
          bank_claim[p] = bank_claim[p] + CLAIM_SUM_W'($signed(result[b].claim));
          if (result[b].grant) begin
            bank_refund[p] = bank_refund[p] + REFUND_W'(result[b].held - result[b].issued);
          end
          // The reserve goes with the packet, and the flow's next packet can open in the same
          // cell that closes this one
          if (holder_valid[p] && result[b].flow == holder_flow[p]
              && (!result[b].holding || result[b].closed)) begin
            bank_release[p] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_issued     <= '0;
      sum_consumed   <= '0;
      sum_late       <= '0;
      sum_returned   <= '0;
      sum_written    <= '0;
      sum_released   <= '0;
      sum_back       <= '0;
      sum_claim      <= '0;
      sum_refund     <= '0;
      release_holder <= '0;
    end else begin
      sum_issued     <= bank_issued;
      sum_consumed   <= bank_consumed;
      sum_late       <= bank_late;
      sum_returned   <= bank_returned;
      sum_written    <= bank_written;
      sum_released   <= bank_released;
      sum_back       <= bank_back;
      sum_claim      <= bank_claim;
      sum_refund     <= bank_refund;
      release_holder <= bank_release;
    end
  end

  // Port state
  logic [PORTS-1:0][          31:0] issued;
  logic [PORTS-1:0][          31:0] consumed;
  logic [PORTS-1:0][          31:0] returned;
  logic [PORTS-1:0][          31:0] written;
  logic [PORTS-1:0][          31:0] late;
  logic [PORTS-1:0][PORT_OUT_W-1:0] outstanding;
  logic [PORTS-1:0][    USED_W-1:0] used;
  logic [PORTS-1:0][ PENDING_W-1:0] pending;
  logic [PORTS-1:0][  BUCKET_W-1:0] bucket;

  logic [PORTS-1:0]                 picked;
  logic [PORTS-1:0][    NEED_W-1:0] reserve_next;
  logic [PORTS-1:0][  BUCKET_W-1:0] bucket_next;

  // Freed cells refill the reserve before the share gains any room
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      logic        [  NEED_W:0] refill;
      logic signed [BUCKET_W:0] level;
      picked[p] = pick_fire && pick_port == PORT_W'(p);

      refill = (NEED_W + 1)'(reserve[p]) - (picked[p] ? (NEED_W + 1)'(pick_drawn) : '0)
          + (NEED_W + 1)'(sum_back[p]);
      if (free_valid && free_port == PORT_W'(p) && refill < (NEED_W + 1)'(RESERVE_FULL)) begin
        refill = refill + 1'b1;
      end
      reserve_next[p] = refill > (NEED_W + 1)'(RESERVE_FULL) ? RESERVE_FULL : NEED_W'(refill);

      // Charge the pick's full size, and refund what its bank did not issue
      level = (BUCKET_W + 1)'($signed(bucket[p])) + (BUCKET_W + 1)'(csr.port_rate[p])
          + (BUCKET_W + 1)'(sum_refund[p]) * (BUCKET_W + 1)'(CELL_CHARGE);
      if (level > (BUCKET_W + 1)'(BUCKET_TOP)) begin
        level = (BUCKET_W + 1)'(BUCKET_TOP);
      end
      if (picked[p]) begin
        level = level - (BUCKET_W + 1)'(credit_cells) * (BUCKET_W + 1)'(CELL_CHARGE);
      end
      bucket_next[p] = level < (BUCKET_W + 1)'(BUCKET_FLOOR) ? BUCKET_FLOOR : BUCKET_W'(level);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued       <= '0;
      consumed     <= '0;
      returned     <= '0;
      written      <= '0;
      late         <= '0;
      outstanding  <= '0;
      used         <= '0;
      pending      <= '0;
      reserve      <= {PORTS{RESERVE_FULL}};
      claims       <= '0;
      holder_valid <= '0;
      holder_flow  <= '0;
      bucket       <= '0;
    end else begin
      reserve <= reserve_next;
      bucket  <= bucket_next;
      for (int p = 0; p < PORTS; p++) begin
        issued[p] <= issued[p] + 32'(sum_issued[p]);
        consumed[p] <= consumed[p] + 32'(sum_consumed[p]);
        returned[p] <= returned[p] + 32'(sum_returned[p]);
        written[p] <= written[p] + 32'(sum_written[p]);
        late[p] <= late[p] + 32'(sum_late[p]);
        outstanding[p] <= outstanding[p] + PORT_OUT_W'(sum_issued[p])
            - PORT_OUT_W'(sum_consumed[p]) - PORT_OUT_W'(sum_returned[p])
            - PORT_OUT_W'(sum_written[p]);
        used[p] <= used[p] + USED_W'(use_valid && use_port == PORT_W'(p))
            - USED_W'(free_valid && free_port == PORT_W'(p));
        pending[p] <= pending[p] + (picked[p] ? pick_held : '0) - sum_released[p];
        claims[p] <= claims[p] + CLAIMS_W'($signed(sum_claim[p]));
        if (picked[p] && (pick_drawn != '0 || pick_reserve) && !holder_valid[p]) begin
          holder_valid[p] <= 1'b1;
          holder_flow[p]  <= pick_flow;
        end else if (release_holder[p]) begin
          holder_valid[p] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      bucket_ok[p] = !bucket[p][BUCKET_W-1];
    end
  end

  // Gate sums
  logic [  PORTS-1:0][TOTAL_W-1:0] committed;
  logic [ GROUPS-1:0][TOTAL_W-1:0] partial;
  logic [TOTAL_W-1:0]              total;

  logic [  PORTS-1:0][TOTAL_W-1:0] committed_next;
  logic [ GROUPS-1:0][TOTAL_W-1:0] partial_next;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      committed_next[p] = TOTAL_W'(used[p]) + TOTAL_W'(outstanding[p]) + TOTAL_W'(pending[p])
          + TOTAL_W'(reserve[p]);
    end
    for (int g = 0; g < GROUPS; g++) begin
      partial_next[g] = '0;
      for (int i = 0; i < GROUP; i++) begin
        partial_next[g] = partial_next[g] + committed[g*GROUP+i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed       <= '0;
      headroom        <= '0;
      partial         <= '0;
      total           <= '0;
      global_headroom <= '0;
    end else begin
      committed <= committed_next;
      for (int p = 0; p < PORTS; p++) begin
        headroom[p] <= HEAD_W'(TOTAL_W'(csr.port_share[p]) - committed_next[p]);
      end
      partial <= partial_next;
      total <= partial[0] + partial[1] + partial[2] + partial[3];
      global_headroom <= HEAD_W'(TOTAL_W'(CFG.store_cells) - TOTAL_W'(csr.mcast_share) - total);
    end
  end

  // Snapshot and reads
  logic [PORTS-1:0][VALUES-1:0][31:0] live;
  logic [PORTS-1:0][VALUES-1:0][31:0] frozen;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      live[p][VALUE_ISSUED]      = issued[p];
      live[p][VALUE_CONSUMED]    = consumed[p];
      live[p][VALUE_RETURNED]    = returned[p];
      live[p][VALUE_WRITTEN]     = written[p];
      live[p][VALUE_OUTSTANDING] = 32'(outstanding[p]);
      live[p][VALUE_LATE]        = late[p];
      live[p][VALUE_USED]        = 32'(used[p]);
      live[p][VALUE_RESERVE]     = 32'(reserve[p]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen <= '0;
    end else if (snapshot) begin
      frozen <= live;
    end
  end

  assign read_value = read_snapshot ? frozen[read_port][read_index] : live[read_port][read_index];

  // Assertions
`ifndef SYNTHESIS
  for (genvar p = 0; p < PORTS; p++) begin : g_checks
    conservation :
    assert property (@(posedge clk) disable iff (!rst_n)
      issued[p] == consumed[p] + returned[p] + written[p] + 32'(outstanding[p]));
    pending_not_below_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, pending[p]} + (pick_fire && pick_port == PORT_W'(p) ? {1'b0, pick_held} : '0)
          >= {1'b0, sum_released[p]});
    used_not_below_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      free_valid && free_port == PORT_W'(p) |-> used[p] != '0 || use_valid && use_port == PORT_W'(p));
    claims_not_below_zero :
    assert property (@(posedge clk) disable iff (!rst_n) $signed(
        32'(claims[p])
    ) + 32'($signed(
        sum_claim[p]
    )) >= 0);
    outstanding_not_below_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      32'(outstanding[p]) + 32'(sum_issued[p]) >= 32'(sum_consumed[p]) + 32'(sum_returned[p])
          + 32'(sum_written[p]));
    reserve_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) reserve[p] <= RESERVE_FULL);
  end
`endif

endmodule
