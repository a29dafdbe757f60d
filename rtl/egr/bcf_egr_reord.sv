// Egress reorder unit: cell store, segment maps and per-source in-order release
//
// We take one good data cell per cycle from the 12 link RX FIFOs in turn, check it, write it into the
// store and parse its segment headers on the way to the window. The window releases each source's cells
// in sequence order toward bcf_egr_reasm, which reads the cells through two store read ports and returns
// them with free events. Counters sit in table EGR, indices 0x0000 to 0x000C.
module bcf_egr_reord
  import bcf_pkg::*;
  import bcf_egr_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter type cell_t = bcf_cell_t,
    parameter type consume_t = bcf_consume_t,
    parameter type release_t = bcf_release_t,
    parameter type store_rd_t = bcf_store_rd_t,
    parameter type cell_free_t = bcf_cell_free_t,
    parameter type restart_t = bcf_restart_t,
    parameter type tbl_req_t = bcf_tbl_req_t,
    parameter type tbl_rsp_t = bcf_tbl_rsp_t
) (
    input logic     clk,
    input logic     rst_n,
    input bcf_csr_t csr,

    input  logic  [LINKS-1:0] rx_data_valid,
    output logic  [LINKS-1:0] rx_data_ready,
    input  cell_t [LINKS-1:0] rx_data,

    input logic [NODES-1:0][INC_W-1:0] peer_inc,
    input logic [NODES-1:0]            peer_known,

    input logic     restart_valid,
    input restart_t restart,

    output logic     consume_valid,
    output consume_t consume,

    output logic     released_valid,
    input  logic     released_ready,
    output release_t released,

    input  logic      [STORE_RD_PORTS-1:0]             store_rd_valid,
    input  store_rd_t [STORE_RD_PORTS-1:0]             store_rd,
    output logic      [STORE_RD_PORTS-1:0][CELL_W-1:0] store_data,

    input logic       free_valid,
    // The port of a freed cell is for bcf_egr_credit
    /* verilator lint_off UNUSEDSIGNAL */
    input cell_free_t free,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic init_done,

    input  logic                     tbl_req_valid,
    input  tbl_req_t                 tbl_req,
    output logic                     tbl_rsp_valid,
    output tbl_rsp_t                 tbl_rsp,
    output logic     [IRQ_COUNT-1:0] irq_event
);

  localparam int unsigned SOURCES = CFG.flows / (PORTS * CLASSES);

  // Peer incarnations and restarts are taken a cycle late, all together, so that the incarnation checks
  // start from flops instead of from the ports
  logic     [NODES-1:0][INC_W-1:0] peer_inc_q;
  logic     [NODES-1:0]            peer_known_q;
  logic                            restart_valid_q;
  restart_t                        restart_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_inc_q      <= '0;
      peer_known_q    <= '0;
      restart_valid_q <= 1'b0;
      restart_q       <= '0;
    end else begin
      peer_inc_q      <= peer_inc;
      peer_known_q    <= peer_known;
      restart_valid_q <= restart_valid;
      restart_q       <= restart;
    end
  end

  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------

  logic              pipe_go;
  logic [ LINKS-1:0] link_grant;
  logic              a_load;
  logic              a_valid;
  logic [CELL_W-1:0] a_cell;

  bcf_rr_arb #(
      .N(LINKS)
  ) u_links (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rx_data_valid),
      .advance(a_load),
      .grant  (link_grant)
  );

  assign a_load = init_done && (!a_valid || pipe_go);
  assign rx_data_ready = a_load ? link_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
    end else if (a_load) begin
      a_valid <= |rx_data_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (a_load) begin
      a_cell <= '0;
      for (int link = 0; link < LINKS; link++) begin
        if (link_grant[link]) begin
          a_cell <= rx_data[link].data;
        end
      end
    end
  end

  // A: header checks, in the order the counters list them
  bcf_cell_hdr_t             a_header;
  logic                      a_drop_enable;
  logic                      a_drop_range;
  logic                      a_drop_node;
  logic                      a_drop_inc;
  logic                      a_pass;
  logic          [STORE_W:0] mcast_used;
  logic                      a_mcast_full;
  logic                      a_stored;

  assign a_header = bcf_cell_hdr_t'(a_cell[WORD_W-1:0]);

  assign a_drop_enable = !csr.enable;
  assign a_drop_range = !a_drop_enable && 32'(a_header.src) >= SOURCES;
  assign a_drop_node = !a_drop_enable && !a_drop_range &&
      (a_header.dst != csr.node || a_header.kind != KIND_DATA);
  assign a_drop_inc = !a_drop_enable && !a_drop_range && !a_drop_node &&
      !(peer_known_q[a_header.src] && peer_inc_q[a_header.src] == a_header.src_inc &&
        a_header.dst_inc == csr.incarnation);
  assign a_pass = !(a_drop_enable || a_drop_range || a_drop_node || a_drop_inc);
  assign a_mcast_full = a_header.mcast && mcast_used >= (STORE_W + 1)'(csr.mcast_share);
  assign a_stored = a_pass && !a_mcast_full;

  // B: the store write
  logic                           b_valid;
  logic             [ CELL_W-1:0] b_cell;
  bcf_arrival_tag_t               b_tag;
  bcf_arrival_tag_t               b_tag_out;
  logic                           store_write_valid;
  logic                           store_write_done;
  logic                           store_write_full;
  logic             [STORE_W-1:0] store_write_slot;
  logic                           arrival_in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else if (pipe_go) begin
      b_valid <= a_valid && a_pass;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_go) begin
      b_cell        <= a_cell;
      b_tag         <= '0;
      b_tag.src     <= a_header.src;
      b_tag.seq     <= a_header.seq;
      b_tag.src_inc <= a_header.src_inc;
      b_tag.mcast   <= a_header.mcast;
      b_tag.port    <= a_header.port;
      b_tag.tc      <= a_header.tc;
      b_tag.vcount  <= a_header.vcount;
      b_tag.empty   <= a_stored ? EMPTY_NONE : EMPTY_MCAST;
    end
  end

  // A cell that finds no free store cell at all becomes an empty entry
  assign store_write_valid = b_valid && b_tag.empty == EMPTY_NONE && arrival_in_ready && !store_write_full;
  assign pipe_go = arrival_in_ready &&
      !(b_valid && b_tag.empty == EMPTY_NONE && !store_write_full && !store_write_done);

  always_comb begin
    b_tag_out = b_tag;
    if (b_tag.empty == EMPTY_NONE && store_write_full) begin
      b_tag_out.empty = EMPTY_FULL;
    end
    b_tag_out.slot = store_write_slot;
  end

  // Multicast cells held in the store
  logic mcast_in;
  logic mcast_out;
  logic mcast_back;
  logic local_free_valid;
  logic local_free_ready;
  logic [STORE_W-1:0] local_free_slot;
  logic local_free_mcast;

  // A multicast cell is counted from the check on, so the next cell sees it, and given back if the
  // store turns out to be full
  assign mcast_in = pipe_go && a_valid && a_stored && a_header.mcast;
  assign mcast_out = local_free_valid && local_free_ready && local_free_mcast;
  assign mcast_back = pipe_go && b_valid && b_tag.mcast && b_tag.empty == EMPTY_NONE && store_write_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mcast_used <= '0;
    end else begin
      mcast_used <= mcast_used + (STORE_W + 1)'(mcast_in) - (STORE_W + 1)'(free_valid && free.mcast) -
          (STORE_W + 1)'(mcast_out) - (STORE_W + 1)'(mcast_back);
    end
  end

  // Store
  logic [STORE_RD_PORTS-1:0][STORE_W-1:0] store_read_slot;
  logic [STORE_W:0] free_cells;

  always_comb begin
    for (int port = 0; port < STORE_RD_PORTS; port++) begin
      store_read_slot[port] = store_rd[port].slot;
    end
  end

  bcf_egr_store #(
      .CFG(CFG)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .write_valid     (store_write_valid),
      .write_data      (b_cell),
      .write_done      (store_write_done),
      .write_full      (store_write_full),
      .write_slot      (store_write_slot),
      .read_valid      (store_rd_valid),
      .read_slot       (store_read_slot),
      .read_data       (store_data),
      .free_valid      (free_valid),
      .free_slot       (free.slot),
      .local_free_valid(local_free_valid),
      .local_free_slot (local_free_slot),
      .local_free_ready(local_free_ready),
      .free_cells      (free_cells)
  );

  // Segment maps
  bcf_cell_hdr_t    b_header;
  logic             parsed_valid;
  bcf_arrival_tag_t parsed_tag;
  bcf_segmap_t      parsed_segmap;
  bcf_arrival_t     arrival;
  logic             arrival_valid;
  logic             arrival_ready;
  bcf_arrival_t     arrival_head;

  bcf_egr_segparse #(
      .tag_t(bcf_arrival_tag_t)
  ) u_parse (
      .clk         (clk),
      .rst_n       (rst_n),
      .advance     (pipe_go),
      .in_valid    (b_valid),
      .in_tag      (b_tag_out),
      .in_payload  (b_cell[CELL_W-1:WORD_W]),
      .in_len      (b_header.len),
      .in_first_seg(b_header.first_seg),
      .out_valid   (parsed_valid),
      .out_tag     (parsed_tag),
      .out_segmap  (parsed_segmap)
  );

  assign b_header = bcf_cell_hdr_t'(b_cell[WORD_W-1:0]);
  assign arrival  = '{tag: parsed_tag, segmap: parsed_segmap};

  bcf_fifo #(
      .data_t(bcf_arrival_t),
      .DEPTH (4)
  ) u_arrivals (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (parsed_valid && pipe_go),
      .in_ready   (arrival_in_ready),
      .in         (arrival),
      .out_valid  (arrival_valid),
      .out_ready  (arrival_ready),
      .out        (arrival_head),
      .count      (),
      .almost_full()
  );

  // ---------------------------------------------------------------------------
  // Window and release
  // ---------------------------------------------------------------------------

  logic                        map_write;
  logic          [STORE_W-1:0] map_slot;
  bcf_cell_map_t               map_data;
  logic                        run_valid;
  logic                        run_room;
  bcf_run_t                    run;
  logic                        drop_incarnation;
  logic                        drop_stale;
  logic                        drop_duplicate;
  logic                        empty_mcast;
  logic                        empty_full;
  logic                        skip_timeout;
  logic                        skip_beyond;
  logic                        restart_free;

  bcf_egr_window #(
      .CFG      (CFG),
      .consume_t(consume_t),
      .restart_t(restart_t)
  ) u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr             (csr),
      .arrival_valid   (arrival_valid),
      .arrival_ready   (arrival_ready),
      .arrival         (arrival_head),
      .peer_inc        (peer_inc_q),
      .peer_known      (peer_known_q),
      .local_free_valid(local_free_valid),
      .local_free_ready(local_free_ready),
      .local_free_slot (local_free_slot),
      .local_free_mcast(local_free_mcast),
      .map_write       (map_write),
      .map_slot        (map_slot),
      .map_data        (map_data),
      .consume_valid   (consume_valid),
      .consume         (consume),
      .restart_valid   (restart_valid_q),
      .restart         (restart_q),
      .run_valid       (run_valid),
      .run_room        (run_room),
      .run             (run),
      .init_done       (init_done),
      .drop_incarnation(drop_incarnation),
      .drop_stale      (drop_stale),
      .drop_duplicate  (drop_duplicate),
      .empty_mcast     (empty_mcast),
      .empty_full      (empty_full)
  );

  bcf_egr_release #(
      .CFG      (CFG),
      .release_t(release_t)
  ) u_release (
      .clk           (clk),
      .rst_n         (rst_n),
      .run_valid     (run_valid),
      .run_room      (run_room),
      .run           (run),
      .map_write     (map_write),
      .map_slot      (map_slot),
      .map_data      (map_data),
      .released_valid(released_valid),
      .released_ready(released_ready),
      .released      (released),
      .skip_timeout  (skip_timeout),
      .skip_beyond   (skip_beyond),
      .restart_free  (restart_free)
  );

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  typedef enum int unsigned {
    COUNT_RECEIVED     = 0,
    COUNT_INCARNATION  = 1,
    COUNT_OTHER_NODE   = 2,
    COUNT_OUT_OF_RANGE = 3,
    COUNT_STALE        = 4,
    COUNT_DUPLICATE    = 5,
    COUNT_DISABLED     = 6,
    COUNT_SKIP_TIMEOUT = 7,
    COUNT_SKIP_BEYOND  = 8,
    COUNT_EMPTY_MCAST  = 9,
    COUNT_EMPTY_FULL   = 10,
    COUNT_RESTART_FREE = 11,
    COUNTERS           = 12
  } counter_e;

  localparam int unsigned GAUGE_INDEX = COUNTERS;

  logic [COUNTERS-1:0][1:0] increment;
  logic [COUNTERS-1:0][1:0] increment_q;
  logic [COUNTERS-1:0][31:0] counter;
  logic a_taken;

  assign a_taken = a_valid && pipe_go;

  always_comb begin
    increment                     = '0;
    increment[COUNT_RECEIVED]     = 2'(a_taken);
    increment[COUNT_INCARNATION]  = 2'(a_taken && a_drop_inc) + 2'(drop_incarnation);
    increment[COUNT_OTHER_NODE]   = 2'(a_taken && a_drop_node);
    increment[COUNT_OUT_OF_RANGE] = 2'(a_taken && a_drop_range);
    increment[COUNT_STALE]        = 2'(drop_stale);
    increment[COUNT_DUPLICATE]    = 2'(drop_duplicate);
    increment[COUNT_DISABLED]     = 2'(a_taken && a_drop_enable);
    increment[COUNT_SKIP_TIMEOUT] = 2'(skip_timeout);
    increment[COUNT_SKIP_BEYOND]  = 2'(skip_beyond);
    increment[COUNT_EMPTY_MCAST]  = 2'(empty_mcast);
    increment[COUNT_EMPTY_FULL]   = 2'(empty_full);
    increment[COUNT_RESTART_FREE] = 2'(restart_free);
  end

  // Counters add the events of the cycle before, so the adders start from flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      increment_q <= '0;
      counter     <= '0;
    end else begin
      increment_q <= increment;
      for (int index = 0; index < COUNTERS; index++) begin
        counter[index] <= counter[index] + 32'(increment_q[index]);
      end
    end
  end

  // Table port: our part of EGR is indices 0x0000 to 0x00FF
  logic             tbl_ours;
  logic [STORE_W:0] used_cells;

  assign tbl_ours = tbl_req_valid && tbl_req.table_id == TABLE_EGR_COUNTERS && tbl_req.index[15:8] == '0;
  assign used_cells = (STORE_W + 1)'(CFG.store_cells) - free_cells;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp_valid <= 1'b0;
      tbl_rsp       <= '0;
    end else begin
      tbl_rsp_valid <= tbl_ours;
      tbl_rsp.error <= tbl_req.write || 32'(tbl_req.index) > GAUGE_INDEX;
      if (tbl_req.write || 32'(tbl_req.index) > GAUGE_INDEX) begin
        tbl_rsp.rdata <= '0;
      end else if (32'(tbl_req.index) == GAUGE_INDEX) begin
        tbl_rsp.rdata <= {16'd0, 16'(used_cells), 16'd0, 16'(free_cells)};
      end else begin
        tbl_rsp.rdata <= 64'(counter[tbl_req.index[3:0]]);
      end
    end
  end

  // Interrupt causes
  always_comb begin
    irq_event = '0;
    // Cells dropped while ENABLE is 0 are counted without a cause
    irq_event[IRQ_DROP] = a_taken && !a_pass && !a_drop_enable || drop_incarnation || drop_stale
        || drop_duplicate || empty_mcast || empty_full;
    irq_event[IRQ_REORDER_SKIP] = skip_timeout || skip_beyond;
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar link = 0; link < LINKS; link++) begin : g_link_checks
    rx_data_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      rx_data_valid[link] && !rx_data_ready[link] |=> rx_data_valid[link] && $stable(
        rx_data[link]
    ));
  end
  one_link_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rx_data_valid & rx_data_ready));
  mcast_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(mcast_used) <= CFG.store_cells);
  no_release_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !released_valid);
`endif

endmodule
