// Mode-change flush walk of bcf_ing_buf
//
// We wait until no admitted packet of the flushed classes is still on its way in, then send one
// marking op a cycle through the pointer banks, over the VOQs of those classes and then their
// multicast queues. A marking op empties a queue, counts its packets and parks its chain in the
// row. A row that a pick holds open is passed over, and the pass is run again, up to MARK_PASSES
// times, so that a pick stalled for good cannot hold up the mode change. After flush_done a taking
// pass hands the parked chains to the dequeue engine as it has room, so the frees never hold up the
// change either. Answers come back two cycles after the op. A row still open after the last pass
// hands over what its pick left when the pick closes it, and we pass these late chains on to the
// dequeue engine after the parked ones, whenever they come.
module bcf_ing_flush
  import bcf_pkg::*;
  import bcf_ing_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter type flush_t = bcf_voq_flush_t,
    parameter int unsigned LIST_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic                 flush_valid,
    output logic                 flush_ready,
    input  flush_t               flush,
    output logic                 flush_done,
    input  logic   [CLASSES-1:0] inflight_any,

    output logic             [PTR_BANKS-1:0] op_valid,
    input  logic             [PTR_BANKS-1:0] op_ready,
    output logic             [PTR_ROW_W-1:0] op_row,
    output logic                             op_take,
    input  logic             [PTR_BANKS-1:0] answer_valid_bank,
    input  bcf_ing_flushed_t [PTR_BANKS-1:0] answer_bank,

    input  logic          [PTR_BANKS-1:0] late_valid_bank,
    output logic          [PTR_BANKS-1:0] late_ready_bank,
    input  bcf_ing_late_t [PTR_BANKS-1:0] late_bank,

    output logic                list_valid,
    input  logic                list_ready,
    output bcf_ing_flush_list_t list_head,

    output logic [31:0] flushed_packets
);

  localparam int unsigned UNIT_W = VOQ_W - CLASS_W;
  localparam int unsigned UNITS = CFG.voqs / CFG.classes;
  localparam int unsigned LIST_COUNT_W = $clog2(LIST_DEPTH + 1);

  typedef enum logic [2:0] {
    FLUSH_IDLE,
    FLUSH_SETTLE,
    FLUSH_MARK,
    FLUSH_MARK_END,
    FLUSH_TAKE,
    FLUSH_TAKE_END
  } flush_state_e;

  localparam int unsigned MARK_PASSES = 3;

  flush_state_e                        flush_state;
  logic             [     CLASSES-1:0] flush_classes;
  logic             [      UNIT_W-1:0] flush_unit;
  logic             [     CLASS_W-1:0] flush_tc;
  logic                                flush_mcast;
  logic                                flush_retry;
  logic             [             1:0] flush_passes;
  logic             [             1:0] flush_quiet;
  logic             [    QINDEX_W-1:0] flush_index;
  logic             [  PTR_BANK_W-1:0] flush_bank;
  logic                                flush_walking;
  logic                                flush_issue;
  logic                                flush_last;
  logic             [             1:0] flush_pending;
  logic             [     CLASS_W-1:0] flush_pending_tc[2];
  logic             [     CLASS_W-1:0] flush_first_tc;
  logic             [     CLASS_W-1:0] flush_next_tc;
  logic                                flush_tc_wraps;
  logic                                answer_valid;
  bcf_ing_flushed_t                    answer;
  logic                                list_in_ready;
  logic             [LIST_COUNT_W-1:0] list_count;
  logic                                list_room;

  // Next class of the mask above the current one, or the lowest one when none is above
  always_comb begin
    flush_first_tc = '0;
    flush_next_tc  = '0;
    flush_tc_wraps = 1'b1;
    for (int tc = CLASSES - 1; tc >= 0; tc--) begin
      if (flush_classes[tc]) begin
        flush_first_tc = CLASS_W'(tc);
        if (CLASS_W'(tc) > flush_tc) begin
          flush_next_tc  = CLASS_W'(tc);
          flush_tc_wraps = 1'b0;
        end
      end
    end
    if (flush_tc_wraps) begin
      flush_next_tc = flush_first_tc;
    end
  end

  assign flush_index = flush_mcast ? QINDEX_W'(CFG.voqs) + QINDEX_W'(flush_tc)
                                   : QINDEX_W'({flush_unit, flush_tc});
  assign flush_bank = ptr_bank(flush_index);
  assign op_row = ptr_row(flush_index);
  assign list_room = 32'(list_count) + 32'(flush_pending[0]) + 32'(flush_pending[1]) < LIST_DEPTH;
  assign flush_walking = flush_state == FLUSH_MARK || flush_state == FLUSH_TAKE && list_room;
  assign flush_issue = flush_walking && op_ready[flush_bank];
  assign flush_last = flush_mcast && flush_tc_wraps;
  assign flush_ready = flush_state == FLUSH_IDLE;
  assign op_take = flush_state == FLUSH_TAKE;

  always_comb begin
    op_valid = '0;
    op_valid[flush_bank] = flush_issue;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_state   <= FLUSH_IDLE;
      flush_classes <= '0;
      flush_unit    <= '0;
      flush_tc      <= '0;
      flush_mcast   <= 1'b0;
      flush_retry   <= 1'b0;
      flush_passes  <= '0;
      flush_quiet   <= '0;
      flush_pending <= '0;
      flush_done    <= 1'b0;
    end else begin
      flush_pending <= {flush_pending[0], flush_issue};
      flush_done    <= 1'b0;
      if (answer_valid && answer.busy) begin
        flush_retry <= 1'b1;
      end
      if (flush_issue) begin
        flush_tc <= flush_next_tc;
        if (flush_tc_wraps && 32'(flush_unit) == UNITS - 1) begin
          flush_mcast <= 1'b1;
        end else if (flush_tc_wraps && !flush_mcast) begin
          flush_unit <= flush_unit + 1'b1;
        end
      end
      unique case (flush_state)
        FLUSH_IDLE: begin
          if (flush_valid) begin
            flush_state   <= FLUSH_SETTLE;
            flush_classes <= flush.classes;
            flush_quiet   <= '0;
            flush_passes  <= '0;
          end
        end
        FLUSH_SETTLE: begin
          flush_unit  <= '0;
          flush_tc    <= flush_first_tc;
          flush_mcast <= 1'b0;
          flush_retry <= 1'b0;
          if ((inflight_any & flush_classes) != '0) begin
            flush_quiet <= '0;
          end else if (flush_quiet != '1) begin
            flush_quiet <= flush_quiet + 1'b1;
          end else if (flush_classes == '0) begin
            flush_state <= FLUSH_IDLE;
            flush_done  <= 1'b1;
          end else begin
            flush_state <= FLUSH_MARK;
          end
        end
        FLUSH_MARK: begin
          if (flush_issue && flush_last) begin
            flush_state  <= FLUSH_MARK_END;
            flush_passes <= flush_passes + 1'b1;
          end
        end
        FLUSH_MARK_END: begin
          if (flush_pending == '0) begin
            flush_state <= flush_retry && 32'(flush_passes) < MARK_PASSES ? FLUSH_MARK : FLUSH_TAKE;
            flush_done <= !(flush_retry && 32'(flush_passes) < MARK_PASSES);
            flush_unit <= '0;
            flush_tc <= flush_first_tc;
            flush_mcast <= 1'b0;
            flush_retry <= 1'b0;
          end
        end
        FLUSH_TAKE: begin
          if (flush_issue && flush_last) begin
            flush_state <= FLUSH_TAKE_END;
          end
        end
        default: begin
          if (flush_pending == '0) begin
            flush_state <= FLUSH_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    flush_pending_tc[0] <= flush_tc;
    flush_pending_tc[1] <= flush_pending_tc[0];
  end

  // One answer at most per cycle, since one op issues per cycle at a fixed latency
  always_comb begin
    answer_valid = |answer_valid_bank;
    answer = '0;
    for (int unsigned bank = 0; bank < PTR_BANKS; bank++) begin
      if (answer_valid_bank[bank]) begin
        answer = answer_bank[bank];
      end
    end
  end

  logic                parked_valid;
  logic                parked_ready;
  bcf_ing_flush_list_t parked_head;

  bcf_fifo #(
      .data_t(bcf_ing_flush_list_t),
      .DEPTH (LIST_DEPTH)
  ) u_lists (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (answer_valid && answer.listed),
      .in_ready   (list_in_ready),
      .in         ('{tc: flush_pending_tc[1], head: answer.head, tail: answer.tail}),
      .out_valid  (parked_valid),
      .out_ready  (parked_ready),
      .out        (parked_head),
      .count      (list_count),
      .almost_full()
  );

  // Late chains, one bank at a time
  logic                                 late_valid;
  logic                                 late_load;
  logic                [PTR_BANK_W-1:0] late_pick;
  logic                                 late_any;
  bcf_ing_flush_list_t                  late_head;
  logic                [   COUNT_W-1:0] late_packets;
  logic                                 show_late;
  logic                                 list_held;
  logic                                 held_late;

  always_comb begin
    late_any  = 1'b0;
    late_pick = '0;
    for (int bank = PTR_BANKS - 1; bank >= 0; bank--) begin
      if (late_valid_bank[bank]) begin
        late_any  = 1'b1;
        late_pick = PTR_BANK_W'(bank);
      end
    end
    late_load = late_any && (!late_valid || list_ready && show_late);
    late_ready_bank = '0;
    late_ready_bank[late_pick] = late_load;
  end

  // The list output keeps its choice until the dequeue engine takes it
  assign show_late = list_held ? held_late : late_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid <= 1'b0;
      list_held  <= 1'b0;
      held_late  <= 1'b0;
    end else begin
      if (late_load) begin
        late_valid <= 1'b1;
      end else if (list_ready && show_late) begin
        late_valid <= 1'b0;
      end
      list_held <= list_valid && !list_ready;
      held_late <= show_late;
    end
  end

  always_ff @(posedge clk) begin
    late_packets <= late_bank[late_pick].packets;
    if (late_load) begin
      late_head <= '{
          tc: ptr_class(late_pick, late_bank[late_pick].row),
          head: late_bank[late_pick].head,
          tail: late_bank[late_pick].tail
      };
    end
  end

  assign list_valid   = show_late || parked_valid;
  assign list_head    = show_late ? late_head : parked_head;
  assign parked_ready = list_ready && !show_late;

  logic late_counted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_counted <= 1'b0;
    end else begin
      late_counted <= late_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushed_packets <= '0;
    end else begin
      flushed_packets <= flushed_packets
          + (answer_valid && answer.taken ? 32'(answer.packets) : '0)
          + (late_counted ? 32'(late_packets) : '0);
    end
  end


  // Assertions
`ifndef SYNTHESIS
  flush_lists_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
    answer_valid && answer.listed |-> list_in_ready);
  one_flush_answer_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(answer_valid_bank));
  flush_request_waits :
  assert property (@(posedge clk) disable iff (!rst_n) flush_valid && !flush_ready |=> flush_valid);
  list_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    list_valid && !list_ready |=> list_valid && $stable(
      list_head
  ));
  late_chain_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(late_ready_bank));
`endif

endmodule
