// CRC-32 of zlib (reflected, polynomial 0xEDB88320) as XOR networks
package bcf_crc_pkg;

  localparam int unsigned CRC_WIDTH = 32;
  localparam int unsigned CRC_WORD_WIDTH = 128;
  localparam int unsigned CRC_CELL_WORDS = 16;
  localparam int unsigned CRC_CELL_WIDTH = CRC_CELL_WORDS * CRC_WORD_WIDTH;
  localparam int unsigned CRC_WORDS_WIDTH = $clog2(CRC_CELL_WORDS + 1);
  localparam int unsigned CRC32_CELL_LATENCY = 2;

  typedef logic [CRC_WIDTH-1:0] crc32_t;
  typedef logic [CRC_WORD_WIDTH-1:0] crc_word_t;
  typedef logic [CRC_WIDTH-1:0][CRC_WORD_WIDTH-1:0] crc_word_matrix_t;
  typedef logic [CRC_WIDTH-1:0][CRC_WIDTH-1:0] crc_state_matrix_t;

  // zlib inverts the state before and after, which is the same constant
  localparam crc32_t CRC32_POLY = 32'hEDB88320;
  localparam crc32_t CRC32_INVERT = 32'hFFFFFFFF;

  // Bit-serial update, bit 0 of byte 0 first, for elaboration only
  function automatic crc32_t crc32_serial(crc32_t state, crc_word_t data, int unsigned bits);
    crc32_t next;
    next = state;
    for (int unsigned i = 0; i < bits; i++) begin
      next = (next >> 1) ^ (next[0] ^ data[i] ? CRC32_POLY : '0);
    end
    return next;
  endfunction

  // Row i holds the data bits that feed bit i of the next state
  function automatic crc_word_matrix_t crc32_word_matrix();
    crc_word_matrix_t matrix;
    crc32_t column;
    for (int unsigned k = 0; k < CRC_WORD_WIDTH; k++) begin
      column = crc32_serial('0, crc_word_t'(1) << k, CRC_WORD_WIDTH);
      for (int unsigned i = 0; i < CRC_WIDTH; i++) begin
        matrix[i][k] = column[i];
      end
    end
    return matrix;
  endfunction

  // Row i holds the state bits that feed bit i of the next state
  function automatic crc_state_matrix_t crc32_state_matrix();
    crc_state_matrix_t matrix;
    crc32_t column;
    for (int unsigned k = 0; k < CRC_WIDTH; k++) begin
      column = crc32_serial(crc32_t'(1) << k, '0, CRC_WORD_WIDTH);
      for (int unsigned i = 0; i < CRC_WIDTH; i++) begin
        matrix[i][k] = column[i];
      end
    end
    return matrix;
  endfunction

  localparam crc_word_matrix_t CRC32_WORD_MATRIX = crc32_word_matrix();
  localparam crc_state_matrix_t CRC32_STATE_MATRIX = crc32_state_matrix();

  // Raw update of the state by one word, with no inversion
  function automatic crc32_t crc32_raw_word(crc32_t state, crc_word_t word);
    crc32_t next;
    for (int unsigned i = 0; i < CRC_WIDTH; i++) begin
      next[i] = ^(state & CRC32_STATE_MATRIX[i]) ^ ^(word & CRC32_WORD_MATRIX[i]);
    end
    return next;
  endfunction

  // Effect of the inversions on the CRC of a message of the given length
  function automatic crc32_t crc32_length_term(int unsigned bytes);
    crc32_t state;
    state = CRC32_INVERT;
    for (int unsigned i = 0; i < bytes; i++) begin
      state = crc32_serial(state, '0, 8);
    end
    return state ^ CRC32_INVERT;
  endfunction

  localparam crc32_t CRC32_BYTES12_TERM = crc32_length_term(12);

  // zlib CRC of bytes 0 to 11 of a word
  function automatic crc32_t crc32_bytes12(crc_word_t word);
    // Leading zero bytes leave a raw CRC unchanged, so we shift the 12 bytes
    // to the end of a word behind four zero bytes
    return crc32_raw_word('0, word << 32) ^ CRC32_BYTES12_TERM;
  endfunction

endpackage
