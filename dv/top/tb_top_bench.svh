// Clocks, the DUT, its drivers and monitors, and the steps every top-level test shares
  import bcf_pkg::*;
  import tb_top_pkg::*;
  import tb_top_access_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam logic [NODE_W-1:0] OWN_NODE = 6'd2;
  localparam logic [15:0] OWN_READY_BIT = 16'(1) << OWN_NODE;
  // A run that has not ended after this many core cycles fails
  localparam longint unsigned CYCLE_LIMIT_DEFAULT = 2_000_000;

  // Core cycles we allow from the end of a CTRL write until ENABLE has stopped new cells and TREADY

  localparam int unsigned ENABLE_LATENCY = 8;
`ifdef BCF_PNR
  localparam int unsigned BUFFERS = BCF_CFG_PNR.buffers;
  localparam int unsigned STORE_CELLS = BCF_CFG_PNR.store_cells;
`else
  localparam int unsigned BUFFERS = BCF_CFG_FULL.buffers;
  localparam int unsigned STORE_CELLS = BCF_CFG_FULL.store_cells;
`endif

  import "DPI-C" function int tb_top_error_count();
  import "DPI-C" function int tb_top_header_register(
    input int index,
    output string name,
    output int addr,
    output int reset,
    output int mask
  );
  import "DPI-C" function int tb_top_header_field(
    input int index,
    output int value
  );

  // Clocks and resets
  realtime clk_half = 1.0ns;
  realtime pclk_half = 2.5ns;
  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'b1;

  always #(clk_half) clk = !clk;
  always #(pclk_half) pclk = !pclk;

  // DUT ports
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic s_axis_tlast;
  logic [DATA_W-1:0] s_axis_tdata;
  logic [KEEP_W-1:0] s_axis_tkeep;
  bcf_in_user_t s_axis_tuser;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic m_axis_tlast;
  logic [DATA_W-1:0] m_axis_tdata;
  logic [KEEP_W-1:0] m_axis_tkeep;
  logic [PORT_W-1:0] m_axis_tdest;
  bcf_out_user_t m_axis_tuser;
  logic [LINKS-1:0] tx_valid;
  logic [LINKS-1:0] tx_start;
  logic [LINKS-1:0][WORD_W-1:0] tx_data;
  logic [LINKS-1:0] rx_valid;
  logic [LINKS-1:0] rx_start;
  logic [LINKS-1:0] rx_pcs_ok;
  logic [LINKS-1:0][WORD_W-1:0] rx_data;
  logic irq;

  tb_top_apb apb (.pclk(pclk));
  tb_top_core core (
      .clk(clk),
      .irq(irq)
  );
  tb_top_access regs;

  bcf_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .pclk         (pclk),
      .presetn      (apb.presetn),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tdest (m_axis_tdest),
      .m_axis_tuser (m_axis_tuser),
      .tx_valid     (tx_valid),
      .tx_start     (tx_start),
      .tx_data      (tx_data),
      .rx_valid     (rx_valid),
      .rx_start     (rx_start),
      .rx_pcs_ok    (rx_pcs_ok),
      .rx_data      (rx_data),
      .paddr        (apb.paddr),
      .psel         (apb.psel),
      .penable      (apb.penable),
      .pwrite       (apb.pwrite),
      .pwdata       (apb.pwdata),
      .prdata       (apb.prdata),
      .pstrb        (apb.pstrb),
      .pprot        (apb.pprot),
      .pready       (apb.pready),
      .pslverr      (apb.pslverr),
      .irq          (irq)
  );

  // Link partners and streams
  logic [INC_W-1:0] own_inc = '0;
  logic [LINKS-1:0] link_cut = '0;
  logic [LINKS-1:0] cells_allowed = '0;
  logic cut_allowed = 1'b0;
  logic [LINKS-1:0] hold_xoff_data = '0;
  logic [LINKS-1:0] corrupt_lcw = '0;
  int unsigned lcw_corrupted[LINKS];
  int unsigned keepalive_limit = 0;
  int unsigned lcw_seen[LINKS];
  longint unsigned last_out_lcw[LINKS];
  logic [LINKS-1:0] hold_control = '0;
  logic [LINKS-1:0] release_held = '0;
  logic [LINKS-1:0] drop_data = '0;
  logic peer_mode = 1'b0;
  logic [NODE_W-1:0] peer_node = 6'd5;
  int unsigned held_cells[LINKS];
  int unsigned released_cells[LINKS];
  int unsigned dropped_cells[LINKS];
  int unsigned peer_cells[LINKS];
  int unsigned data_cells_seen[LINKS];
  longint unsigned last_data_cycle[LINKS];

  for (genvar link = 0; link < LINKS; link++) begin : g_link
    tb_top_link #(
        .LINK(link)
    ) partner (
        .clk            (clk),
        .rst_n          (rst_n),
        .own_node       (OWN_NODE),
        .own_inc        (own_inc),
        .tx_valid       (tx_valid[link]),
        .tx_start       (tx_start[link]),
        .tx_data        (tx_data[link]),
        .rx_valid       (rx_valid[link]),
        .rx_start       (rx_start[link]),
        .rx_pcs_ok      (rx_pcs_ok[link]),
        .rx_data        (rx_data[link]),
        .cut            (link_cut[link]),
        .cells_allowed  (cells_allowed[link]),
        .cut_allowed    (cut_allowed),
        .hold_xoff_data (hold_xoff_data[link]),
        .corrupt_lcw    (corrupt_lcw[link]),
        .lcw_corrupted  (lcw_corrupted[link]),
        .keepalive_limit(keepalive_limit),
        .hold_control   (hold_control[link]),
        .release_held   (release_held[link]),
        .drop_data      (drop_data[link]),
        .peer_mode      (peer_mode),
        .peer_node      (peer_node),
        .held_cells     (held_cells[link]),
        .released_cells (released_cells[link]),
        .dropped_cells  (dropped_cells[link]),
        .peer_cells     (peer_cells[link]),
        .data_cells_seen(data_cells_seen[link]),
        .last_data_cycle(last_data_cycle[link]),
        .lcw_seen       (lcw_seen[link]),
        .last_out_lcw   (last_out_lcw[link])
    );
  end

  tb_top_stream stream (
      .clk          (clk),
      .rst_n        (rst_n),
      .own_node     (OWN_NODE),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tdest (m_axis_tdest),
      .m_axis_tuser (m_axis_tuser)
  );

  // Core-domain monitors
  bit not_configured = 1'b1;
  bit expect_tready = 1'b0;
  int unsigned core_resets = 0;
  longint unsigned reset_cycle = 0;
  int unsigned apb_resets = 0;

  longint unsigned last_class_cell[CLASSES];

  clocking core_cb @(posedge clk);
    default input #1step;
    input s_axis_tready, m_axis_tvalid, m_axis_tlast, m_axis_tdata, m_axis_tkeep, m_axis_tdest;
    input m_axis_tuser, tx_valid, tx_start, tx_data, irq, rst_n;
  endclocking

  function automatic string core_outputs_text();
    return $sformatf(
        "tready %b m_tvalid %b m_tlast %b m_tdata %0s m_tkeep %0s m_tdest %0d m_tuser %0d tx_valid %03h tx_start %03h tx_data %0s irq %b",
        s_axis_tready,
        m_axis_tvalid,
        m_axis_tlast,
        m_axis_tdata == '0 ? "0" : "not 0",
        m_axis_tkeep == '0 ? "0" : "not 0",
        m_axis_tdest,
        m_axis_tuser,
        tx_valid,
        tx_start,
        tx_data == '0 ? "0" : "not 0",
        irq
    );
  endfunction

  function automatic bit core_outputs_low();
    return s_axis_tready == 1'b0 && m_axis_tvalid == 1'b0 && m_axis_tlast == 1'b0 &&
        m_axis_tdata == '0 && m_axis_tkeep == '0 && m_axis_tdest == '0 && m_axis_tuser == '0 &&
        tx_valid == '0 && tx_start == '0 && tx_data == '0 && irq == 1'b0;
  endfunction

  always @(negedge rst_n) begin
    core_resets++;
    reset_cycle = core.cycle;
    not_configured = 1'b1;
    expect_tready = 1'b0;
    #0.05ns;
    if (!core_outputs_low()) begin
      fail_once(
          $sformatf("core reset %0d edge", core_resets), $sformatf(
          "as rst_n falls (reset %0d), core outputs not low: %s", core_resets, core_outputs_text()
          ));
    end
  end

  // Outputs are sampled just before each clock edge
  initial begin
    forever begin
      @(core_cb);
      if (!powered_up) continue;
      if (core_cb.rst_n !== 1'b1) begin
        if (!(core_cb.s_axis_tready == 1'b0 && core_cb.m_axis_tvalid == 1'b0 &&
              core_cb.m_axis_tlast == 1'b0 && core_cb.m_axis_tdata == '0 &&
              core_cb.m_axis_tkeep == '0 && core_cb.m_axis_tdest == '0 &&
              core_cb.m_axis_tuser == '0 && core_cb.tx_valid == '0 && core_cb.tx_start == '0 &&
              core_cb.tx_data == '0 && core_cb.irq == 1'b0)) begin
          fail_once($sformatf("core reset %0d cycle", core_resets), $sformatf(
                    "core outputs not low %0d cycles into core reset %0d: %s",
                    core.cycle - reset_cycle,
                    core_resets,
                    core_outputs_text()
                    ));
        end
      end
      // Each output gets its own report, so that one fault does not hide another
      if (not_configured && core_cb.s_axis_tready !== 1'b0) begin
        fail_once($sformatf("unconfigured tready %0d", core_resets), $sformatf(
                  "before NODE_CFG (reset %0d): s_axis_tready high", core_resets));
      end
      if (not_configured && core_cb.tx_valid !== '0) begin
        fail_once($sformatf("unconfigured tx_valid %0d", core_resets), $sformatf(
                  "before NODE_CFG (reset %0d): tx_valid %03h, the links must send nothing",
                  core_resets,
                  core_cb.tx_valid
                  ));
      end
      if (not_configured && (core_cb.m_axis_tvalid !== 1'b0 || core_cb.irq !== 1'b0)) begin
        fail_once($sformatf("unconfigured egress %0d", core_resets), $sformatf(
                  "before NODE_CFG (reset %0d): m_axis_tvalid %b irq %b, expected low",
                  core_resets,
                  core_cb.m_axis_tvalid,
                  core_cb.irq
                  ));
      end
      if (expect_tready && core_cb.s_axis_tready !== 1'b1) begin
        fail_once("tready", "s_axis_tready low while INIT_DONE, CONFIGURED and ENABLE are set");
      end
    end
  end

  // APB-domain monitors
  function automatic bit apb_outputs_low();
    return apb.pready == 1'b0 && apb.pslverr == 1'b0 && apb.prdata == '0;
  endfunction

  always @(negedge apb.presetn) begin
    apb_resets++;
    #0.05ns;
    if (!apb_outputs_low()) begin
      fail_once($sformatf("apb reset %0d edge", apb_resets), $sformatf(
                "pready, pslverr or prdata not low as presetn falls (APB reset %0d)", apb_resets));
    end
  end

  initial begin
    forever begin
      @(apb.cb);
      if (!powered_up) continue;
      if (apb.cb.presetn !== 1'b1 && !(apb.cb.pready == 1'b0 && apb.cb.pslverr == 1'b0 &&
                                       apb.cb.prdata == '0)) begin
        fail_once(
            $sformatf("apb reset %0d cycle", apb_resets), $sformatf(
            "pready, pslverr or prdata not low while presetn is low (APB reset %0d)", apb_resets));
      end
      if ($test$plusargs("trace_apb") && apb.psel === 1'b1) begin
        $display("[%0t] apb %b%b w%b a%04h wd%08h s%h | rdy %b err %b rd %08h rst %b", $realtime,
                 apb.psel, apb.penable, apb.pwrite, apb.paddr, apb.pwdata, apb.pstrb,
                 apb.cb.pready, apb.cb.pslverr, apb.cb.prdata, apb.cb.presetn);
      end
    end
  end

  // Cell stream checker. The data cells of each VOQ are put back in vcount order and their
  // payload is parsed as one byte stream of segment headers and padded packets.
  typedef struct {
    bit synced;
    logic [7:0] next_vcount;
    int unsigned remaining;
    logic [CELL_W-1:0] waiting[int unsigned];
  } voq_stream_t;

  voq_stream_t voq_streams[int unsigned];

  // Sequence numbers toward each destination, unicast and multicast together
  logic [SEQ_W-1:0] next_seq[int unsigned];
  bit seq_waiting[int unsigned][int unsigned];
  int unsigned cells_parsed = 0;
  int unsigned segments_parsed = 0;

  function automatic logic [7:0] payload_byte(input logic [CELL_W-1:0] cell_data,
                                              input int unsigned offset);
    return cell_data[8*(16+offset)+:8];
  endfunction

  function automatic void check_seq(input bcf_cell_hdr_t header);
    int unsigned dst;
    dst = int'(header.dst);
    if (!next_seq.exists(dst)) next_seq[dst] = '0;
    if (seq_waiting[dst].exists(int'(header.seq))) begin
      fail_once("cell seq duplicate", $sformatf(
                "data cell seq %0d toward node %0d sent twice", header.seq, dst));
    end
    seq_waiting[dst][int'(header.seq)] = 1'b1;
    while (seq_waiting[dst].exists(
        int'(next_seq[dst])
    )) begin
      seq_waiting[dst].delete(int'(next_seq[dst]));
      next_seq[dst]++;
    end
    if (seq_waiting[dst].size() > 256) begin
      fail_once("cell seq gap", $sformatf(
                "data cell seq %0d toward node %0d never sent while 256 later ones were",
                next_seq[dst],
                dst
                ));
      seq_waiting[dst].delete();
      next_seq[dst] = header.seq + 1'b1;
    end
  endfunction

  // A stream that lost its place picks up again at the next cell with a segment header
  function automatic void resync_streams();
    foreach (voq_streams[voq]) begin
      voq_streams[voq].synced = 1'b0;
      voq_streams[voq].waiting.delete();
    end
  endfunction

  function automatic void parse_cell(input int unsigned voq, input logic [CELL_W-1:0] cell_data);
    bcf_cell_hdr_t header;
    bcf_seg_hdr_t segment;
    int unsigned offset;
    int unsigned len;
    int unsigned take;
    int unsigned total;
    int unsigned id;
    bit first;
    string where_text;
    header = cell_data[WORD_W-1:0];
    len = int'(header.len);
    where_text = $sformatf(
        "VOQ %0d cell vcount %0d (len %0d, first_seg 0x%02h)",
        voq,
        header.vcount,
        len,
        header.first_seg
    );
    cells_parsed++;
    offset = 0;
    if (voq_streams[voq].remaining != 0) begin
      take   = voq_streams[voq].remaining < len ? voq_streams[voq].remaining : len;
      offset = take;
      voq_streams[voq].remaining -= take;
    end
    if (offset == len && header.first_seg != SEG_NONE) begin
      fail_once("cell first_seg none", $sformatf(
                "%s: no segment header starts in the cell, first_seg should be 0xFF", where_text));
    end
    first = 1'b1;
    while (offset < len) begin
      if (first && header.first_seg != offset) begin
        fail_once("cell first_seg", $sformatf(
                  "%s: the first segment header starts at offset %0d", where_text, offset));
      end
      first = 1'b0;
      for (int index = 0; index < 4; index++)
      segment[8*index+:8] = payload_byte(cell_data, offset + index);
      segments_parsed++;
      if (segment.mark != SEG_MARK || segment.rsvd != '0 || segment.len < PKT_MIN ||
          segment.len > PKT_MAX) begin
        fail_once("cell segment header", $sformatf(
                  "%s: bad segment header %08h at offset %0d", where_text, segment, offset));
        voq_streams[voq].remaining = 0;
        return;
      end
      if (offset + 8 <= len) begin
        for (int index = 0; index < 4; index++)
        id[8*index+:8] = payload_byte(cell_data, offset + 4 + index);
        if (stream.length_of.exists(id) && stream.length_of[id] != segment.len) begin
          fail_once("cell segment length", $sformatf(
                    "%s: segment header at offset %0d gives %0d bytes for packet %0d of %0d bytes",
                    where_text,
                    offset,
                    segment.len,
                    id,
                    stream.length_of[id]
                    ));
        end
      end
      total = 4 + 4 * ((int'(segment.len) + 3) / 4);
      if (offset + total <= len) begin
        offset += total;
      end else begin
        voq_streams[voq].remaining = offset + total - len;
        offset = len;
      end
    end
  endfunction

  initial begin
    logic [CELL_W-1:0] cell_data;
    bcf_cell_hdr_t header;
    int unsigned voq;
    forever begin
      @(core_cb);
      if (rst_n !== 1'b1) begin
        voq_streams.delete();
        next_seq.delete();
        seq_waiting.delete();
        sent_data_cells.delete();
        continue;
      end
      while (sent_data_cells.size() != 0) begin
        cell_data = sent_data_cells.pop_front();
        header = cell_data[WORD_W-1:0];
        check_seq(header);
        if (header.mcast) continue;
        last_class_cell[header.tc] = core.cycle;
        voq = int'({header.dst, header.port, header.tc});
        if (!voq_streams.exists(voq)) begin
          voq_streams[voq].synced = 1'b1;
          voq_streams[voq].next_vcount = '0;
          voq_streams[voq].remaining = 0;
        end
        if (!voq_streams[voq].synced) begin
          voq_streams[voq].next_vcount = header.vcount + 8'd1;
          if (header.first_seg == SEG_NONE || header.first_seg >= header.len) continue;
          voq_streams[voq].synced = 1'b1;
          voq_streams[voq].remaining = 0;
          cell_data[WORD_W+:8*PAYLOAD_MAX] = cell_data[WORD_W+:8*PAYLOAD_MAX] >> (8 * header.first_seg);
          header.len = header.len - header.first_seg;
          header.first_seg = '0;
          cell_data[WORD_W-1:0] = header;
          parse_cell(voq, cell_data);
          continue;
        end
        voq_streams[voq].waiting[int'(header.vcount)] = cell_data;
        while (voq_streams[voq].waiting.exists(
            int'(voq_streams[voq].next_vcount)
        )) begin
          parse_cell(voq, voq_streams[voq].waiting[int'(voq_streams[voq].next_vcount)]);
          voq_streams[voq].waiting.delete(int'(voq_streams[voq].next_vcount));
          voq_streams[voq].next_vcount++;
        end
        if (voq_streams[voq].waiting.size() > 64) begin
          fail_once("cell vcount gap", $sformatf(
                    "VOQ %0d: vcount %0d never came while 64 later cells did",
                    voq,
                    voq_streams[voq].next_vcount
                    ));
          voq_streams.delete(voq);
        end
      end
    end
  end

  task automatic core_wait(input int unsigned cycles);
    repeat (cycles) @(core_cb);
  endtask

  // First configuration
  task automatic configure_node(input logic [INC_W-1:0] incarnation);
    bit reached;
    longint unsigned written;
    int unsigned lcw_before[LINKS];
    $display("[%0t] NODE_CFG node %0d incarnation %0d", $realtime, OWN_NODE, incarnation);
    regs.read_expect(REG_LINK_UP, 32'h0, "before NODE_CFG: ");
    lcw_before = lcw_seen;
    not_configured = 1'b0;
    own_inc = incarnation;
    cells_allowed = '1;
    regs.write(REG_NODE_CFG, 32'hFFFF_FCC0 | {22'h0, incarnation, 2'b00, OWN_NODE});
    written = core.cycle;
    regs.read_expect(REG_NODE_CFG, {22'h0, incarnation, 2'b00, OWN_NODE}, "first write: ");
    regs.read_expect(REG_STATUS, STATUS_INIT_DONE | STATUS_CONFIGURED, "after NODE_CFG: ");
    regs.write_expect_error(REG_NODE_CFG, {22'h0, incarnation + 2'd1, 2'b00, 6'd1},
                           "second NODE_CFG: ");
    regs.read_expect(REG_NODE_CFG, {22'h0, incarnation, 2'b00, OWN_NODE}, "after a second write: ");
    expect_tready = 1'b1;

    // Link-control words on every link, then links up
    while (core.cycle - written < KEEPALIVE_RESET + 16) @(core_cb);
    foreach (lcw_seen[link]) begin
      check(lcw_seen[link] != lcw_before[link], $sformatf(
            "link %0d sent no link-control word within %0d cycles of NODE_CFG",
            link,
            KEEPALIVE_RESET + 16
            ));
    end
    keepalive_limit = regs.shadow[REG_KEEPALIVE_INTERVAL];
    regs.wait_register(REG_LINK_UP, 32'hFFF, 32'hFFF, 4000, reached);
    check(reached, "links not all up 4,000 cycles after NODE_CFG");
    regs.wait_register(REG_READY_LO, 32'hFFFF_FFFF, 32'(OWN_READY_BIT), 2000, reached);
    check(reached, $sformatf("READY_LO not 0x%08h after the links came up", OWN_READY_BIT));
    regs.read_expect(REG_READY_HI, 32'h0, "after the links came up: ");
  endtask

  // Known vectors check the CRC functions first
  function automatic void check_crc_examples();
    logic [WORD_W-1:0] lcw;
    logic [CELL_W-1:0] example;
    logic [7:0] lcw_bytes[16] = '{
        8'h92,
        8'h04,
        8'h2a,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h77,
        8'h3a,
        8'h97,
        8'h13
    };
    logic [7:0] cell_bytes[32] = '{
        8'h31,
        8'h24,
        8'h09,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h04,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h53,
        8'h5c,
        8'h89,
        8'h2f,
        8'h00,
        8'h00,
        8'h4e,
        8'h15,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00,
        8'h00
    };
    foreach (lcw_bytes[index]) lcw[8*index+:8] = lcw_bytes[index];
    check(make_lcw(SENDER_ADAPTER, 6'd9, 1'b1, 1'b0, 1'b0, '0, 8'h2a) == lcw,
          "testbench link-control word differs from the specification example");
    example = '0;
    foreach (cell_bytes[index]) example[8*index+:8] = cell_bytes[index];
    check(cell_crc(example, 2) == 32'h2f89_5c53,
          "testbench cell CRC differs from the specification example");
  endfunction

  // Both clocks run with the resets high, and assertions off, before the resets fall together. A
  // reset synchronizer that starts at 0 gives the flops behind it no falling edge in simulation,
  // while silicon clears them at once.
  task automatic power_up();
    realtime ready_after;
    longint unsigned released_cycle;
    regs = new(apb, core);
    build_register_map();
    regs.reset_shadow();
    apb.presetn = 1'b1;
    check_crc_examples();
    $assertoff;
    repeat (20) @(posedge clk);
    #0.2ns;
    powered_up = 1'b1;
    rst_n = 1'b0;
    apb.presetn = 1'b0;
    #0.01ns;
    $asserton;

    // APB first
    repeat (10) @(apb.cb);
    apb.presetn <= 1'b1;
    repeat (5) @(core_cb);
    rst_n = 1'b1;
    released_cycle = core.cycle;
    @(apb.cb);
    regs.read_expect(REG_ID, ID_VALUE, "power-up: ");
    regs.wait_core_ready(1us, ready_after);
    regs.wait_init_done(released_cycle);
    regs.check_reset_values("after power-up");
  endtask

  // Traffic stops and every accepted packet must leave. A directed run accounts for its own drops.
  task automatic finish_run(input bit drops_expected);
    longint unsigned value;
    longint unsigned issued;
    $display("[%0t] drain", $realtime);
    stream.run = 1'b0;
    for (int wait_step = 0; wait_step < 40 && stream.pending() != 0; wait_step++) core_wait(500);
    check(stream.pending() == 0, $sformatf(
          "%0d accepted packets never left the egress", stream.pending()));
    for (int index = ING_DROP_FIRST; index <= ING_DROP_LAST && !drops_expected; index++) begin
      regs.read_counter(TABLE_ING_COUNTERS, 16'(index), value);
      check(value == 0, $sformatf("ING:%04h is %0d at the end", index, value));
    end
    regs.check_conservation("at the end", issued);
    regs.report_counters("at the end");
    regs.census_counters();
  endtask

  task automatic open_account(output account_t account);
    regs.read_drops(account.dropped, account.flushed);
    regs.read_egress_losses(account.discards, account.skips);
    regs.read_counter(TABLE_LINK_COUNTERS, 16'h0C0E, account.link_flushed);
    account.lost = stream.lost;
    account.written_off = stream.written_off;
    account.delivered = stream.delivered;
  endtask

  // Traffic stops and drains. Every packet that never came out must be one the ingress counted as
  // dropped or flushed. Cells lost from link queues or on a link also cost the packets they carried,
  // up to three whole ones per cell besides the discarded partial ones, so with those the account is
  // a bound.
  task automatic close_account(input string test_name, input account_t start,
                               input bit cells_lost);
    account_t now;
    longint unsigned missing;
    longint unsigned explained;
    stream.run = 1'b0;
    for (int step = 0; step < 40 && stream.pending() != 0; step++) core_wait(500);
    core_wait(500);
    void'(stream.write_off_pending());
    open_account(now);
    missing = (now.lost - start.lost) + (now.written_off - start.written_off);
    explained = (now.dropped - start.dropped) + (now.flushed - start.flushed);
    $display("[%0t] %s: %0d delivered, %0d missing, %0d dropped and %0d flushed at the ingress, %0d cells flushed from link queues, %0d egress discards, %0d reorder skips",
             $realtime, test_name, now.delivered - start.delivered, missing,
             now.dropped - start.dropped, now.flushed - start.flushed,
             now.link_flushed - start.link_flushed, now.discards - start.discards,
             now.skips - start.skips);
    if (!cells_lost) begin
      check(missing == explained, $sformatf(
            "%s: %0d packets missing at the egress, %0d dropped or flushed at the ingress",
            test_name,
            missing,
            explained
            ));
    end else begin
      explained += (now.discards - start.discards) + 3 * (now.skips - start.skips);
      check(missing <= explained, $sformatf(
            "%s: %0d packets missing at the egress, at most %0d explained by ingress drops, flushes, egress discards and reorder skips",
            test_name,
            missing,
            explained
            ));
    end
  endtask

  task automatic finish_checks();
    $display("%0d checks, %0d packets sent, %0d delivered, %0d lost, %0d cut by core resets",
             checks, stream.sent, stream.delivered, stream.lost, stream.aborted);
    $display("%0d data cells parsed with %0d segment headers", cells_parsed, segments_parsed);
    if (tb_top_error_count() != 0) begin
      check(1'b0, $sformatf(
            "%0d assertion failures in the design, see the log", tb_top_error_count()));
    end
    foreach (repeats[key]) begin
      if (repeats[key] != 0) $display("%s: %0d more failures", key, repeats[key]);
    end
    if (failures.size() != 0) begin
      $display("%0d failures:", failures.size());
      foreach (failures[index]) $display("  %s", failures[index]);
      $display("FAIL: %0d checks failed, first: %s", failures.size(), failures[0]);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  endtask

  // Watchdog
  initial begin
    longint unsigned limit;
    limit = CYCLE_LIMIT_DEFAULT;
    void'($value$plusargs("cycle_limit=%d", limit));
    repeat (limit) @(posedge clk);
    $display("FAIL: watchdog, the run did not end within %0d core cycles", limit);
    $fatal(1);
  end
