// Top-level testbench of bcf_top: registers, interrupts, table access and resets
module tb_top;
  import bcf_pkg::*;
  import tb_top_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam logic [NODE_W-1:0] OWN_NODE = 6'd2;
  localparam logic [15:0] OWN_READY_BIT = 16'(1) << OWN_NODE;
  localparam realtime TIME_LIMIT = 4ms;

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
  longint unsigned core_cycle = 0;
  bit not_configured = 1'b1;
  bit expect_tready = 1'b0;
  int unsigned busy_refusals = 0;
  int unsigned core_resets = 0;
  longint unsigned reset_cycle = 0;
  int unsigned apb_resets = 0;
  bit mode_busy_seen = 1'b0;

  // Start of the table-access loops, a variable so that Verilator need not unroll them
  int unsigned loop_start = 0;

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
    reset_cycle = core_cycle;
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
      core_cycle++;
      if (!powered_up) continue;
      if (core_cb.rst_n !== 1'b1) begin
        if (!(core_cb.s_axis_tready == 1'b0 && core_cb.m_axis_tvalid == 1'b0 &&
              core_cb.m_axis_tlast == 1'b0 && core_cb.m_axis_tdata == '0 &&
              core_cb.m_axis_tkeep == '0 && core_cb.m_axis_tdest == '0 &&
              core_cb.m_axis_tuser == '0 && core_cb.tx_valid == '0 && core_cb.tx_start == '0 &&
              core_cb.tx_data == '0 && core_cb.irq == 1'b0)) begin
          fail_once($sformatf("core reset %0d cycle", core_resets), $sformatf(
                    "core outputs not low %0d cycles into core reset %0d: %s",
                    core_cycle - reset_cycle,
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

  // Expected values of the writable registers
  logic [31:0] shadow[logic [15:0]];

  function automatic void reset_shadow();
    shadow.delete();
    foreach (register_map[i]) begin
      if (register_map[i].access == ACCESS_RW && register_map[i].reset_known) begin
        shadow[register_map[i].addr] = register_map[i].reset;
      end
    end
  endfunction

  function automatic logic [31:0] mask_of(input logic [15:0] addr);
    foreach (register_map[i]) if (register_map[i].addr == addr) return register_map[i].mask;
    return '0;
  endfunction

  task automatic core_wait(input int unsigned cycles);
    repeat (cycles) @(core_cb);
  endtask

  // Register helpers on top of the APB master
  task automatic set_register(input logic [15:0] addr, input logic [31:0] value);
    apb.write(addr, value);
    shadow[addr] = value & mask_of(addr);
  endtask

  // Table access
  typedef struct {
    bit          error;
    logic [63:0] data;
  } entry_t;

  task automatic table_access(input logic [7:0] table_id, input logic [15:0] index, input bit write,
                              input logic [63:0] wdata, output entry_t entry);
    logic [31:0] command;
    logic [31:0] low;
    logic [31:0] high;
    int unsigned polls;
    set_register(REG_TBL_ID, {24'h0, table_id});
    set_register(REG_TBL_INDEX, {16'h0, index});
    if (write) begin
      apb.write(REG_TBL_DATA_LO, wdata[31:0]);
      apb.write(REG_TBL_DATA_HI, wdata[63:32]);
    end
    apb.write(REG_TBL_CMD, write ? (TBL_CMD_GO | TBL_CMD_WRITE) : TBL_CMD_GO);
    polls = 0;
    do begin
      apb.read(REG_TBL_CMD, command);
      polls++;
    end while ((command & TBL_CMD_BUSY) != 0 && polls < 64);
    check((command & TBL_CMD_BUSY) == 0, $sformatf(
          "table %0d index 0x%04h: BUSY stuck", table_id, index));
    check((command & TBL_CMD_GO) == 0, "TBL_CMD.GO read as 1");
    check((command & 32'hFFFF_FCFC) == 0, $sformatf("TBL_CMD reads 0x%08h", command));
    entry.error = (command & TBL_CMD_ERROR) != 0;
    apb.read(REG_TBL_DATA_LO, low);
    apb.read(REG_TBL_DATA_HI, high);
    entry.data = {high, low};
    if (entry.error) begin
      check(entry.data == '0, $sformatf(
            "table %0d index 0x%04h: ERROR with data 0x%016h", table_id, index, entry.data));
    end
  endtask

  task automatic table_read(input logic [7:0] table_id, input logic [15:0] index,
                            output logic [63:0] data);
    entry_t entry;
    table_access(table_id, index, 1'b0, '0, entry);
    check(!entry.error, $sformatf("table %0d index 0x%04h read: ERROR", table_id, index));
    data = entry.data;
  endtask

  task automatic table_expect_error(input logic [7:0] table_id, input logic [15:0] index,
                                    input bit write, input string reason);
    entry_t entry;
    apb.write(REG_TBL_DATA_LO, 32'hDEAD_BEEF);
    apb.write(REG_TBL_DATA_HI, 32'hCAFE_F00D);
    table_access(table_id, index, write, 64'h1111_2222_3333_4444, entry);
    check(entry.error, $sformatf(
          "table %0d index 0x%04h %s (%s): no ERROR",
          table_id,
          index,
          write ? string'("write") : string'("read"),
          reason
          ));
  endtask

  function automatic logic [15:0] link_index(input int unsigned link, input logic [7:0] counter);
    return 16'(link * 256) | {8'h00, counter};
  endfunction

  // Returns the time of the last read that still saw CORE_READY at 0
  task automatic wait_core_ready(input realtime limit, output realtime last_zero);
    logic [31:0] value;
    realtime start;
    start = $realtime;
    last_zero = 0;
    forever begin
      apb.read(REG_BRIDGE, value);
      if (value[0] === 1'b1) break;
      last_zero = $realtime;
      if ($realtime - start > limit) begin
        check(1'b0, "BRIDGE.CORE_READY stays 0");
        break;
      end
    end
  endtask

  // A read that starts after the bound and still sees INIT_DONE at 0 fails, whatever the poll rate
  task automatic wait_init_done(input longint unsigned released_cycle);
    logic [31:0] value;
    longint unsigned read_start;
    longint unsigned last_zero;
    last_zero = 0;
    do begin
      read_start = core_cycle;
      apb.read(REG_STATUS, value);
      if (value[0] !== 1'b1) last_zero = read_start - released_cycle;
    end while (value[0] !== 1'b1 && core_cycle - released_cycle < 2 * INIT_CYCLES);
    check(value[0] === 1'b1 && last_zero <= INIT_CYCLES, $sformatf(
          "STATUS.INIT_DONE %0d, still 0 in a read started %0d cycles after the core reset, limit %0d",
          value[0],
          last_zero,
          INIT_CYCLES
          ));
    $display("[%0t] INIT_DONE seen %0d cycles after the core reset, last 0 at %0d", $realtime,
             core_cycle - released_cycle, last_zero);
  endtask

  task automatic wait_register(input logic [15:0] addr, input logic [31:0] mask,
                               input logic [31:0] value, input int unsigned cycles,
                               output bit reached);
    logic [31:0] data;
    longint unsigned start;
    start   = core_cycle;
    reached = 1'b0;
    do begin
      apb.read(addr, data);
      reached = (data & mask) == value;
    end while (!reached && core_cycle - start < cycles);
  endtask

  // Register map checks

  task automatic check_reset_values(input string when_text);
    logic [31:0] value;
    foreach (register_map[i]) begin
      if (!register_map[i].reset_known) continue;
      apb.read(register_map[i].addr, value);
      check(value == register_map[i].reset, $sformatf(
            "%s: %s reads 0x%08h, reset value 0x%08h",
            when_text,
            register_map[i].name,
            value,
            register_map[i].reset
            ));
    end
    apb.read(REG_TBL_CMD, value);
    check((value & ~TBL_CMD_WRITE) == 0, $sformatf("%s: TBL_CMD reads 0x%08h", when_text, value));
  endtask

  task automatic check_configuration(input string when_text);
    logic [31:0] value;
    foreach (shadow[addr]) begin
      apb.read(addr, value);
      check(value == shadow[addr], $sformatf(
            "%s: %s reads 0x%08h, expected 0x%08h",
            when_text,
            register_name(
                addr
            ),
            value,
            shadow[addr]
            ));
    end
  endtask

  // The register header must give the map's offsets, reset values and writable bits
  task automatic test_header();
    string name;
    int addr;
    int reset;
    int mask;
    int value;
    bit found;
    bit listed[logic [15:0]];
    logic [31:0] fields[] = '{
        CORE_READY,
        STATUS_INIT_DONE,
        STATUS_CONFIGURED,
        32'h1,
        MODE_CTRL_REQUEST,
        MODE_CTRL_BUSY,
        MODE_CTRL_FLUSHED,
        TBL_CMD_GO,
        TBL_CMD_WRITE,
        TBL_CMD_BUSY,
        TBL_CMD_ERROR,
        32'h1FF,
        32'(TABLE_ING_COUNTERS),
        32'(TABLE_VOQ_STATE),
        32'(TABLE_GROUPS),
        32'(TABLE_LINK_COUNTERS),
        32'(TABLE_CTL_COUNTERS),
        32'(TABLE_EGR_COUNTERS),
        32'(TABLE_PORT_CREDIT),
        32'(TABLE_FLOW_STATE)
    };
    $display("[%0t] register header", $realtime);
    for (int index = 0; tb_top_header_register(index, name, addr, reset, mask) != 0; index++) begin
      found = 1'b0;
      foreach (register_map[i]) begin
        if (register_map[i].name != name) continue;
        found = 1'b1;
        listed[register_map[i].addr] = 1'b1;
        check(32'(addr) == 32'(register_map[i].addr), $sformatf(
              "header: %s at 0x%04h, map 0x%04h", name, addr, register_map[i].addr));
        if (register_map[i].reset_known) begin
          check(32'(reset) == register_map[i].reset, $sformatf(
                "header: %s reset value 0x%08h, map 0x%08h", name, reset, register_map[i].reset));
        end
        if (mask != 0) begin
          check(32'(mask) == register_map[i].mask, $sformatf(
                "header: %s writable bits 0x%08h, map 0x%08h", name, mask, register_map[i].mask));
        end
      end
      check(found, $sformatf("header: %s is not in the register map", name));
    end
    foreach (register_map[i]) begin
      check(listed.exists(register_map[i].addr), $sformatf(
            "header: %s missing", register_map[i].name));
    end
    foreach (fields[i]) begin
      check(tb_top_header_field(i, value) != 0 && 32'(value) == fields[i], $sformatf(
            "header: field value %0d is 0x%08h, map 0x%08h", i, value, fields[i]));
    end
  endtask

  // Every byte lane of every writable register, on its own and with other lanes
  task automatic test_register_strobes();
    logic [31:0] expected;
    logic [31:0] mask;
    $display("[%0t] byte strobes of every writable register", $realtime);
    foreach (register_map[i]) begin
      if (register_map[i].access != ACCESS_RW) continue;
      mask = register_map[i].mask;
      apb.write(register_map[i].addr, 32'h0);
      expected = '0;
      for (int lane = 0; lane < 4; lane++) begin
        apb.write(register_map[i].addr, 32'hFFFF_FFFF, 4'(1 << lane));
        expected[8*lane+:8] = 8'hFF;
        apb.read_expect(register_map[i].addr, expected & mask, $sformatf("PSTRB lane %0d: ", lane));
      end
      apb.write(register_map[i].addr, 32'h0, 4'b0101);
      apb.read_expect(register_map[i].addr, 32'hFF00_FF00 & mask, "PSTRB 0101 after ones: ");
      apb.write(register_map[i].addr, 32'h0, 4'b0000);
      apb.read_expect(register_map[i].addr, 32'hFF00_FF00 & mask, "PSTRB 0000: ");
      apb.write(register_map[i].addr, register_map[i].reset);
    end
  endtask

  task automatic test_address_map();
    apb_result_t result;
    logic [15:0] far[$] = '{16'h0400, 16'h0440, 16'h0800, 16'h1000, 16'h4018, 16'h8040, 16'hFFFC};
    $display("[%0t] address map", $realtime);
    for (int addr = 0; addr < 16'h0400; addr += 4) begin
      apb.transfer(1'b0, 16'(addr), '0, '0, result);
      if (is_mapped(16'(addr))) begin
        check(result.done && !result.error, $sformatf("read %s: PSLVERR", register_name(16'(addr))
              ));
      end else begin
        check(result.done && result.error, $sformatf("read of unmapped 0x%04h: no PSLVERR", addr));
      end
    end
    foreach (far[i]) begin
      apb.read_expect_error(far[i], "unmapped: ");
      apb.write_expect_error(far[i], 32'h0000_1234, "unmapped: ");
    end
    apb.read_expect(REG_CTRL, shadow[REG_CTRL], "after unmapped writes: ");
    foreach (far[i]) apb.write_expect_error(far[i] | 16'h0002, 32'h0000_0777, "unmapped: ");
    apb.write_expect_error(16'h0008, 32'hFFFF_FFFF, "unmapped: ");
    apb.write_expect_error(16'h0220, 32'hFFFF_FFFF, "unmapped: ");
    apb.write_expect_error(16'h0314, 32'hFFFF_FFFF, "unmapped: ");
    apb.read_expect(REG_REORDER_TIMEOUT, shadow[REG_REORDER_TIMEOUT], "after unmapped writes: ");

    // paddr[1:0] is ignored
    apb.read_expect(REG_ID | 16'h0003, ID_VALUE, "paddr[1:0] = 3: ");
    apb.read_expect(REG_GATHER_WAIT | 16'h0002, shadow[REG_GATHER_WAIT], "paddr[1:0] = 2: ");
    apb.read_expect(REG_STATUS | 16'h0001, STATUS_INIT_DONE, "paddr[1:0] = 1: ");
  endtask

  task automatic test_read_only();
    logic [31:0] original;
    $display("[%0t] read-only registers", $realtime);
    foreach (register_map[i]) begin
      if (register_map[i].access != ACCESS_RO) continue;
      apb.read(register_map[i].addr, original);
      apb.write(register_map[i].addr, 32'hFFFF_FFFF);
      apb.read_expect(register_map[i].addr, original, "after a write to a read-only register: ");
      apb.write(register_map[i].addr, 32'h0000_0000);
      apb.read_expect(register_map[i].addr, original, "after a write to a read-only register: ");
    end
  endtask

  task automatic test_read_write();
    logic [31:0] patterns[4] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'h5A5A_5A5A, 32'hA5A5_A5A5};
    logic [31:0] value;
    $display("[%0t] read and write masks", $realtime);
    foreach (register_map[i]) begin
      if (register_map[i].access != ACCESS_RW) continue;
      foreach (patterns[k]) begin
        apb.write(register_map[i].addr, patterns[k]);
        apb.read_expect(register_map[i].addr, patterns[k] & register_map[i].mask, $sformatf(
                        "pattern 0x%08h: ", patterns[k]));
      end
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        if (!register_map[i].mask[bit_index]) continue;
        apb.write(register_map[i].addr, 32'(1) << bit_index);
        apb.read_expect(register_map[i].addr, 32'(1) << bit_index, "walking one: ");
      end
      apb.write(register_map[i].addr, register_map[i].reset);
      apb.read_expect(register_map[i].addr, register_map[i].reset, "restored: ");
    end

    // Mixed and write-one registers
    apb.write(REG_MODE_CTRL, 32'hFFFF_FFFE);
    apb.read_expect(REG_MODE_CTRL, 32'h0, "MODE_CTRL without REQUEST: ");
    apb.write(REG_TBL_CMD, 32'hFFFF_FFFE);
    apb.read_expect(REG_TBL_CMD, TBL_CMD_WRITE, "TBL_CMD without GO: ");
    apb.write(REG_TBL_CMD, 32'h0);
    apb.read_expect(REG_TBL_CMD, 32'h0, "TBL_CMD cleared: ");
    apb.write(REG_IRQ_CAUSE, 32'hFFFF_FFFF);
    apb.read_expect(REG_IRQ_CAUSE, 32'h0, "IRQ_CAUSE after W1C of all ones: ");
    apb.read(REG_STATUS, value);
    check(value == STATUS_INIT_DONE, $sformatf("STATUS 0x%08h after the pattern test", value));
  endtask

  task automatic test_strobes();
    $display("[%0t] byte strobes", $realtime);
    apb.write(REG_DRAIN_TIMEOUT, 32'h1122_3344);
    apb.write(REG_DRAIN_TIMEOUT, 32'hAABB_CCDD, 4'b0001);
    apb.read_expect(REG_DRAIN_TIMEOUT, 32'h1122_33DD, "PSTRB 0001: ");
    apb.write(REG_DRAIN_TIMEOUT, 32'hAABB_CCDD, 4'b0010);
    apb.read_expect(REG_DRAIN_TIMEOUT, 32'h1122_CCDD, "PSTRB 0010: ");
    apb.write(REG_DRAIN_TIMEOUT, 32'hAABB_CCDD, 4'b0100);
    apb.read_expect(REG_DRAIN_TIMEOUT, 32'h11BB_CCDD, "PSTRB 0100: ");
    apb.write(REG_DRAIN_TIMEOUT, 32'h5566_7788, 4'b0000);
    apb.read_expect(REG_DRAIN_TIMEOUT, 32'h11BB_CCDD, "PSTRB 0000: ");
    apb.write(REG_DRAIN_TIMEOUT, 32'hAABB_CCDD, 4'b1000);
    apb.read_expect(REG_DRAIN_TIMEOUT, 32'hAABB_CCDD, "PSTRB 1000: ");
    apb.write(REG_DRAIN_TIMEOUT, 32'h1122_3344, 4'b1010);
    apb.read_expect(REG_DRAIN_TIMEOUT, 32'h11BB_33DD, "PSTRB 1010: ");
    set_register(REG_DRAIN_TIMEOUT, shadow[REG_DRAIN_TIMEOUT]);

    apb.write(REG_LINK_MASK_SHADOW, 32'h0000_0000, 4'b0001);
    apb.read_expect(REG_LINK_MASK_SHADOW, 32'h0000_0F00, "PSTRB 0001: ");
    apb.write(REG_LINK_MASK_SHADOW, 32'h0000_0A00, 4'b0010);
    apb.read_expect(REG_LINK_MASK_SHADOW, 32'h0000_0A00, "PSTRB 0010: ");
    set_register(REG_LINK_MASK_SHADOW, shadow[REG_LINK_MASK_SHADOW]);

    apb.write(REG_TBL_DATA_LO, 32'h0102_0304);
    apb.write(REG_TBL_DATA_LO, 32'hF0F0_F0F0, 4'b0110);
    apb.read_expect(REG_TBL_DATA_LO, 32'h01F0_F004, "PSTRB 0110: ");

    // TBL_CMD.GO with its byte off starts nothing
    apb.write(REG_TBL_CMD, TBL_CMD_GO, 4'b0010);
    apb.read_expect(REG_TBL_CMD, 32'h0, "GO with PSTRB 0010: ");
    apb.read_expect(REG_TBL_DATA_LO, 32'h01F0_F004, "GO with PSTRB 0010: ");
  endtask

  // Table access before NODE_CFG
  task automatic test_tables_idle();
    logic [63:0] data;
    entry_t entry;
    $display("[%0t] tables after reset", $realtime);
    for (int index = 0; index <= 9; index++) begin
      table_read(TABLE_ING_COUNTERS, 16'(index), data);
      check(data == '0, $sformatf("ING:%04h is 0x%016h after reset", index, data));
    end
    table_read(TABLE_ING_COUNTERS, ING_BUFFER_GAUGE, data);
    check(data[15:0] == 16'(BUFFERS) && data[47:32] == '0, $sformatf(
          "ING:0101 is 0x%016h after reset, expected %0d free and 0 used", data, BUFFERS));
    table_read(TABLE_EGR_COUNTERS, 16'h000C, data);
    check(data[15:0] == 16'(STORE_CELLS) && data[47:32] == '0, $sformatf(
          "EGR:000C is 0x%016h after reset, expected %0d free and 0 used", data, STORE_CELLS));
    table_read(TABLE_CTL_COUNTERS, CTL_PEER_INC + 16'(OWN_NODE), data);
    check(data == '0, $sformatf("CTL:%04h is 0x%016h after reset", CTL_PEER_INC + OWN_NODE, data));
    table_read(TABLE_VOQ_STATE, 16'(OWN_NODE * 128), data);
    check(data == '0, $sformatf(
          "VOQ_STATE of queue %0d is 0x%016h after reset", OWN_NODE * 128, data));
    table_read(TABLE_FLOW_STATE, 16'(OWN_NODE * 128), data);
    check(data == '0, $sformatf(
          "FLOW_STATE of flow %0d is 0x%016h after reset", OWN_NODE * 128, data));
    table_read(TABLE_PORT_CREDIT, 16'h0000, data);
    check(data == '0, $sformatf("PORT_CREDIT:0000 is 0x%016h after reset", data));
    for (int link = 0; link < LINKS; link++) begin
      table_read(TABLE_LINK_COUNTERS, link_index(link, LINK_LCW_RECEIVED), data);
      check(data == '0, $sformatf(
            "link %0d received %0d link-control words before NODE_CFG", link, data));
    end
    table_read(TABLE_LINK_COUNTERS, link_index(0, LINK_LCW_SENT), data);
    check(data == '0, $sformatf("link 0 sent %0d link-control words before NODE_CFG", data));

    // Groups start empty and take writes
    table_read(TABLE_GROUPS, 16'd5, data);
    check(data == '0, $sformatf("GROUPS[5] is 0x%016h after reset", data));
    table_access(TABLE_GROUPS, 16'd5, 1'b1, 64'h0123_4567_89AB_CDEF, entry);
    check(!entry.error, "GROUPS[5] write: ERROR");
    table_access(TABLE_GROUPS, 16'd4095, 1'b1, '1, entry);
    check(!entry.error, "GROUPS[4095] write: ERROR");
    table_read(TABLE_GROUPS, 16'd5, data);
    check(data == 64'h0123_4567_89AB_CDEF, $sformatf("GROUPS[5] reads 0x%016h", data));
    table_read(TABLE_GROUPS, 16'd4095, data);
    check(data == '1, $sformatf("GROUPS[4095] reads 0x%016h", data));
    table_read(TABLE_GROUPS, 16'd6, data);
    check(data == '0, $sformatf("GROUPS[6] reads 0x%016h after writes to 5", data));
    table_access(TABLE_GROUPS, 16'd4095, 1'b1, '0, entry);

    // Errors
    table_expect_error(8'h00, 16'h0000, 1'b0, "table id 0");
    table_expect_error(8'h09, 16'h0000, 1'b0, "table id 9");
    table_expect_error(8'hFF, 16'h0000, 1'b0, "table id 0xFF");
    table_expect_error(8'h00, 16'h0000, 1'b1, "table id 0");
    table_expect_error(TABLE_ING_COUNTERS, 16'h000A, 1'b0, "no ING entry 0x000A");
    table_expect_error(TABLE_ING_COUNTERS, 16'h0304, 1'b0, "no ING entry 0x0304");
    table_expect_error(TABLE_ING_COUNTERS, 16'h020F, 1'b0, "no ING entry 0x020F");
    for (int index = 16'h0206; index <= 16'h020E; index++) begin
      table_read(TABLE_ING_COUNTERS, 16'(index), data);
      check(data == '0, $sformatf("ING:%04h is 0x%016h after reset", index, data));
    end
    table_expect_error(TABLE_GROUPS, 16'd4096, 1'b0, "group 4096");
    table_expect_error(TABLE_LINK_COUNTERS, 16'h0D00, 1'b0, "link 13");
    table_expect_error(TABLE_LINK_COUNTERS, 16'h0C02, 1'b0, "no spray entry 0x02");
    table_expect_error(TABLE_LINK_COUNTERS, 16'h000E, 1'b0, "no link entry 0x0E");
    table_expect_error(TABLE_CTL_COUNTERS, 16'h0011, 1'b0, "no CTL entry 0x0011");
    table_expect_error(TABLE_CTL_COUNTERS, 16'h0140, 1'b0, "node 64");
    table_expect_error(TABLE_EGR_COUNTERS, 16'h000D, 1'b0, "no EGR entry 0x000D");
    table_expect_error(TABLE_EGR_COUNTERS, 16'h0206, 1'b0, "no EGR entry 0x0206");
    table_expect_error(TABLE_PORT_CREDIT, 16'h0080, 1'b0, "port 16");
    table_expect_error(TABLE_ING_COUNTERS, ING_PACKETS, 1'b1, "read-only counter");
    table_expect_error(TABLE_LINK_COUNTERS, 16'h0000, 1'b1, "read-only counter");
    table_expect_error(TABLE_CTL_COUNTERS, 16'h0000, 1'b1, "read-only counter");
    table_expect_error(TABLE_EGR_COUNTERS, 16'h0000, 1'b1, "read-only counter");
    table_expect_error(TABLE_VOQ_STATE, 16'h0000, 1'b1, "read-only table");
    table_expect_error(TABLE_FLOW_STATE, 16'h0000, 1'b1, "read-only table");
    table_expect_error(TABLE_PORT_CREDIT, 16'h0000, 1'b1, "read-only entry");

    // A good access after an error clears ERROR
    table_read(TABLE_ING_COUNTERS, ING_PACKETS, data);
  endtask

  // First configuration
  task automatic configure_node(input logic [INC_W-1:0] incarnation);
    bit reached;
    longint unsigned written;
    int unsigned lcw_before[LINKS];
    $display("[%0t] NODE_CFG node %0d incarnation %0d", $realtime, OWN_NODE, incarnation);
    apb.read_expect(REG_LINK_UP, 32'h0, "before NODE_CFG: ");
    lcw_before = lcw_seen;
    not_configured = 1'b0;
    own_inc = incarnation;
    cells_allowed = '1;
    apb.write(REG_NODE_CFG, 32'hFFFF_FCC0 | {22'h0, incarnation, 2'b00, OWN_NODE});
    written = core_cycle;
    apb.read_expect(REG_NODE_CFG, {22'h0, incarnation, 2'b00, OWN_NODE}, "first write: ");
    apb.read_expect(REG_STATUS, STATUS_INIT_DONE | STATUS_CONFIGURED, "after NODE_CFG: ");
    apb.write_expect_error(REG_NODE_CFG, {22'h0, incarnation + 2'd1, 2'b00, 6'd1},
                           "second NODE_CFG: ");
    apb.read_expect(REG_NODE_CFG, {22'h0, incarnation, 2'b00, OWN_NODE}, "after a second write: ");
    expect_tready = 1'b1;

    // Link-control words on every link, then links up
    while (core_cycle - written < KEEPALIVE_RESET + 16) @(core_cb);
    foreach (lcw_seen[link]) begin
      check(lcw_seen[link] != lcw_before[link], $sformatf(
            "link %0d sent no link-control word within %0d cycles of NODE_CFG",
            link,
            KEEPALIVE_RESET + 16
            ));
    end
    keepalive_limit = shadow[REG_KEEPALIVE_INTERVAL];
    wait_register(REG_LINK_UP, 32'hFFF, 32'hFFF, 4000, reached);
    check(reached, "links not all up 4,000 cycles after NODE_CFG");
    wait_register(REG_READY_LO, 32'hFFFF_FFFF, 32'(OWN_READY_BIT), 2000, reached);
    check(reached, $sformatf("READY_LO not 0x%08h after the links came up", OWN_READY_BIT));
    apb.read_expect(REG_READY_HI, 32'h0, "after the links came up: ");
  endtask

  // Interrupt of a link coming up, then enable gating, W1C and strobes
  task automatic test_link_up_irq();
    logic [31:0] cause;
    $display("[%0t] IRQ_LINK_UP", $realtime);
    apb.read(REG_IRQ_CAUSE, cause);
    check(cause[IRQ_LINK_UP], $sformatf("IRQ_CAUSE 0x%03h after the links came up", cause));
    apb.read_expect(REG_IRQ_STATUS, 32'h0, "causes set, none enabled: ");
    core_wait(4);
    check(irq == 1'b0, "irq high with IRQ_ENABLE clear");

    set_register(REG_IRQ_ENABLE, 32'(1) << IRQ_LINK_UP);
    apb.read_expect(REG_IRQ_STATUS, 32'(1) << IRQ_LINK_UP, "IRQ_LINK_UP enabled: ");
    core_wait(4);
    check(irq == 1'b1, "irq low with IRQ_LINK_UP set and enabled");

    apb.write(REG_IRQ_CAUSE, 32'h1FF, 4'b0000);
    apb.read(REG_IRQ_CAUSE, cause);
    check(cause[IRQ_LINK_UP], "IRQ_CAUSE cleared by a W1C write with PSTRB 0000");
    apb.write(REG_IRQ_CAUSE, 32'h1FF & ~(32'(1) << IRQ_LINK_UP));
    apb.read(REG_IRQ_CAUSE, cause);
    check(cause[IRQ_LINK_UP], "IRQ_CAUSE.LINK_UP cleared by a W1C write of other bits");
    apb.write(REG_IRQ_CAUSE, 32'h1FF, 4'b0001);
    apb.read(REG_IRQ_CAUSE, cause);
    check(!cause[IRQ_LINK_UP], "IRQ_CAUSE.LINK_UP not cleared by W1C");
    core_wait(4);
    check(irq == 1'b0, "irq still high after W1C");
    apb.write(REG_IRQ_CAUSE, 32'h1FF);
  endtask

  task automatic read_counter(input logic [7:0] table_id, input logic [15:0] index,
                              output longint unsigned value);
    logic [63:0] data;
    table_read(table_id, index, data);
    check(data[63:32] == '0, $sformatf(
          "table %0d index 0x%04h: counter entry 0x%016h", table_id, index, data));
    value = data[31:0];
  endtask

  task automatic test_traffic_counters();
    longint unsigned first;
    longint unsigned second;
    longint unsigned lcw_sent;
    logic [63:0] data;
    int unsigned delivered;
    int unsigned sent;
    $display("[%0t] traffic and counters", $realtime);
    stream.run = 1'b1;
    core_wait(6000);
    check(stream.delivered > 0, $sformatf(
          "no packet delivered in 6,000 cycles (%0d sent)", stream.sent));
    sent = stream.sent;
    read_counter(TABLE_ING_COUNTERS, ING_PACKETS, first);
    check(first >= sent, $sformatf("ING:0000 is %0d, %0d packets were sent", first, sent));
    delivered = stream.delivered;
    read_counter(TABLE_EGR_COUNTERS, EGR_PACKETS_SENT, first);
    check(first >= delivered && first > 0, $sformatf(
          "EGR:0100 is %0d, %0d packets were delivered", first, delivered));
    read_counter(TABLE_LINK_COUNTERS, link_index(0, LINK_LCW_SENT), lcw_sent);
    check(lcw_sent > 0, "LINK:0002 is 0 with the link running");
    read_counter(TABLE_ING_COUNTERS, ING_UNICAST_CELLS, first);
    check(first > 0, "ING:0300 is 0 after data cells were sent");
    table_read(TABLE_CTL_COUNTERS, CTL_PEER_INC + 16'(OWN_NODE), data);
    check(data == {61'h0, 1'b1, own_inc}, $sformatf(
          "CTL:%04h is 0x%016h, expected known with incarnation %0d",
          CTL_PEER_INC + OWN_NODE,
          data,
          own_inc
          ));
    core_wait(500);
    read_counter(TABLE_LINK_COUNTERS, link_index(0, LINK_LCW_SENT), second);
    check(second > lcw_sent, $sformatf(
          "LINK:0002 went from %0d to %0d in 500 cycles", lcw_sent, second));
    for (int index = ING_DROP_FIRST; index <= ING_DROP_LAST; index++) begin
      read_counter(TABLE_ING_COUNTERS, 16'(index), first);
      check(first == 0, $sformatf("ING:%04h is %0d under light traffic", index, first));
    end
    delivered = stream.delivered;
    core_wait(1000);
    check(stream.delivered > delivered, "traffic stopped during the counter reads");
    report_counters("under traffic");
  endtask

  // A cause seen, enabled, driving irq and cleared by W1C
  task automatic expect_cause(input int unsigned cause, input string event_text);
    logic [31:0] value;
    apb.read(REG_IRQ_CAUSE, value);
    check(value[cause], $sformatf("IRQ_CAUSE 0x%03h after %s, bit %0d clear", value, event_text,
                                  cause));
    set_register(REG_IRQ_ENABLE, 32'(1) << cause);
    apb.read(REG_IRQ_STATUS, value);
    check(value == 32'(1) << cause, $sformatf(
          "IRQ_STATUS 0x%03h after %s with only bit %0d enabled", value, event_text, cause));
    core_wait(4);
    check(irq == 1'b1, $sformatf("irq low after %s with its cause enabled", event_text));
    set_register(REG_IRQ_ENABLE, 32'h0);
    core_wait(4);
    check(irq == 1'b0, $sformatf("irq high after %s with IRQ_ENABLE clear", event_text));
    set_register(REG_IRQ_ENABLE, 32'(1) << cause);
    apb.write(REG_IRQ_CAUSE, 32'(1) << cause);
    apb.read(REG_IRQ_CAUSE, value);
    check(!value[cause], $sformatf("IRQ_CAUSE bit %0d not cleared by W1C after %s", cause,
                                   event_text));
    core_wait(4);
    check(irq == 1'b0, $sformatf("irq high after the W1C of the cause of %s", event_text));
    set_register(REG_IRQ_ENABLE, 32'h0);
  endtask

  // A dropped ingress packet and a link-control word with a bad CRC
  task automatic test_error_irqs();
    logic [31:0] value;
    longint unsigned count_before;
    longint unsigned after;
    int unsigned corrupted;
    $display("[%0t] IRQ_DROP and IRQ_CRC_ERROR", $realtime);
    apb.write(REG_IRQ_CAUSE, 32'h1FF);
    core_wait(2000);
    apb.read(REG_IRQ_CAUSE, value);
    check(!value[IRQ_DROP] && !value[IRQ_CRC_ERROR], $sformatf(
          "IRQ_CAUSE 0x%03h under clean loopback traffic, expected no drop or CRC error", value));
    if (value[IRQ_DROP]) report_counters("with IRQ_DROP set under clean traffic");
    apb.write(REG_IRQ_CAUSE, 32'h1FF);

    // 63 bytes is one short of the minimum
    read_counter(TABLE_ING_COUNTERS, ING_DROP_BAD_LENGTH, count_before);
    stream.next_length = PKT_MIN - 1;
    wait (stream.sent_bad_length != 0);
    core_wait(50);
    read_counter(TABLE_ING_COUNTERS, ING_DROP_BAD_LENGTH, after);
    check(after == count_before + 1, $sformatf("ING:0007 went from %0d to %0d after a 63-byte packet",
                                         count_before, after));
    expect_cause(IRQ_DROP, "a 63-byte packet");

    // One bad link-control word on link 5 leaves the link up
    read_counter(TABLE_LINK_COUNTERS, link_index(5, LINK_LCW_CRC_ERRORS), count_before);
    corrupted = lcw_corrupted[5];
    corrupt_lcw[5] = 1'b1;
    wait (lcw_corrupted[5] != corrupted);
    corrupt_lcw[5] = 1'b0;
    core_wait(50);
    read_counter(TABLE_LINK_COUNTERS, link_index(5, LINK_LCW_CRC_ERRORS), after);
    check(after == count_before + 1, $sformatf(
          "LINK:0507 went from %0d to %0d after one bad link-control word", count_before, after));
    apb.read_expect(REG_LINK_UP, 32'hFFF, "after one bad link-control word: ");
    expect_cause(IRQ_CRC_ERROR, "a bad link-control word");
  endtask

  // Counters printed for the failure report
  task automatic report_counters(input string when_text);
    logic [15:0] ing[$] = '{
        16'h0000,
        16'h0001,
        16'h0002,
        16'h0003,
        16'h0004,
        16'h0005,
        16'h0006,
        16'h0007,
        16'h0008,
        16'h0009,
        16'h0200,
        16'h0201,
        16'h0202,
        16'h0203,
        16'h0204,
        16'h0205,
        16'h0300,
        16'h0301
    };
    logic [15:0] link[$] = '{
        16'h0000,
        16'h0001,
        16'h0003,
        16'h0004,
        16'h0006,
        16'h0007,
        16'h0008,
        16'h0009,
        16'h000A,
        16'h000B,
        16'h0C00,
        16'h0C01,
        16'h0C0C,
        16'h0C0D
    };
    logic [15:0] egr[$] = '{
        16'h0000,
        16'h0001,
        16'h0002,
        16'h0003,
        16'h0004,
        16'h0005,
        16'h0006,
        16'h0007,
        16'h0008,
        16'h0009,
        16'h000A,
        16'h0100,
        16'h0103,
        16'h0104,
        16'h0105,
        16'h0106,
        16'h0200,
        16'h0201,
        16'h0202,
        16'h0203,
        16'h0204
    };
    entry_t entry;
    string line;
    line = "";
    foreach (ing[i]) begin
      table_access(TABLE_ING_COUNTERS, ing[i], 1'b0, '0, entry);
      if (entry.error || entry.data != 0)
        line = {line, $sformatf(" ING:%04h=%0d", ing[i], entry.data)};
    end
    foreach (link[i]) begin
      table_access(TABLE_LINK_COUNTERS, link[i], 1'b0, '0, entry);
      if (entry.error || entry.data != 0)
        line = {line, $sformatf(" LINK:%04h=%0d", link[i], entry.data)};
    end
    for (int index = 0; index < 16; index++) begin
      table_access(TABLE_CTL_COUNTERS, 16'(index), 1'b0, '0, entry);
      if (entry.error || entry.data != 0)
        line = {line, $sformatf(" CTL:%04h=%0d", index, entry.data)};
    end
    foreach (egr[i]) begin
      table_access(TABLE_EGR_COUNTERS, egr[i], 1'b0, '0, entry);
      if (entry.error || entry.data != 0)
        line = {line, $sformatf(" EGR:%04h=%0d", egr[i], entry.data)};
    end
    $display("[%0t] counters %s:%s", $realtime, when_text, line);
  endtask

  // The snapshot holds all five credit values of every port from one instant
  task automatic read_credit(input logic [15:0] base, input int unsigned port,
                             output longint unsigned values[5]);
    for (int k = loop_start; k < 5; k++) begin
      read_counter(TABLE_PORT_CREDIT, base | 16'(port * 8 + k), values[k]);
    end
  endtask

  task automatic take_snapshot();
    entry_t entry;
    table_access(TABLE_PORT_CREDIT, PORT_CREDIT_TAKE, 1'b1, 64'h5A5A, entry);
    check(!entry.error, "PORT_CREDIT snapshot write: ERROR");
  endtask

  task automatic check_conservation(input string when_text, output longint unsigned issued_total);
    longint unsigned values[5];
    issued_total = 0;
    take_snapshot();
    for (int port = loop_start; port < PORTS; port++) begin
      read_credit(PORT_CREDIT_SNAPSHOT, port, values);
      issued_total += values[CREDIT_ISSUED];
      check(
          values[CREDIT_ISSUED] == values[CREDIT_CONSUMED] + values[CREDIT_RETURNED] +
                values[CREDIT_WRITTEN_OFF] + values[CREDIT_OUTSTANDING],
          $sformatf(
          "%s: port %0d snapshot issued %0d, consumed %0d returned %0d written off %0d outstanding %0d",
          when_text,
          port,
          values[CREDIT_ISSUED],
          values[CREDIT_CONSUMED],
          values[CREDIT_RETURNED],
          values[CREDIT_WRITTEN_OFF],
          values[CREDIT_OUTSTANDING]
          ));
    end
  endtask

  task automatic test_port_credit_snapshot();
    longint unsigned snapshot[5];
    longint unsigned again[5];
    longint unsigned live;
    longint unsigned total;
    int unsigned busiest;
    longint unsigned most;
    $display("[%0t] PORT_CREDIT snapshot", $realtime);
    check_conservation("under traffic", total);
    check(total > 0, "PORT_CREDIT snapshot shows no issued credit under traffic");

    // Find a busy port and watch its snapshot stay put while the live count moves
    busiest = 0;
    most = 0;
    for (int port = 0; port < PORTS; port++) begin
      read_counter(TABLE_PORT_CREDIT, PORT_CREDIT_SNAPSHOT | 16'(port * 8), live);
      if (live > most) begin
        most = live;
        busiest = port;
      end
    end
    read_credit(PORT_CREDIT_SNAPSHOT, busiest, snapshot);
    core_wait(3000);
    read_credit(PORT_CREDIT_SNAPSHOT, busiest, again);
    check(again == snapshot, $sformatf(
          "port %0d snapshot changed without a new snapshot write", busiest));
    read_counter(TABLE_PORT_CREDIT, 16'(busiest * 8), live);
    check(live > snapshot[CREDIT_ISSUED], $sformatf(
          "port %0d live issued %0d not above the snapshot %0d after 3,000 cycles of traffic",
          busiest,
          live,
          snapshot[CREDIT_ISSUED]
          ));
    take_snapshot();
    read_credit(PORT_CREDIT_SNAPSHOT, busiest, again);
    check(again[CREDIT_ISSUED] >= live, $sformatf(
          "port %0d new snapshot issued %0d below the live value %0d read before it",
          busiest,
          again[CREDIT_ISSUED],
          live
          ));
  endtask

  // A TBL write that lands while TBL_CMD.BUSY is set is refused. We try several tables and run
  // pclk faster than clk, so that some writes land inside the busy window, and every outcome must
  // match its answer.
  task automatic test_table_busy();
    apb_result_t result;
    logic [31:0] value;
    logic [31:0] index;
    logic [7:0] tables[6] = '{
        TABLE_ING_COUNTERS,
        TABLE_VOQ_STATE,
        TABLE_LINK_COUNTERS,
        TABLE_CTL_COUNTERS,
        TABLE_EGR_COUNTERS,
        TABLE_FLOW_STATE
    };
    int unsigned refused;
    int unsigned busy_reads;
    realtime saved_half;
    $display("[%0t] TBL writes while BUSY", $realtime);
    refused = 0;
    busy_reads = 0;
    saved_half = pclk_half;
    for (int attempt = 0; attempt < 36; attempt++) begin
      pclk_half = attempt % 3 == 0 ? saved_half : (attempt % 3 == 1 ? 0.5ns : 0.25ns);
      set_register(REG_TBL_ID, {24'h0, tables[attempt%6]});
      set_register(REG_TBL_INDEX, 32'h0);
      apb.write(REG_TBL_CMD, TBL_CMD_GO);
      if (attempt % 2 == 0) begin
        apb.read(REG_TBL_CMD, value);
        if ((value & TBL_CMD_BUSY) != 0) busy_reads++;
      end
      index = 32'(16'h0100 + attempt);
      apb.transfer(1'b1, REG_TBL_INDEX, index, 4'hF, result);
      check(result.done, "TBL_INDEX write after GO did not complete");
      if (result.error) refused++;
      else shadow[REG_TBL_INDEX] = index;
      do apb.read(REG_TBL_CMD, value); while ((value & TBL_CMD_BUSY) != 0);
      apb.read_expect(
          REG_TBL_INDEX, shadow[REG_TBL_INDEX], $sformatf(
          "TBL_INDEX write %s after GO: ", result.error ? string'("refused") : string'("taken")));
    end
    pclk_half = saved_half;
    @(apb.cb);
    $display("[%0t] %0d of 36 TBL_INDEX writes refused, BUSY read %0d times", $realtime, refused,
             busy_reads);
    busy_refusals = refused;
  endtask

  // Mode change with nothing to drain, and W1S with its strobe off
  task automatic test_mode_done_irq();
    logic [31:0] value;
    bit reached;
    $display("[%0t] IRQ_MODE_DONE", $realtime);
    set_register(REG_IRQ_ENABLE, 32'(1) << IRQ_MODE_DONE);
    apb.write(REG_IRQ_CAUSE, 32'h1FF);
    apb.write(REG_MODE_CTRL, MODE_CTRL_REQUEST, 4'b0000);
    core_wait(2000);
    apb.read(REG_IRQ_CAUSE, value);
    check(!value[IRQ_MODE_DONE], "IRQ_MODE_DONE after a REQUEST write with PSTRB 0000");
    apb.read_expect(REG_MODE_CTRL, 32'h0, "REQUEST with PSTRB 0000: ");

    set_register(REG_MODE_SHADOW, 32'hA);
    apb.write(REG_MODE_CTRL, MODE_CTRL_REQUEST);
    wait_register(REG_MODE_CTRL, MODE_CTRL_BUSY | MODE_CTRL_REQUEST, 32'h0, 20000, reached);
    check(reached, "MODE_CTRL.BUSY still set 20,000 cycles after a credit-size change");
    apb.read_expect(REG_MODE, 32'hA, "after the credit-size change: ");
    apb.read_expect(REG_MODE_CTRL, 32'h0, "after a change with nothing to drain: ");
    apb.read(REG_IRQ_CAUSE, value);
    check(value[IRQ_MODE_DONE], $sformatf("IRQ_CAUSE 0x%03h after a mode change", value));
    if (value != 32'(1) << IRQ_MODE_DONE) $display("[%0t] IRQ_CAUSE 0x%03h", $realtime, value);
    core_wait(4);
    check(irq == 1'b1, "irq low with IRQ_MODE_DONE set and enabled");
    apb.write(REG_IRQ_CAUSE, 32'(1) << IRQ_MODE_DONE);
    apb.read(REG_IRQ_CAUSE, value);
    check(!value[IRQ_MODE_DONE], "IRQ_MODE_DONE not cleared by W1C");
    apb.read_expect(REG_IRQ_STATUS, 32'h0, "only IRQ_MODE_DONE enabled, after its W1C: ");
    core_wait(4);
    check(irq == 1'b0, "irq high after W1C of IRQ_MODE_DONE");
  endtask

  // Link 11 loses its partner and comes back
  task automatic test_link_down_irq();
    logic [31:0] value;
    logic [63:0] data;
    longint unsigned last_word;
    longint unsigned before_start;
    longint unsigned read_start;
    bit reached;
    int unsigned keepalive;
    $display("[%0t] IRQ_LINK_DOWN", $realtime);
    stream.run = 1'b0;
    core_wait(3000);
    set_register(REG_IRQ_ENABLE, (32'(1) << IRQ_LINK_DOWN) | (32'(1) << IRQ_LINK_UP));
    apb.write(REG_IRQ_CAUSE, 32'h1FF);
    keepalive = shadow[REG_KEEPALIVE_INTERVAL];

    @(core_cb);
    link_cut[11] = 1'b1;
    last_word = last_out_lcw[11];
    before_start = core_cycle;
    do begin
      read_start = core_cycle;
      apb.read(REG_LINK_UP, value);
      if (value[11]) before_start = read_start;
    end while (value[11] && core_cycle - last_word < 8 * keepalive);
    check(!value[11], "link 11 still up long after its partner went silent");
    check(
        core_cycle + 2 >= last_word + 3 * keepalive &&
              before_start <= last_word + 3 * keepalive + 18,
        $sformatf(
        "link 11 went down between cycles %0d and %0d after the last link-control word, expected %0d to %0d",
        before_start - last_word,
        core_cycle - last_word,
        3 * keepalive,
        3 * keepalive + 16
        ));
    apb.read(REG_IRQ_CAUSE, value);
    check(value[IRQ_LINK_DOWN], $sformatf("IRQ_CAUSE 0x%03h after link 11 went down", value));
    core_wait(4);
    check(irq == 1'b1, "irq low with IRQ_LINK_DOWN set and enabled");
    table_read(TABLE_LINK_COUNTERS, link_index(11, LINK_DOWN_EVENTS), data);
    check(data == 1, $sformatf("LINK:0B0B is %0d after one link-down", data));
    apb.write(REG_IRQ_CAUSE, 32'(1) << IRQ_LINK_DOWN);
    apb.read(REG_IRQ_CAUSE, value);
    check(!value[IRQ_LINK_DOWN], "IRQ_LINK_DOWN not cleared by W1C");

    link_cut[11] = 1'b0;
    wait_register(REG_LINK_UP, 32'hFFF, 32'hFFF, 4000, reached);
    check(reached, "link 11 not up again 4,000 cycles after its partner returned");
    apb.read(REG_IRQ_CAUSE, value);
    check(value[IRQ_LINK_UP], $sformatf("IRQ_CAUSE 0x%03h after link 11 came back", value));
    apb.write(REG_IRQ_CAUSE, 32'h1FF);
    core_wait(4);
    check(irq == 1'b0, "irq high after all causes were cleared");
    stream.run = 1'b1;
  endtask


  // Clearing ENABLE holds the queues, so a class-count change must wait for its drain timeout and
  // flush. Writes to the shadows and a second REQUEST are refused meanwhile.
  task automatic test_mode_flush();
    logic [31:0] value;
    longint unsigned data;
    bit reached;
    bit busy;
    longint unsigned cleared;
    longint unsigned packet_end;
    longint unsigned backlog;
    logic [63:0] entry_data;
    $display("[%0t] mode change with a flush", $realtime);
    set_register(REG_DRAIN_TIMEOUT, 32'd3000);
    set_register(REG_IRQ_ENABLE, 32'(1) << IRQ_MODE_DONE);
    apb.write(REG_IRQ_CAUSE, 32'h1FF);
    stream.loss_allowed = 1'b1;
    stream.load_percent = 100;
    stream.run = 1'b1;
    core_wait(300);

    // XOFF on every link keeps the queues full
    hold_xoff_data = '1;
    core_wait(200);

    // Pause the node. TREADY falls at the end of the packet in progress.
    expect_tready = 1'b0;
    stream.run = 1'b0;
    set_register(REG_CTRL, 32'h0);
    cleared = core_cycle;
    packet_end = core_cycle;
    $display("[%0t] ENABLE cleared", $realtime);
    fork
      begin
        core_wait(ENABLE_LATENCY);
        cells_allowed = '0;
      end
      while (core_cycle - cleared < 400) begin
        @(core_cb);
        if (stream.in_packet) packet_end = core_cycle;
        if (!stream.in_packet && core_cb.s_axis_tready === 1'b0) break;
      end
    join
    check(!stream.in_packet, "TREADY fell inside a packet after ENABLE was cleared");
    check(core_cycle - packet_end <= ENABLE_LATENCY, $sformatf(
          "TREADY fell %0d cycles after the ENABLE write and %0d after the packet in progress",
          core_cycle - cleared,
          core_cycle - packet_end
          ));
    hold_xoff_data = '0;
    stream.load_percent = 30;

    // Classes 4 to 7 go, with data held in their queues
    backlog = 0;
    for (int port = 0; port < 4; port++) begin
      for (int tc = 4; tc < CLASSES; tc++) begin
        table_read(TABLE_VOQ_STATE, 16'(OWN_NODE * 128 + port * 8 + tc), entry_data);
        backlog += entry_data[23:0];
      end
    end
    set_register(REG_MODE_SHADOW, 32'h8);
    apb.write(REG_MODE_CTRL, MODE_CTRL_REQUEST);
    apb.read(REG_MODE_CTRL, value);
    busy = (value & MODE_CTRL_BUSY) != 0;
    if (busy) begin
      apb.write_expect_error(REG_MODE_SHADOW, 32'h6, "MODE_CTRL.BUSY set: ");
      apb.write_expect_error(REG_LINK_MASK_SHADOW, 32'h0FF, "MODE_CTRL.BUSY set: ");
      apb.write_expect_error(REG_MODE_CTRL, MODE_CTRL_REQUEST, "MODE_CTRL.BUSY set: ");
      apb.read_expect(REG_MODE_SHADOW, 32'h8, "after writes refused while BUSY: ");
      apb.read_expect(REG_LINK_MASK_SHADOW, shadow[REG_LINK_MASK_SHADOW],
                      "after writes refused while BUSY: ");
      apb.read_expect(REG_MODE, 32'hA, "while BUSY: ");
    end else begin
      check(backlog == 0, $sformatf(
            "class-count change finished at once with ENABLE clear and %0d bytes queued in classes 4 to 7 of ports 0 to 3 (MODE_CTRL 0x%08h)",
            backlog,
            value
            ));
      $display("[%0t] note: the class-count change finished before MODE_CTRL was read", $realtime);
    end
    mode_busy_seen = busy;
    wait_register(REG_MODE_CTRL, MODE_CTRL_BUSY, 32'h0, 3000 + 20000, reached);
    check(reached, "MODE_CTRL.BUSY still set long after DRAIN_TIMEOUT");
    apb.read(REG_MODE_CTRL, value);
    resync_streams();
    apb.read_expect(REG_MODE, 32'h8, "after the class-count change: ");
    read_counter(TABLE_ING_COUNTERS, ING_FLUSHED, data);
    if (busy) begin
      check((value & MODE_CTRL_FLUSHED) != 0, $sformatf(
            "MODE_CTRL 0x%08h after a drain that could not finish, expected FLUSHED", value));
    end
    if ((value & MODE_CTRL_FLUSHED) != 0) begin
      check(data != 0, $sformatf(
            "MODE_CTRL.FLUSHED set but ING:0100 is 0, with %0d bytes queued in classes 4 to 7 of ports 0 to 3 at the request",
            backlog));
    end
    apb.read(REG_IRQ_CAUSE, value);
    check(value[IRQ_MODE_DONE], $sformatf("IRQ_CAUSE 0x%03h after a flushed mode change", value));
    apb.write(REG_IRQ_CAUSE, 32'h1FF);

    // Back to eight classes and running
    set_register(REG_MODE_SHADOW, 32'hA);
    apb.write(REG_MODE_CTRL, MODE_CTRL_REQUEST);
    wait_register(REG_MODE_CTRL, MODE_CTRL_BUSY, 32'h0, 20000, reached);
    check(reached, "MODE_CTRL.BUSY still set after a change with nothing to drain");
    apb.read_expect(REG_MODE, 32'hA, "after the return to eight classes: ");
    cells_allowed = '1;
    set_register(REG_CTRL, 32'h1);
    core_wait(8);
    expect_tready = 1'b1;
    stream.run = 1'b1;
    value = stream.delivered;
    core_wait(3000);
    check(stream.delivered > value, "no packet delivered after ENABLE was set again");
  endtask

  // Non-default settings that leave the adapter working, so that resets can show what they keep
  task automatic apply_settings(input int unsigned step);
    entry_t entry;
    set_register(REG_GATHER_WAIT, 32'(48 + step));
    set_register(REG_REFRESH_PERIOD, 32'(12000 + step));
    set_register(REG_DRAIN_TIMEOUT, 32'(200000 + step));
    set_register(REG_AGE_LIMIT, 32'(60000 + step));
    set_register(REG_IDLE_LIMIT, 32'(120000 + step));
    set_register(REG_CLASS_WEIGHT + 16'd12, 32'(5 + step));
    set_register(REG_MCAST_SHARE, 32'(1000 + step));
    set_register(REG_LINK_MASK_SHADOW, 32'h7FF);
    set_register(REG_SHARED_THRESHOLD + 16'd20, 32'(20000 + step));
    set_register(REG_IRQ_ENABLE, 32'h1FF);
    table_access(TABLE_GROUPS, 16'd7, 1'b1, 64'hFEDC_BA98_7654_3210, entry);
    check(!entry.error, "GROUPS[7] write: ERROR");
  endtask

  // APB reset alone, in the middle of a core access and of traffic
  task automatic test_apb_reset(input bit during_write);
    apb_result_t result;
    logic [31:0] value;
    int unsigned delivered;
    int unsigned delivered_during;
    int unsigned normal_waits;
    int unsigned extra_waits;
    logic [15:0] target;
    logic [31:0] new_value;
    $display("[%0t] APB reset during a %s", $realtime,
             during_write ? string'("write") : string'("read"));
    target = during_write ? REG_GATHER_WAIT : REG_TBL_INDEX;
    new_value = during_write ? 32'd40 : 32'h0;
    apply_settings(1);
    apb.write(REG_IRQ_CAUSE, 32'h1FF);
    stream.loss_allowed = 1'b0;
    core_wait(1000);
    delivered = stream.delivered;
    apb.transfer(1'b0, REG_GATHER_WAIT, '0, '0, result);
    normal_waits = result.waits;

    fork
      apb.transfer(during_write, target, new_value, 4'hF, result);
      begin
        @(apb.cb);
        while (!(apb.psel && apb.penable && apb.cb.pready !== 1'b1)) @(apb.cb);
        #1.3ns;
        apb.presetn = 1'b0;
      end
    join
    check(!result.done, $sformatf(
          "the %s cut by the APB reset completed", during_write ? string'("write") : string'("read")
          ));
    if (during_write) shadow[target] = new_value;
    delivered_during = stream.delivered;
    repeat (100) @(apb.cb);
    check(stream.delivered > delivered_during, "no packet delivered during the APB reset");

    // First access in the first pclk cycle after the release
    apb.presetn <= 1'b1;
    apb.transfer(!during_write, REG_GATHER_WAIT, 32'd44, 4'hF, result);
    check(result.done && !result.error, $sformatf(
          "first access after the APB reset: done %0d PSLVERR %0d", result.done, result.error));

    // The dropped access may hold PREADY low for 16 clk plus 8 pclk cycles on top of the usual wait
    extra_waits = int'($ceil(16.0 * clk_half / pclk_half)) + 8;
    check(result.waits <= normal_waits + extra_waits, $sformatf(
          "first access after the APB reset waited %0d pclk cycles, usual %0d, allowance %0d",
          result.waits,
          normal_waits,
          extra_waits
          ));
    if (during_write) begin
      check(result.rdata == new_value, $sformatf(
            "GATHER_WAIT reads %0d after a write cut by the APB reset, expected %0d",
            result.rdata,
            new_value
            ));
    end else begin
      shadow[REG_GATHER_WAIT] = 32'd44;
    end
    check(stream.delivered > delivered, "no packet delivered across the APB reset");
    check_configuration("after the APB reset");
    apb.read_expect(REG_LINK_UP, 32'hFFF, "after the APB reset: ");
    apb.read(REG_IRQ_CAUSE, value);
    check(!value[IRQ_LINK_DOWN] && !value[IRQ_CRC_ERROR], $sformatf(
          "IRQ_CAUSE 0x%03h after the APB reset, a link was disturbed", value));
    apb.read_expect(REG_NODE_CFG, {22'h0, own_inc, 2'b00, OWN_NODE}, "after the APB reset: ");
    apb.read_expect(REG_STATUS, STATUS_INIT_DONE | STATUS_CONFIGURED, "after the APB reset: ");
  endtask

  // Core reset alone, in the middle of a core access and of traffic
  task automatic test_core_reset(input bit during_write, input logic [INC_W-1:0] next_inc);
    apb_result_t result;
    logic [31:0] value;
    logic [63:0] data;
    realtime released;
    realtime ready_after;
    longint unsigned released_cycle;
    $display("[%0t] core reset during a %s", $realtime,
             during_write ? string'("write") : string'("read"));
    apply_settings(2);
    stream.run = 1'b1;
    core_wait(2000);
    check(s_axis_tvalid == 1'b1 || stream.sent > 0, "no ingress traffic before the core reset");

    // Reset while a core access waits for its answer
    stream.loss_allowed = 1'b1;
    cut_allowed = 1'b1;
    fork
      apb.transfer(during_write, REG_CLASS_WEIGHT, 32'd9, 4'hF, result);
      begin
        @(apb.cb);
        while (!(apb.psel && apb.penable && apb.cb.pready !== 1'b1)) @(apb.cb);
        #0.7ns;
        rst_n = 1'b0;
      end
    join
    check(result.done && result.error, $sformatf(
          "core %s cut by the core reset: done %0d PSLVERR %0d, expected PSLVERR",
          during_write ? string'("write") : string'("read"),
          result.done,
          result.error
          ));
    stream.run = 1'b0;
    stream.loss_allowed = 1'b0;
    expect_tready = 1'b0;
    keepalive_limit = 0;

    // During the reset
    repeat (4) @(apb.cb);
    apb.read_expect(REG_BRIDGE, 32'h0, "4 pclk cycles into the core reset: ");
    apb.read_expect(REG_ID, ID_VALUE, "during the core reset: ");
    apb.read_expect_error(REG_CTRL, "during the core reset: ");
    apb.write_expect_error(REG_GATHER_WAIT, 32'd33, "during the core reset: ");
    apb.read_expect_error(REG_STATUS, "during the core reset: ");
    apb.read_expect_error(16'h0038, "during the core reset, unmapped: ");
    repeat (40) @(apb.cb);

    // First access in the first pclk cycle after the release
    rst_n <= 1'b1;
    released = $realtime;
    released_cycle = core_cycle;
    apb.transfer(during_write, REG_NODE_CFG, {22'h0, next_inc, 2'b00, OWN_NODE}, 4'hF, result);
    check(result.done && result.error, $sformatf(
          "NODE_CFG %s in the first pclk cycle after the core reset: done %0d PSLVERR %0d, expected PSLVERR",
          during_write ? string'("write") : string'("read"),
          result.done,
          result.error
          ));
    wait_core_ready(1us, ready_after);
    check(ready_after == 0 || ready_after - released <= 8 * pclk_half + 8 * clk_half, $sformatf(
          "BRIDGE.CORE_READY still 0 at %0t after the core reset ended, limit 4 pclk + 4 clk",
          ready_after - released
          ));
    apb.read_expect(REG_CTRL, 32'h1, "first access once CORE_READY is 1: ");
    wait_init_done(released_cycle);
    reset_shadow();
    check_reset_values("after the core reset");
    cut_allowed = 1'b0;

    // Tables and counters start over, and received words are ignored until NODE_CFG
    table_read(TABLE_GROUPS, 16'd7, data);
    check(data == '0, $sformatf("GROUPS[7] is 0x%016h after the core reset", data));
    table_read(TABLE_GROUPS, 16'd5, data);
    check(data == '0, $sformatf("GROUPS[5] is 0x%016h after the core reset", data));
    table_read(TABLE_ING_COUNTERS, ING_PACKETS, data);
    check(data == '0, $sformatf("ING:0000 is %0d after the core reset", data));
    table_read(TABLE_CTL_COUNTERS, CTL_PEER_INC + 16'(OWN_NODE), data);
    check(data == '0, $sformatf(
          "CTL:%04h is 0x%016h after the core reset", CTL_PEER_INC + OWN_NODE, data));
    table_read(TABLE_PORT_CREDIT, 16'h0000, data);
    check(data == '0, $sformatf("PORT_CREDIT:0000 is %0d after the core reset", data));
    table_read(TABLE_ING_COUNTERS, ING_BUFFER_GAUGE, data);
    check(data[15:0] == 16'(BUFFERS) && data[47:32] == '0, $sformatf(
          "ING:0101 is 0x%016h after the core reset", data));
    table_read(TABLE_EGR_COUNTERS, 16'h000C, data);
    check(data[15:0] == 16'(STORE_CELLS) && data[47:32] == '0, $sformatf(
          "EGR:000C is 0x%016h after the core reset", data));
    for (int link = 0; link < LINKS; link += 11) begin
      table_read(TABLE_LINK_COUNTERS, link_index(link, LINK_LCW_RECEIVED), data);
      check(data == '0, $sformatf(
            "link %0d received %0d link-control words before NODE_CFG", link, data));
    end

    // Back to work
    configure_node(next_inc);
    stream.run = 1'b1;
    value = stream.delivered;
    core_wait(5000);
    check(stream.delivered > value, "traffic did not resume after the core reset and NODE_CFG");
  endtask

  // Counters that read 0 at the end of the run, so that a test can be found to reach each one
  task automatic census_counters();
    logic [15:0] ing[$] = '{
        16'h0002, 16'h0003, 16'h0004, 16'h0005, 16'h0006, 16'h0007, 16'h0008, 16'h0009,
        16'h0030, 16'h0031, 16'h0032, 16'h0033, 16'h0034, 16'h0035, 16'h0100,
        16'h0200, 16'h0201, 16'h0202, 16'h0203, 16'h0204, 16'h0205, 16'h0206, 16'h0207,
        16'h0208, 16'h0209, 16'h020A, 16'h020B, 16'h020C, 16'h020D, 16'h020E,
        16'h0300, 16'h0301, 16'h0302, 16'h0303
    };
    logic [15:0] spray[$] = '{16'h0C00, 16'h0C01, 16'h0C0C, 16'h0C0D, 16'h0C0E};
    entry_t entry;
    string line;
    bit reached;
    line = "";
    foreach (ing[i]) begin
      table_access(TABLE_ING_COUNTERS, ing[i], 1'b0, '0, entry);
      if (entry.error || entry.data == 0) line = {line, $sformatf(" ING:%04h", ing[i])};
    end
    for (int k = loop_start; k <= 16'h0D; k++) begin
      reached = 1'b0;
      for (int link = loop_start; link < LINKS; link++) begin
        table_access(TABLE_LINK_COUNTERS, link_index(link, 8'(k)), 1'b0, '0, entry);
        if (!entry.error && entry.data != 0) reached = 1'b1;
      end
      if (!reached) line = {line, $sformatf(" LINK:xx%02h", k)};
    end
    foreach (spray[i]) begin
      table_access(TABLE_LINK_COUNTERS, spray[i], 1'b0, '0, entry);
      if (entry.error || entry.data == 0) line = {line, $sformatf(" LINK:%04h", spray[i])};
    end
    for (int index = loop_start; index <= 16'h0010; index++) begin
      table_access(TABLE_CTL_COUNTERS, 16'(index), 1'b0, '0, entry);
      if (entry.error || entry.data == 0) line = {line, $sformatf(" CTL:%04h", index)};
    end
    for (int index = loop_start; index <= 16'h000B; index++) begin
      table_access(TABLE_EGR_COUNTERS, 16'(index), 1'b0, '0, entry);
      if (entry.error || entry.data == 0) line = {line, $sformatf(" EGR:%04h", index)};
    end
    for (int index = loop_start + 16'h0100; index <= 16'h0106; index++) begin
      table_access(TABLE_EGR_COUNTERS, 16'(index), 1'b0, '0, entry);
      if (entry.error || entry.data == 0) line = {line, $sformatf(" EGR:%04h", index)};
    end
    for (int index = loop_start + 16'h0200; index <= 16'h0205; index++) begin
      table_access(TABLE_EGR_COUNTERS, 16'(index), 1'b0, '0, entry);
      if (entry.error || entry.data == 0) line = {line, $sformatf(" EGR:%04h", index)};
    end
    $display("[%0t] counters at 0 in this run:%s", $realtime, line);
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

  // Directed runs account for their own drops
  task automatic finish_run(input bit drops_expected);
    longint unsigned value;
    longint unsigned issued;
    $display("[%0t] drain", $realtime);
    stream.run = 1'b0;
    for (int wait_step = 0; wait_step < 40 && stream.pending() != 0; wait_step++) core_wait(500);
    check(stream.pending() == 0, $sformatf(
          "%0d accepted packets never left the egress", stream.pending()));
    for (int index = loop_start + ING_DROP_FIRST; index <= ING_DROP_LAST && !drops_expected;
         index++) begin
      read_counter(TABLE_ING_COUNTERS, 16'(index), value);
      check(value == 0, $sformatf("ING:%04h is %0d at the end", index, value));
    end
    check_conservation("at the end", issued);
    report_counters("at the end");
    census_counters();
  endtask

  // One directed test after power-up and NODE_CFG, chosen by +test=
  task automatic run_directed(input string test_name);
    configure_node(2'd1);
    stream.run = 1'b1;
    core_wait(3000);
    case (test_name)
      "mode_flush": begin
        test_mode_done_irq();
        test_mode_flush();
      end
      default: check(1'b0, $sformatf("no directed test named %s", test_name));
    endcase
    stream.loss_allowed = 1'b0;
    finish_run(1'b1);
  endtask

  initial begin
    realtime ready_after;
    longint unsigned released_cycle;
    string test_name;
    build_register_map();
    reset_shadow();
    apb.presetn = 1'b1;
    check_crc_examples();

    // Both clocks run with the resets high, and assertions off, before the resets fall together. A
    // reset synchronizer that starts at 0 gives the flops behind it no falling edge in simulation,
    // while silicon clears them at once.
    $assertoff;
    repeat (20) @(posedge clk);
    #0.2ns;
    powered_up = 1'b1;
    rst_n = 1'b0;
    apb.presetn = 1'b0;
    #0.01ns;
    $asserton;

    // Power-up, APB first
    repeat (10) @(apb.cb);
    apb.presetn <= 1'b1;
    repeat (5) @(core_cb);
    rst_n = 1'b1;
    released_cycle = core_cycle;
    @(apb.cb);
    apb.read_expect(REG_ID, ID_VALUE, "power-up: ");
    wait_core_ready(1us, ready_after);
    wait_init_done(released_cycle);

    check_reset_values("after power-up");
    if ($value$plusargs("test=%s", test_name)) run_directed(test_name);
    else run_sequence();
    finish_checks();
  end

  task automatic run_sequence();
    test_header();
    test_address_map();
    test_read_only();
    test_read_write();
    test_strobes();
    test_register_strobes();
    test_tables_idle();
    core_wait(500);

    configure_node(2'd1);
    test_link_up_irq();
    test_traffic_counters();
    test_error_irqs();
    test_port_credit_snapshot();
    test_table_busy();
    test_mode_done_irq();
    test_link_down_irq();
    test_apb_reset(1'b1);
    test_apb_reset(1'b0);
    test_core_reset(1'b0, 2'd2);
    test_core_reset(1'b1, 2'd3);
    finish_run(1'b0);
  endtask

  task automatic finish_checks();
    $display("%0d checks, %0d packets sent, %0d delivered, %0d lost, %0d cut by core resets",
             checks, stream.sent, stream.delivered, stream.lost, stream.aborted);
    $display("%0d data cells parsed with %0d segment headers, %0d TBL writes refused while BUSY",
             cells_parsed, segments_parsed, busy_refusals);
    if (!mode_busy_seen)
      $display("MODE_CTRL.BUSY was never seen set, shadow writes while BUSY untested");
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
    #(TIME_LIMIT);
    $display("FAIL: watchdog at %0t", $realtime);
    $fatal(1);
  end

endmodule
