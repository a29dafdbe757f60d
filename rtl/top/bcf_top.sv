// Bebhionn-CF fabric adapter top level
//
// The core domain holds every datapath unit and the register state, and the APB domain holds only the
// APB side of bcf_regs. Units are joined by the handshakes and events of bcf_pkg. The table port and the
// interrupt events are broadcast and ORed, because each unit answers only its own table ids and ranges.
module bcf_top
  import bcf_pkg::*;
#(
`ifdef BCF_PNR
    parameter bcf_cfg_t CFG = BCF_CFG_PNR
`else
    parameter bcf_cfg_t CFG = BCF_CFG_FULL
`endif
) (
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic presetn,

    // Ingress stream
    input  logic                      s_axis_tvalid,
    output logic                      s_axis_tready,
    input  logic         [DATA_W-1:0] s_axis_tdata,
    input  logic         [KEEP_W-1:0] s_axis_tkeep,
    input  logic                      s_axis_tlast,
    input  bcf_in_user_t              s_axis_tuser,

    // Egress stream
    output logic                       m_axis_tvalid,
    input  logic                       m_axis_tready,
    output logic          [DATA_W-1:0] m_axis_tdata,
    output logic          [KEEP_W-1:0] m_axis_tkeep,
    output logic                       m_axis_tlast,
    output logic          [PORT_W-1:0] m_axis_tdest,
    output bcf_out_user_t              m_axis_tuser,

    // Fabric links
    output logic [LINKS-1:0]             tx_valid,
    output logic [LINKS-1:0]             tx_start,
    output logic [LINKS-1:0][WORD_W-1:0] tx_data,
    input  logic [LINKS-1:0]             rx_valid,
    input  logic [LINKS-1:0]             rx_start,
    input  logic [LINKS-1:0]             rx_pcs_ok,
    input  logic [LINKS-1:0][WORD_W-1:0] rx_data,

    // APB
    input  logic [15:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic        pready,
    output logic [31:0] prdata,
    output logic        pslverr,

    output logic irq
);

  // Resets
  // The bridge reset is the core reset seen in pclk. It clears the crossing, which presetn alone leaves
  // alone so that a core access in flight still completes.
  logic core_rst_n;
  logic apb_rst_n;
  logic bridge_rst_n;

  bcf_rst_sync u_core_rst (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(core_rst_n)
  );

  bcf_rst_sync u_apb_rst (
      .clk      (pclk),
      .rst_in_n (presetn),
      .rst_out_n(apb_rst_n)
  );

  bcf_rst_sync u_bridge_rst (
      .clk      (pclk),
      .rst_in_n (rst_n),
      .rst_out_n(bridge_rst_n)
  );

  // Settings; the node waits for NODE_CFG before it takes or sends anything
  bcf_csr_t csr;
  bcf_csr_t unit_csr;
  logic     running;
  logic     init_done;
  logic     sched_init_done;

  always_comb begin
    unit_csr = csr;
    unit_csr.enable = csr.enable && csr.configured;
  end

  // Core outputs are forced low from the fall of rst_n on, so that they do not wait for the
  // synchronizer to clear the flops behind them.
  assign running = csr.configured && rst_n;

  // Ingress gate
  // TREADY opens once the tables are clear and the node is configured and enabled. A clear of ENABLE
  // closes it after the last beat of the packet in progress.
  logic intake_open;
  logic intake_packet;
  logic intake_valid;
  logic seg_tready;

  assign intake_open   = init_done && running && (csr.enable || intake_packet);
  assign intake_valid  = s_axis_tvalid && intake_open;
  assign s_axis_tready = seg_tready && intake_open;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      intake_packet <= 1'b0;
    end else if (s_axis_tvalid && s_axis_tready) begin
      intake_packet <= !s_axis_tlast;
    end
  end

  // Table port and interrupt events
  localparam int unsigned TABLE_UNITS = 9 + LINKS;

  logic                                          tbl_req_valid;
  bcf_tbl_req_t                                  tbl_req;
  logic         [TABLE_UNITS-1:0]                unit_rsp_valid;
  bcf_tbl_rsp_t [TABLE_UNITS-1:0]                unit_rsp;
  logic         [TABLE_UNITS-1:0][IRQ_COUNT-1:0] unit_irq;
  logic                                          tbl_rsp_valid;
  bcf_tbl_rsp_t                                  tbl_rsp;
  logic         [  IRQ_COUNT-1:0]                irq_event;

  always_comb begin
    tbl_rsp_valid = |unit_rsp_valid;
    tbl_rsp = '0;
    irq_event = '0;
    for (int unit = 0; unit < TABLE_UNITS; unit++) begin
      if (unit_rsp_valid[unit]) begin
        tbl_rsp = tbl_rsp | unit_rsp[unit];
      end
      irq_event = irq_event | unit_irq[unit];
    end
  end

  localparam int unsigned UNIT_SEG = 0;
  localparam int unsigned UNIT_BUF = 1;
  localparam int unsigned UNIT_VOQ = 2;
  localparam int unsigned UNIT_SCHED = 3;
  localparam int unsigned UNIT_SPRAY = 4;
  localparam int unsigned UNIT_CTL = 5;
  localparam int unsigned UNIT_REORD = 6;
  localparam int unsigned UNIT_REASM = 7;
  localparam int unsigned UNIT_CREDIT = 8;
  localparam int unsigned UNIT_LINK = 9;

  // Ingress wiring
  logic            [         NODES-1:0]             ready_vec;
  logic            [         NODES-1:0]             reach_vec;
  logic                                             adm_req_valid;
  bcf_adm_req_t                                     adm_req;
  logic                                             adm_rsp_valid;
  bcf_adm_rsp_t                                     adm_rsp;
  logic                                             beat_valid;
  logic                                             cut_valid;
  bcf_beat_t                                        beat;
  logic                                             enq_valid;
  bcf_enq_t                                         enq;
  logic                                             mcast_enq_valid;
  bcf_mcast_enq_t                                   mcast_enq;
  logic            [       CLASSES-1:0]             mcast_full;
  logic                                             mcast_job_valid;
  logic                                             mcast_job_ready;
  bcf_mcast_job_t                                   mcast_job;
  logic                                             job_valid;
  logic                                             job_ready;
  bcf_job_t                                         job;
  logic                                             job_stop;
  logic                                             row_valid;
  logic                                             row_ready;
  bcf_row_t                                         row;
  logic                                             job_report_valid;
  bcf_job_report_t                                  job_report;
  logic                                             release_valid;
  logic                                             release_ready;
  logic                 [             VOQ_W-1:0]    release_voq;
  logic                                             elig_valid;
  logic                                             elig_ready;
  bcf_elig_t                                        elig;
  logic [MSG_LANES-1:0]                             status_msg_valid;
  logic [MSG_LANES-1:0]                             status_msg_ready;
  bcf_msg_t [MSG_LANES-1:0]                         status_msg;
  logic                                             data_cell_valid;
  logic                                             data_cell_ready;
  bcf_cell_t                                        data_cell;

  // Control wiring
  logic [MSG_LANES-1:0]                             grant_valid;
  logic [MSG_LANES-1:0]                             grant_ready;
  bcf_msg_t [MSG_LANES-1:0]                         grant;
  logic [MSG_LANES-1:0]                             credit_msg_valid;
  logic [MSG_LANES-1:0]                             credit_msg_ready;
  bcf_msg_t [MSG_LANES-1:0]                         credit_msg;
  logic                                             grant_msg_valid;
  logic                                             grant_msg_ready;
  bcf_msg_t                                         grant_msg;
  logic                                             ctl_cell_valid;
  logic                                             ctl_cell_ready;
  bcf_cell_t                                        ctl_cell;
  logic                                             restart_valid;
  bcf_restart_t                                     restart;
  logic                                             restart_done_valid;
  bcf_restart_t                                     restart_done;
  logic            [         NODES-1:0][ INC_W-1:0] peer_inc;
  logic            [         NODES-1:0]             peer_known;
  logic            [         NODES-1:0]             awaiting_answer;
  logic            [         NODES-1:0]             data_peer_known;

  // Link wiring
  logic            [         LINKS-1:0]             link_tx_data_valid;
  logic            [         LINKS-1:0]             link_tx_data_ready;
  bcf_cell_t       [         LINKS-1:0]             link_tx_data;
  logic            [         LINKS-1:0]             link_tx_ctl_valid;
  logic            [         LINKS-1:0]             tx_queues_empty;
  logic            [         LINKS-1:0]             link_tx_ctl_ready;
  bcf_cell_t       [         LINKS-1:0]             link_tx_ctl;
  logic            [         LINKS-1:0]             link_rx_data_valid;
  logic            [         LINKS-1:0]             link_rx_data_ready;
  bcf_cell_t       [         LINKS-1:0]             link_rx_data;
  logic            [         LINKS-1:0]             link_rx_ctl_valid;
  logic            [         LINKS-1:0]             link_rx_ctl_ready;
  bcf_cell_t       [         LINKS-1:0]             link_rx_ctl;
  bcf_link_state_t [         LINKS-1:0]             link_state;
  logic            [         LINKS-1:0]             link_up_q;
  logic                                             link_down_event;

  // Egress wiring
  logic                                             consume_valid;
  bcf_consume_t                                     consume;
  logic                                             released_valid;
  logic                                             released_ready;
  bcf_release_t                                     released;
  logic            [STORE_RD_PORTS-1:0]             store_rd_valid;
  bcf_store_rd_t   [STORE_RD_PORTS-1:0]             store_rd;
  logic            [STORE_RD_PORTS-1:0][CELL_W-1:0] store_data;
  logic                                             free_valid;
  bcf_cell_free_t                                   free;
  logic                                             pkt_event_valid;
  bcf_pkt_event_t                                   pkt_event;
  logic            [     CFG.flows-1:0]             flow_waiting;
  logic                                             reord_init_done;
  logic                                             credit_init_done;
  logic                                             reasm_init_done;

  // Registers
  logic            [         LINKS-1:0]             link_xoff_data;
  logic            [         LINKS-1:0]             link_xoff_ctl;
  logic            [         LINKS-1:0]             link_up;

  for (genvar link = 0; link < LINKS; link++) begin : g_link_state
    assign link_up[link] = link_state[link].up;
    assign link_xoff_data[link] = link_state[link].xoff_data;
    assign link_xoff_ctl[link] = link_state[link].xoff_ctl;
  end

  // Mode changes
  logic           [CLASSES-1:0] mode_closed;
  logic           [CLASSES-1:0] flush_classes;
  logic           [CLASSES-1:0] classes_empty;
  bcf_voq_flush_t               flush;
  logic                         voq_flush_valid;
  logic                         voq_flush_ready;
  logic                         voq_flush_done;
  logic                         mcast_flush_valid;
  logic                         mcast_flush_done;
  logic                         buf_flush_valid;
  logic                         buf_flush_ready;
  logic                         buf_flush_done;
  logic           [  LINKS-1:0] link_flush;
  logic                         regs_irq;

  // Causes still collect before NODE_CFG, but the line stays low until the node runs
  assign irq = regs_irq && running;

  assign init_done = sched_init_done && reord_init_done && reasm_init_done && credit_init_done;

  bcf_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .pclk             (pclk),
      .presetn          (apb_rst_n),
      .bridge_rst_n     (bridge_rst_n),
      .paddr            (paddr),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .pready           (pready),
      .prdata           (prdata),
      .pslverr          (pslverr),
      .csr              (csr),
      .irq              (regs_irq),
      .irq_event        (irq_event),
      .init_done        (init_done),
      .link_up          (link_up),
      .link_xoff_data   (link_xoff_data),
      .link_xoff_ctl    (link_xoff_ctl),
      .ready_vec        (ready_vec),
      .tbl_req_valid    (tbl_req_valid),
      .tbl_req          (tbl_req),
      .tbl_rsp_valid    (tbl_rsp_valid),
      .tbl_rsp          (tbl_rsp),
      .classes_empty    (classes_empty),
      .tx_queues_empty  (tx_queues_empty),
      .mode_closed      (mode_closed),
      .flush_classes    (flush_classes),
      .flush            (flush),
      .voq_flush_valid  (voq_flush_valid),
      .voq_flush_ready  (voq_flush_ready),
      .voq_flush_done   (voq_flush_done),
      .mcast_flush_valid(mcast_flush_valid),
      .mcast_flush_done (mcast_flush_done),
      .buf_flush_valid  (buf_flush_valid),
      .buf_flush_ready  (buf_flush_ready),
      .buf_flush_done   (buf_flush_done),
      .link_flush       (link_flush)
  );

  // Ingress
  // Multicast packets admitted before a flush but enqueued after it stay with bcf_ing_buf, whose
  // flush frees them, because the engine has already dropped its descriptors of those classes.
  logic buf_mcast_enq_valid;

  assign mcast_enq_valid = buf_mcast_enq_valid && !flush_classes[mcast_enq.tc];

  bcf_ing_seg #(
      .CFG(CFG)
  ) u_ing_seg (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .csr          (unit_csr),
      .s_axis_tvalid(intake_valid),
      .s_axis_tready(seg_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .ready_vec    (ready_vec),
      .close_voq    (mode_closed),
      .close_mcast  (mode_closed),
      .adm_req_valid(adm_req_valid),
      .adm_req      (adm_req),
      .adm_rsp_valid(adm_rsp_valid),
      .adm_rsp      (adm_rsp),
      .beat_valid   (beat_valid),
      .beat         (beat),
      .cut_valid    (cut_valid),
      .tbl_req_valid(tbl_req_valid),
      .tbl_req      (tbl_req),
      .tbl_rsp_valid(unit_rsp_valid[UNIT_SEG]),
      .tbl_rsp      (unit_rsp[UNIT_SEG]),
      .irq_event    (unit_irq[UNIT_SEG])
  );

  // VOQ_STATE reads take the buffers held from bcf_ing_buf
  logic             held_query_valid;
  logic [VOQ_W-1:0] held_query;
  logic             held_answer_valid;
  logic [  BUF_W:0] held_answer;

  bcf_ing_buf #(
      .CFG(CFG)
  ) u_ing_buf (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .csr            (unit_csr),
      .adm_req_valid  (adm_req_valid),
      .adm_req        (adm_req),
      .adm_rsp_valid  (adm_rsp_valid),
      .adm_rsp        (adm_rsp),
      .beat_valid     (beat_valid),
      .beat           (beat),
      .enq_valid      (enq_valid),
      .enq            (enq),
      .mcast_enq_valid(buf_mcast_enq_valid),
      .mcast_enq      (mcast_enq),
      .mcast_full     (mcast_full),
      .job_valid      (job_valid),
      .job_ready      (job_ready),
      .job            (job),
      .job_stop_valid (job_stop),
      .mcast_job_valid(mcast_job_valid),
      .mcast_job_ready(mcast_job_ready),
      .mcast_job      (mcast_job),
      .row_valid      (row_valid),
      .row_ready      (row_ready),
      .row            (row),
      .cut_valid      (cut_valid),
      .flush_valid    (buf_flush_valid),
      .flush_ready    (buf_flush_ready),
      .flush          (flush),
      .flush_done     (buf_flush_done),
      .classes_empty  (classes_empty),
      .tbl_req_valid  (tbl_req_valid),
      .tbl_req        (tbl_req),
      .tbl_rsp_valid  (unit_rsp_valid[UNIT_BUF]),
      .tbl_rsp        (unit_rsp[UNIT_BUF]),
      .irq_event      (unit_irq[UNIT_BUF]),
      .held_query_valid(held_query_valid),
      .held_query     (held_query),
      .held_answer_valid(held_answer_valid),
      .held_answer    (held_answer)
  );

  bcf_voq_ctl #(
      .CFG(CFG)
  ) u_voq_ctl (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .csr               (unit_csr),
      .tbl_req_valid     (tbl_req_valid),
      .tbl_req           (tbl_req),
      .tbl_rsp_valid     (unit_rsp_valid[UNIT_VOQ]),
      .tbl_rsp           (unit_rsp[UNIT_VOQ]),
      .irq_event         (unit_irq[UNIT_VOQ]),
      .held_query_valid  (held_query_valid),
      .held_query        (held_query),
      .held_answer_valid (held_answer_valid),
      .held_answer       (held_answer),
      .enq_valid         (enq_valid),
      .enq               (enq),
      .job_report_valid  (job_report_valid),
      .job_report        (job_report),
      .release_valid     (release_valid),
      .release_ready     (release_ready),
      .release_voq       (release_voq),
      .grant_valid       (grant_valid),
      .grant_ready       (grant_ready),
      .grant             (grant),
      .restart_valid     (restart_valid),
      .restart           (restart),
      .restart_done_valid(restart_done_valid),
      .restart_done      (restart_done),
      .link_down_event   (link_down_event),
      .reach_vec         (reach_vec),
      .peer_known        (peer_known),
      .flush_valid       (voq_flush_valid),
      .flush_ready       (voq_flush_ready),
      .flush             (flush),
      .flush_done        (voq_flush_done),
      .elig_valid        (elig_valid),
      .elig_ready        (elig_ready),
      .elig              (elig),
      .msg_out_valid     (status_msg_valid),
      .msg_out_ready     (status_msg_ready),
      .msg_out           (status_msg)
  );

  bcf_ing_sched #(
      .CFG(CFG)
  ) u_ing_sched (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .csr              (unit_csr),
      .elig_valid       (elig_valid),
      .elig_ready       (elig_ready),
      .elig             (elig),
      .ready_vec        (ready_vec),
      .peer_known       (peer_known),
      .job_valid        (job_valid),
      .job_ready        (job_ready),
      .job              (job),
      .job_stop         (job_stop),
      .mcast_enq_valid  (mcast_enq_valid),
      .mcast_enq        (mcast_enq),
      .mcast_full       (mcast_full),
      .mcast_job_valid  (mcast_job_valid),
      .mcast_job_ready  (mcast_job_ready),
      .mcast_job        (mcast_job),
      .mcast_flush_valid(mcast_flush_valid),
      .mcast_flush      (flush),
      .mcast_flush_done (mcast_flush_done),
      .row_valid        (row_valid),
      .row_ready        (row_ready),
      .row              (row),
      .job_report_valid (job_report_valid),
      .job_report       (job_report),
      .release_valid    (release_valid),
      .release_ready    (release_ready),
      .release_voq      (release_voq),
      .data_cell_valid  (data_cell_valid),
      .data_cell_ready  (data_cell_ready),
      .data_cell        (data_cell),
      .restart_valid    (restart_valid),
      .restart          (restart),
      .peer_inc         (peer_inc),
      .restart_done_valid(restart_done_valid),
      .restart_done     (restart_done),
      .tbl_req_valid    (tbl_req_valid),
      .tbl_req          (tbl_req),
      .tbl_rsp_valid    (unit_rsp_valid[UNIT_SCHED]),
      .tbl_rsp          (unit_rsp[UNIT_SCHED]),
      .irq_event        (unit_irq[UNIT_SCHED]),
      .init_done        (sched_init_done)
  );

  // Fabric side
  // No new data cell enters spray while the node is paused. The packer holds its cells meanwhile.
  logic spray_cell_valid;
  logic spray_cell_ready;

  assign spray_cell_valid = data_cell_valid && unit_csr.enable;
  assign data_cell_ready  = spray_cell_ready && unit_csr.enable;

  logic [NODES-1:0] spray_ready_vec;
  logic [NODES-1:0] spray_reach_vec;

  bcf_spray #(
      .CFG(CFG)
  ) u_spray (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .csr            (unit_csr),
      .data_cell_valid(spray_cell_valid),
      .data_cell_ready(spray_cell_ready),
      .data_cell      (data_cell),
      .ctl_cell_valid (ctl_cell_valid),
      .ctl_cell_ready (ctl_cell_ready),
      .ctl_cell       (ctl_cell),
      .ready_vec      (spray_ready_vec),
      .reach_vec      (spray_reach_vec),
      .link_state     (link_state),
      .flush_links    (link_flush),
      .tx_data_valid  (link_tx_data_valid),
      .tx_data_ready  (link_tx_data_ready),
      .tx_data        (link_tx_data),
      .tx_ctl_valid   (link_tx_ctl_valid),
      .tx_ctl_ready   (link_tx_ctl_ready),
      .tx_ctl         (link_tx_ctl),
      .tx_queues_empty(tx_queues_empty),
      .tbl_req_valid  (tbl_req_valid),
      .tbl_req        (tbl_req),
      .tbl_rsp_valid  (unit_rsp_valid[UNIT_SPRAY]),
      .tbl_rsp        (unit_rsp[UNIT_SPRAY]),
      .irq_event      (unit_irq[UNIT_SPRAY])
  );

  // Vectors after a change of mode
  // The links clear their reachability at the end of the first cycle of a new mode and spray
  // registers the vectors a cycle later, so for two cycles the vectors still show the old mode. We
  // hold them at 0 meanwhile, because admission reopens in the first of those cycles and a packet
  // admitted for a node that the new mode does not reach would stay queued.
  localparam int unsigned VECTOR_DELAY = 2;

  bcf_mode_e [VECTOR_DELAY-1:0] mode_delayed;
  logic                         mode_settling;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      mode_delayed <= {VECTOR_DELAY{MODE_FABRIC}};
    end else begin
      mode_delayed <= {mode_delayed[VECTOR_DELAY-2:0], csr.mode};
    end
  end

  always_comb begin
    mode_settling = 1'b0;
    for (int stage = 0; stage < VECTOR_DELAY; stage++) begin
      mode_settling |= mode_delayed[stage] != csr.mode;
    end
  end

  assign ready_vec = mode_settling ? '0 : spray_ready_vec;
  assign reach_vec = mode_settling ? '0 : spray_reach_vec;

  for (genvar link = 0; link < LINKS; link++) begin : g_link
    bcf_word_t tx_word;
    bcf_word_t rx_word;
    logic      link_tx_valid;

    assign rx_word.data   = rx_data[link];
    assign rx_word.start  = rx_start[link];
    // Nothing is sent and nothing is heard before NODE_CFG is written
    assign tx_valid[link] = link_tx_valid && running;
    assign tx_start[link] = tx_word.start && link_tx_valid && running;
    assign tx_data[link]  = tx_valid[link] ? tx_word.data : '0;

    bcf_link #(
        .CFG    (CFG),
        .LINK_ID(link)
    ) u_link (
        .clk          (clk),
        .rst_n        (core_rst_n),
        .csr          (unit_csr),
        .tx_data_valid(link_tx_data_valid[link]),
        .tx_data_ready(link_tx_data_ready[link]),
        .tx_data      (link_tx_data[link]),
        .tx_ctl_valid (link_tx_ctl_valid[link]),
        .tx_ctl_ready (link_tx_ctl_ready[link]),
        .tx_ctl       (link_tx_ctl[link]),
        .tx_valid     (link_tx_valid),
        .tx           (tx_word),
        .rx_valid     (rx_valid[link] && running),
        .rx           (rx_word),
        .rx_pcs_ok    (rx_pcs_ok[link]),
        .rx_data_valid(link_rx_data_valid[link]),
        .rx_data_ready(link_rx_data_ready[link]),
        .rx_data      (link_rx_data[link]),
        .rx_ctl_valid (link_rx_ctl_valid[link]),
        .rx_ctl_ready (link_rx_ctl_ready[link]),
        .rx_ctl       (link_rx_ctl[link]),
        .state        (link_state[link]),
        .tbl_req_valid(tbl_req_valid),
        .tbl_req      (tbl_req),
        .tbl_rsp_valid(unit_rsp_valid[UNIT_LINK+link]),
        .tbl_rsp      (unit_rsp[UNIT_LINK+link]),
        .irq_event    (unit_irq[UNIT_LINK+link])
    );
  end

  // A local link-down sends status vectors to every node
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      link_up_q <= '0;
      link_down_event <= 1'b0;
    end else begin
      link_up_q <= link_up;
      link_down_event <= |(link_up_q & ~link_up);
    end
  end

  bcf_ctl #(
      .CFG(CFG)
  ) u_ctl (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .csr             (unit_csr),
      .status_msg_valid(status_msg_valid),
      .status_msg_ready(status_msg_ready),
      .status_msg      (status_msg),
      .grant_msg_valid (grant_msg_valid),
      .grant_msg_ready (grant_msg_ready),
      .grant_msg       (grant_msg),
      .reach_vec       (reach_vec),
      .ctl_cell_valid  (ctl_cell_valid),
      .ctl_cell_ready  (ctl_cell_ready),
      .ctl_cell        (ctl_cell),
      .rx_ctl_valid    (link_rx_ctl_valid),
      .rx_ctl_ready    (link_rx_ctl_ready),
      .rx_ctl          (link_rx_ctl),
      .grant_valid     (grant_valid),
      .grant_ready     (grant_ready),
      .grant           (grant),
      .credit_msg_valid(credit_msg_valid),
      .credit_msg_ready(credit_msg_ready),
      .credit_msg      (credit_msg),
      .restart_valid   (restart_valid),
      .restart         (restart),
      .peer_inc        (peer_inc),
      .peer_known      (peer_known),
      .awaiting_answer (awaiting_answer),
      .tbl_req_valid   (tbl_req_valid),
      .tbl_req         (tbl_req),
      .tbl_rsp_valid   (unit_rsp_valid[UNIT_CTL]),
      .tbl_rsp         (unit_rsp[UNIT_CTL]),
      .irq_event       (unit_irq[UNIT_CTL])
  );

  // Data cells of a peer are taken only once it has answered our announce. Until then they may be
  // meant for an earlier incarnation of ours that had the same value.
  assign data_peer_known = peer_known & ~awaiting_answer;

  // Egress
  // The beat fields are zero while TVALID is low, so the stream is quiet in reset as well
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic [PORT_W-1:0] dest;
    bcf_out_user_t     user;
  } egress_beat_t;

  logic         egress_valid;
  egress_beat_t egress_beat;

  assign m_axis_tvalid = egress_valid && rst_n;
  assign {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tdest, m_axis_tuser} =
      m_axis_tvalid ? egress_beat : '0;

  bcf_egr_reord #(
      .CFG(CFG)
  ) u_egr_reord (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .csr           (unit_csr),
      .rx_data_valid (link_rx_data_valid),
      .rx_data_ready (link_rx_data_ready),
      .rx_data       (link_rx_data),
      .peer_inc      (peer_inc),
      .peer_known    (data_peer_known),
      .restart_valid (restart_valid),
      .restart       (restart),
      .consume_valid (consume_valid),
      .consume       (consume),
      .released_valid(released_valid),
      .released_ready(released_ready),
      .released      (released),
      .store_rd_valid(store_rd_valid),
      .store_rd      (store_rd),
      .store_data    (store_data),
      .free_valid    (free_valid),
      .free          (free),
      .init_done     (reord_init_done),
      .tbl_req_valid (tbl_req_valid),
      .tbl_req       (tbl_req),
      .tbl_rsp_valid (unit_rsp_valid[UNIT_REORD]),
      .tbl_rsp       (unit_rsp[UNIT_REORD]),
      .irq_event     (unit_irq[UNIT_REORD])
  );

  bcf_egr_reasm #(
      .CFG(CFG)
  ) u_egr_reasm (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .csr            (unit_csr),
      .released_valid (released_valid),
      .released_ready (released_ready),
      .released       (released),
      .store_rd_valid (store_rd_valid),
      .store_rd       (store_rd),
      .store_data     (store_data),
      .free_valid     (free_valid),
      .free           (free),
      .pkt_event_valid(pkt_event_valid),
      .pkt_event      (pkt_event),
      .flow_waiting   (flow_waiting),
      .restart_valid  (restart_valid),
      .restart        (restart),
      .init_done      (reasm_init_done),
      .m_axis_tvalid  (egress_valid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (egress_beat.data),
      .m_axis_tkeep   (egress_beat.keep),
      .m_axis_tlast   (egress_beat.last),
      .m_axis_tdest   (egress_beat.dest),
      .m_axis_tuser   (egress_beat.user),
      .tbl_req_valid  (tbl_req_valid),
      .tbl_req        (tbl_req),
      .tbl_rsp_valid  (unit_rsp_valid[UNIT_REASM]),
      .tbl_rsp        (unit_rsp[UNIT_REASM]),
      .irq_event      (unit_irq[UNIT_REASM])
  );

  bcf_egr_credit #(
      .CFG(CFG)
  ) u_egr_credit (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .csr             (unit_csr),
      .tbl_req_valid   (tbl_req_valid),
      .tbl_req         (tbl_req),
      .tbl_rsp_valid   (unit_rsp_valid[UNIT_CREDIT]),
      .tbl_rsp         (unit_rsp[UNIT_CREDIT]),
      .irq_event       (unit_irq[UNIT_CREDIT]),
      .credit_msg_valid(credit_msg_valid),
      .credit_msg_ready(credit_msg_ready),
      .credit_msg      (credit_msg),
      .consume_valid   (consume_valid),
      .consume         (consume),
      .free_valid      (free_valid),
      .free            (free),
      .pkt_event_valid (pkt_event_valid),
      .pkt_event       (pkt_event),
      .restart_valid   (restart_valid),
      .restart         (restart),
      .grant_msg_valid (grant_msg_valid),
      .grant_msg_ready (grant_msg_ready),
      .grant_msg       (grant_msg),
      .flow_waiting    (flow_waiting),
      .init_done       (credit_init_done)
  );

  // Assertions
`ifndef SYNTHESIS
  one_table_answer :
  assert property (@(posedge clk) disable iff (!core_rst_n) $onehot0(unit_rsp_valid));
  no_ingress_in_reset :
  assert property (@(posedge clk) !core_rst_n |-> !s_axis_tready);
  no_ingress_before_ready :
  assert property (@(posedge clk) disable iff (!core_rst_n) !init_done || !running |-> !s_axis_tready);
  intake_closes_at_packet_end :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    !csr.enable && !intake_packet |-> !s_axis_tready);
  no_egress_in_reset :
  assert property (@(posedge clk) !core_rst_n |-> !m_axis_tvalid && m_axis_tdata == '0);
  no_cell_to_spray_paused :
  assert property (@(posedge clk) disable iff (!core_rst_n) !unit_csr.enable |-> !spray_cell_valid);
  vectors_clear_after_mode_change :
  assert property (@(posedge clk) disable iff (!core_rst_n)
    mode_delayed[0] != csr.mode |-> ##VECTOR_DELAY spray_ready_vec == '0 && spray_reach_vec == '0);
`endif

endmodule
