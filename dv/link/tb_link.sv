// bcf_link unit testbench: a peer on the far end of the wire, a spray model and an RX consumer
module tb_link;
  import bcf_pkg::*;

  import "DPI-C" function int unsigned bcf_zlib_crc32(
    input bit [CELL_W-1:0] data,
    input int unsigned bytes
  );

  localparam int unsigned LINK_ID = 3;
  localparam longint unsigned KEEPALIVE = 400;
  localparam int unsigned UP_WORDS = 24;
  localparam int unsigned FIFO_WORDS = 128;
  localparam int unsigned XOFF_ROOM = 96;
  // A control cell that waits this long behind the head of its FIFO after its last word is dropped
  localparam int unsigned CTL_AGE_LIMIT = 64;
  // Cycles from the last word at the port to the commit into the FIFO, and on to the age check
  localparam int unsigned AGE_SLACK = 4;
  localparam int unsigned WATCHDOG = 400000;

  // One-way wire and PCS latency in cycles, the most the XOFF room is sized for
  localparam int unsigned WIRE = 28;

  // The DUT must not start a cell of a class this many cycles after an XOFF word is at its port
  localparam longint unsigned OBEY = 4;

  // The peer reacts to our XOFF like the DUT does
  localparam int unsigned PEER_REACT = 4;

  typedef enum int {
    EV_NONE,
    EV_CELL,
    EV_CRC,
    EV_FRAMING,
    EV_LCW,
    EV_LCW_BAD,
    EV_STRAY
  } event_e;

  typedef enum int {
    ERR_NONE,
    ERR_CRC,
    ERR_CUT_IDLE,
    ERR_CUT_EARLY,
    ERR_PCS,
    ERR_HEADER
  } error_e;

  typedef struct {
    logic              valid;
    logic              start;
    logic [WORD_W-1:0] data;
    logic              pcs_ok;
    int                item;
    int                cut_item;
    event_e            ev;
  } peer_word_t;

  typedef struct {
    logic              valid;
    logic              start;
    logic [WORD_W-1:0] data;
    logic              in_reset;
  } wire_word_t;

  logic clk = 1'b0;
  logic rst_n;
  bcf_csr_t csr;

  logic tx_data_valid, tx_data_ready, tx_ctl_valid, tx_ctl_ready;
  bcf_cell_t tx_data, tx_ctl;
  logic tx_valid;
  bcf_word_t tx;
  logic rx_valid, rx_pcs_ok;
  bcf_word_t rx;
  logic rx_data_valid, rx_data_ready, rx_ctl_valid, rx_ctl_ready;
  bcf_cell_t rx_data, rx_ctl;
  bcf_link_state_t state;
  logic tbl_req_valid, tbl_rsp_valid;
  bcf_tbl_req_t tbl_req;
  bcf_tbl_rsp_t tbl_rsp;
  logic [IRQ_COUNT-1:0] irq_event;

  bcf_link #(
      .LINK_ID   (LINK_ID),
      .FIFO_WORDS(FIFO_WORDS),
      .XOFF_ROOM (XOFF_ROOM)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr          (csr),
      .tx_data_valid(tx_data_valid),
      .tx_data_ready(tx_data_ready),
      .tx_data      (tx_data),
      .tx_ctl_valid (tx_ctl_valid),
      .tx_ctl_ready (tx_ctl_ready),
      .tx_ctl       (tx_ctl),
      .tx_valid     (tx_valid),
      .tx           (tx),
      .rx_valid     (rx_valid),
      .rx           (rx),
      .rx_pcs_ok    (rx_pcs_ok),
      .rx_data_valid(rx_data_valid),
      .rx_data_ready(rx_data_ready),
      .rx_data      (rx_data),
      .rx_ctl_valid (rx_ctl_valid),
      .rx_ctl_ready (rx_ctl_ready),
      .rx_ctl       (rx_ctl),
      .state        (state),
      .tbl_req_valid(tbl_req_valid),
      .tbl_req      (tbl_req),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp      (tbl_rsp),
      .irq_event    (irq_event)
  );

  always #5 clk = ~clk;

  longint unsigned cycle = 0;
  int unsigned errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
    if (errors >= 10) begin
      $display("FAIL: too many errors");
      $fatal(1);
    end
  endfunction

  // Cells
  function automatic int unsigned cell_words(int unsigned len);
    return 1 + (len + 15) / 16;
  endfunction

  function automatic logic [31:0] cell_crc(bcf_cell_t frame);
    bit [CELL_W-1:0] data;
    data = CELL_W'(frame.data);
    data[127:96] = '0;
    return bcf_zlib_crc32(data, 16 * 32'(frame.words));
  endfunction

  function automatic bcf_cell_t make_cell(logic ctl, int unsigned len, int unsigned id);
    bcf_cell_t frame;
    bcf_cell_hdr_t header;
    int unsigned words;
    words = cell_words(len);
    frame = '0;
    for (int word = 1; word < words; word++) begin
      frame.data[word*WORD_W+:WORD_W] = {$urandom, $urandom, $urandom, $urandom};
    end
    header = '0;
    header.kind = ctl ? KIND_CONTROL : KIND_DATA;
    header.src = NODE_W'($urandom);
    header.dst = NODE_W'($urandom);
    header.seq = id[11:0];
    header.vcount = id[19:12];
    header.tc = CLASS_W'($urandom);
    header.port = PORT_W'($urandom);
    header.len = PAYLOAD_W'(len);
    frame.data[WORD_W-1:0] = header;
    frame.words = WORDS_W'(words);
    frame.data[127:96] = cell_crc(frame);
    return frame;
  endfunction

  function automatic logic [WORD_W-1:0] make_lcw(bcf_sender_e sender, logic [NODE_W-1:0] node,
                                                 logic xoff_data, logic xoff_ctl, logic reach_valid,
                                                 logic [NODES-1:0] reach, logic [7:0] keepalive);
    bcf_lcw_t lcw;
    lcw = '0;
    lcw.kind = KIND_LINK;
    lcw.sender = sender;
    lcw.node = node;
    lcw.xoff_data = xoff_data;
    lcw.xoff_ctl = xoff_ctl;
    lcw.reach_valid = reach_valid;
    lcw.reach = reach;
    lcw.keepalive = keepalive;
    lcw.crc = bcf_zlib_crc32(CELL_W'(WORD_W'(lcw) & {32'h0, {96{1'b1}}}), 12);
    return WORD_W'(lcw);
  endfunction

  // Knobs, set by the sequence below
  bit src_on = 0;
  bit src_sweep = 0;
  int unsigned src_pct = 100;
  int unsigned src_ctl_pct = 3;
  bit peer_cells_on = 0;
  bit peer_sweep = 0;
  bit peer_full = 0;
  bit peer_lcw_on = 1;
  bit peer_obey = 1;
  bit peer_pcs_ok = 1;
  int unsigned peer_lcw_interval = 100;
  int unsigned peer_err_pct = 0;
  int unsigned peer_ctl_pct = 25;
  int unsigned peer_gap_pct = 0;
  bit peer_xoff_data = 0;
  bit peer_xoff_ctl = 0;
  bcf_sender_e peer_sender = SENDER_FABRIC;
  logic [NODE_W-1:0] peer_node = 6'd40;
  bit peer_reach_valid = 1;
  logic [NODES-1:0] peer_reach = 64'h0123_4567_89ab_cdef;
  int unsigned consume_pct = 100;
  bit measure_b2b = 0;

  // Results since the last reset
  int unsigned sent_data = 0, sent_ctl = 0;
  int unsigned got_data = 0, got_ctl = 0;
  int unsigned want_cell_crc = 0, want_lcw_crc = 0, want_cut = 0, want_framing = 0;
  int unsigned want_lcw_received = 0;
  int unsigned missing = 0;
  int unsigned aged_ctl = 0;
  int unsigned oldest_ctl = 0;
  int unsigned lcw_sent = 0;
  int unsigned misses = 0;
  int unsigned downs = 0, ups = 0;
  int unsigned irq_down = 0, irq_up = 0, irq_crc = 0, want_irq_crc = 0, irq_drop = 0;
  int unsigned b2b_idle = 0, b2b_cycles = 0;
  int unsigned xoff_seen_data = 0, xoff_seen_ctl = 0;
  int unsigned wire_cells = 0;
  int unsigned peak_words = 0;
  int unsigned rx_words = 0;
  int unsigned resets = 0;

  // Spray model: cells waiting for the DUT, and cells the DUT took, by class
  bcf_cell_t src_q[2][$];
  bcf_cell_t wire_q[2][$];
  int unsigned src_id = 0;
  int unsigned src_len[2] = '{1, 1};
  int unsigned peer_len[2] = '{1, 1};

  function automatic void refill_source(int cls);
    int unsigned len;
    bcf_cell_t   frame;
    while (src_q[cls].size() < (cls == 0 ? 4 : 1)) begin
      if (src_sweep) begin
        len = src_len[cls];
        src_len[cls] = src_len[cls] == PAYLOAD_MAX ? 1 : src_len[cls] + 1;
      end else begin
        len = $urandom_range(PAYLOAD_MAX, 1);
      end
      frame = make_cell(cls == 1, len, src_id++);
      // Words past the end of a cell are don't-care on the way in
      for (int word = 32'(frame.words); word < CELL_WORDS; word++) begin
        frame.data[word*WORD_W+:WORD_W] = {$urandom, $urandom, $urandom, $urandom};
      end
      src_q[cls].push_back(frame);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_data_valid <= 1'b0;
      tx_ctl_valid  <= 1'b0;
    end else begin
      if (tx_data_valid && tx_data_ready) begin
        wire_q[0].push_back(src_q[0].pop_front());
        sent_data++;
      end
      if (tx_ctl_valid && tx_ctl_ready) begin
        wire_q[1].push_back(src_q[1].pop_front());
        sent_ctl++;
      end
      if (src_on) begin
        refill_source(0);
        if ($urandom_range(99) < src_ctl_pct) refill_source(1);
      end
      if (tx_data_valid && !tx_data_ready && state.up) begin
        tx_data_valid <= 1'b1;
      end else begin
        tx_data_valid <= state.up && src_q[0].size() != 0 && $urandom_range(99) < src_pct;
        tx_data <= src_q[0].size() != 0 ? src_q[0][0] : 'x;
      end
      if (tx_ctl_valid && !tx_ctl_ready && state.up) begin
        tx_ctl_valid <= 1'b1;
      end else begin
        tx_ctl_valid <= state.up && src_q[1].size() != 0 && $urandom_range(99) < src_pct;
        tx_ctl <= src_q[1].size() != 0 ? src_q[1][0] : 'x;
      end
    end
  end

  // Lengths seen at each end
  logic [PAYLOAD_MAX:1] tx_lengths[2] = '{'0, '0};
  logic [PAYLOAD_MAX:1] rx_lengths[2] = '{'0, '0};

  // Consumer
  bcf_cell_t expect_q[2][$];
  int unsigned expect_at[2][$];
  int unsigned fifo_words[2] = '{0, 0};

  function automatic void take_cell(int cls, bcf_cell_t frame);
    bcf_cell_hdr_t header;
    int found;
    found = -1;
    foreach (expect_q[cls][index]) begin
      if (expect_q[cls][index] == frame) begin
        found = index;
        break;
      end
    end
    if (found < 0) begin
      int id;
      header = bcf_cell_hdr_t'(frame.data[WORD_W-1:0]);
      id = int'({header.vcount, header.seq});
      fail($sformatf(
           "unexpected %s cell on RX, words %0d, item %0d error %0d clean %0d broken %0d",
           cls != 0 ? "control" : "data",
           frame.words,
           id,
           item_error.exists(
               id
           ) ? item_error[id] : -1,
           clean.exists(
               id
           ),
           broken.exists(
               id
           )
           ));
      return;
    end
    for (int index = 0; index < found; index++) begin
      fifo_words[cls] -= 32'(expect_q[cls][0].words);
      void'(expect_q[cls].pop_front());
      void'(expect_at[cls].pop_front());
      missing++;
    end
    fifo_words[cls] -= 32'(frame.words);
    void'(expect_q[cls].pop_front());
    void'(expect_at[cls].pop_front());
    header = bcf_cell_hdr_t'(frame.data[WORD_W-1:0]);
    rx_lengths[cls][header.len] = 1'b1;
    if (cls == 0) got_data++;
    else got_ctl++;
  endfunction

  logic ctl_offered = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_data_ready <= 1'b0;
      rx_ctl_ready  <= 1'b0;
    end else begin
      // The cell on offer has left the DUT's FIFO already
      for (int cls = 0; cls < 2; cls++) begin
        int unsigned held;
        held = cls == 0 ? (rx_data_valid ? 32'(rx_data.words) : 0)
                        : (rx_ctl_valid ? 32'(rx_ctl.words) : 0);
        if (fifo_words[cls] - held > peak_words && fifo_words[cls] >= held) begin
          peak_words = fifo_words[cls] - held;
        end
      end
      // A control cell ages only behind the one on offer, and it is dropped exactly at the limit
      // The cell behind the one on offer first, then the one on offer, which is withdrawn
      for (int which = 0; which < 2; which++) begin
        int unsigned index;
        index = which == 0 && (rx_ctl_valid || dut.u_rx.ctl_aged[1]) ? 1 : 0;
        if (!dut.u_rx.ctl_aged[which]) continue;
        if (expect_q[1].size() <= index) fail("control cell aged that never arrived");
        else begin
          if (cycle - expect_at[1][index] < CTL_AGE_LIMIT
              || cycle - expect_at[1][index] > CTL_AGE_LIMIT + AGE_SLACK) begin
            fail($sformatf("control cell dropped %0d cycles after its last word",
                           cycle - expect_at[1][index]));
          end
          fifo_words[1] -= 32'(expect_q[1][index].words);
          expect_q[1].delete(index);
          expect_at[1].delete(index);
          aged_ctl++;
          got_ctl++;
        end
      end
      if (rx_ctl_valid && !ctl_offered && expect_at[1].size() != 0) begin
        if (cycle - expect_at[1][0] > oldest_ctl) oldest_ctl = cycle - expect_at[1][0];
        if (cycle - expect_at[1][0] > CTL_AGE_LIMIT + AGE_SLACK) fail("control cell offered late");
      end
      ctl_offered <= rx_ctl_valid && !rx_ctl_ready;
      if (rx_data_valid && rx_data_ready) take_cell(0, rx_data);
      if (rx_ctl_valid && rx_ctl_ready) take_cell(1, rx_ctl);
      rx_data_ready <= $urandom_range(99) < consume_pct;
      rx_ctl_ready  <= $urandom_range(99) < consume_pct;
    end
  end

  // Peer: its receiver sees the DUT's words WIRE cycles late, and its words reach the DUT
  // WIRE cycles after it sends them.
  wire_word_t to_peer[$];
  peer_word_t to_dut[$];
  peer_word_t driven;
  bit driven_valid = 0;
  peer_word_t item_words[$];
  int unsigned item_id = 0;
  int unsigned peer_lcw_timer = 0;
  bit peer_sent_xoff_data = 0, peer_sent_xoff_ctl = 0;
  logic [7:0] peer_keepalive = 0;
  bit [PEER_REACT-1:0] mon_xoff_data_hist = '0, mon_xoff_ctl_hist = '0;
  bit mon_xoff_data = 0, mon_xoff_ctl = 0;
  bit cutting = 0;
  int cut_pending = -1;
  int current_cell = -1;
  bit current_cut = 0;
  bcf_cell_t item_cell[int];
  bit item_ctl[int];
  int item_error[int];
  bit clean[int];
  bit broken[int];

  // Monitor state, at the peer's end of the wire
  bit mon_in_cell = 0;
  bcf_cell_t mon_cell;
  int unsigned mon_word = 0;
  logic [7:0] mon_keepalive = 0;
  bit mon_keepalive_known = 0;

  // DUT port state
  bit port_xoff[2] = '{0, 0};
  longint unsigned port_xoff_time[2] = '{0, 0};
  longint unsigned enable_off_time = 0;
  int unsigned sent_unconfigured = 0;
  longint unsigned last_tx_lcw = 0;
  bit tx_lcw_known = 0;
  longint unsigned last_rx_lcw = 0;
  int unsigned good_words = 0;
  bit lcw_since_error = 0;
  bit [2:0] work_hist = '0;
  logic [NODES-1:0] want_reach = '0;

  function automatic void push_word(logic start, logic [WORD_W-1:0] data, int item, event_e ev);
    peer_word_t word;
    word.valid = 1'b1;
    word.start = start;
    word.data = data;
    word.pcs_ok = 1'b1;
    word.item = item;
    word.cut_item = -1;
    word.ev = ev;
    // The next start word after a cell's own words cuts it
    if (start && cut_pending >= 0) begin
      word.cut_item = cut_pending;
      cut_pending   = -1;
    end
    item_words.push_back(word);
  endfunction

  function automatic void push_idle(int cut_item);
    peer_word_t word;
    word.valid = 1'b0;
    word.start = 1'b0;
    word.data = '0;
    word.pcs_ok = 1'b1;
    word.item = -1;
    word.cut_item = cut_item;
    word.ev = EV_NONE;
    item_words.push_back(word);
  endfunction

  function automatic void plan_lcw();
    bit bad;
    int unsigned flip_bit;
    logic [WORD_W-1:0] data;
    bad = $urandom_range(99) < peer_err_pct / 2;
    data = make_lcw(
        peer_sender,
        peer_node,
        peer_xoff_data,
        peer_xoff_ctl,
        peer_reach_valid,
        peer_reach,
        peer_keepalive
    );
    // A random index goes through a variable, because an index with a side effect may be
    // evaluated twice in a compound assignment
    flip_bit = $urandom_range(127, 96);
    if (bad) data[flip_bit] = !data[flip_bit];
    push_word(1'b1, data, int'(item_id), bad ? EV_LCW_BAD : EV_LCW);
    item_id++;
    peer_keepalive++;
    peer_lcw_timer = 0;
    peer_sent_xoff_data = peer_xoff_data;
    peer_sent_xoff_ctl = peer_xoff_ctl;
  endfunction

  function automatic void plan_cell(bit ctl);
    int unsigned len;
    int unsigned words;
    int unsigned keep;
    int item;
    error_e error;
    bcf_cell_t frame;
    logic [WORD_W-1:0] data;
    if (peer_sweep) begin
      len = peer_len[ctl];
      peer_len[ctl] = peer_len[ctl] == PAYLOAD_MAX ? 1 : peer_len[ctl] + 1;
    end else if (peer_full) begin
      len = PAYLOAD_MAX;
    end else begin
      len = $urandom_range(PAYLOAD_MAX, 1);
    end
    item = int'(item_id);
    item_id++;
    frame = make_cell(ctl, len, item);
    words = 32'(frame.words);
    error = ERR_NONE;
    if ($urandom_range(99) < peer_err_pct) begin
      error = error_e'($urandom_range(ERR_HEADER, ERR_CRC));
    end
    keep = $urandom_range(words - 1, 1);
    item_ctl[item] = ctl;
    item_error[item] = int'(error);
    case (error)
      ERR_NONE: begin
        item_cell[item] = frame;
        for (int word = 0; word < words; word++) begin
          push_word(word == 0, frame.data[word*WORD_W+:WORD_W], item,
                    word == words - 1 ? EV_CELL : EV_NONE);
        end
      end
      ERR_CRC: begin
        int unsigned flip_word;
        int unsigned flip_bit;
        flip_word = $urandom_range(words - 1, 1);
        if ($urandom_range(3) == 0) begin
          flip_bit = 96 + $urandom_range(31);
        end else begin
          flip_bit = flip_word * WORD_W + $urandom_range(WORD_W - 1);
        end
        frame.data[flip_bit] = !frame.data[flip_bit];
        for (int word = 0; word < words; word++) begin
          push_word(word == 0, frame.data[word*WORD_W+:WORD_W], item,
                    word == words - 1 ? EV_CRC : EV_NONE);
        end
      end
      ERR_CUT_IDLE: begin
        for (int word = 0; word < keep; word++) begin
          push_word(word == 0, frame.data[word*WORD_W+:WORD_W], item, EV_NONE);
        end
        push_idle(item);
      end
      ERR_CUT_EARLY: begin
        for (int word = 0; word < keep; word++) begin
          push_word(word == 0, frame.data[word*WORD_W+:WORD_W], item, EV_NONE);
        end
        cut_pending = item;
      end
      ERR_PCS: begin
        for (int word = 0; word < words; word++) begin
          push_word(word == 0, frame.data[word*WORD_W+:WORD_W], item, EV_NONE);
          if (word == keep - 1) begin
            for (int gap = 0; gap < 3; gap++) begin
              peer_word_t low;
              low.valid = 1'b1;
              low.start = 1'b0;
              low.data = {$urandom, $urandom, $urandom, $urandom};
              low.pcs_ok = 1'b0;
              low.item = item;
              low.cut_item = gap == 0 ? item : -1;
              low.ev = EV_NONE;
              item_words.push_back(low);
            end
          end
        end
      end
      default: begin
        bcf_cell_hdr_t header;
        header = bcf_cell_hdr_t'(frame.data[WORD_W-1:0]);
        header.len = $urandom_range(1) == 0 ? 8'd0 : 8'($urandom_range(255, PAYLOAD_MAX + 1));
        if ($urandom_range(1) == 0) header.kind = KIND_RSVD;
        data = header;
        push_word(1'b1, data, item, EV_FRAMING);
        for (int word = 1; word < keep; word++) begin
          push_word(1'b0, frame.data[word*WORD_W+:WORD_W], -1, EV_NONE);
        end
      end
    endcase
  endfunction

  function automatic void plan_item();
    bit lcw_due;
    bit can_data;
    bit can_ctl;
    lcw_due = peer_lcw_on && (peer_lcw_timer >= peer_lcw_interval
                              || peer_xoff_data != peer_sent_xoff_data
                              || peer_xoff_ctl != peer_sent_xoff_ctl);
    can_data = peer_cells_on && !(peer_obey && mon_xoff_data_hist[PEER_REACT-1]);
    can_ctl = peer_cells_on && !(peer_obey && mon_xoff_ctl_hist[PEER_REACT-1]);
    if (lcw_due) begin
      plan_lcw();
    end else if ($urandom_range(99) < peer_gap_pct || !can_data && !can_ctl) begin
      push_idle(cut_pending);
      cut_pending = -1;
    end else begin
      plan_cell(can_ctl && (!can_data || $urandom_range(99) < peer_ctl_pct));
    end
  endfunction

  // Receive errors counted so far
  function automatic int unsigned rx_errors();
    return want_cell_crc + want_lcw_crc + want_cut + want_framing;
  endfunction

  // Every word that gives one or more receive errors raises IRQ_CRC_ERROR once
  function automatic void port_event(peer_word_t word);
    int unsigned errors_before;
    errors_before = rx_errors();
    word_event(word);
    if (rx_errors() != errors_before) want_irq_crc++;
  endfunction

  // Events of the words as the DUT sees them
  function automatic void word_event(peer_word_t word);
    // Words are ignored until NODE_CFG
    if (!csr.configured) return;
    if (word.ev == EV_STRAY) begin
      want_framing++;
      good_words = 0;
      lcw_since_error = 0;
      return;
    end
    if (word.valid && word.start && word.pcs_ok && word.item >= 0) begin
      clean[word.item] = 1'b1;
    end
    if (word.cut_item >= 0) begin
      if (clean.exists(word.cut_item) && !broken.exists(word.cut_item)) begin
        want_cut++;
        good_words = 0;
        lcw_since_error = 0;
      end
      broken[word.cut_item] = 1'b1;
    end
    if (word.ev != EV_NONE && word.pcs_ok && clean.exists(
            word.item
        ) && !broken.exists(
            word.item
        )) begin
      case (word.ev)
        EV_CELL: begin
          int cls;
          cls = int'(item_ctl[word.item]);
          expect_q[cls].push_back(item_cell[word.item]);
          expect_at[cls].push_back(cycle);
          fifo_words[cls] += 32'(item_cell[word.item].words);
          rx_words += 32'(item_cell[word.item].words);
          good_words += 32'(item_cell[word.item].words);
        end
        EV_CRC: begin
          want_cell_crc++;
          good_words = 0;
          lcw_since_error = 0;
        end
        EV_FRAMING: begin
          want_framing++;
          good_words = 0;
          lcw_since_error = 0;
        end
        EV_LCW: begin
          bcf_lcw_t lcw;
          longint unsigned gap;
          lcw = bcf_lcw_t'(word.data);
          want_lcw_received++;
          gap = cycle - last_rx_lcw;
          misses += gap / KEEPALIVE > 3 ? 3 : 32'(gap / KEEPALIVE);
          last_rx_lcw = cycle;
          good_words++;
          lcw_since_error = 1;
          if (csr.mode == MODE_MESH) begin
            want_reach = lcw.sender == SENDER_ADAPTER ? NODES'(1) << lcw.node : '0;
          end else if (lcw.sender == SENDER_ADAPTER) begin
            want_reach = '0;
          end else if (lcw.reach_valid) begin
            want_reach = lcw.reach;
          end
          if (lcw.xoff_data != port_xoff[0]) port_xoff_time[0] = cycle;
          if (lcw.xoff_ctl != port_xoff[1]) port_xoff_time[1] = cycle;
          port_xoff[0] = lcw.xoff_data;
          port_xoff[1] = lcw.xoff_ctl;
        end
        EV_LCW_BAD: begin
          want_lcw_crc++;
          good_words = 0;
          lcw_since_error = 0;
        end
        default: ;
      endcase
      void'(item_cell.delete(word.item));
    end
  endfunction

  // Peer receiver: checks every DUT word at the far end of the wire
  function automatic void monitor(wire_word_t word);
    bcf_lcw_t lcw;
    bcf_cell_hdr_t header;
    int cls;
    if (word.in_reset) begin
      mon_in_cell = 0;
      mon_keepalive_known = 0;
      wire_q[0].delete();
      wire_q[1].delete();
      return;
    end
    if (mon_in_cell && (!word.valid || word.start)) begin
      fail("DUT cell cut short on the wire");
      mon_in_cell = 0;
    end
    if (!word.valid) return;
    if (word.start) begin
      lcw = bcf_lcw_t'(word.data);
      if (lcw.kind == KIND_LINK) begin
        if (lcw.crc != bcf_zlib_crc32(CELL_W'(word.data & {32'h0, {96{1'b1}}}), 12)) begin
          fail("bad CRC on a DUT link-control word");
        end
        if (lcw.sender != SENDER_ADAPTER || lcw.node != csr.node || lcw.reach_valid
            || lcw.reach != '0 || lcw.rsvd0 || lcw.rsvd1 != '0 || lcw.rsvd2 != '0) begin
          fail("bad fields in a DUT link-control word");
        end
        if (mon_keepalive_known && lcw.keepalive != mon_keepalive + 1'b1) begin
          fail("DUT keepalive count skipped");
        end
        mon_keepalive = lcw.keepalive;
        mon_keepalive_known = 1;
        if (lcw.xoff_data && !mon_xoff_data) xoff_seen_data++;
        if (lcw.xoff_ctl && !mon_xoff_ctl) xoff_seen_ctl++;
        mon_xoff_data = lcw.xoff_data;
        mon_xoff_ctl  = lcw.xoff_ctl;
        return;
      end
      header = bcf_cell_hdr_t'(word.data);
      if (header.kind != KIND_DATA && header.kind != KIND_CONTROL) begin
        fail("DUT sent a start word of no known kind");
        return;
      end
      mon_cell = '0;
      mon_cell.words = WORDS_W'(cell_words(32'(header.len)));
      mon_word = 0;
      mon_in_cell = 1;
    end else if (!mon_in_cell) begin
      fail("DUT sent a word outside a cell");
      return;
    end
    mon_cell.data[mon_word*WORD_W+:WORD_W] = word.data;
    mon_word++;
    if (mon_word == 32'(mon_cell.words)) begin
      mon_in_cell = 0;
      header = bcf_cell_hdr_t'(mon_cell.data[WORD_W-1:0]);
      cls = header.kind == KIND_CONTROL ? 1 : 0;
      if (header.crc != cell_crc(mon_cell)) fail("bad CRC on a DUT cell");
      if (wire_q[cls].size() == 0) begin
        fail("DUT sent a cell it was never given");
      end else begin
        bcf_cell_t sent;
        sent = wire_q[cls].pop_front();
        for (int word_index = 32'(sent.words); word_index < CELL_WORDS; word_index++) begin
          sent.data[word_index*WORD_W+:WORD_W] = '0;
        end
        if (sent != mon_cell) fail("DUT cell on the wire differs from the one it took");
        tx_lengths[cls][header.len] = 1'b1;
        wire_cells++;
      end
    end
  endfunction

  always @(posedge clk) begin
    peer_word_t word;
    wire_word_t seen;
    bit work;

    // DUT transmitter, at its own port
    if (rst_n && tx_valid && !csr.configured) sent_unconfigured++;
    if (rst_n && tx_valid && tx.start) begin
      bcf_lcw_t lcw;
      bcf_cell_hdr_t header;
      lcw = bcf_lcw_t'(tx.data);
      header = bcf_cell_hdr_t'(tx.data);
      if (lcw.kind == KIND_LINK) begin
        if (tx_lcw_known && cycle - last_tx_lcw > KEEPALIVE) begin
          fail($sformatf("DUT link-control words %0d cycles apart", cycle - last_tx_lcw));
        end
        last_tx_lcw  = cycle;
        tx_lcw_known = 1;
        lcw_sent++;
      end else begin
        int cls;
        cls = header.kind == KIND_CONTROL ? 1 : 0;
        if (!csr.enable && cycle - enable_off_time > 2) begin
          fail($sformatf("DUT started a cell %0d cycles after ENABLE fell", cycle - enable_off_time));
        end
        if (port_xoff[cls] && cycle - port_xoff_time[cls] >= OBEY) begin
          fail($sformatf(
               "DUT started a %s cell %0d cycles into XOFF",
               cls != 0 ? "control" : "data",
               cycle - port_xoff_time[cls]
               ));
        end
      end
    end
    if (!rst_n) tx_lcw_known = 0;

    // Back to back: with work for the DUT for three cycles, it must be sending
    work = state.up && (src_q[0].size() != 0 && !port_xoff[0]
                        || src_q[1].size() != 0 && !port_xoff[1]);
    if (measure_b2b && rst_n) begin
      b2b_cycles++;
      if (work_hist == '1 && !tx_valid) b2b_idle++;
    end
    work_hist = {work_hist[1:0], work};

    // Peer receiver
    seen.valid = tx_valid;
    seen.start = tx.start;
    seen.data = tx.data;
    seen.in_reset = !rst_n;
    to_peer.push_back(seen);
    if (to_peer.size() > WIRE) monitor(to_peer.pop_front());
    mon_xoff_data_hist = {mon_xoff_data_hist[PEER_REACT-2:0], mon_xoff_data};
    mon_xoff_ctl_hist  = {mon_xoff_ctl_hist[PEER_REACT-2:0], mon_xoff_ctl};

    // Peer transmitter
    peer_lcw_timer++;
    if (item_words.size() == 0) plan_item();
    word = item_words.pop_front();
    if (!peer_pcs_ok) begin
      if (word.valid && !word.start && word.item >= 0 && current_cell == word.item
          && !current_cut) begin
        word.cut_item = word.item;
        current_cut   = 1;
      end
      word.pcs_ok = 1'b0;
    end
    if (word.valid && word.start) begin
      current_cell = word.item;
      current_cut  = 0;
    end
    // The word driven now is sampled by the DUT at the next edge, where its reset counts
    if (rst_n && driven_valid) port_event(driven);
    to_dut.push_back(word);
    driven_valid = to_dut.size() > WIRE;
    if (driven_valid) begin
      driven = to_dut.pop_front();
      rx_valid  <= driven.valid;
      rx.start  <= driven.start;
      rx.data   <= driven.data;
      rx_pcs_ok <= driven.pcs_ok;
    end else begin
      rx_valid  <= 1'b0;
      rx.start  <= 1'b0;
      rx_pcs_ok <= 1'b1;
    end
  end

  // Link state, as the DUT reports it
  bit was_up = 0;

  bit in_reset = 0;
  int unsigned good_hist[4] = '{0, 0, 0, 0};
  int unsigned stuck = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      was_up <= 0;
      if (in_reset && state != '0) fail("link state not clear in reset");
      in_reset <= 1;
    end else begin
      if (irq_event[IRQ_LINK_DOWN]) irq_down++;
      if (irq_event[IRQ_LINK_UP]) irq_up++;
      if (irq_event[IRQ_CRC_ERROR]) irq_crc++;
      if (irq_event[IRQ_DROP]) irq_drop++;
      // The DUT decides on words that reached its port two or three cycles before
      if (state.up && !was_up) begin
        ups++;
        if (good_hist[2] < UP_WORDS && good_hist[3] < UP_WORDS) begin
          fail($sformatf("link up after %0d good words", good_hist[2]));
        end
      end
      if (!state.up && was_up) begin
        downs++;
        want_reach = '0;
        if (cycle - last_rx_lcw < 3 * KEEPALIVE || cycle - last_rx_lcw > 3 * KEEPALIVE + 4) begin
          fail($sformatf(
               "link down %0d cycles after the last good link-control word", cycle - last_rx_lcw));
        end
      end
      // Our count of good words may run ahead of the DUT by up to two cycles of words
      stuck = !state.up && lcw_since_error && good_words >= UP_WORDS + 64 ? stuck + 1 : 0;
      if (stuck > 4) fail("link did not come up");
      good_hist = '{good_words, good_hist[0], good_hist[1], good_hist[2]};
      if (state.up && cycle - last_rx_lcw > 3 * KEEPALIVE + 4) fail("link did not go down");
      if (!state.up && state.reach != '0) fail("reachability while down");
      // A word that meets a change of mode may be taken in either mode, or not at all
      if (state.up && cycle - last_rx_lcw >= 4 && cycle - mode_time >= 3 && state.reach != want_reach
          && !(last_rx_lcw + 4 >= mode_time && last_rx_lcw <= mode_time + 4 && state.reach == '0)) begin
        fail($sformatf("wrong reachability %h, want %h", state.reach, want_reach));
      end

      // A keepalive interval without a good link-control word starts the count of good words again
      if (cycle != last_rx_lcw && (cycle - last_rx_lcw) % KEEPALIVE == 0) begin
        good_words = 0;
        lcw_since_error = 0;
      end
      was_up   <= state.up;
      in_reset <= 0;
    end
  end

  // A change of mode clears reachability until the next link-control word
  bcf_mode_e mode_seen = MODE_FABRIC;
  longint unsigned mode_time = 0;

  always @(posedge clk) begin
    if (csr.mode != mode_seen) begin
      mode_seen = csr.mode;
      mode_time = cycle;
      want_reach = '0;
    end
  end

  // Control cells never wait behind data
  always @(posedge clk) begin
    if (rst_n && tx_data_valid && tx_data_ready && tx_ctl_valid && !state.xoff_ctl) begin
      fail("data cell taken ahead of a control cell");
    end
  end

  // Table reads
  task automatic read_counter(input int unsigned index, output logic [31:0] value,
                              output bit answered);
    @(negedge clk);
    tbl_req_valid = 1'b1;
    tbl_req = '0;
    tbl_req.table_id = TABLE_LINK_COUNTERS;
    tbl_req.index = 16'(index);
    @(negedge clk);
    tbl_req_valid = 1'b0;
    answered = 0;
    value = 'x;
    for (int wait_cycles = 0; wait_cycles < 16; wait_cycles++) begin
      if (tbl_rsp_valid) begin
        answered = 1;
        value = tbl_rsp.rdata[31:0];
        if (tbl_rsp.error) fail("error on a counter read");
        break;
      end
      @(negedge clk);
    end
  endtask

  task automatic check_counter(input int unsigned counter, input int unsigned want,
                               input string name);
    logic [31:0] value;
    bit answered;
    read_counter(LINK_ID * 256 + counter, value, answered);
    if (!answered) fail($sformatf("no answer for counter %s", name));
    else if (value != want) fail($sformatf("counter %s is %0d, expected %0d", name, value, want));
    else $display("  %-22s %0d", name, value);
  endtask

  // The DUT counts a link-control word a cycle before it shows at the port, so the count may
  // be one ahead of ours. Peer words are held back while we read.
  task automatic check_lcw_counters();
    logic [31:0] value;
    bit answered;
    int unsigned want;
    peer_lcw_on = 0;
    run(2 * WIRE);
    want = lcw_sent;
    read_counter(LINK_ID * 256 + 2, value, answered);
    if (!answered || value != want && value != want + 1) begin
      fail($sformatf("counter lcws sent is %0d, expected %0d", value, want));
    end else begin
      $display("  %-22s %0d", "lcws sent", value);
    end
    check_counter(5, want_lcw_received, "lcws received");
    peer_lcw_on = 1;
  endtask

  task automatic check_silent(input int unsigned index);
    logic [31:0] value;
    bit answered;
    read_counter(index, value, answered);
    if (answered) fail($sformatf("DUT answered index %0d, which is not its own", index));
  endtask

  task automatic run(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_up(input int unsigned limit);
    for (int unsigned waited = 0; waited < limit && !state.up; waited++) @(posedge clk);
    if (!state.up) fail("link did not come up in time");
  endtask

  task automatic drain();
    src_on = 0;
    peer_cells_on = 0;
    consume_pct = 100;
    for (int unsigned waited = 0; waited < 5000; waited++) begin
      @(posedge clk);
      if (src_q[0].size() == 0 && src_q[1].size() == 0 && !tx_data_valid && !tx_ctl_valid
          && expect_q[0].size() == 0 && expect_q[1].size() == 0 && waited > 4 * WIRE) begin
        break;
      end
    end
    run(3 * WIRE);
    if (src_q[0].size() != 0 || src_q[1].size() != 0) fail("spray model still holds cells");
    if (wire_q[0].size() != 0 || wire_q[1].size() != 0) fail("cells taken but never sent");
    if (expect_q[0].size() != 0 || expect_q[1].size() != 0)
      fail("cells received but never delivered");
  endtask

  task automatic check_counters();
    int unsigned drop_events;
    $display("Counters of link %0d:", LINK_ID);
    check_counter(0, sent_data, "tx data cells");
    check_counter(1, sent_ctl, "tx control cells");
    check_counter(3, got_data, "rx data cells");
    check_counter(4, got_ctl, "rx control cells");
    check_counter(6, want_cell_crc, "cell crc errors");
    check_counter(7, want_lcw_crc, "lcw crc errors");
    check_counter(8, want_cut, "cut-short cells");
    check_counter(9, want_framing, "framing errors");
    check_counter(10, missing, "rx overflows");
    check_counter(11, downs, "down events");
    check_counter(12, ups, "up events");
    check_counter(13, misses, "keepalive misses");
    check_counter(14, aged_ctl, "control cells aged");
    check_lcw_counters();
    if (irq_down != downs || irq_up != ups || irq_crc != want_irq_crc) begin
      fail($sformatf(
           "interrupt pulses differ: down %0d of %0d, up %0d of %0d, CRC error %0d of %0d",
           irq_down,
           downs,
           irq_up,
           ups,
           irq_crc,
           want_irq_crc
           ));
    end
    // Overflows and aged control cells can meet in one cycle
    drop_events = missing + aged_ctl;
    if (drop_events == 0 ? irq_drop != 0 : irq_drop == 0 || irq_drop > drop_events) begin
      fail($sformatf("IRQ_DROP raised in %0d cycles for %0d overflows and %0d aged control cells",
                     irq_drop, missing, aged_ctl));
    end
  endtask

  task automatic restart_books();
    sent_data = 0;
    sent_ctl = 0;
    got_data = 0;
    got_ctl = 0;
    want_cell_crc = 0;
    want_lcw_crc = 0;
    want_cut = 0;
    want_framing = 0;
    want_lcw_received = 0;
    missing = 0;
    aged_ctl = 0;
    lcw_sent = 0;
    misses = 0;
    downs = 0;
    ups = 0;
    irq_down = 0;
    irq_up = 0;
    irq_crc = 0;
    want_irq_crc = 0;
    irq_drop = 0;
    expect_q[0].delete();
    expect_q[1].delete();
    fifo_words = '{0, 0};
    clean.delete();
    broken.delete();
    good_words = 0;
    lcw_since_error = 0;
    port_xoff = '{0, 0};
    want_reach = '0;
  endtask

  task automatic reset_dut(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    restart_books();
    resets++;
    repeat (cycles) begin
      @(posedge clk);
      #1;
      if (tx_valid || rx_data_valid || rx_ctl_valid || tx_data_ready || tx_ctl_ready
          || tbl_rsp_valid || irq_event != '0) begin
        fail("DUT active in reset");
      end
    end
    @(negedge clk);
    rst_n = 1'b1;
    restart_books();
    last_rx_lcw = cycle;
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL: watchdog");
    $fatal(1);
  end

  initial begin
    logic [31:0] value;
    bit answered;

    csr = '0;
    csr.mode = MODE_FABRIC;
    csr.node = 6'd5;
    csr.link_mask = '1;
    csr.keepalive_interval = 16'(KEEPALIVE);
    csr.link_up_words = 8'(UP_WORDS);
    csr.enable = 1'b1;
    csr.configured = 1'b0;
    tbl_req_valid = 1'b0;
    tbl_req = '0;

    // Reset asserts at once, before the first edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    reset_dut(5);
    read_counter(LINK_ID * 256, value, answered);
    if (!answered || value != 0) fail("first access after reset");

    // Before NODE_CFG the link sends nothing and ignores the element's words
    run(1500);
    peer_lcw_on = 0;
    run(200);
    if (state.up || state.reach != '0) fail("link state before NODE_CFG");
    if (sent_unconfigured != 0) fail("words sent before NODE_CFG");
    for (int index = 2; index <= 'h0D; index++) begin
      if (index == 'h0A) continue;
      read_counter(LINK_ID * 256 + index, value, answered);
      if (!answered || value != 0) fail($sformatf("counter %0x moved before NODE_CFG", index));
    end
    @(negedge clk);
    csr.configured = 1'b1;
    last_rx_lcw = cycle;
    peer_lcw_on = 1;

    // Link comes up on the element's keepalives
    wait_up(4000);
    $display("Link up at cycle %0d", cycle);

    // Every length, back to back both ways
    src_on = 1;
    src_sweep = 1;
    peer_cells_on = 1;
    peer_sweep = 1;
    src_len = '{1, 1};
    peer_len = '{1, 1};
    src_ctl_pct = 6;
    peer_ctl_pct = 50;
    measure_b2b = 1;
    run(8000);
    measure_b2b = 0;
    src_sweep = 0;
    peer_sweep = 0;
    src_ctl_pct = 3;
    peer_ctl_pct = 25;
    $display("Back to back: %0d idle cycles with work in %0d cycles", b2b_idle, b2b_cycles);
    if (b2b_idle != 0) fail("DUT idle with cells to send");
    for (int cls = 0; cls < 2; cls++) begin
      if (tx_lengths[cls] != '1 || rx_lengths[cls] != '1) begin
        fail($sformatf(
             "%s cells missed lengths: TX %0d, RX %0d of %0d",
             cls != 0 ? "control" : "data",
             $countones(
                 tx_lengths[cls]
             ),
             $countones(
                 rx_lengths[cls]
             ),
             PAYLOAD_MAX
             ));
      end
    end

    // Random traffic with errors and backpressure
    peer_err_pct = 10;
    peer_gap_pct = 10;
    src_pct = 70;
    consume_pct = 60;
    run(20000);
    peer_err_pct = 0;
    peer_gap_pct = 0;
    src_pct = 100;

    // Our XOFF toward the peer: the consumer stops
    consume_pct = 0;
    run(3000);
    if (xoff_seen_data == 0) fail("DUT never raised XOFF for data");
    if (xoff_seen_ctl != 0) fail("DUT raised XOFF for control");
    if (aged_ctl == 0) fail("no control cell aged while the consumer stopped");
    if (missing != 0) fail("cells lost under XOFF");
    if (irq_drop == 0) fail("control cells aged without IRQ_DROP");
    consume_pct = 100;
    run(1500);
    if (mon_xoff_data || mon_xoff_ctl) fail("DUT XOFF stuck");

    // Many XOFF episodes with full cells both ways, the worst case for the room we leave
    peer_full = 1;
    for (int episode = 0; episode < 24; episode++) begin
      consume_pct = 0;
      run($urandom_range(400, 150));
      consume_pct = 100;
      run($urandom_range(300, 100));
    end
    peer_full = 0;
    if (missing != 0) fail("cells lost under XOFF");
    $display("XOFF: peak %0d words in one RX FIFO, %0d and %0d XOFF words", peak_words,
             xoff_seen_data, xoff_seen_ctl);
    $display("Control: %0d cells aged, the oldest offered %0d cycles after its last word", aged_ctl,
             oldest_ctl);

    // Peer XOFF toward us: data first, then both
    peer_xoff_data = 1;
    run(1500);
    peer_xoff_ctl = 1;
    run(1500);
    peer_xoff_data = 0;
    peer_xoff_ctl  = 0;
    run(1000);

    // Clearing ENABLE stops new cells of both classes while link-control words go on
    @(negedge clk);
    csr.enable = 1'b0;
    enable_off_time = cycle;
    begin
      int unsigned sent_before;
      sent_before = lcw_sent;
      run(3 * KEEPALIVE);
      if (lcw_sent < sent_before + 2) fail("no link-control words while ENABLE is 0");
      if (src_q[0].size() == 0 || src_q[1].size() == 0) fail("no cells waited while ENABLE was 0");
      if (!state.up) fail("link went down while ENABLE was 0");
    end
    @(negedge clk);
    csr.enable = 1'b1;
    run(1000);

    // A peer that ignores XOFF overflows the FIFOs, which drop whole cells
    peer_obey   = 0;
    consume_pct = 5;
    run(3000);
    consume_pct = 100;
    run(1000);
    peer_obey = 1;
    if (missing == 0) fail("no overflow without XOFF");
    $display("Overflow: %0d cells dropped", missing);

    // Keepalive loss and return
    peer_lcw_on = 0;
    run(32'(3 * KEEPALIVE + KEEPALIVE / 2));
    if (state.up) fail("link still up without keepalives");
    peer_lcw_on = 1;
    wait_up(3000);

    // Stray words: a run of words without rx_start outside a cell is one framing error, and so is
    // a bad start word with the words skipped after it
    begin
      logic [31:0] framing_before;
      logic [31:0] framing_after;
      int unsigned irq_before;
      bcf_cell_hdr_t header;
      peer_cells_on = 0;
      while (item_words.size() != 0) @(posedge clk);
      run(2 * WIRE);
      read_counter(LINK_ID * 256 + 9, framing_before, answered);
      irq_before = irq_crc;
      @(negedge clk);
      plan_lcw();
      for (int word = 0; word < 8; word++) begin
        push_word(1'b0, {$urandom, $urandom, $urandom, $urandom}, -1,
                  word == 0 ? EV_STRAY : EV_NONE);
      end
      header = bcf_cell_hdr_t'(make_cell(1'b0, 100, item_id));
      header.kind = KIND_RSVD;
      push_word(1'b1, WORD_W'(header), int'(item_id), EV_FRAMING);
      item_id++;
      for (int word = 0; word < 5; word++) begin
        push_word(1'b0, {$urandom, $urandom, $urandom, $urandom}, -1, EV_NONE);
      end
      plan_lcw();
      for (int word = 0; word < 3; word++) begin
        push_word(1'b0, {$urandom, $urandom, $urandom, $urandom}, -1,
                  word == 0 ? EV_STRAY : EV_NONE);
      end
      while (item_words.size() != 0) @(posedge clk);
      run(2 * WIRE + 4);
      read_counter(LINK_ID * 256 + 9, framing_after, answered);
      $display("Stray words: LINK:l09 +%0d, IRQ_CRC_ERROR %0d pulses",
               framing_after - framing_before, irq_crc - irq_before);
      if (framing_after != framing_before + 3) begin
        fail($sformatf("stray words gave %0d framing errors, not 3", framing_after - framing_before
             ));
      end
      if (irq_crc != irq_before + 3)
        fail($sformatf("stray words raised IRQ_CRC_ERROR %0d times, not 3", irq_crc - irq_before));
      peer_cells_on = 1;
    end

    // Link drops in mid-cell and stays away for five intervals
    while (!(item_words.size() > 3 && item_words[0].valid && !item_words[0].start)) begin
      @(posedge clk);
    end
    peer_pcs_ok = 0;
    run(32'(5 * KEEPALIVE + KEEPALIVE / 2));
    if (state.up) fail("link still up without PCS");
    cover_link_down_mid_cell : cover (!state.up);
    peer_pcs_ok = 1;
    wait_up(3000);

    // Mesh mode takes the peer adapter's own node, and an element may keep its bitmap
    drain();
    if (state.reach == '0) fail("no reachability before the mode change");
    @(negedge clk);
    csr.mode = MODE_MESH;
    peer_sender = SENDER_ADAPTER;
    peer_node = 6'd17;
    run(2);
    if (state.reach != '0 && state.reach != NODES'(1) << 17) fail("reachability kept across the mode change");
    run(2 * peer_lcw_interval + 2 * WIRE);
    if (state.reach != NODES'(1) << 17) fail("mesh reachability");
    // A fabric element's words give no reachability in mesh mode
    peer_sender = SENDER_FABRIC;
    run(2 * peer_lcw_interval + 2 * WIRE);
    if (state.reach != '0) fail("mesh reachability from a fabric element");
    peer_sender = SENDER_ADAPTER;
    peer_node = 6'd18;
    run(2 * peer_lcw_interval + 2 * WIRE);
    if (state.reach != NODES'(1) << 18) fail("mesh reachability after the peer's node changed");
    peer_sender = SENDER_FABRIC;
    csr.mode = MODE_FABRIC;
    peer_reach = {$urandom, $urandom};
    run(2 * peer_lcw_interval + 2 * WIRE);
    if (state.reach != peer_reach) fail("fabric reachability");
    peer_reach_valid = 0;
    peer_reach = '0;
    run(2 * peer_lcw_interval + 2 * WIRE);
    if (state.reach == '0) fail("bitmap not kept");
    peer_reach_valid = 1;
    peer_reach = state.reach;

    // Counters so far, and indices owned by others
    check_counters();
    read_counter(LINK_ID * 256 + 'h81, value, answered);
    if (!answered || value[0] != 1'b1) fail("state gauge does not show the link up");
    read_counter(LINK_ID * 256 + 'h80, value, answered);
    if (!answered || value != state.reach[31:0]) fail("reachability gauge differs from the state");
    check_silent(LINK_ID * 256 + 'h0F);
    check_silent(LINK_ID * 256 + 'h82);
    check_silent((LINK_ID + 1) * 256);
    check_silent(LINKS * 256);
    check_silent(LINK_ID * 16);

    // Reset in mid-traffic
    src_on = 1;
    peer_cells_on = 1;
    peer_err_pct = 5;
    consume_pct = 70;
    run(1000 + $urandom_range(500));
    reset_dut(4);
    read_counter(LINK_ID * 256 + 12, value, answered);
    if (!answered || value != 0) fail("first access after reset in traffic");
    wait_up(3000);
    run(6000);
    peer_err_pct = 0;
    drain();
    check_counters();

    $display("Cells: %0d on the wire, %0d RX words, %0d resets", wire_cells, rx_words, resets);
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
