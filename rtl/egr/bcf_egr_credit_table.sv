// Event counters, the credit-lost interrupt and the table port of bcf_egr_credit: EGR from 0x0200,
// PORT_CREDIT from the ledger and FLOW_STATE read through a peek of the flow's bank
module bcf_egr_credit_table
  import bcf_pkg::*;
  import bcf_egr_credit_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter type tbl_req_t = bcf_tbl_req_t,
    parameter type tbl_rsp_t = bcf_tbl_rsp_t,
    localparam int unsigned ROWS = CFG.flows / BANKS,
    localparam int unsigned ADDR_W = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input  logic     tbl_req_valid,
    input  tbl_req_t tbl_req,
    output logic     tbl_rsp_valid,
    output tbl_rsp_t tbl_rsp,

    output logic [IRQ_COUNT-1:0] irq_event,

    input logic               [BANKS-1:0]              result_valid,
    input bcf_credit_result_t [BANKS-1:0]              result,
    input logic               [BANKS-1:0][STALE_W-1:0] stale,

    output logic              snapshot,
    output logic              read_snapshot,
    output logic [PORT_W-1:0] read_port,
    output logic [       2:0] read_index,
    input  logic [      31:0] read_value,

    output logic                       peek_pending,
    output logic                       peek_issued,
    output logic          [BANK_W-1:0] peek_bank,
    output logic          [ADDR_W-1:0] peek_row,
    input  logic          [ BANKS-1:0] bank_peek_taken,
    input  logic          [ BANKS-1:0] bank_peek_done,
    input  bcf_flow_row_t              bank_peek_data [BANKS]
);

  localparam int unsigned EXCESS_SUM_W = RETURNED_W + 3;

  typedef enum int unsigned {
    COUNT_GRANTS    = 0,
    COUNT_LOST      = 1,
    COUNT_BACKSTOP  = 2,
    COUNT_EXTRA     = 3,
    COUNT_EXCESS    = 4,
    COUNT_RESTARTED = 5,
    COUNT_RESYNC    = 6,
    COUNT_STALE     = 7,
    COUNTERS        = 8
  } counter_e;

  function automatic logic in_table(logic [FLOW_W-1:0] flow);
    return 32'(flow) < CFG.flows;
  endfunction

  // Counters. A cycle's events are summed at their own width and added one cycle later.
  logic [COUNTERS-1:0][            31:0] counter;
  logic [COUNTERS-1:0][EXCESS_SUM_W-1:0] counter_add;
  logic [COUNTERS-1:0][EXCESS_SUM_W-1:0] counter_step;
  logic                                  credit_lost;

  always_comb begin
    counter_add = '0;
    credit_lost = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      counter_add[COUNT_STALE] = counter_add[COUNT_STALE] + EXCESS_SUM_W'(stale[b]);
      if (result_valid[b]) begin
        counter_add[COUNT_GRANTS] = counter_add[COUNT_GRANTS]
            + EXCESS_SUM_W'(result[b].grant && result[b].issued != '0);
        counter_add[COUNT_LOST] = counter_add[COUNT_LOST] + EXCESS_SUM_W'(result[b].lost);
        counter_add[COUNT_BACKSTOP] = counter_add[COUNT_BACKSTOP] + EXCESS_SUM_W'(result[b].backstop);
        counter_add[COUNT_EXTRA] = counter_add[COUNT_EXTRA] + EXCESS_SUM_W'(result[b].extra);
        counter_add[COUNT_RESTARTED] = counter_add[COUNT_RESTARTED]
            + EXCESS_SUM_W'(result[b].restarted);
        counter_add[COUNT_RESYNC] = counter_add[COUNT_RESYNC] + EXCESS_SUM_W'(result[b].resync);
        counter_add[COUNT_STALE] = counter_add[COUNT_STALE] + EXCESS_SUM_W'(result[b].stale);
        counter_add[COUNT_EXCESS] = counter_add[COUNT_EXCESS] + EXCESS_SUM_W'(result[b].excess);
        credit_lost = credit_lost || result[b].lost || result[b].backstop
            || result[b].late != '0 || result[b].excess != '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_step <= '0;
      counter      <= '0;
    end else begin
      counter_step <= counter_add;
      for (int c = 0; c < COUNTERS; c++) begin
        counter[c] <= counter[c] + 32'(counter_step[c]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_event <= '0;
    end else begin
      irq_event                  <= '0;
      irq_event[IRQ_CREDIT_LOST] <= credit_lost;
    end
  end

  // Table port: EGR from 0x0200, PORT_CREDIT and FLOW_STATE
  logic                       egr_hit;
  logic                       port_hit;
  logic                       flow_hit;
  logic          [FLOW_W-1:0] table_flow;
  bcf_flow_row_t              as_row;
  logic          [      63:0] peek_word;

  assign egr_hit = tbl_req_valid && tbl_req.table_id == TABLE_EGR_COUNTERS
      && tbl_req.index[15:8] == 8'h02;
  assign port_hit = tbl_req_valid && tbl_req.table_id == TABLE_PORT_CREDIT;
  assign flow_hit = tbl_req_valid && tbl_req.table_id == TABLE_FLOW_STATE;
  assign table_flow = FLOW_W'(tbl_req.index);
  assign snapshot = port_hit && tbl_req.write && tbl_req.index == 16'hffff;
  assign read_snapshot = tbl_req.index[15];
  assign read_port = tbl_req.index[3+:PORT_W];
  assign read_index = tbl_req.index[2:0];

  always_comb begin
    as_row = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (peek_bank == BANK_W'(b)) begin
        as_row = bank_peek_data[b];
      end
    end
    peek_word        = '0;
    peek_word[1:0]   = as_row.status;
    peek_word[2]     = as_row.known;
    peek_word[11:3]  = as_row.backlog;
    peek_word[21:12] = as_row.issued;
    peek_word[31:22] = as_row.outstanding;
    peek_word[32]    = as_row.open;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp_valid <= 1'b0;
      tbl_rsp       <= '0;
      peek_pending  <= 1'b0;
      peek_issued   <= 1'b0;
      peek_bank     <= '0;
      peek_row      <= '0;
    end else begin
      tbl_rsp_valid <= 1'b0;
      if (egr_hit) begin
        tbl_rsp_valid <= 1'b1;
        tbl_rsp.error <= tbl_req.write || 32'(tbl_req.index[7:0]) >= COUNTERS;
        tbl_rsp.rdata <= !tbl_req.write && 32'(tbl_req.index[7:0]) < COUNTERS ?
            64'(counter[tbl_req.index[2:0]]) : '0;
      end
      if (port_hit) begin
        tbl_rsp_valid <= 1'b1;
        if (tbl_req.write) begin
          tbl_rsp.error <= tbl_req.index != 16'hffff;
          tbl_rsp.rdata <= '0;
        end else begin
          tbl_rsp.error <= tbl_req.index[14:7] != '0;
          tbl_rsp.rdata <= tbl_req.index[14:7] == '0 ? 64'(read_value) : '0;
        end
      end
      if (flow_hit) begin
        if (!tbl_req.write && in_table(
                table_flow
            ) && tbl_req.index[15:FLOW_W] == '0 && init_done) begin
          peek_pending <= 1'b1;
          peek_issued  <= 1'b0;
          peek_bank    <= bank_of(table_flow);
          peek_row     <= table_flow[BANK_W+:ADDR_W];
        end else begin
          tbl_rsp_valid <= 1'b1;
          tbl_rsp.error <= tbl_req.write || !in_table(table_flow) || tbl_req.index[15:FLOW_W] != '0;
          tbl_rsp.rdata <= '0;
        end
      end
      if (peek_pending && |bank_peek_taken) begin
        peek_issued <= 1'b1;
      end
      if (peek_pending && peek_issued && |bank_peek_done) begin
        peek_pending  <= 1'b0;
        tbl_rsp_valid <= 1'b1;
        tbl_rsp.error <= 1'b0;
        tbl_rsp.rdata <= peek_word;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  peek_answered :
  assert property (@(posedge clk) disable iff (!rst_n) flow_hit |-> ##[1:16] tbl_rsp_valid);
  table_answered :
  assert property (@(posedge clk) disable iff (!rst_n) egr_hit || port_hit |=> tbl_rsp_valid);
  one_request_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_req_valid |-> !peek_pending);
`endif

endmodule
