// Reassembly contexts: one row per unicast flow and per multicast context, in eight banks
//
// Every released cell does one read-modify-write of its context row, which says whether a packet or a
// dropped byte range is open and where it started. A cell can close the open range, complete up to three
// short packets and open the next, so it yields up to six actions, which leave through a ring one per
// cycle. Banks that no cell reads in a cycle scan their rows for idle packets and restarted sources.
module bcf_egr_flow
  import bcf_pkg::*;
  import bcf_egr_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter type release_t = bcf_release_t,
    localparam int unsigned SOURCES = CFG.flows / (PORTS * CLASSES)
) (
    input logic     clk,
    input logic     rst_n,
    input bcf_csr_t csr,

    input logic [  SOURCES-1:0][EPOCH_W-1:0] epoch,
    input logic [CFG.flows-1:0]              flow_waiting,

    input  logic     cell_valid,
    output logic     cell_ready,
    input  release_t entry,

    output logic               link_write,
    output logic [STORE_W-1:0] link_slot,
    output logic [STORE_W-1:0] link_next,

    output logic        action_valid,
    input  logic        action_ready,
    output bcf_action_t action,

    output logic init_done,

    output logic discard_gap,
    output logic discard_bad,
    output logic discard_idle,
    output logic [1:0] discard_restart
);

  localparam int unsigned CONTEXTS = CFG.flows + SOURCES * CLASSES;
  localparam int unsigned ROWS = CONTEXTS / CTX_BANKS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned CTX_W = $clog2(CONTEXTS);
  localparam int unsigned FLOW_INDEX_W = $clog2(CFG.flows);
  localparam int unsigned SRC_W = $clog2(SOURCES);
  localparam int unsigned SLOTS = 6;
  localparam int unsigned RING = 32;
  localparam int unsigned RING_W = $clog2(RING);

  // A cell is taken only while the ring has room for the two cells in flight, this one and three scan
  // discards
  localparam int unsigned TAKE_LIMIT = RING - 3 * SLOTS - 3;

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [CTX_W-1:0] ctx_index_t;

  if (ROWS * CTX_BANKS != CONTEXTS) begin : g_bad_config
    $error("bcf_egr_flow: %0d contexts do not fill %0d banks", CONTEXTS, CTX_BANKS);
  end

  // Bank of a context: its low bits folded with its row, so one source spreads over every bank
  function automatic logic [CTX_BANK_W-1:0] fold(row_t row);
    logic [CTX_BANK_W-1:0] result;
    result = '0;
    for (int bit_index = 0; bit_index < ROW_W; bit_index++) begin
      result[bit_index%CTX_BANK_W] ^= row[bit_index];
    end
    return result;
  endfunction

  function automatic ctx_index_t context_of(logic mcast, logic [SRC_W-1:0] src,
                                            logic [PORT_W-1:0] port, logic [CLASS_W-1:0] tc);
    if (mcast) begin
      return ctx_index_t'(CFG.flows) + ctx_index_t'({src, tc});
    end
    return ctx_index_t'({src, port, tc});
  endfunction

  function automatic logic [LEN_W-1:0] beats_of(logic [LEN_W-1:0] length);
    return (length + LEN_W'(BEAT_BYTES - 1)) >> $clog2(BEAT_BYTES);
  endfunction

  // Bytes up to the next dword, where the next segment header starts
  function automatic logic [LEN_W-1:0] padded(logic [LEN_W-1:0] length);
    return {length[LEN_W-1:2] + (LEN_W - 2)'(length[1:0] != '0), 2'b00};
  endfunction

  // Time and limits
  logic [      19:0] cycle;
  logic [IDLE_W-1:0] now;
  logic [IDLE_W-1:0] idle_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 1'b1;
    end
  end

  assign now = cycle[19:IDLE_SHIFT];
  assign idle_limit = csr.idle_limit[19:IDLE_SHIFT];

  // Rows are cleared after reset
  row_t init_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
      init_row  <= '0;
    end else if (!init_done) begin
      init_row <= init_row + 1'b1;
      if (init_row == row_t'(ROWS - 1)) begin
        init_done <= 1'b1;
      end
    end
  end

  // Context RAMs
  logic     [CTX_BANKS-1:0] ram_re;
  row_t     [CTX_BANKS-1:0] ram_raddr;
  bcf_ctx_t [CTX_BANKS-1:0] ram_rdata;
  logic     [CTX_BANKS-1:0] ram_we;
  row_t     [CTX_BANKS-1:0] ram_waddr;
  bcf_ctx_t [CTX_BANKS-1:0] ram_wdata;

  for (genvar bank = 0; bank < CTX_BANKS; bank++) begin : g_ram
    bcf_ram_1r1w #(
        .WIDTH($bits(bcf_ctx_t)),
        .DEPTH(ROWS)
    ) u_rows (
        .clk  (clk),
        .we   (ram_we[bank]),
        .waddr(ram_waddr[bank]),
        .wdata(ram_wdata[bank]),
        .re   (ram_re[bank]),
        .raddr(ram_raddr[bank]),
        .rdata(ram_rdata[bank])
    );
  end

  // Last write of each bank, for reads that were issued before it landed
  logic     [CTX_BANKS-1:0] last_valid;
  row_t     [CTX_BANKS-1:0] last_row;
  bcf_ctx_t [CTX_BANKS-1:0] last_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= '0;
    end else begin
      last_valid <= last_valid | ram_we;
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < CTX_BANKS; bank++) begin
      if (ram_we[bank]) begin
        last_row[bank]  <= ram_waddr[bank];
        last_data[bank] <= ram_wdata[bank];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cell intake: the row read and everything that does not need the row
  // ---------------------------------------------------------------------------

  logic       [      RING_W:0] ring_count;
  logic                        take;
  ctx_index_t                  take_index;
  row_t                        take_row;
  logic       [CTX_BANK_W-1:0] take_bank;

  assign cell_ready = init_done && 32'(ring_count) <= TAKE_LIMIT;
  assign take = cell_valid && cell_ready;
  assign take_index = context_of(
      entry.mcast, entry.flow.src[SRC_W-1:0], entry.flow.port, entry.flow.tc
  );
  assign take_row = row_t'(take_index >> CTX_BANK_W);
  assign take_bank = take_index[CTX_BANK_W-1:0] ^ fold(take_row);

  // Cell regions: lead bytes belong to whatever was open, then good headers, then a broken tail. A
  // packet and its padding end in the same cell, because cells and headers sit on the dword grid.
  logic [            PAYLOAD_W-1:0]                take_lead;
  logic                                            take_has_header;
  logic [        SEGS_PER_CELL-1:0]                take_complete;
  logic [        SEGS_PER_CELL-1:0][PAYLOAD_W-1:0] take_start;
  logic [        SEGS_PER_CELL-1:0]                take_ends;
  logic                                            take_opens;
  logic [$clog2(SEGS_PER_CELL)-1:0]                take_open_index;
  logic [                LEN_W-1:0]                take_overhang;

  always_comb begin
    logic [LEN_W:0] packet_end;
    take_has_header = entry.segmap.count != '0 || entry.segmap.bad;
    take_lead       = take_has_header ? entry.segmap.offset[0] : entry.segmap.len;
    take_opens      = 1'b0;
    take_open_index = '0;
    take_overhang   = '0;
    for (int index = 0; index < SEGS_PER_CELL; index++) begin
      take_start[index] = entry.segmap.offset[index] + PAYLOAD_W'(SEG_HDR_BYTES);
      packet_end = (LEN_W + 1)'(take_start[index]) + (LEN_W + 1)'(entry.segmap.pkt_len[index]);
      take_complete[index] = 32'(index) < 32'(entry.segmap.count) &&
          packet_end <= (LEN_W + 1)'(entry.segmap.len);
      take_ends[index] = (LEN_W + 1)'(take_start[index]) +
          (LEN_W + 1)'(padded(entry.segmap.pkt_len[index])) == (LEN_W + 1)'(entry.segmap.len);
      if (32'(index) < 32'(entry.segmap.count) && !take_complete[index]) begin
        take_opens      = 1'b1;
        take_open_index = $clog2(SEGS_PER_CELL)'(index);
        take_overhang   = LEN_W'(packet_end - (LEN_W + 1)'(entry.segmap.len));
      end
    end
  end

  // S1 registers
  logic                                                s1_valid;
  // Skipped and drop entries never reach the contexts
  /* verilator lint_off UNUSEDSIGNAL */
  release_t                                            s1_cell;
  /* verilator lint_on UNUSEDSIGNAL */
  row_t                                                s1_row;
  logic     [           CTX_BANK_W-1:0]                s1_bank;
  logic     [            PAYLOAD_W-1:0]                s1_lead;
  logic                                                s1_has_header;
  logic     [        SEGS_PER_CELL-1:0]                s1_complete;
  logic     [        SEGS_PER_CELL-1:0][PAYLOAD_W-1:0] s1_start;
  logic     [        SEGS_PER_CELL-1:0]                s1_ends;
  logic                                                s1_opens;
  logic     [$clog2(SEGS_PER_CELL)-1:0]                s1_open_index;
  logic     [                LEN_W-1:0]                s1_overhang;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      s1_cell       <= entry;
      s1_row        <= take_row;
      s1_bank       <= take_bank;
      s1_lead       <= take_lead;
      s1_has_header <= take_has_header;
      s1_complete   <= take_complete;
      s1_start      <= take_start;
      s1_ends       <= take_ends;
      s1_opens      <= take_opens;
      s1_open_index <= take_open_index;
      s1_overhang   <= take_overhang;
    end
  end

  // ---------------------------------------------------------------------------
  // S1: the context update for a cell
  // ---------------------------------------------------------------------------

  logic        [  SRC_W-1:0] s1_src;
  logic        [CLASS_W-1:0] s1_tc;
  bcf_ctx_t                  s1_ctx;
  bcf_ctx_t                  s1_next;
  bcf_action_t [  SLOTS-1:0] s1_actions;
  logic                      s1_link;
  logic                      s1_gap;
  logic                      s1_lost;
  logic                      s1_bad;
  logic                      s1_restart;

  assign s1_src = s1_cell.flow.src[SRC_W-1:0];
  assign s1_tc = s1_cell.flow.tc;
  assign s1_ctx = last_valid[s1_bank] && last_row[s1_bank] == s1_row ? last_data[s1_bank] :
      ram_rdata[s1_bank];

  // Descriptor of the open range, ending in this cell or at the end of the range's last cell. Only the
  // range fields of the row are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bcf_desc_t range_desc(bcf_ctx_t ctx, logic in_cell, logic [STORE_W-1:0] slot,
                                           logic [PAYLOAD_W-1:0] bytes, logic ends);
    bcf_desc_t desc;
    desc              = '0;
    desc.first_slot   = ctx.first_slot;
    desc.first_offset = ctx.first_offset;
    desc.port         = ctx.port;
    if (in_cell) begin
      desc.last_slot   = slot;
      desc.second_slot = ctx.second_valid ? ctx.second_slot : slot;
      desc.last_bytes  = bytes;
      desc.last_ends   = ends;
    end else begin
      desc.last_slot   = ctx.last_slot;
      desc.second_slot = ctx.second_valid ? ctx.second_slot : ctx.last_slot;
      desc.last_to_end = 1'b1;
      desc.last_ends   = 1'b1;
    end
    return desc;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bcf_pkt_event_t packet_event(logic [NODE_W-1:0] src, logic [PORT_W-1:0] port,
                                                  logic [CLASS_W-1:0] tc, logic open,
                                                  logic discard);
    bcf_pkt_event_t result;
    result.flow.src  = src;
    result.flow.port = port;
    result.flow.tc   = tc;
    result.open      = open;
    result.discard   = discard;
    return result;
  endfunction

  always_comb begin
    bcf_ctx_t                 ctx;
    logic                     unicast;
    logic     [  STORE_W-1:0] slot;
    logic     [PAYLOAD_W-1:0] len;
    logic                     closed;
    logic     [    LEN_W-1:0] stride;

    ctx        = s1_ctx;
    s1_actions = '0;
    s1_link    = 1'b0;
    s1_gap     = 1'b0;
    s1_lost    = 1'b0;
    s1_bad     = 1'b0;
    s1_restart = 1'b0;
    closed     = 1'b0;
    unicast    = !s1_cell.mcast;
    slot       = s1_cell.slot;
    len        = s1_cell.segmap.len;

    // A restart of the source ends whatever was open
    if (ctx.epoch != epoch[s1_src]) begin
      if (ctx.mode != MODE_IDLE) begin
        s1_actions[0].desc_valid = 1'b1;
        s1_actions[0].desc = range_desc(ctx, 1'b0, slot, '0, 1'b0);
        s1_actions[0].desc.drop = 1'b1;
        if (ctx.mode == MODE_PACKET) begin
          s1_restart = 1'b1;
          s1_actions[0].event_valid = unicast;
          s1_actions[0].pkt_event = packet_event(s1_cell.flow.src, ctx.port, s1_tc, 1'b0, 1'b1);
        end
      end
      ctx       = '0;
      ctx.epoch = epoch[s1_src];
    end

    s1_gap = ctx.vc_valid && s1_cell.vcount != ctx.vc_next;

    // The open packet keeps its true remaining bytes for the last piece, and the stream moves on by
    // them rounded up to a dword
    stride = padded(ctx.remaining);

    if (s1_cell.empty) begin
      // The cell behind an empty cell is unknown, so an open packet cannot be finished
      if (ctx.mode == MODE_PACKET) begin
        s1_lost = 1'b1;
        s1_actions[1].desc_valid = 1'b1;
        s1_actions[1].desc = range_desc(ctx, 1'b0, slot, '0, 1'b0);
        s1_actions[1].desc.drop = 1'b1;
        s1_actions[1].event_valid = unicast;
        s1_actions[1].pkt_event = packet_event(s1_cell.flow.src, ctx.port, s1_tc, 1'b0, 1'b1);
        ctx.mode = MODE_IDLE;
      end
    end else begin
      s1_link = ctx.mode != MODE_IDLE;

      // Lead bytes
      case (ctx.mode)
        MODE_PACKET: begin
          if (s1_gap) begin
            s1_lost = 1'b1;
            s1_actions[1].event_valid = unicast;
            s1_actions[1].pkt_event = packet_event(s1_cell.flow.src, ctx.port, s1_tc, 1'b0, 1'b1);
            closed = 1'b1;
          end else if (!s1_has_header) begin
            if (LEN_W'(len) < stride) begin
              ctx.remaining = ctx.remaining - LEN_W'(len);
            end else if (LEN_W'(len) == stride) begin
              s1_actions[1].desc_valid = 1'b1;
              s1_actions[1].desc = range_desc(ctx, 1'b1, slot, PAYLOAD_W'(ctx.remaining), 1'b1);
              s1_actions[1].desc.beats = BEATS_W'(beats_of(ctx.length));
              s1_actions[1].event_valid = unicast;
              s1_actions[1].pkt_event = packet_event(s1_cell.flow.src, ctx.port, s1_tc, 1'b0, 1'b0);
              ctx.mode = MODE_IDLE;
            end else begin
              // The packet ended inside the cell and no header followed
              s1_bad = 1'b1;
              closed = 1'b1;
              s1_actions[1].event_valid = unicast;
              s1_actions[1].pkt_event = packet_event(s1_cell.flow.src, ctx.port, s1_tc, 1'b0, 1'b1);
            end
          end else if (LEN_W'(s1_lead) == stride) begin
            s1_actions[1].desc_valid = 1'b1;
            s1_actions[1].desc =
                range_desc(ctx, 1'b1, slot, PAYLOAD_W'(ctx.remaining), s1_lead == len);
            s1_actions[1].desc.beats = BEATS_W'(beats_of(ctx.length));
            s1_actions[1].event_valid = unicast;
            s1_actions[1].pkt_event = packet_event(s1_cell.flow.src, ctx.port, s1_tc, 1'b0, 1'b0);
            ctx.mode = MODE_IDLE;
          end else begin
            // The first header does not start where the open packet ends
            s1_bad = 1'b1;
            closed = 1'b1;
            s1_actions[1].event_valid = unicast;
            s1_actions[1].pkt_event = packet_event(s1_cell.flow.src, ctx.port, s1_tc, 1'b0, 1'b1);
          end
        end
        MODE_DROP: begin
          closed = 1'b1;
        end
        default: begin
          if (s1_lead != '0 || !s1_has_header) begin
            s1_actions[1].desc_valid = 1'b1;
            s1_actions[1].desc.drop = 1'b1;
            s1_actions[1].desc.first_slot = slot;
            s1_actions[1].desc.second_slot = slot;
            s1_actions[1].desc.last_slot = slot;
            s1_actions[1].desc.last_bytes = s1_lead;
            s1_actions[1].desc.last_ends = s1_lead == len;
            s1_actions[1].desc.port = s1_cell.flow.port;
          end
        end
      endcase

      // An open range is dropped through the lead bytes, which are the whole cell when it holds no
      // header. A cell without a header never waits in a range for the next one.
      if (closed) begin
        s1_actions[1].desc_valid = 1'b1;
        s1_actions[1].desc = range_desc(ctx, 1'b1, slot, s1_lead, s1_lead == len);
        s1_actions[1].desc.drop = 1'b1;
        ctx.mode = MODE_IDLE;
      end

      // A range that carries on through this cell
      if (ctx.mode != MODE_IDLE && ctx.first_slot != slot && !ctx.second_valid) begin
        ctx.second_valid = 1'b1;
        ctx.second_slot  = slot;
      end

      // Packets that start here
      for (int index = 0; index < SEGS_PER_CELL - 1; index++) begin
        if (s1_complete[index]) begin
          s1_actions[2+index].desc_valid = 1'b1;
          s1_actions[2+index].desc.first_slot = slot;
          s1_actions[2+index].desc.second_slot = slot;
          s1_actions[2+index].desc.last_slot = slot;
          s1_actions[2+index].desc.first_offset = s1_start[index];
          s1_actions[2+index].desc.last_bytes = PAYLOAD_W'(s1_cell.segmap.pkt_len[index]);
          s1_actions[2+index].desc.last_ends = s1_ends[index];
          s1_actions[2+index].desc.beats = BEATS_W'(beats_of(s1_cell.segmap.pkt_len[index]));
          s1_actions[2+index].desc.port = s1_cell.flow.port;
        end
      end
      if (s1_opens) begin
        ctx.mode                  = MODE_PACKET;
        ctx.first_slot            = slot;
        ctx.first_offset          = s1_start[s1_open_index];
        ctx.second_valid          = 1'b0;
        ctx.remaining             = s1_overhang;
        ctx.length                = s1_cell.segmap.pkt_len[s1_open_index];
        ctx.port                  = s1_cell.flow.port;
        s1_actions[5].event_valid = unicast;
        s1_actions[5].pkt_event   = packet_event(s1_cell.flow.src, ctx.port, s1_tc, 1'b1, 1'b0);
      end

      // A broken header: the rest of the cell is dropped up to the next cell's first header
      if (s1_cell.segmap.bad) begin
        s1_bad           = 1'b1;
        ctx.mode         = MODE_DROP;
        ctx.first_slot   = slot;
        ctx.first_offset = s1_cell.segmap.offset[s1_cell.segmap.count[1:0]];
        ctx.second_valid = 1'b0;
        ctx.port         = s1_cell.flow.port;
      end
      ctx.last_slot = slot;
    end

    ctx.vc_valid = 1'b1;
    ctx.vc_next  = s1_cell.vcount + 1'b1;
    ctx.idle     = '0;
    ctx.seen     = now;

    // Fields every descriptor of the cell shares
    for (int index = 0; index < SLOTS; index++) begin
      s1_actions[index].desc.src   = s1_cell.flow.src;
      s1_actions[index].desc.tc    = s1_tc;
      s1_actions[index].desc.mcast = s1_cell.mcast;
    end
    s1_next = ctx;
  end

  assign link_write = s1_valid && s1_link;
  assign link_slot  = s1_ctx.last_slot;
  assign link_next  = s1_cell.slot;

  // ---------------------------------------------------------------------------
  // Background scan, in every bank the cells leave free
  // ---------------------------------------------------------------------------

  logic        [CTX_BANKS-1:0] scan_read;
  row_t        [CTX_BANKS-1:0] scan_row;
  logic        [CTX_BANKS-1:0] sc_valid;
  row_t        [CTX_BANKS-1:0] sc_row;
  logic        [CTX_BANKS-1:0] sc_wants;
  logic        [CTX_BANKS-1:0] sc_grant;
  bcf_ctx_t    [CTX_BANKS-1:0] sc_next;
  bcf_ctx_t    [CTX_BANKS-1:0] sc_kept;
  bcf_action_t [CTX_BANKS-1:0] sc_action;
  logic        [CTX_BANKS-1:0] sc_packet;
  logic        [CTX_BANKS-1:0] sc_stale;
  logic                        scan_room;

  assign scan_room = 32'(ring_count) <= RING - 2 * SLOTS - 1;

  for (genvar bank = 0; bank < CTX_BANKS; bank++) begin : g_scan
    ctx_index_t             index;
    logic       [SRC_W-1:0] src;
    logic                   mcast;
    bcf_ctx_t               ctx;
    logic       [ IDLE_W:0] idle;
    logic                   counting;
    logic                   stale;

    assign scan_read[bank] = init_done && !(take && take_bank == CTX_BANK_W'(bank));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        scan_row[bank] <= '0;
        sc_valid[bank] <= 1'b0;
      end else begin
        sc_valid[bank] <= scan_read[bank];
        if (scan_read[bank]) begin
          scan_row[bank] <= scan_row[bank] == row_t'(ROWS - 1) ? '0 : scan_row[bank] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (scan_read[bank]) begin
        sc_row[bank] <= scan_row[bank];
      end
    end

    assign index = ctx_index_t'({sc_row[bank], CTX_BANK_W'(bank) ^ fold(sc_row[bank])});
    assign mcast = 32'(index) >= CFG.flows;
    assign src = mcast ? SRC_W'((index - ctx_index_t'(CFG.flows)) >> CLASS_W) :
        SRC_W'(index >> (PORT_W + CLASS_W));
    assign ctx = last_valid[bank] && last_row[bank] == sc_row[bank] ? last_data[bank] : ram_rdata[bank];
    assign stale = ctx.epoch != epoch[src];

    // Multicast contexts always count idle time, flows only while credit is out or status is off
    assign counting = mcast || flow_waiting[FLOW_INDEX_W'(index)];
    assign idle = counting ? (IDLE_W + 1)'(ctx.idle) + (IDLE_W + 1)'(now - ctx.seen) : (IDLE_W + 1)'(ctx.idle);

    always_comb begin
      sc_wants[bank]  = sc_valid[bank] && ctx.mode != MODE_IDLE && (stale || idle >= (IDLE_W + 1)'(idle_limit));
      sc_packet[bank] = ctx.mode == MODE_PACKET;
      sc_stale[bank] = stale;

      // Kept as it is when the discard has to wait for the next pass
      sc_kept[bank] = ctx;
      if (ctx.mode != MODE_IDLE && !stale) begin
        sc_kept[bank].idle = idle > (IDLE_W + 1)'({IDLE_W{1'b1}}) ? '1 : IDLE_W'(idle);
        sc_kept[bank].seen = now;
      end
      if (ctx.mode == MODE_IDLE && stale) begin
        sc_kept[bank]       = '0;
        sc_kept[bank].epoch = epoch[src];
      end

      sc_next[bank] = sc_kept[bank];
      if (sc_wants[bank]) begin
        sc_next[bank].mode = MODE_IDLE;
        if (stale) begin
          sc_next[bank]       = '0;
          sc_next[bank].epoch = epoch[src];
        end
      end

      sc_action[bank] = '0;
      sc_action[bank].desc_valid = 1'b1;
      sc_action[bank].desc = range_desc(ctx, 1'b0, '0, '0, 1'b0);
      sc_action[bank].desc.drop = 1'b1;
      sc_action[bank].desc.mcast = mcast;
      sc_action[bank].desc.src = NODE_W'(src);
      sc_action[bank].desc.tc = index[CLASS_W-1:0];
      sc_action[bank].event_valid = !mcast && ctx.mode == MODE_PACKET;
      sc_action[bank].pkt_event =
          packet_event(NODE_W'(src), ctx.port, index[CLASS_W-1:0], 1'b0, 1'b1);
    end
  end

  // One scan discard per cycle, lowest bank first
  always_comb begin
    sc_grant = '0;
    for (int bank = CTX_BANKS - 1; bank >= 0; bank--) begin
      if (sc_wants[bank] && scan_room) begin
        sc_grant = '0;
        sc_grant[bank] = 1'b1;
      end
    end
  end

  // RAM ports
  always_comb begin
    for (int bank = 0; bank < CTX_BANKS; bank++) begin
      ram_re[bank]    = scan_read[bank] || take && take_bank == CTX_BANK_W'(bank);
      ram_raddr[bank] = scan_read[bank] ? scan_row[bank] : take_row;
      ram_we[bank]    = 1'b0;
      ram_waddr[bank] = sc_row[bank];
      ram_wdata[bank] = sc_grant[bank] ? sc_next[bank] : sc_kept[bank];
      if (!init_done) begin
        ram_we[bank]    = 1'b1;
        ram_waddr[bank] = init_row;
        ram_wdata[bank] = '0;
      end else if (s1_valid && s1_bank == CTX_BANK_W'(bank)) begin
        ram_we[bank]    = 1'b1;
        ram_waddr[bank] = s1_row;
        ram_wdata[bank] = s1_next;
      end else if (sc_valid[bank]) begin
        ram_we[bank] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Action ring, several pushes and one pop per cycle
  // ---------------------------------------------------------------------------

  logic        [  SLOTS:0] push_valid;
  bcf_action_t [  SLOTS:0] push;

  // Actions of a cell reach the ring a cycle after its row update
  logic        [SLOTS-1:0] s2_valid;
  bcf_action_t [SLOTS-1:0] s2_actions;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= '0;
    end else begin
      for (int index = 0; index < SLOTS; index++) begin
        s2_valid[index] <= s1_valid && (s1_actions[index].desc_valid || s1_actions[index].event_valid);
      end
    end
  end

  always_ff @(posedge clk) begin
    s2_actions <= s1_actions;
  end

  always_comb begin
    for (int index = 0; index < SLOTS; index++) begin
      push_valid[index] = s2_valid[index];
      push[index]       = s2_actions[index];
    end
    push_valid[SLOTS] = |sc_grant;
    push[SLOTS]       = '0;
    for (int bank = 0; bank < CTX_BANKS; bank++) begin
      if (sc_grant[bank]) begin
        push[SLOTS] = sc_action[bank];
      end
    end
  end

  bcf_egr_ring #(
      .data_t(bcf_action_t),
      .DEPTH (RING),
      .PUSHES(SLOTS + 1)
  ) u_actions (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push_valid),
      .in       (push),
      .out_valid(action_valid),
      .out_ready(action_ready),
      .out      (action),
      .count    (ring_count)
  );

  // Discards of the cycle
  assign discard_gap = s1_valid && s1_lost;
  assign discard_bad = s1_valid && s1_bad;
  assign discard_restart = 2'(s1_valid && s1_restart) + 2'(|(sc_grant & sc_stale & sc_packet));
  assign discard_idle = |(sc_grant & ~sc_stale & sc_packet);

  // Assertions
`ifndef SYNTHESIS
  cells_only_after_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) cell_valid && cell_ready |-> init_done);
  no_skipped_or_drop_cells :
  assert property (@(posedge clk) disable iff (!rst_n) cell_valid |-> !entry.skipped && !entry.drop);
  one_writer_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    s1_valid && init_done |-> !sc_valid[s1_bank]);
`endif

endmodule
