// Fabric element model of one link: checks what the adapter sends and loops its cells back
module tb_top_link
  import bcf_pkg::*;
  import tb_top_pkg::*;
#(
    parameter int unsigned LINK = 0
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic            [NODE_W-1:0] own_node,
    input  logic            [ INC_W-1:0] own_inc,
    input  logic                         tx_valid,
    input  logic                         tx_start,
    input  logic            [WORD_W-1:0] tx_data,
    output logic                         rx_valid,
    output logic                         rx_start,
    output logic                         rx_pcs_ok,
    output logic            [WORD_W-1:0] rx_data,
    input  logic                         cut,
    input  logic                         cells_allowed,
    input  logic                         cut_allowed,
    input  logic                         hold_xoff_data,
    input  logic                         corrupt_lcw,
    input  int unsigned                  keepalive_limit,
    input  logic                         hold_control,
    input  logic                         release_held,
    input  logic                         drop_data,
    input  logic                         peer_mode,
    input  logic            [NODE_W-1:0] peer_node,
    output int unsigned                  held_cells,
    output int unsigned                  released_cells,
    output int unsigned                  dropped_cells,
    output int unsigned                  peer_cells,
    output int unsigned                  data_cells_seen,
    output longint unsigned              last_data_cycle,
    output int unsigned                  lcw_seen,
    output int unsigned                  lcw_corrupted,
    output longint unsigned              last_out_lcw
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned LCW_INTERVAL = 24;
  localparam int unsigned DELAY = 6;

  int unsigned cells_cut = 0;
  int unsigned cells_looped = 0;
  longint unsigned cycle = 0;
  longint unsigned last_lcw_cycle = 0;
  bit keepalive_known = 1'b0;
  logic [7:0] keepalive_expected = '0;
  bit adapter_xoff_data = 1'b0;
  bit adapter_xoff_ctl = 1'b0;

  clocking cb @(posedge clk);
    default input #1step output #0.1;
    input tx_valid, tx_start, tx_data;
    output rx_valid, rx_start, rx_pcs_ok, rx_data;
  endclocking

  // Cell being received from the adapter
  bit                           in_cell = 1'b0;
  int unsigned                  words_expected = 0;
  int unsigned                  words_taken = 0;
  logic            [CELL_W-1:0] tx_cell = '0;

  // Control cells held back by the test, and the one data cell to lose
  logic            [CELL_W-1:0] held_cell             [$];
  int unsigned                  held_words            [$];
  bit                           drop_armed = 1'b0;
  bit                           drop_data_last = 1'b0;

  // Cells on their way back
  logic            [CELL_W-1:0] queue_cell            [$];
  int unsigned                  queue_words           [$];
  longint unsigned              queue_due             [$];

  // Word being sent to the adapter
  bit                           out_in_cell = 1'b0;
  int unsigned                  out_word = 0;
  int unsigned                  out_words = 0;
  logic            [CELL_W-1:0] out_cell = '0;
  logic            [       7:0] out_keepalive = '0;
  bit                           sent_xoff_data = 1'b0;
  bit                           sent_xoff_ctl = 1'b0;

  function automatic string where_text();
    return $sformatf("link %0d:", LINK);
  endfunction

  function automatic void check_lcw(input logic [WORD_W-1:0] word);
    bcf_lcw_t lcw;
    lcw = word;
    lcw_seen++;
    check(lcw.crc == lcw_crc(word), $sformatf(
          "%s link-control word CRC 0x%08h, expected 0x%08h", where_text(), lcw.crc, lcw_crc(word)
          ));
    check(
        lcw.sender == SENDER_ADAPTER && lcw.node == own_node && !lcw.reach_valid &&
              lcw.reach == '0 && lcw.rsvd0 == 1'b0 && lcw.rsvd1 == '0 && lcw.rsvd2 == '0,
        $sformatf(
        "%s link-control word fields wrong: %032h (own node %0d)", where_text(), word, own_node));
    if (keepalive_known) begin
      check(lcw.keepalive == keepalive_expected, $sformatf(
            "%s keepalive count %0d, expected %0d", where_text(), lcw.keepalive, keepalive_expected
            ));
    end
    keepalive_known = 1'b1;
    keepalive_expected = lcw.keepalive + 8'd1;
    adapter_xoff_data = lcw.xoff_data;
    adapter_xoff_ctl = lcw.xoff_ctl;
    last_lcw_cycle = cycle;
  endfunction

  function automatic void check_cell();
    bcf_cell_hdr_t header;
    int unsigned   len;
    header = tx_cell[WORD_W-1:0];
    len = int'(header.len);
    check(header.crc == cell_crc(tx_cell, words_expected), $sformatf(
          "%s cell CRC 0x%08h, expected 0x%08h",
          where_text(),
          header.crc,
          cell_crc(
              tx_cell, words_expected
          )
          ));
    check(header.src == own_node && header.src_inc == own_inc &&
              (header.dst == own_node || peer_mode && header.dst == peer_node ||
               !peer_mode && remote_nodes[header.dst]), $sformatf(
          "%s cell src %0d dst %0d src_inc %0d, expected node %0d incarnation %0d",
          where_text(),
          header.src,
          header.dst,
          header.src_inc,
          own_node,
          own_inc
          ));
    check(header.rsvd0 == 1'b0 && header.rsvd1 == 1'b0 && header.rsvd2 == '0, $sformatf(
          "%s cell reserved header fields not zero: %032h", where_text(), tx_cell[WORD_W-1:0]));
    if (header.kind == KIND_CONTROL) begin
      if (!(header.seq == '0 && header.port == '0 && header.tc == '0 && header.vcount == '0 &&
            header.first_seg == '0 && header.mcast == 1'b0)) begin
        fail_once($sformatf("link %0d control fields", LINK), $sformatf(
                  "%s control cell with data-cell fields not zero: header %032h",
                  where_text(),
                  tx_cell[WORD_W-1:0]
                  ));
      end
    end
    for (int index = 16 + len; index < 16 * words_expected; index++) begin
      if (tx_cell[8*index+:8] != 8'h00) begin
        check(
            1'b0, $sformatf(
            "%s cell byte %0d past len %0d is 0x%02h", where_text(), index, len, tx_cell[8*index+:8]
            ));
        break;
      end
    end
    if (header.kind == KIND_DATA) begin
      data_cells_seen++;
      last_data_cycle = cycle;
      sent_data_cells.push_back(tx_cell);
      if (header.mcast) begin
        mcast_cells_seen++;
        mcast_payload_seen += longint'(len);
      end
    end
    ledger_take(tx_cell, own_node);

    // The test takes the cells of the remote adapters it plays
    if (!peer_mode && remote_nodes[header.dst]) begin
      remote_cells.push_back(tx_cell);
      return;
    end

    // A peer adapter takes its own cells and sends none back
    if (peer_mode && header.dst == peer_node) begin
      peer_cells++;
      return;
    end
    if (header.kind == KIND_CONTROL && hold_control) begin
      held_cell.push_back(tx_cell);
      held_words.push_back(words_expected);
      held_cells++;
      return;
    end
    if (header.kind == KIND_DATA && drop_armed) begin
      drop_armed = 1'b0;
      dropped_cells++;
      return;
    end
    queue_cell.push_back(tx_cell);
    queue_words.push_back(words_expected);
    queue_due.push_back(cycle + DELAY);
  endfunction

  function automatic void cut_short(input string reason);
    cells_cut++;
    check(cut_allowed, $sformatf("%s cell cut short (%s)", where_text(), reason));
    in_cell = 1'b0;
  endfunction

  // Adapter side
  function automatic void take_tx_word(input logic valid, input logic start,
                                       input logic [WORD_W-1:0] word);
    bcf_cell_hdr_t header;
    if (!valid) begin
      if (word != '0) begin
        fail_once($sformatf("link %0d idle data %0d", LINK, rst_n), $sformatf(
                  "%s tx_data 0x%032h while tx_valid is low (rst_n %b)", where_text(), word, rst_n
                  ));
      end
      if (in_cell) cut_short("tx_valid low");
      return;
    end
    if (start) begin
      if (in_cell) cut_short("tx_start inside a cell");
      header = word;
      if (header.kind == KIND_LINK) begin
        check_lcw(word);
      end else if (header.kind == KIND_DATA || header.kind == KIND_CONTROL) begin
        check(header.len != '0 && header.len <= PAYLOAD_MAX && header.len[1:0] == 2'b00, $sformatf(
              "%s cell len %0d", where_text(), header.len));
        if (!cells_allowed) begin
          fail_once($sformatf("link %0d cell start", LINK), $sformatf(
                    "%s %s cell started while the adapter may not send cells",
                    where_text(),
                    header.kind == KIND_DATA ? string'("data") : string'("control")
                    ));
        end
        in_cell = 1'b1;
        tx_cell = '0;
        tx_cell[WORD_W-1:0] = word;
        words_expected = cell_words(header.len);
        words_taken = 1;
      end else begin
        check(1'b0, $sformatf("%s word of kind 3 with tx_start", where_text()));
      end
    end else if (in_cell) begin
      tx_cell[WORD_W*words_taken+:WORD_W] = word;
      words_taken++;
    end else begin
      check(1'b0, $sformatf("%s word without tx_start outside a cell", where_text()));
    end
    if (in_cell && words_taken == words_expected) begin
      in_cell = 1'b0;
      check_cell();
    end
  endfunction

  // Cells of the remote adapters join the cells on their way back
  function automatic void take_injected();
    bcf_cell_hdr_t header;
    while (injected_cells[LINK].size() != 0) begin
      header = injected_cells[LINK][0][WORD_W-1:0];
      queue_cell.push_back(injected_cells[LINK].pop_front());
      queue_words.push_back(cell_words(header.len));
      queue_due.push_back(cycle + DELAY);
    end
  endfunction

  // Fabric side
  task automatic drive_rx();
    logic want_lcw;
    logic xoff_data;
    logic xoff_ctl;
    logic valid;
    logic start;
    logic [WORD_W-1:0] word;
    valid = 1'b0;
    start = 1'b0;
    word  = '0;
    if (cut) begin
      out_in_cell = 1'b0;
      queue_cell.delete();
      queue_words.delete();
      queue_due.delete();
    end else if (out_in_cell) begin
      valid = 1'b1;
      word  = out_cell[WORD_W*out_word+:WORD_W];
      out_word++;
      if (out_word == out_words) out_in_cell = 1'b0;
    end else begin
      xoff_data = adapter_xoff_data || hold_xoff_data;
      xoff_ctl = adapter_xoff_ctl;
      want_lcw = (cycle - last_out_lcw >= LCW_INTERVAL ||
                               xoff_data != sent_xoff_data || xoff_ctl != sent_xoff_ctl);
      if (want_lcw) begin
        valid = 1'b1;
        start = 1'b1;
        if (peer_mode) begin
          word = make_lcw(SENDER_ADAPTER, peer_node, xoff_data, xoff_ctl, 1'b0, '0, out_keepalive);
        end else begin
          word = make_lcw(SENDER_FABRIC, '0, xoff_data, xoff_ctl, 1'b1,
                          (NODES'(1) << own_node) | remote_nodes, out_keepalive);
        end
        if (corrupt_lcw) begin
          word[WORD_W-1] = !word[WORD_W-1];
          lcw_corrupted++;
        end
        out_keepalive++;
        last_out_lcw   = cycle;
        sent_xoff_data = xoff_data;
        sent_xoff_ctl  = xoff_ctl;
      end else if (queue_cell.size() != 0 && queue_due[0] <= cycle) begin
        out_cell  = queue_cell.pop_front();
        out_words = queue_words.pop_front();
        void'(queue_due.pop_front());
        cells_looped++;
        valid = 1'b1;
        start = 1'b1;
        word = out_cell[WORD_W-1:0];
        out_word = 1;
        out_in_cell = out_words > 1;
      end
    end
    cb.rx_valid  <= valid;
    cb.rx_start  <= start;
    cb.rx_data   <= word;
    cb.rx_pcs_ok <= !cut;
  endtask

  initial begin
    lcw_seen = 0;
    lcw_corrupted = 0;
    last_out_lcw = 0;
    held_cells = 0;
    released_cells = 0;
    dropped_cells = 0;
    peer_cells = 0;
    data_cells_seen = 0;
    last_data_cycle = 0;
    forever begin
      @(cb);
      cycle++;
      if (drop_data && !drop_data_last) drop_armed = 1'b1;
      drop_data_last = drop_data;

      // Held cells survive a core reset, so that they can arrive after it
      if (release_held && held_cell.size() != 0) begin
        while (held_cell.size() != 0) begin
          queue_cell.push_back(held_cell.pop_front());
          queue_words.push_back(held_words.pop_front());
          queue_due.push_back(cycle + DELAY);
          released_cells++;
        end
        held_cells = 0;
      end
      take_injected();
      if (powered_up) take_tx_word(cb.tx_valid, cb.tx_start, cb.tx_data);

      // The link counts restart with the core
      if (rst_n !== 1'b1) begin
        if (LINK == 0) ledger_clear();
        in_cell = 1'b0;
        keepalive_known = 1'b0;
        last_lcw_cycle = cycle;
      end
      if (keepalive_limit != 0 && cycle - last_lcw_cycle == keepalive_limit + 1) begin
        check(1'b0, $sformatf(
              "%s no link-control word for %0d cycles, limit %0d",
              where_text(),
              keepalive_limit + 1,
              keepalive_limit
              ));
      end
      drive_rx();
    end
  end

endmodule
