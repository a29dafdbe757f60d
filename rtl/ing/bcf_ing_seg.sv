// Ingress stream intake
//
// We take one beat every cycle and keep TREADY high outside reset. The first beat of a packet is
// checked against TUSER and the configuration, and a packet that passes asks bcf_ing_buf for
// admission while its beats wait in a short delay line for the answer. A TKEEP or length fault
// found after the first beat turns that beat into an abort, so the buffer frees what it already
// wrote, and the rest of the packet is dropped here.
module bcf_ing_seg
  import bcf_pkg::*;
  import bcf_ing_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter type adm_req_t = bcf_adm_req_t,
    parameter type adm_rsp_t = bcf_adm_rsp_t,
    parameter type beat_t = bcf_beat_t,
    parameter type tbl_req_t = bcf_tbl_req_t,
    parameter type tbl_rsp_t = bcf_tbl_rsp_t
) (
    input logic     clk,
    input logic     rst_n,
    input bcf_csr_t csr,

    input  logic                      s_axis_tvalid,
    output logic                      s_axis_tready,
    input  logic         [DATA_W-1:0] s_axis_tdata,
    input  logic         [KEEP_W-1:0] s_axis_tkeep,
    input  logic                      s_axis_tlast,
    input  bcf_in_user_t              s_axis_tuser,

    input logic [  NODES-1:0] ready_vec,
    input logic [CLASSES-1:0] close_voq,
    input logic [CLASSES-1:0] close_mcast,

    output logic     adm_req_valid,
    output adm_req_t adm_req,
    input  logic     adm_rsp_valid,
    input  adm_rsp_t adm_rsp,

    output logic  beat_valid,
    output beat_t beat,
    input  logic  cut_valid,

    input  logic                     tbl_req_valid,
    input  tbl_req_t                 tbl_req,
    output logic                     tbl_rsp_valid,
    output tbl_rsp_t                 tbl_rsp,
    output logic     [IRQ_COUNT-1:0] irq_event
);

  localparam int unsigned NODE_LIMIT = CFG.voqs / (CFG.ports * CFG.classes);
  localparam int unsigned DELAY = ADM_LATENCY;

  // Counter indices in TABLE_ING_COUNTERS
  typedef enum int unsigned {
    COUNT_PASSED     = 0,
    COUNT_BYTES      = 1,
    COUNT_BAD_PORT   = 2,
    COUNT_BAD_CLASS  = 3,
    COUNT_UNREADY    = 4,
    COUNT_CLOSED     = 5,
    COUNT_BAD_KEEP   = 6,
    COUNT_BAD_LENGTH = 7,
    COUNT_REFUSED    = 8,
    COUNT_CUT        = 9,
    COUNTERS         = 10
  } counter_e;

  typedef struct packed {
    logic [DATA_W-1:0]      data;
    logic [ROW_BYTES_W-1:0] bytes;
    logic                   first;
    logic                   last;
    logic                   aborted;
    logic                   bad_keep;
    logic [QUEUE_W-1:0]     queue_number;
    logic [CLASS_W-1:0]     tc;
    logic [DP_W-1:0]        dp;
    logic [LEN_W-1:0]       len;
    logic [PORT_W-1:0]      port;
    logic [GROUP_W-1:0]     group;
  } stage_t;

  // Highest set bit plus one, for a TKEEP that is contiguous from bit 0
  function automatic logic [ROW_BYTES_W-1:0] keep_bytes(input logic [KEEP_W-1:0] keep);
    logic [ROW_BYTES_W-2:0] high;
    high = '0;
    for (int level = ROW_BYTES_W - 2; level >= 0; level--) begin
      if (keep[high|(ROW_BYTES_W-1)'(1<<level)]) begin
        high |= (ROW_BYTES_W - 1)'(1 << level);
      end
    end
    return keep[0] ? ROW_BYTES_W'(high) + 1'b1 : '0;
  endfunction

  logic live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  assign s_axis_tready = live;

  // Input register
  logic                      in_valid;
  logic         [DATA_W-1:0] in_data;
  logic         [KEEP_W-1:0] in_keep;
  logic                      in_last;
  bcf_in_user_t              in_user;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= s_axis_tvalid && s_axis_tready;
    end
  end

  always_ff @(posedge clk) begin
    in_data <= s_axis_tdata;
    in_keep <= s_axis_tkeep;
    in_last <= s_axis_tlast;
    in_user <= s_axis_tuser;
  end

  // Checks
  logic                           in_packet;
  logic         [    BEATS_W-1:0] beat_index;
  bcf_in_user_t                   pkt_user;
  logic                           pkt_drop;

  logic                           first;
  bcf_in_user_t                   user;
  logic         [    BEATS_W-1:0] position;
  logic         [ROW_BYTES_W-1:0] bytes;
  logic                           keep_full;
  logic                           keep_contiguous;
  logic                           keep_bad;
  logic                           too_long;
  logic                           too_short;
  logic                           bad_port;
  logic                           bad_class;
  logic                           unready;
  logic                           closed;
  logic                           drop_first;
  logic                           fault;
  logic                           pass;
  logic         [    QUEUE_W-1:0] queue;
  logic         [      LEN_W-1:0] len;

  assign first = !in_packet;
  assign user = first ? in_user : pkt_user;
  assign position = first ? '0 : beat_index;
  assign bytes = keep_bytes(in_keep);
  assign keep_full = &in_keep;
  assign keep_contiguous = in_keep[0] && ((in_keep >> 1) & ~in_keep) == '0;
  assign keep_bad = in_last ? !keep_contiguous : !keep_full;
  assign too_long = 32'(position) >= PKT_MAX_BEATS;
  assign too_short = in_last && 32'(bytes) < PKT_MIN;
  assign len = LEN_W'(position) * LEN_W'(ROW_BYTES) + LEN_W'(bytes);

  assign bad_port = user.mcast ? 32'(user.group) >= CFG.groups
                               : 32'(user.node) >= NODE_LIMIT || 32'(user.port) >= CFG.ports;
  assign bad_class = user.tc[CLASS_W-1] && !csr.classes8;
  assign unready = !user.mcast && !ready_vec[user.node];
  assign closed = user.mcast ? close_mcast[user.tc] : close_voq[user.tc];
  assign drop_first = bad_port || bad_class || unready || closed || keep_bad || too_short;
  assign fault = !first && !pkt_drop && (keep_bad || too_long);
  assign pass = in_valid && (first ? !drop_first : !pkt_drop);
  assign queue = user.mcast ? QUEUE_W'(MCAST_QUEUE_BASE) + QUEUE_W'(user.tc)
                            : {1'b0, user.node, user.port, user.tc};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet  <= 1'b0;
      beat_index <= '0;
      pkt_drop   <= 1'b0;
    end else if (in_valid) begin
      in_packet <= !in_last;
      if (32'(position) < PKT_MAX_BEATS) begin
        beat_index <= position + 1'b1;
      end
      if (first) begin
        pkt_drop <= drop_first;
      end else if (fault) begin
        pkt_drop <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && first) begin
      pkt_user <= in_user;
    end
  end

  // Stage two: admission request on the first beat
  logic [DELAY:0] line_valid;
  stage_t [DELAY:0] line;
  logic [COUNTERS-1:0] drop_reason;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid    <= '0;
      adm_req_valid <= 1'b0;
      drop_reason   <= '0;
    end else begin
      line_valid    <= {line_valid[DELAY-1:0], pass};
      adm_req_valid <= in_valid && first && !drop_first;
      drop_reason   <= '0;
      if (in_valid && first) begin
        if (bad_port) begin
          drop_reason[COUNT_BAD_PORT] <= 1'b1;
        end else if (bad_class) begin
          drop_reason[COUNT_BAD_CLASS] <= 1'b1;
        end else if (unready) begin
          drop_reason[COUNT_UNREADY] <= 1'b1;
        end else if (closed) begin
          drop_reason[COUNT_CLOSED] <= 1'b1;
        end else if (keep_bad) begin
          drop_reason[COUNT_BAD_KEEP] <= 1'b1;
        end else if (too_short) begin
          drop_reason[COUNT_BAD_LENGTH] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    adm_req.queue        <= queue;
    adm_req.tc           <= user.tc;
    adm_req.dp           <= user.dp;
    line[0].data         <= in_data;
    line[0].bytes        <= in_last ? bytes : ROW_BYTES_W'(ROW_BYTES);
    line[0].first        <= first;
    line[0].last         <= in_last || fault;
    line[0].aborted      <= fault;
    line[0].bad_keep     <= keep_bad;
    line[0].queue_number <= queue;
    line[0].tc           <= user.tc;
    line[0].dp           <= user.dp;
    line[0].len          <= len;
    line[0].port         <= user.port;
    line[0].group        <= user.group;
    line[DELAY:1]        <= line[DELAY-1:0];
  end

  // Admission answer meets the first beat at the end of the delay line
  logic   admitted;
  logic   keep_now;
  stage_t out;

  assign out = line[DELAY];
  assign keep_now = out.first ? adm_rsp.admit : admitted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admitted   <= 1'b0;
      beat_valid <= 1'b0;
    end else begin
      if (line_valid[DELAY] && out.first) begin
        admitted <= adm_rsp.admit;
      end
      beat_valid <= line_valid[DELAY] && keep_now;
    end
  end

  always_ff @(posedge clk) begin
    beat       <= '0;
    beat.data  <= out.data;
    beat.bytes <= out.bytes;
    beat.first <= out.first;
    beat.last  <= out.last;
    beat.abort <= out.aborted;
    beat.queue <= out.queue_number;
    beat.tc    <= out.tc;
    beat.dp    <= out.dp;
    beat.len   <= out.len;
    beat.port  <= out.port;
    beat.group <= out.group;
  end

  // Counters and table port. A first-beat drop and an abort of the packet ahead of it can fall in
  // one cycle, so the TKEEP and length counters take two at a time.
  logic [COUNTERS-1:0][LEN_W-1:0] increment;
  logic [COUNTERS-1:0][     31:0] counter;
  logic                           leaving;
  logic                           abort_leaving;
  logic                           passed;

  assign leaving = line_valid[DELAY] && keep_now;
  assign abort_leaving = leaving && out.aborted;
  assign passed = leaving && out.last && !out.aborted;

  always_comb begin
    increment = '0;
    increment[COUNT_PASSED] = LEN_W'(passed);
    increment[COUNT_BYTES] = passed ? out.len : '0;
    increment[COUNT_BAD_PORT] = LEN_W'(drop_reason[COUNT_BAD_PORT]);
    increment[COUNT_BAD_CLASS] = LEN_W'(drop_reason[COUNT_BAD_CLASS]);
    increment[COUNT_UNREADY] = LEN_W'(drop_reason[COUNT_UNREADY]);
    increment[COUNT_CLOSED] = LEN_W'(drop_reason[COUNT_CLOSED]);
    increment[COUNT_BAD_KEEP] = LEN_W'(drop_reason[COUNT_BAD_KEEP])
                              + LEN_W'(abort_leaving && out.bad_keep);
    increment[COUNT_BAD_LENGTH] = LEN_W'(drop_reason[COUNT_BAD_LENGTH])
                                + LEN_W'(abort_leaving && !out.bad_keep);
    increment[COUNT_REFUSED] = LEN_W'(line_valid[DELAY] && out.first && !adm_rsp.admit);
    increment[COUNT_CUT] = LEN_W'(cut_valid);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter <= '0;
    end else begin
      for (int unsigned index = 0; index < COUNTERS; index++) begin
        counter[index] <= counter[index] + 32'(increment[index]);
      end
    end
  end

  logic table_hit;

  assign table_hit = tbl_req_valid && tbl_req.table_id == TABLE_ING_COUNTERS
                   && 32'(tbl_req.index) < COUNTERS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp_valid <= 1'b0;
      tbl_rsp       <= '0;
      irq_event     <= '0;
    end else begin
      tbl_rsp_valid       <= table_hit;
      tbl_rsp.error       <= tbl_req.write;
      tbl_rsp.rdata       <= tbl_req.write ? '0 : 64'(counter[tbl_req.index[3:0]]);
      irq_event           <= '0;
      irq_event[IRQ_DROP] <= |drop_reason || abort_leaving;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  ready_only_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 s_axis_tready);
  no_transfer_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready && !beat_valid && !adm_req_valid);
  admission_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_valid[DELAY] && out.first |-> adm_rsp_valid);
  answer_only_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n)
    adm_rsp_valid |-> line_valid[DELAY] && out.first);
  abort_only_inside :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && beat.abort |-> !beat.first);
  last_beat_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid && beat.last && !beat.abort |-> 32'(beat.len) >= PKT_MIN && 32'(beat.len) <= PKT_MAX);
`endif

endmodule
