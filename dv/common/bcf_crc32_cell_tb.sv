// Unit test of bcf_crc32_cell and the bcf_crc_pkg functions against zlib
module bcf_crc32_cell_tb;
  import bcf_crc_pkg::*;

  localparam string VECTOR_FILE = "dv/tests/cases/crc_vectors.hex";
  localparam int unsigned MAX_VECTORS = 1024;
  localparam int unsigned WATCHDOG_CYCLES = 20000;

  localparam logic [7:0] KIND_CELL = 8'h00;
  localparam logic [7:0] KIND_BYTES12 = 8'h01;
  localparam logic [7:0] KIND_RAW_WORD = 8'h02;
  localparam logic [7:0] KIND_END = 8'hff;

  typedef struct packed {
    logic [7:0]                kind;
    logic [7:0]                words;
    crc32_t                    expected;
    crc32_t                    state;
    logic [CRC_CELL_WIDTH-1:0] data;
  } vector_t;

  typedef struct packed {
    int unsigned index;
    crc32_t      expected;
  } pending_t;

  vector_t vectors[MAX_VECTORS];

  logic clk;
  logic rst_n;
  logic in_valid;
  logic [CRC_CELL_WIDTH-1:0] cell_data;
  logic [CRC_WORDS_WIDTH-1:0] words;
  logic out_valid;
  crc32_t crc;

  pending_t pending[$];
  int unsigned issued_cycle[$];
  int unsigned cells_checked;

  initial clk = 1'b0;
  always #1 clk = !clk;

  bcf_crc32_cell u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .cell_data(cell_data),
      .words    (words),
      .out_valid(out_valid),
      .crc      (crc)
  );

  // Watchdog
  function automatic int unsigned cycle();
    return int'($time / 2);
  endfunction

  always @(posedge clk) begin
    if (cycle() > WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL: watchdog after %0d cycles", cycle());
    end
  end

  // Results
  always @(posedge clk) begin
    if (!rst_n) begin
      cells_checked <= 0;
    end else if (out_valid) begin
      pending_t head;
      if (pending.size() == 0) begin
        $fatal(1, "FAIL: out_valid with no cell in flight");
      end
      head = pending.pop_front();
      if (cycle() - issued_cycle.pop_front() != CRC32_CELL_LATENCY) begin
        $fatal(1, "FAIL: vector %0d came out after the wrong latency", head.index);
      end
      if (crc !== head.expected) begin
        $fatal(1, "FAIL: vector %0d crc %08x, zlib %08x", head.index, crc, head.expected);
      end
      cells_checked <= cells_checked + 1;
    end
  end

  initial begin
    int unsigned count;
    int unsigned cells;

    rst_n = 1'b0;
    in_valid = 1'b0;
    cell_data = '0;
    words = '0;
    for (int unsigned i = 0; i < MAX_VECTORS; i++) begin
      vectors[i] = '1;
    end
    $readmemh(VECTOR_FILE, vectors);

    // Package functions
    count = 0;
    cells = 0;
    while (count < MAX_VECTORS && vectors[count].kind != KIND_END) begin
      crc32_t result;
      case (vectors[count].kind)
        KIND_CELL: cells++;
        KIND_BYTES12: begin
          result = crc32_bytes12(vectors[count].data[CRC_WORD_WIDTH-1:0]);
          if (result !== vectors[count].expected) begin
            $fatal(1, "FAIL: vector %0d crc32_bytes12 %08x, zlib %08x", count, result,
                   vectors[count].expected);
          end
        end
        KIND_RAW_WORD: begin
          result = crc32_raw_word(vectors[count].state, vectors[count].data[CRC_WORD_WIDTH-1:0]);
          if (result !== vectors[count].expected) begin
            $fatal(1, "FAIL: vector %0d crc32_raw_word %08x, zlib %08x", count, result,
                   vectors[count].expected);
          end
        end
        default:   $fatal(1, "FAIL: vector %0d has unknown kind %0d", count, vectors[count].kind);
      endcase
      count++;
    end
    if (cells == 0 || count == MAX_VECTORS) begin
      $fatal(1, "FAIL: %s is missing or has no end record", VECTOR_FILE);
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Every cell, first back to back and then with random gaps
    for (int pass = 0; pass < 2; pass++) begin
      for (int unsigned i = 0; i < count; i++) begin
        if (vectors[i].kind == KIND_CELL) begin
          @(negedge clk);
          while (pass == 1 && $urandom_range(
              2
          ) == 0) begin
            in_valid = 1'b0;
            for (int unsigned b = 0; b < CRC_CELL_WIDTH; b += 32) begin
              cell_data[b+:32] = $urandom;
            end
            @(negedge clk);
          end
          in_valid  = 1'b1;
          cell_data = vectors[i].data;
          words     = vectors[i].words[CRC_WORDS_WIDTH-1:0];
          pending.push_back('{index: i, expected: vectors[i].expected});
          issued_cycle.push_back(cycle());
        end
      end
    end
    @(negedge clk);
    in_valid = 1'b0;

    repeat (CRC32_CELL_LATENCY + 2) @(negedge clk);
    if (pending.size() != 0 || cells_checked != 2 * cells) begin
      $fatal(1, "FAIL: %0d of %0d cells checked", cells_checked, 2 * cells);
    end
    $display("bcf_crc32_cell_tb: %0d cells, %0d word vectors", 2 * cells, count - cells);
    $display("PASS");
    $finish;
  end

endmodule
