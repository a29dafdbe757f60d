// Admission of bcf_ing_buf
//
// A packet is admitted while its class is under its guaranteed buffers or the shared count is under
// the threshold of its class and drop precedence, its queue is under VOQ_CAP and, for multicast, its
// class has descriptor room. We also count the admitted packets of each class until their last beat,
// so that a drain or a flush sees the packets still on their way in.
module bcf_ing_adm
  import bcf_pkg::*;
  import bcf_ing_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter type adm_req_t = bcf_adm_req_t,
    parameter type adm_rsp_t = bcf_adm_rsp_t,
    parameter int unsigned INFLIGHT_W = 4
) (
    input logic     clk,
    input logic     rst_n,
    input bcf_csr_t csr,

    input  logic     adm_req_valid,
    input  adm_req_t adm_req,
    output logic     adm_rsp_valid,
    output adm_rsp_t adm_rsp,

    input logic [CLASSES-1:0][COUNT_W-1:0] class_used,
    input logic [CLASSES-1:0]              mcast_full,

    output logic [ QINDEX_W-1:0] cap_index,
    input  logic [PTR_BANKS-1:0] cap_flag,

    input logic               last_beat_valid,
    input logic [CLASS_W-1:0] last_beat_tc,

    output logic               refused,
    output logic               refused_cap,
    output logic [CLASSES-1:0] inflight_any,
    output logic [CLASSES-1:0] classes_empty
);

  // Admission answers in two cycles. The shared count lags the class counts by two cycles, a few
  // buffers that the thresholds leave room for along with the packets in flight.
  logic     [CLASSES-1:0][COUNT_W-1:0] class_excess;
  logic     [COUNT_W-1:0]              shared_used;
  logic                                adm_check;
  adm_req_t                            adm_held;
  logic                                cap_hit;
  logic                                guaranteed_ok;
  logic                                shared_ok;
  logic                                mcast_refused;
  logic                                admit_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_excess <= '0;
      shared_used  <= '0;
    end else begin
      for (int unsigned tc = 0; tc < CLASSES; tc++) begin
        class_excess[tc] <= class_used[tc] > COUNT_W'(csr.guaranteed[tc])
                          ? class_used[tc] - COUNT_W'(csr.guaranteed[tc]) : '0;
      end
      shared_used <= class_excess[0] + class_excess[1] + class_excess[2] + class_excess[3]
                   + class_excess[4] + class_excess[5] + class_excess[6] + class_excess[7];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_check     <= 1'b0;
      adm_rsp_valid <= 1'b0;
    end else begin
      adm_check     <= adm_req_valid;
      adm_rsp_valid <= adm_check;
    end
  end

  always_ff @(posedge clk) begin
    adm_held      <= adm_req;
    adm_rsp       <= '0;
    adm_rsp.admit <= admit_now;
  end

  assign cap_index = queue_index(adm_held.queue, QINDEX_W'(CFG.voqs));
  assign cap_hit = cap_flag[ptr_bank(cap_index)];
  assign guaranteed_ok = class_used[adm_held.tc] < COUNT_W'(csr.guaranteed[adm_held.tc]);
  assign shared_ok = shared_used < COUNT_W'(csr.shared_threshold[adm_held.tc][adm_held.dp]);
  assign mcast_refused = adm_held.queue[VOQ_W] && mcast_full[adm_held.tc];
  assign admit_now = !cap_hit && (guaranteed_ok || shared_ok) && !mcast_refused;

  // Admitted packets of each class until their last beat, so that a flush or a drain does not
  // miss a packet on its way in
  logic [CLASSES-1:0][INFLIGHT_W-1:0] inflight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight      <= '0;
      classes_empty <= '0;
    end else begin
      for (int unsigned tc = 0; tc < CLASSES; tc++) begin
        inflight[tc] <= inflight[tc] + INFLIGHT_W'(adm_check && admit_now && adm_held.tc == CLASS_W'(tc))
                      - INFLIGHT_W'(last_beat_valid && last_beat_tc == CLASS_W'(tc));
        classes_empty[tc] <= class_used[tc] == '0 && inflight[tc] == '0;
      end
    end
  end

  for (genvar tc = 0; tc < CLASSES; tc++) begin : g_inflight
    assign inflight_any[tc] = inflight[tc] != '0;

`ifndef SYNTHESIS
    inflight_never_wraps :
    assert property (@(posedge clk) disable iff (!rst_n) inflight[tc] != '1);
`endif
  end


  assign refused = adm_check && !admit_now;
  assign refused_cap = adm_check && cap_hit;

  // Assertions
`ifndef SYNTHESIS
  last_beat_was_admitted :
  assert property (@(posedge clk) disable iff (!rst_n) last_beat_valid |-> inflight[last_beat_tc] != '0);
  admission_answers_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) adm_req_valid |-> ##ADM_LATENCY adm_rsp_valid);
  no_answer_in_reset :
  assert property (@(posedge clk) !rst_n |-> !adm_rsp_valid);
`endif

endmodule
