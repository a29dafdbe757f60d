// zlib CRC-32 of a cell of 1 to 16 words, with the header CRC field as zero.
//
// The raw CRC (zero initial state, no inversion) is linear and is not changed
// by leading zero bytes. The first stage takes the raw CRC of each word on its
// own and shifts the 16 results so that the cell ends in the last word
// position. The second stage folds them with one fixed matrix per position and
// adds a term for the inversions from a table indexed by the length.
module bcf_crc32_cell
  import bcf_crc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       in_valid,
    input logic [ CRC_CELL_WIDTH-1:0] cell_data,
    input logic [CRC_WORDS_WIDTH-1:0] words,

    output logic   out_valid,
    output crc32_t crc
);

  localparam int unsigned LATENCY = CRC32_CELL_LATENCY;
  localparam int unsigned INDEX_WIDTH = $clog2(CRC_CELL_WORDS);
  localparam int unsigned PARTIALS_WIDTH = CRC_CELL_WORDS * CRC_WIDTH;
  localparam int unsigned HEADER_CRC_LSB = 96;

  typedef logic [CRC_WIDTH-1:0][PARTIALS_WIDTH-1:0] fold_matrix_t;
  typedef crc32_t [CRC_CELL_WORDS-1:0] length_table_t;

  // Row i holds the bits of the aligned partials that feed bit i of the CRC.
  // Position 15 is the last word, and position j is followed by 15 - j words.
  function automatic fold_matrix_t fold_matrix();
    fold_matrix_t matrix;
    crc32_t column;
    for (int unsigned k = 0; k < CRC_WIDTH; k++) begin
      column = crc32_t'(1) << k;
      for (int j = CRC_CELL_WORDS - 1; j >= 0; j--) begin
        for (int unsigned i = 0; i < CRC_WIDTH; i++) begin
          matrix[i][j*CRC_WIDTH+k] = column[i];
        end
        column = crc32_serial(column, '0, CRC_WORD_WIDTH);
      end
    end
    return matrix;
  endfunction

  // Entry n is for a cell of n + 1 words
  function automatic length_table_t length_table();
    length_table_t table_out;
    for (int unsigned n = 0; n < CRC_CELL_WORDS; n++) begin
      table_out[n] = crc32_length_term((n + 1) * CRC_WORD_WIDTH / 8);
    end
    return table_out;
  endfunction

  localparam fold_matrix_t FOLD_MATRIX = fold_matrix();
  localparam length_table_t LENGTH_TABLE = length_table();

  logic [CRC_CELL_WORDS-1:0][CRC_WORD_WIDTH-1:0] cell_words;
  crc32_t [CRC_CELL_WORDS-1:0] partials;
  logic [INDEX_WIDTH-1:0] last;
  logic [PARTIALS_WIDTH-1:0] aligned;
  logic [PARTIALS_WIDTH-1:0] aligned_q;
  logic [INDEX_WIDTH-1:0] last_q;
  logic stage_valid;
  crc32_t folded;

  // Per-word raw CRC
  always_comb begin
    cell_words = cell_data;
    cell_words[0][CRC_WORD_WIDTH-1:HEADER_CRC_LSB] = '0;
    for (int unsigned w = 0; w < CRC_CELL_WORDS; w++) begin
      partials[w] = crc32_raw_word('0, cell_words[w]);
    end
  end

  // Right-align behind leading zero words
  assign last    = INDEX_WIDTH'(words - 1'b1);
  assign aligned = partials << {~last, $clog2(CRC_WIDTH)'(0)};

  always_ff @(posedge clk) begin
    if (in_valid) begin
      aligned_q <= aligned;
      last_q    <= last;
    end
  end

  // Fold
  always_comb begin
    for (int unsigned i = 0; i < CRC_WIDTH; i++) begin
      folded[i] = ^(aligned_q & FOLD_MATRIX[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid) begin
      crc <= folded ^ LENGTH_TABLE[last_q];
    end
  end

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      out_valid   <= 1'b0;
    end else begin
      stage_valid <= in_valid;
      out_valid   <= stage_valid;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  words_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> words >= 1 && 32'(words) <= CRC_CELL_WORDS);
  fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_valid);
`endif

endmodule
