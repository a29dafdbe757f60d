// Receive FIFO of whole cells, stored word by word
//
// A cell is written one word per cycle into 16 word-wide banks, so a short cell takes only
// its own words and the XOFF threshold can be set in words. Words since the last commit are
// provisional until the receiver commits them, discards them when the cell is cut short, or
// rejects them along with the word of the same cycle when the cell fails its CRC. The read side fetches a whole cell
// in one cycle from all banks and rotates it so that the header lands in word 0. With AGE_LIMIT set, a cell that has
// not been taken AGE_LIMIT cycles after its commit is dropped and reported as aged, the cell on offer included, which
// is then withdrawn.
module bcf_link_rxq
  import bcf_pkg::*;
#(
    parameter type cell_t = bcf_cell_t,
    parameter int unsigned WORDS = 128,
    parameter int unsigned AGE_LIMIT = 0,
    localparam int unsigned PTR_W = $clog2(WORDS) + 1,
    localparam int unsigned FREE_W = $clog2(WORDS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic              write_valid,
    input logic [WORD_W-1:0] write_word,
    input logic              commit,
    input logic              discard,
    input logic              reject,

    output logic [FREE_W-1:0] free_words,

    output logic        out_valid,
    input  logic        out_ready,
    output cell_t       out,
    output logic  [1:0] aged
);

  localparam int unsigned BANKS = CELL_WORDS;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned ROWS = WORDS / BANKS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned MIN_CELL_WORDS = 2;
  localparam int unsigned CELLS_MAX = WORDS / MIN_CELL_WORDS;

  if (WORDS % BANKS != 0 || ROWS < 2 || 2 ** ROW_W != ROWS) begin : g_bad_words
    $error("bcf_link_rxq: WORDS %0d must be a power of two of at least 32", WORDS);
  end

  localparam int unsigned AGE_W = 8;

  if (AGE_LIMIT >= 2 ** (AGE_W - 1)) begin : g_bad_age
    $error("bcf_link_rxq: AGE_LIMIT %0d does not fit the stamps", AGE_LIMIT);
  end

  typedef logic [WORDS_W-1:0] words_t;

  typedef struct packed {
    logic [AGE_W-1:0] stamp;
    words_t           words;
  } desc_t;

  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] commit_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] write_base;
  logic [PTR_W-1:0] write_end;
  logic [PTR_W-1:0] write_ptr_next;
  logic [PTR_W-1:0] read_ptr_next;
  logic [PTR_W-1:0] used_next;

  // Write pointers
  // A discard rewinds before the write of the same cycle, so the first word of a new cell can
  // land where the cut cell began.
  // A reject arrives late in the cycle, so it only steers the final pointer mux.
  assign write_base     = discard ? commit_ptr : write_ptr;
  assign write_end      = write_base + PTR_W'(write_valid);
  assign write_ptr_next = reject ? commit_ptr : write_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr  <= '0;
      commit_ptr <= '0;
    end else begin
      write_ptr <= write_ptr_next;
      if (commit) begin
        commit_ptr <= write_end;
      end
    end
  end

  // Cell lengths and commit times
  logic               desc_in_ready;
  logic               desc_valid;
  logic               desc_pop;
  logic               desc_read;
  desc_t              desc_in;
  desc_t              desc_out;
  words_t             desc_words;
  logic   [AGE_W-1:0] now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  assign desc_in.words = WORDS_W'(write_end - commit_ptr);
  assign desc_in.stamp = now;
  assign desc_words = desc_out.words;

  bcf_fifo #(
      .data_t(desc_t),
      .DEPTH (CELLS_MAX)
  ) u_desc (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (commit),
      .in_ready   (desc_in_ready),
      .in         (desc_in),
      .out_valid  (desc_valid),
      .out_ready  (desc_pop),
      .out        (desc_out),
      .count      (),
      .almost_full()
  );

  // An aged cell leaves without a read, whether or not the cell ahead of it is taken
  logic desc_aged;
  logic held_aged;

  assign desc_aged = AGE_LIMIT != 0 && desc_valid && now - desc_out.stamp >= AGE_W'(AGE_LIMIT);
  assign aged = {held_aged, desc_aged};

  // Word banks
  logic [ BANKS-1:0][WORD_W-1:0] bank_data;
  logic [ BANKS-1:0][ ROW_W-1:0] bank_raddr;
  logic [BANK_W-1:0]             write_bank;
  logic [ ROW_W-1:0]             write_row;
  logic [BANK_W-1:0]             read_bank;
  logic [ ROW_W-1:0]             read_row;
  logic [ BANKS-1:0]             wrapped;

  assign write_bank = write_base[BANK_W-1:0];
  assign write_row  = write_base[BANK_W+:ROW_W];
  assign read_bank  = read_ptr[BANK_W-1:0];
  assign read_row   = read_ptr[BANK_W+:ROW_W];
  assign wrapped    = (BANKS'(1) << read_bank) - 1'b1;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    // Banks below the head's bank hold the cell's later words one row on
    assign bank_raddr[bank] = read_row + ROW_W'(wrapped[bank]);

    bcf_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(ROWS)
    ) u_ram (
        .clk  (clk),
        .we   (write_valid && write_bank == BANK_W'(bank)),
        .waddr(write_row),
        .wdata(write_word),
        .re   (desc_read),
        .raddr(bank_raddr[bank]),
        .rdata(bank_data[bank])
    );
  end

  // Read side
  // The RAM read registers hold the head cell, so a new read is issued only when it is taken.
  logic                held_valid;
  logic   [BANK_W-1:0] held_bank;
  words_t              held_words;
  logic   [ AGE_W-1:0] held_stamp;

  assign held_aged     = AGE_LIMIT != 0 && held_valid && now - held_stamp >= AGE_W'(AGE_LIMIT);
  assign desc_read     = desc_valid && !desc_aged && (!held_valid || held_aged || out_ready);
  assign desc_pop      = desc_read || desc_aged;
  assign read_ptr_next = read_ptr + PTR_W'(desc_pop ? desc_words : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr   <= '0;
      held_valid <= 1'b0;
      held_bank  <= '0;
      held_words <= '0;
      held_stamp <= '0;
    end else begin
      read_ptr <= read_ptr_next;
      if (desc_read) begin
        held_valid <= 1'b1;
        held_bank  <= read_bank;
        held_words <= desc_words;
        held_stamp <= desc_out.stamp;
      end else if (out_ready || held_aged) begin
        held_valid <= 1'b0;
      end
    end
  end

  // Rotate the header into word 0 and clear the words past the end
  always_comb begin
    out = '0;
    out.words = held_words;
    for (int word = 0; word < BANKS; word++) begin
      if (WORDS_W'(word) < held_words) begin
        out.data[word*WORD_W+:WORD_W] = bank_data[BANK_W'(word)+held_bank];
      end
    end
  end

  assign out_valid = held_valid && !held_aged;

  // Room, including words of a cell still being received
  // A rejected cell still counts for one cycle, which errs on the safe side.
  assign used_next = write_end - read_ptr_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_words <= FREE_W'(WORDS);
    end else begin
      free_words <= FREE_W'(WORDS - 32'(used_next));
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Lint takes disable iff for a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  write_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid |-> 32'(PTR_W'(write_base - read_ptr)) < WORDS);
  one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({commit, discard, reject}));
  reject_with_word :
  assert property (@(posedge clk) disable iff (!rst_n) reject |-> write_valid);
  commit_whole_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit |-> 32'(PTR_W'(write_end - commit_ptr)) inside {[MIN_CELL_WORDS : CELL_WORDS]});
  desc_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> desc_in_ready);
  aged_head_young :
  assert property (@(posedge clk) disable iff (!rst_n)
    AGE_LIMIT != 0 && desc_valid |-> now - desc_out.stamp <= AGE_W'(AGE_LIMIT));
  read_behind_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_pop |-> PTR_W'(commit_ptr - read_ptr) >= PTR_W'(desc_words));
  out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> held_aged || out_valid && $stable(
      out
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
