// Egress reassembly and transmit
//
// Released cells go through the per-flow context pipeline, which turns them into packet and drop
// descriptors on 128 queues by port and class. The queues feed a transmitter that reads the cells
// through the two store read ports, packs them into beats on the egress stream and frees every cell
// once the piece that reaches its end has gone. Counters sit in table EGR, indices 0x0100 to 0x012F.
module bcf_egr_reasm
  import bcf_pkg::*;
  import bcf_egr_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter type release_t = bcf_release_t,
    parameter type store_rd_t = bcf_store_rd_t,
    parameter type cell_free_t = bcf_cell_free_t,
    parameter type pkt_event_t = bcf_pkt_event_t,
    parameter type restart_t = bcf_restart_t,
    parameter type tbl_req_t = bcf_tbl_req_t,
    parameter type tbl_rsp_t = bcf_tbl_rsp_t,
    localparam int unsigned SOURCES = CFG.flows / (PORTS * CLASSES)
) (
    input logic     clk,
    input logic     rst_n,
    input bcf_csr_t csr,

    input  logic     released_valid,
    output logic     released_ready,
    input  release_t released,

    output logic      [STORE_RD_PORTS-1:0]             store_rd_valid,
    output store_rd_t [STORE_RD_PORTS-1:0]             store_rd,
    input  logic      [STORE_RD_PORTS-1:0][CELL_W-1:0] store_data,

    output logic       free_valid,
    output cell_free_t free,

    output logic       pkt_event_valid,
    output pkt_event_t pkt_event,

    input logic     restart_valid,
    // Any new incarnation starts the source's contexts afresh
    /* verilator lint_off UNUSEDSIGNAL */
    input restart_t restart,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [CFG.flows-1:0] flow_waiting,

    output logic                       m_axis_tvalid,
    input  logic                       m_axis_tready,
    output logic          [DATA_W-1:0] m_axis_tdata,
    output logic          [KEEP_W-1:0] m_axis_tkeep,
    output logic                       m_axis_tlast,
    output logic          [PORT_W-1:0] m_axis_tdest,
    output bcf_out_user_t              m_axis_tuser,

    output logic init_done,

    input  logic                     tbl_req_valid,
    input  tbl_req_t                 tbl_req,
    output logic                     tbl_rsp_valid,
    output tbl_rsp_t                 tbl_rsp,
    output logic     [IRQ_COUNT-1:0] irq_event
);

  localparam int unsigned SRC_W = $clog2(SOURCES);
  localparam int unsigned FREE_RING = 8;
  localparam int unsigned FREE_W = $clog2(FREE_RING);

  // Releases in; skipped entries say nothing about a flow, drops go straight to the free ring
  logic     in_valid;
  logic     in_ready;
  release_t in_head;
  logic     cell_valid;
  logic     cell_ready;
  logic     drop_free;
  logic     free_room;

  bcf_fifo #(
      .data_t(release_t),
      .DEPTH (2)
  ) u_in (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (released_valid),
      .in_ready   (released_ready),
      .in         (released),
      .out_valid  (in_valid),
      .out_ready  (in_ready),
      .out        (in_head),
      .count      (),
      .almost_full()
  );

  assign cell_valid = in_valid && !in_head.skipped && !in_head.drop;
  assign drop_free = in_valid && in_head.drop && free_room;
  assign in_ready = in_head.skipped || in_head.drop && free_room || !in_head.skipped && !in_head.drop && cell_ready;

  // Source epochs move on at every restart
  logic [SOURCES-1:0][EPOCH_W-1:0] epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch <= '0;
    end else if (restart_valid && 32'(restart.node) < SOURCES) begin
      epoch[SRC_W'(restart.node)] <= epoch[SRC_W'(restart.node)] + 1'b1;
    end
  end

  // Contexts
  logic                      link_write;
  logic        [STORE_W-1:0] link_slot;
  logic        [STORE_W-1:0] link_next_in;
  logic                      action_valid;
  logic                      action_ready;
  bcf_action_t               action;
  logic                      discard_gap;
  logic                      discard_bad;
  logic                      discard_idle;
  logic        [        1:0] discard_restart;

  bcf_egr_flow #(
      .CFG      (CFG),
      .release_t(release_t)
  ) u_flow (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr            (csr),
      .epoch          (epoch),
      .flow_waiting   (flow_waiting),
      .cell_valid     (cell_valid),
      .cell_ready     (cell_ready),
      .entry          (in_head),
      .link_write     (link_write),
      .link_slot      (link_slot),
      .link_next      (link_next_in),
      .action_valid   (action_valid),
      .action_ready   (action_ready),
      .action         (action),
      .init_done      (init_done),
      .discard_gap    (discard_gap),
      .discard_bad    (discard_bad),
      .discard_idle   (discard_idle),
      .discard_restart(discard_restart)
  );

  // Cell chains
  logic               link_read;
  logic [STORE_W-1:0] link_addr;
  logic [STORE_W-1:0] link_next_out;

  bcf_ram_1r1w #(
      .WIDTH(STORE_W),
      .DEPTH(CFG.store_cells)
  ) u_links (
      .clk  (clk),
      .we   (link_write),
      .waddr(link_slot),
      .wdata(link_next_in),
      .re   (link_read),
      .raddr(link_addr),
      .rdata(link_next_out)
  );

  // Descriptor queues
  logic      desc_ready;
  logic      pick_valid;
  logic      pick_room;
  bcf_desc_t pick;

  assign action_ready = !action.desc_valid || desc_ready;
  assign pkt_event_valid = action_valid && action_ready && action.event_valid;
  assign pkt_event = pkt_event_t'(action.pkt_event);

  bcf_egr_queues #(
      .CFG(CFG)
  ) u_queues (
      .clk       (clk),
      .rst_n     (rst_n),
      .csr       (csr),
      .desc_valid(action_valid && action.desc_valid),
      .desc_ready(desc_ready),
      .desc      (action.desc),
      .out_valid (pick_valid),
      .out_room  (pick_room),
      .out       (pick)
  );

  // Transmitter
  logic          [             1:0]                   head_ready;
  bcf_piece_t    [             1:0]                   head_piece;
  logic          [             1:0][PAYLOAD_BITS-1:0] head_payload;
  logic          [             1:0][   PAYLOAD_W-1:0] head_len;
  logic          [             1:0]                   head_pop;
  logic          [             1:0]                   piece_free;
  bcf_piece_t    [             1:0]                   piece_free_info;
  bcf_beat_out_t                                      beat;
  logic                                               sent_valid;
  logic                                               sent_last;
  logic          [      PORT_W-1:0]                   sent_port;
  logic                                               sent_mcast;
  logic          [BEAT_BYTES_W-1:0]                   sent_bytes;

  bcf_egr_walk #(
      .CFG       (CFG),
      .store_rd_t(store_rd_t)
  ) u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .desc_push     (pick_valid),
      .desc_in       (pick),
      .desc_room     (pick_room),
      .link_read     (link_read),
      .link_addr     (link_addr),
      .link_next     (link_next_out),
      .store_rd_valid(store_rd_valid),
      .store_rd      (store_rd),
      .store_data    (store_data),
      .head_ready    (head_ready),
      .head_piece    (head_piece),
      .head_payload  (head_payload),
      .head_len      (head_len),
      .head_pop      (head_pop)
  );

  bcf_egr_beat u_beat (
      .clk         (clk),
      .rst_n       (rst_n),
      .head_ready  (head_ready),
      .head_piece  (head_piece),
      .head_payload(head_payload),
      .head_len    (head_len),
      .head_pop    (head_pop),
      .free_room   (free_room),
      .free_valid  (piece_free),
      .free_piece  (piece_free_info),
      .beat_valid  (m_axis_tvalid),
      .beat_ready  (m_axis_tready),
      .beat        (beat),
      .sent_valid  (sent_valid),
      .sent_last   (sent_last),
      .sent_port   (sent_port),
      .sent_mcast  (sent_mcast),
      .sent_bytes  (sent_bytes)
  );

  assign m_axis_tdata = beat.data;
  assign m_axis_tkeep = beat.keep;
  assign m_axis_tlast = beat.last;
  assign m_axis_tdest = beat.dest;
  assign m_axis_tuser = beat.user;

  // Frees: up to three a cycle in, one out
  logic       [     2:0] free_push;
  cell_free_t [     2:0] free_in;
  logic       [FREE_W:0] free_count;

  assign free_room = 32'(free_count) + 3 <= FREE_RING;

  always_comb begin
    for (int index = 0; index < 2; index++) begin
      free_push[index]     = piece_free[index];
      free_in[index]       = '0;
      free_in[index].slot  = piece_free_info[index].slot;
      free_in[index].port  = piece_free_info[index].port;
      free_in[index].mcast = piece_free_info[index].mcast;
    end
    free_push[2]     = drop_free;
    free_in[2]       = '0;
    free_in[2].slot  = in_head.slot;
    free_in[2].port  = in_head.flow.port;
    free_in[2].mcast = in_head.mcast;
  end

  bcf_egr_ring #(
      .data_t(cell_free_t),
      .DEPTH (FREE_RING),
      .PUSHES(3)
  ) u_frees (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (free_push),
      .in       (free_in),
      .out_valid(free_valid),
      .out_ready(1'b1),
      .out      (free),
      .count    (free_count)
  );

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  typedef enum int unsigned {
    COUNT_PACKETS       = 0,
    COUNT_BYTES         = 1,
    COUNT_MCAST_PACKETS = 2,
    COUNT_GAP           = 3,
    COUNT_BAD           = 4,
    COUNT_IDLE          = 5,
    COUNT_RESTART       = 6,
    COUNTERS            = 7
  } counter_e;

  localparam int unsigned PORT_PACKETS_INDEX = 'h10;
  localparam int unsigned PORT_BYTES_INDEX = 'h20;

  logic [COUNTERS-1:0][31:0] counter;
  logic [   PORTS-1:0][31:0] port_packets;
  logic [   PORTS-1:0][31:0] port_bytes;
  logic                      packet_sent;

  assign packet_sent = sent_valid && sent_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter      <= '0;
      port_packets <= '0;
      port_bytes   <= '0;
    end else begin
      counter[COUNT_PACKETS] <= counter[COUNT_PACKETS] + 32'(packet_sent);
      counter[COUNT_BYTES] <= counter[COUNT_BYTES] + (sent_valid ? 32'(sent_bytes) : '0);
      counter[COUNT_MCAST_PACKETS] <= counter[COUNT_MCAST_PACKETS] + 32'(packet_sent && sent_mcast);
      counter[COUNT_GAP] <= counter[COUNT_GAP] + 32'(discard_gap);
      counter[COUNT_BAD] <= counter[COUNT_BAD] + 32'(discard_bad);
      counter[COUNT_IDLE] <= counter[COUNT_IDLE] + 32'(discard_idle);
      counter[COUNT_RESTART] <= counter[COUNT_RESTART] + 32'(discard_restart);
      if (packet_sent) begin
        port_packets[sent_port] <= port_packets[sent_port] + 1'b1;
      end
      if (sent_valid) begin
        port_bytes[sent_port] <= port_bytes[sent_port] + 32'(sent_bytes);
      end
    end
  end

  // Table port: our part of EGR is indices 0x0100 to 0x01FF
  logic       tbl_ours;
  logic [7:0] tbl_index;
  logic       tbl_known;

  assign tbl_ours = tbl_req_valid && tbl_req.table_id == TABLE_EGR_COUNTERS && tbl_req.index[15:8] == 8'h01;
  assign tbl_index = tbl_req.index[7:0];
  assign tbl_known = 32'(tbl_index) < COUNTERS ||
      32'(tbl_index) >= PORT_PACKETS_INDEX && 32'(tbl_index) < PORT_PACKETS_INDEX + PORTS ||
      32'(tbl_index) >= PORT_BYTES_INDEX && 32'(tbl_index) < PORT_BYTES_INDEX + PORTS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp_valid <= 1'b0;
      tbl_rsp       <= '0;
    end else begin
      tbl_rsp_valid <= tbl_ours;
      tbl_rsp.error <= tbl_req.write || !tbl_known;
      tbl_rsp.rdata <= '0;
      if (!tbl_req.write && tbl_known) begin
        if (32'(tbl_index) < COUNTERS) begin
          tbl_rsp.rdata <= 64'(counter[tbl_index[2:0]]);
        end else if (32'(tbl_index) < PORT_BYTES_INDEX) begin
          tbl_rsp.rdata <= 64'(port_packets[tbl_index[3:0]]);
        end else begin
          tbl_rsp.rdata <= 64'(port_bytes[tbl_index[3:0]]);
        end
      end
    end
  end

  always_comb begin
    irq_event = '0;
    irq_event[IRQ_REASM_DISCARD] = discard_gap || discard_bad || discard_idle || discard_restart != '0;
  end

  // Assertions
`ifndef SYNTHESIS
  released_only_after_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) cell_valid && cell_ready |-> init_done);
  axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      {m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tdest, m_axis_tuser}
  ));
`endif

endmodule
