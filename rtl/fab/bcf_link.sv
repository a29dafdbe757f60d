// One fabric link: serializer, receiver, flow control, keepalive, reachability and counters
//
// The link is up after a good link-control word and csr.link_up_words good words (words of
// good link-control words and of cells that pass their CRC) with no error in between. It
// goes down after three keepalive intervals without a good link-control word. We raise XOFF
// for data when its receive FIFO runs short of room and tell the peer in a link-control word,
// and we stop sending a class at the next cell boundary once the peer asks us to. The control
// class is never held back from our side: a control cell that finds its FIFO full is dropped,
// and so is one that has waited CTL_AGE_LIMIT cycles in it.
module bcf_link
  import bcf_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter type cell_t = bcf_cell_t,
    parameter type word_t = bcf_word_t,
    parameter type lcw_t = bcf_lcw_t,
    parameter type state_t = bcf_link_state_t,
    parameter type tbl_req_t = bcf_tbl_req_t,
    parameter type tbl_rsp_t = bcf_tbl_rsp_t,
    parameter int unsigned LINK_ID = 0,
    parameter int unsigned FIFO_WORDS = 128,
    parameter int unsigned XOFF_ROOM = 96,
    parameter int unsigned CTL_AGE_LIMIT = 64
) (
    input logic     clk,
    input logic     rst_n,
    input bcf_csr_t csr,

    input  logic  tx_data_valid,
    output logic  tx_data_ready,
    input  cell_t tx_data,
    input  logic  tx_ctl_valid,
    output logic  tx_ctl_ready,
    input  cell_t tx_ctl,

    output logic  tx_valid,
    output word_t tx,

    input logic  rx_valid,
    input word_t rx,
    input logic  rx_pcs_ok,

    output logic  rx_data_valid,
    input  logic  rx_data_ready,
    output cell_t rx_data,
    output logic  rx_ctl_valid,
    input  logic  rx_ctl_ready,
    output cell_t rx_ctl,

    output state_t state,

    input  logic                     tbl_req_valid,
    input  tbl_req_t                 tbl_req,
    output logic                     tbl_rsp_valid,
    output tbl_rsp_t                 tbl_rsp,
    output logic     [IRQ_COUNT-1:0] irq_event
);

  localparam int unsigned FREE_W = $clog2(FIFO_WORDS + 1);
  localparam int unsigned XON_ROOM = XOFF_ROOM + CELL_WORDS;
  localparam int unsigned MISSES_DOWN = 3;
  localparam int unsigned UP_COUNT_W = 9;

  if (XON_ROOM > FIFO_WORDS) begin : g_bad_room
    $error("bcf_link: XOFF_ROOM %0d leaves no room to turn XOFF off", XOFF_ROOM);
  end

  // Counter indices k in TABLE_LINK_COUNTERS, at LINK_ID * 256 + k
  typedef enum int unsigned {
    COUNT_TX_DATA          = 'h00,
    COUNT_TX_CTL           = 'h01,
    COUNT_LCW_SENT         = 'h02,
    COUNT_RX_DATA          = 'h03,
    COUNT_RX_CTL           = 'h04,
    COUNT_LCW_RECEIVED     = 'h05,
    COUNT_CELL_CRC_ERRORS  = 'h06,
    COUNT_LCW_CRC_ERRORS   = 'h07,
    COUNT_CUT_SHORT        = 'h08,
    COUNT_FRAMING_ERRORS   = 'h09,
    COUNT_RX_OVERFLOWS     = 'h0A,
    COUNT_DOWN             = 'h0B,
    COUNT_UP               = 'h0C,
    COUNT_KEEPALIVE_MISSES = 'h0D,
    COUNT_RX_CTL_AGED      = 'h0E,
    COUNTERS               = 'h0F
  } counter_e;

  localparam logic [7:0] GAUGE_REACH = 8'h80;
  localparam logic [7:0] GAUGE_STATE = 8'h81;

  logic               up;
  logic               peer_xoff_data;
  logic               peer_xoff_ctl;
  logic [  NODES-1:0] reach;
  logic               xoff_data;
  logic               xoff_ctl;

  logic               sent_data;
  logic               sent_ctl;
  logic               sent_lcw;

  logic [ FREE_W-1:0] data_free;
  logic               lcw_valid;
  // Reserved fields and the peer's keepalive count are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  lcw_t               lcw;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               got_data;
  logic               got_ctl;
  logic               crc_error;
  logic               cell_crc_error;
  logic               lcw_crc_error;
  logic               cut_short;
  logic [        1:0] framing_errors;
  logic               overflow;
  logic [        1:0] ctl_aged;
  logic [WORDS_W-1:0] good_words;

  bcf_link_tx #(
      .cell_t(cell_t),
      .word_t(word_t),
      .lcw_t (lcw_t)
  ) u_tx (
      .clk               (clk),
      .rst_n             (rst_n),
      .configured        (csr.configured),
      .node              (csr.node),
      .keepalive_interval(csr.keepalive_interval),
      .up                (up && csr.enable),
      .peer_xoff_data    (peer_xoff_data),
      .peer_xoff_ctl     (peer_xoff_ctl),
      .xoff_data         (xoff_data),
      .xoff_ctl          (xoff_ctl),
      .tx_data_valid     (tx_data_valid),
      .tx_data_ready     (tx_data_ready),
      .tx_data           (tx_data),
      .tx_ctl_valid      (tx_ctl_valid),
      .tx_ctl_ready      (tx_ctl_ready),
      .tx_ctl            (tx_ctl),
      .tx_valid          (tx_valid),
      .tx                (tx),
      .sent_data         (sent_data),
      .sent_ctl          (sent_ctl),
      .sent_lcw          (sent_lcw)
  );

  bcf_link_rx #(
      .cell_t       (cell_t),
      .word_t       (word_t),
      .lcw_t        (lcw_t),
      .FIFO_WORDS   (FIFO_WORDS),
      .CTL_AGE_LIMIT(CTL_AGE_LIMIT)
  ) u_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .rx_valid      (rx_valid && csr.configured),
      .rx            (rx),
      .rx_pcs_ok     (rx_pcs_ok),
      .rx_data_valid (rx_data_valid),
      .rx_data_ready (rx_data_ready),
      .rx_data       (rx_data),
      .rx_ctl_valid  (rx_ctl_valid),
      .rx_ctl_ready  (rx_ctl_ready),
      .rx_ctl        (rx_ctl),
      .data_free     (data_free),
      .ctl_free      (),
      .lcw_valid     (lcw_valid),
      .lcw           (lcw),
      .got_data      (got_data),
      .got_ctl       (got_ctl),
      .crc_error     (crc_error),
      .cell_crc_error(cell_crc_error),
      .lcw_crc_error (lcw_crc_error),
      .cut_short     (cut_short),
      .framing_errors(framing_errors),
      .overflow      (overflow),
      .ctl_aged      (ctl_aged),
      .good_words    (good_words)
  );

  // Our XOFF for data, with one cell of hysteresis
  // From the word that takes the room below XOFF_ROOM, up to 38 more words arrive from the two
  // ends' pipelines, our cell in progress ahead of the XOFF word and the peer's last cell, plus
  // two words for every cycle of wire and PCS latency. The default room of 96 words therefore
  // covers up to 28 cycles each way.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xoff_data <= 1'b0;
    end else begin
      xoff_data <= 32'(data_free) < (xoff_data ? XON_ROOM : XOFF_ROOM);
    end
  end

  // A backed-up control class must not hold back the peer's grants and reports, which would then
  // arrive after the control delivery bound, so it sheds cells instead
  assign xoff_ctl = 1'b0;

  // Keepalive monitor
  // The interval is registered before the compare, so a new interval applies one cycle late.
  logic [15:0] lcw_timer;
  logic [15:0] keepalive_last;
  logic        keepalive_set;
  logic [ 1:0] misses;
  logic        miss;
  logic        miss_counted;
  logic        go_down;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keepalive_last <= '0;
      keepalive_set  <= 1'b0;
    end else begin
      keepalive_last <= csr.keepalive_interval - 1'b1;
      keepalive_set  <= csr.keepalive_interval != '0;
    end
  end

  assign miss = csr.configured && keepalive_set && !lcw_valid && lcw_timer >= keepalive_last;
  assign miss_counted = miss && 32'(misses) < MISSES_DOWN;
  assign go_down = up && miss && 32'(misses) == MISSES_DOWN - 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lcw_timer <= '0;
      misses    <= '0;
    end else begin
      lcw_timer <= lcw_valid || miss || !csr.configured ? '0 : lcw_timer + 1'b1;
      if (lcw_valid) begin
        misses <= '0;
      end else if (miss_counted) begin
        misses <= misses + 1'b1;
      end
    end
  end

  // Link up
  // Any error while the link comes up starts the count of good words again.
  logic [UP_COUNT_W-1:0] up_count;
  logic [UP_COUNT_W-1:0] up_count_next;
  logic                  lcw_seen;
  logic                  rx_error;
  logic                  go_up;

  assign rx_error = crc_error || framing_errors != '0 || miss;
  assign up_count_next = rx_error ? '0
                       : up_count + UP_COUNT_W'(good_words) > UP_COUNT_W'(255) ? UP_COUNT_W'(255)
                       : up_count + UP_COUNT_W'(good_words);
  assign go_up         = !up && !rx_error && (lcw_seen || lcw_valid)
                       && up_count_next >= UP_COUNT_W'(csr.link_up_words);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up       <= 1'b0;
      up_count <= '0;
      lcw_seen <= 1'b0;
    end else if (up) begin
      up       <= !go_down;
      up_count <= '0;
      lcw_seen <= 1'b0;
    end else begin
      up       <= go_up;
      up_count <= up_count_next;
      lcw_seen <= !rx_error && (lcw_seen || lcw_valid);
    end
  end

  // Peer XOFF and reachability from its link-control words
  // In fabric mode only a fabric element's bitmap counts, and an element may leave it out of a
  // word to keep the one it sent before. In mesh mode the peer adapter reaches its own node. A
  // change of mode clears reachability until the next word, while XOFF follows every word.
  bcf_mode_e mode_before;
  logic      mode_changed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_before <= MODE_FABRIC;
    end else begin
      mode_before <= csr.mode;
    end
  end

  assign mode_changed = csr.mode != mode_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_xoff_data <= 1'b0;
      peer_xoff_ctl  <= 1'b0;
      reach          <= '0;
    end else if (go_down) begin
      peer_xoff_data <= 1'b0;
      peer_xoff_ctl  <= 1'b0;
      reach          <= '0;
    end else begin
      if (lcw_valid) begin
        peer_xoff_data <= lcw.xoff_data;
        peer_xoff_ctl  <= lcw.xoff_ctl;
      end
      if (mode_changed) begin
        reach <= '0;
      end else if (lcw_valid) begin
        if (csr.mode == MODE_MESH) begin
          reach <= lcw.sender == SENDER_ADAPTER ? NODES'(1) << lcw.node : '0;
        end else if (lcw.sender != SENDER_FABRIC) begin
          reach <= '0;
        end else if (lcw.reach_valid) begin
          reach <= lcw.reach;
        end
      end
    end
  end

  always_comb begin
    state           = '0;
    state.up        = up;
    state.xoff_data = peer_xoff_data;
    state.xoff_ctl  = peer_xoff_ctl;
    state.reach     = up ? reach : '0;
  end

  // Counters
  // Increments are registered ahead of the adders, so a count follows its event by one cycle.
  logic [COUNTERS-1:0][31:0] counter;
  logic [COUNTERS-1:0][ 4:0] increment;
  logic [COUNTERS-1:0][ 4:0] counted;

  always_comb begin
    increment                         = '0;
    increment[COUNT_TX_DATA]          = 5'(sent_data);
    increment[COUNT_TX_CTL]           = 5'(sent_ctl);
    increment[COUNT_RX_DATA]          = 5'(got_data);
    increment[COUNT_RX_CTL]           = 5'(got_ctl);
    increment[COUNT_CELL_CRC_ERRORS]  = 5'(cell_crc_error);
    increment[COUNT_LCW_CRC_ERRORS]   = 5'(lcw_crc_error);
    increment[COUNT_CUT_SHORT]        = 5'(cut_short);
    increment[COUNT_FRAMING_ERRORS]   = 5'(framing_errors) - 5'(cut_short);
    increment[COUNT_KEEPALIVE_MISSES] = 5'(miss_counted);
    increment[COUNT_DOWN]             = 5'(go_down);
    increment[COUNT_UP]               = 5'(go_up);
    increment[COUNT_RX_OVERFLOWS]     = 5'(overflow);
    increment[COUNT_RX_CTL_AGED]      = 5'($countones(ctl_aged));
    increment[COUNT_LCW_SENT]         = 5'(sent_lcw);
    increment[COUNT_LCW_RECEIVED]     = 5'(lcw_valid);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted <= '0;
      counter <= '0;
    end else begin
      counted <= increment;
      for (int index = 0; index < COUNTERS; index++) begin
        counter[index] <= counter[index] + 32'(counted[index]);
      end
    end
  end

  // Table port, answered the next cycle
  logic       mine;
  logic [7:0] entry;

  assign entry = tbl_req.index[7:0];
  assign mine = tbl_req_valid && tbl_req.table_id == TABLE_LINK_COUNTERS
              && 32'(tbl_req.index[15:8]) == LINK_ID
              && (32'(entry) < COUNTERS || entry == GAUGE_REACH || entry == GAUGE_STATE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp_valid <= 1'b0;
      tbl_rsp       <= '0;
    end else begin
      tbl_rsp_valid <= mine;
      if (mine) begin
        tbl_rsp.error <= tbl_req.write;
        if (tbl_req.write) begin
          tbl_rsp.rdata <= '0;
        end else if (entry == GAUGE_REACH) begin
          tbl_rsp.rdata <= 64'(state.reach);
        end else if (entry == GAUGE_STATE) begin
          tbl_rsp.rdata <= 64'({xoff_ctl, xoff_data, peer_xoff_ctl, peer_xoff_data, up});
        end else begin
          tbl_rsp.rdata <= 64'(counter[entry[3:0]]);
        end
      end
    end
  end

  // Events leave registered, because go_up comes from the link-control word's CRC check
  logic [IRQ_COUNT-1:0] irq_next;

  always_comb begin
    irq_next                = '0;
    irq_next[IRQ_LINK_DOWN] = go_down;
    irq_next[IRQ_LINK_UP]   = go_up;
    irq_next[IRQ_CRC_ERROR] = crc_error || framing_errors != '0;
    irq_next[IRQ_DROP]      = overflow || |ctl_aged;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_event <= '0;
    end else begin
      irq_event <= irq_next;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Lint takes disable iff for a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  rx_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_data_valid && !rx_data_ready |=> rx_data_valid && $stable(
      rx_data
  ));
  // An offered control cell is withdrawn only when it reaches the age limit
  rx_ctl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_ctl_valid && !rx_ctl_ready |=> ctl_aged[1] || rx_ctl_valid && $stable(
      rx_ctl
  ));
  // A waiting cell may be withdrawn, as spray does when a mode change flushes the link, but never
  // changed while offered
  tx_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_data_valid && !tx_data_ready && up |=> !up || !tx_data_valid || $stable(tx_data));
  tx_ctl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_ctl_valid && !tx_ctl_ready && up |=> !up || !tx_ctl_valid || $stable(tx_ctl));
  no_cells_while_down :
  assert property (@(posedge clk) disable iff (!rst_n) !up |-> !tx_data_ready && !tx_ctl_ready);
  no_up_and_down :
  assert property (@(posedge clk) disable iff (!rst_n) !(go_up && go_down));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
