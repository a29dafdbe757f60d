// Link receiver: framing, CRC check and the two receive FIFOs
//
// Words are registered at the port and framed by `start` and the header length. Each word
// updates a running raw CRC, and the last word of a cell commits it to its class FIFO or
// discards it. A cell that is cut short (a missing word, an early `start`, or PCS ok falling)
// is discarded. A link-control word is checked on its own and handed up. Words without `start`
// outside a cell are skipped up to the next `start`, and a run of them is one framing error unless
// it follows reset, a cut or a bad start word.
module bcf_link_rx
  import bcf_pkg::*;
  import bcf_crc_pkg::*;
#(
    parameter type cell_t = bcf_cell_t,
    parameter type word_t = bcf_word_t,
    parameter type lcw_t = bcf_lcw_t,
    parameter int unsigned FIFO_WORDS = 128,
    parameter int unsigned CTL_AGE_LIMIT = 64,
    localparam int unsigned FREE_W = $clog2(FIFO_WORDS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic  rx_valid,
    input word_t rx,
    input logic  rx_pcs_ok,

    output logic  rx_data_valid,
    input  logic  rx_data_ready,
    output cell_t rx_data,
    output logic  rx_ctl_valid,
    input  logic  rx_ctl_ready,
    output cell_t rx_ctl,

    output logic [FREE_W-1:0] data_free,
    output logic [FREE_W-1:0] ctl_free,

    output logic               lcw_valid,
    output lcw_t               lcw,
    output logic               got_data,
    output logic               got_ctl,
    output logic               crc_error,
    output logic               cell_crc_error,
    output logic               lcw_crc_error,
    output logic               cut_short,
    output logic [        1:0] framing_errors,
    output logic               overflow,
    output logic [        1:0] ctl_aged,
    output logic [WORDS_W-1:0] good_words
);

  typedef crc32_t [CELL_WORDS-1:0] length_table_t;

  // Entry n is the inversion term for a cell of n + 1 words
  function automatic length_table_t length_table();
    length_table_t table_out;
    for (int unsigned n = 0; n < CELL_WORDS; n++) begin
      table_out[n] = crc32_length_term((n + 1) * WORD_BYTES);
    end
    return table_out;
  endfunction

  localparam length_table_t LENGTH_TABLE = length_table();
  localparam int unsigned CRC_LSB = 96;

  // Port register
  logic              word_valid;
  logic              word_start;
  logic              word_ok;
  logic [WORD_W-1:0] word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid <= 1'b0;
      word_start <= 1'b0;
      word_ok    <= 1'b0;
    end else begin
      word_valid <= rx_valid;
      word_start <= rx.start;
      word_ok    <= rx_pcs_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_valid) begin
      word <= rx.data;
    end
  end

  // Framing state
  logic                        in_cell;
  logic                        cell_ctl;
  logic                        cell_keep;
  logic          [WORDS_W-1:0] cell_words;
  logic          [WORDS_W-1:0] remaining;
  crc32_t                      crc_state;
  crc32_t                      crc_expected;

  bcf_cell_hdr_t               header;
  logic                        present;
  logic                        start;
  logic                        body;
  logic                        cut;
  logic                        header_cell;
  logic                        header_ctl;
  logic                        header_len_ok;
  logic          [WORDS_W-1:0] header_words;
  logic                        cell_start;
  logic                        bad_header;
  logic                        skipping;
  logic                        stray;
  logic                        lcw_start;
  logic                        header_fits;
  logic                        last;
  crc32_t                      crc_next;
  logic                        crc_ok;
  logic                        lcw_ok;

  assign header = bcf_cell_hdr_t'(word);
  assign lcw = lcw_t'(word);
  assign present = word_valid && word_ok;
  assign start = present && word_start;
  assign body = present && !word_start && in_cell;
  assign cut = in_cell && !body;

  assign header_cell = header.kind == KIND_DATA || header.kind == KIND_CONTROL;
  assign header_ctl = header.kind == KIND_CONTROL;
  assign header_len_ok = header.len != '0 && 32'(header.len) <= PAYLOAD_MAX;
  assign header_words = WORDS_W'(1) + WORDS_W'((9'(header.len) + 9'd15) >> 4);
  assign cell_start = start && header_cell && header_len_ok;
  assign bad_header = start && header.kind != KIND_LINK && !(header_cell && header_len_ok);
  assign lcw_start = start && header.kind == KIND_LINK;
  assign header_fits = 32'(header_ctl ? ctl_free : data_free) >= 32'(header_words);
  assign stray = present && !word_start && !in_cell && !skipping;

  // Running raw CRC, with the header CRC field taken as zero
  assign crc_next = crc32_raw_word(
      start ? '0 : crc_state, start ? {32'h0, word[CRC_LSB-1:0]} : word
  );
  assign last = body && remaining == WORDS_W'(1);
  assign crc_ok = (crc_next ^ LENGTH_TABLE[4'(cell_words-1'b1)]) == crc_expected;
  assign lcw_ok = crc32_bytes12(word) == lcw.crc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_cell    <= 1'b0;
      cell_ctl   <= 1'b0;
      cell_keep  <= 1'b0;
      cell_words <= '0;
      remaining  <= '0;
    end else begin
      in_cell <= cell_start || body && !last;
      if (cell_start) begin
        cell_ctl   <= header_ctl;
        cell_keep  <= header_fits;
        cell_words <= header_words;
        remaining  <= header_words - 1'b1;
      end else if (body) begin
        remaining <= remaining - 1'b1;
      end
    end
  end

  // Skip to the next start word
  // We leave reset skipping, so that a partner caught in mid-cell costs no framing error.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skipping <= 1'b1;
    end else if (start) begin
      skipping <= bad_header;
    end else if (cut || stray) begin
      skipping <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cell_start || body) begin
      crc_state <= crc_next;
    end
    if (cell_start) begin
      crc_expected <= header.crc;
    end
  end

  // FIFO writes
  // The last word is written before its CRC is known, and a bad cell is then rejected whole.
  logic data_write;
  logic data_commit;
  logic data_discard;
  logic data_reject;
  logic ctl_write;
  logic ctl_commit;
  logic ctl_discard;
  logic ctl_reject;

  assign data_write   = cell_start && !header_ctl && header_fits || body && cell_keep && !cell_ctl;
  assign ctl_write    = cell_start && header_ctl && header_fits || body && cell_keep && cell_ctl;
  assign data_commit  = last && crc_ok && cell_keep && !cell_ctl;
  assign ctl_commit   = last && crc_ok && cell_keep && cell_ctl;
  assign data_discard = cut && cell_keep && !cell_ctl;
  assign ctl_discard  = cut && cell_keep && cell_ctl;
  assign data_reject  = last && !crc_ok && cell_keep && !cell_ctl;
  assign ctl_reject   = last && !crc_ok && cell_keep && cell_ctl;

  bcf_link_rxq #(
      .cell_t(cell_t),
      .WORDS (FIFO_WORDS)
  ) u_data_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(data_write),
      .write_word (word),
      .commit     (data_commit),
      .discard    (data_discard),
      .reject     (data_reject),
      .free_words (data_free),
      .out_valid  (rx_data_valid),
      .out_ready  (rx_data_ready),
      .out        (rx_data),
      .aged       ()
  );

  bcf_link_rxq #(
      .cell_t   (cell_t),
      .WORDS    (FIFO_WORDS),
      .AGE_LIMIT(CTL_AGE_LIMIT)
  ) u_ctl_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .write_valid(ctl_write),
      .write_word (word),
      .commit     (ctl_commit),
      .discard    (ctl_discard),
      .reject     (ctl_reject),
      .free_words (ctl_free),
      .out_valid  (rx_ctl_valid),
      .out_ready  (rx_ctl_ready),
      .out        (rx_ctl),
      .aged       (ctl_aged)
  );

  // Events
  assign lcw_valid      = lcw_start && lcw_ok;
  assign got_data       = data_commit;
  assign got_ctl        = ctl_commit;
  assign cell_crc_error = last && !crc_ok;
  assign lcw_crc_error  = lcw_start && !lcw_ok;
  assign crc_error      = lcw_crc_error || cell_crc_error;
  assign cut_short      = cut;
  assign framing_errors = 2'(cut) + 2'(bad_header || stray);
  assign overflow       = cell_start && !header_fits;
  assign good_words     = lcw_valid ? WORDS_W'(1) : last && crc_ok ? cell_words : '0;

  // Assertions
`ifndef SYNTHESIS
  // Lint takes disable iff for a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  one_start_kind :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {cell_start, bad_header, lcw_start}
  ));
  remaining_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_cell |-> remaining != '0 && remaining < cell_words);
  writes_one_class :
  assert property (@(posedge clk) disable iff (!rst_n) !(data_write && ctl_write));
  stray_outside_cell :
  assert property (@(posedge clk) disable iff (!rst_n) stray |-> !cut && !start);
  skip_after_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    stray || bad_header || cut && !start |=> skipping);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
