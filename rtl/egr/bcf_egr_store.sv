// Egress cell store: four single-port banks, each with its own free list
//
// Every cycle the store serves up to two reads and one whole-cell write. Read events are registered
// before they reach the banks, so the writer knows the read banks of the cycle and takes a free cell
// from the bank with the most free cells among the others. A bank hands out never-used rows from a
// counter first and freed rows from its FIFO after that, so nothing has to be filled after reset.
module bcf_egr_store
  import bcf_pkg::*;
  import bcf_egr_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,

    input  logic               write_valid,
    input  logic [ CELL_W-1:0] write_data,
    output logic               write_done,
    output logic               write_full,
    output logic [STORE_W-1:0] write_slot,

    input  logic [STORE_RD_PORTS-1:0]              read_valid,
    input  logic [STORE_RD_PORTS-1:0][STORE_W-1:0] read_slot,
    output logic [STORE_RD_PORTS-1:0][ CELL_W-1:0] read_data,

    input  logic               free_valid,
    input  logic [STORE_W-1:0] free_slot,
    input  logic               local_free_valid,
    input  logic [STORE_W-1:0] local_free_slot,
    output logic               local_free_ready,

    output logic [STORE_W:0] free_cells
);

  localparam int unsigned BANK_ROWS = CFG.store_cells / STORE_BANKS;
  localparam int unsigned ROW_W = $clog2(BANK_ROWS);
  localparam int unsigned COUNT_W = $clog2(BANK_ROWS + 1);

  typedef logic [ROW_W-1:0] row_t;

  // Read events
  logic [STORE_RD_PORTS-1:0]             read_q;
  logic [STORE_RD_PORTS-1:0][BANK_W-1:0] read_bank_q;
  row_t [STORE_RD_PORTS-1:0]             read_row_q;
  logic [STORE_RD_PORTS-1:0]             data_q;
  logic [STORE_RD_PORTS-1:0][BANK_W-1:0] data_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
      data_q <= '0;
    end else begin
      read_q <= read_valid;
      data_q <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < STORE_RD_PORTS; port++) begin
      read_bank_q[port] <= read_slot[port][BANK_W-1:0];
      read_row_q[port]  <= row_t'(read_slot[port] >> BANK_W);
    end
    data_bank_q <= read_bank_q;
  end

  // Banks
  logic [STORE_BANKS-1:0]             bank_read;
  logic [STORE_BANKS-1:0]             bank_write;
  row_t [STORE_BANKS-1:0]             bank_row;
  logic [STORE_BANKS-1:0][CELL_W-1:0] bank_rdata;
  row_t                               write_row;

  always_comb begin
    for (int bank = 0; bank < STORE_BANKS; bank++) begin
      bank_read[bank] = 1'b0;
      bank_row[bank]  = write_row;
      for (int port = STORE_RD_PORTS - 1; port >= 0; port--) begin
        if (read_q[port] && read_bank_q[port] == BANK_W'(bank)) begin
          bank_read[bank] = 1'b1;
          bank_row[bank]  = read_row_q[port];
        end
      end
    end
  end

  for (genvar bank = 0; bank < STORE_BANKS; bank++) begin : g_bank
    bcf_ram_sp #(
        .WIDTH(CELL_W),
        .DEPTH(BANK_ROWS)
    ) u_ram (
        .clk  (clk),
        .req  (bank_read[bank] || bank_write[bank]),
        .we   (!bank_read[bank]),
        .addr (bank_row[bank]),
        .wdata(write_data),
        .rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < STORE_RD_PORTS; port++) begin
      if (data_q[port]) begin
        read_data[port] <= bank_rdata[data_bank_q[port]];
      end
    end
  end

  // Free lists
  logic [STORE_BANKS-1:0][COUNT_W-1:0] fresh;
  logic [STORE_BANKS-1:0][COUNT_W-1:0] bank_free;
  logic [STORE_BANKS-1:0]              fresh_left;
  logic [STORE_BANKS-1:0]              fifo_in_valid;
  logic [STORE_BANKS-1:0]              fifo_in_ready;
  row_t [STORE_BANKS-1:0]              fifo_in;
  logic [STORE_BANKS-1:0]              fifo_out_valid;
  logic [STORE_BANKS-1:0]              fifo_out_ready;
  row_t [STORE_BANKS-1:0]              fifo_out;
  logic [STORE_BANKS-1:0]              available;

  logic [     BANK_W-1:0]              free_bank;
  logic [     BANK_W-1:0]              local_bank;

  assign free_bank = free_slot[BANK_W-1:0];
  assign local_bank = local_free_slot[BANK_W-1:0];

  // A free event and a local free can meet on one bank, and the free event goes first
  assign local_free_ready = !(free_valid && free_bank == local_bank);

  for (genvar bank = 0; bank < STORE_BANKS; bank++) begin : g_free
    assign fresh_left[bank] = fresh[bank] != COUNT_W'(BANK_ROWS);
    assign available[bank]  = fresh_left[bank] || fifo_out_valid[bank];

    always_comb begin
      fifo_in_valid[bank] = 1'b0;
      fifo_in[bank]       = row_t'(free_slot >> BANK_W);
      if (free_valid && free_bank == BANK_W'(bank)) begin
        fifo_in_valid[bank] = 1'b1;
      end else if (local_free_valid && local_bank == BANK_W'(bank)) begin
        fifo_in_valid[bank] = 1'b1;
        fifo_in[bank]       = row_t'(local_free_slot >> BANK_W);
      end
    end

    bcf_fifo #(
        .data_t (row_t),
        .DEPTH  (BANK_ROWS),
        .USE_RAM(1'b1)
    ) u_fifo (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (fifo_in_valid[bank]),
        .in_ready   (fifo_in_ready[bank]),
        .in         (fifo_in[bank]),
        .out_valid  (fifo_out_valid[bank]),
        .out_ready  (fifo_out_ready[bank]),
        .out        (fifo_out[bank]),
        .count      (),
        .almost_full()
    );
  end

  // Write bank: the most free cells among the banks not read this cycle
  logic [STORE_BANKS-1:0] allowed;
  logic [STORE_BANKS-1:0] best;

  assign allowed = available & ~bank_read;

  always_comb begin
    for (int bank = 0; bank < STORE_BANKS; bank++) begin
      best[bank] = allowed[bank];
      for (int other = 0; other < STORE_BANKS; other++) begin
        if (other < bank && allowed[other] && bank_free[other] >= bank_free[bank]) begin
          best[bank] = 1'b0;
        end
        if (other > bank && allowed[other] && bank_free[other] > bank_free[bank]) begin
          best[bank] = 1'b0;
        end
      end
    end
  end

  logic [BANK_W-1:0] write_bank;

  always_comb begin
    write_bank = '0;
    write_row  = '0;
    for (int bank = 0; bank < STORE_BANKS; bank++) begin
      if (best[bank]) begin
        write_bank = BANK_W'(bank);
        write_row  = fresh_left[bank] ? row_t'(fresh[bank]) : fifo_out[bank];
      end
    end
  end

  assign write_full = free_cells == '0;
  assign write_done = write_valid && |best;
  assign write_slot = STORE_W'({write_row, write_bank});
  assign bank_write = write_done ? best : '0;

  for (genvar bank = 0; bank < STORE_BANKS; bank++) begin : g_pop
    assign fifo_out_ready[bank] = bank_write[bank] && !fresh_left[bank];
  end

  // Free counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh      <= '0;
      bank_free  <= {STORE_BANKS{COUNT_W'(BANK_ROWS)}};
      free_cells <= (STORE_W + 1)'(CFG.store_cells);
    end else begin
      for (int bank = 0; bank < STORE_BANKS; bank++) begin
        if (bank_write[bank] && fresh_left[bank]) begin
          fresh[bank] <= fresh[bank] + 1'b1;
        end
        bank_free[bank] <= bank_free[bank] + COUNT_W'(fifo_in_valid[bank]) - COUNT_W'(bank_write[bank]);
      end
      free_cells <= free_cells + (STORE_W + 1)'(free_valid) +
          (STORE_W + 1)'(local_free_valid && local_free_ready) - (STORE_W + 1)'(write_done);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  reads_in_different_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
    &read_valid |-> read_slot[0][BANK_W-1:0] != read_slot[1][BANK_W-1:0]);
  write_avoids_read_banks :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_write & bank_read) == '0);
  free_lists_never_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (fifo_in_valid & ~fifo_in_ready) == '0);
  free_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_cells) <= CFG.store_cells);
  free_slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_valid |-> 32'(free_slot >> BANK_W) < BANK_ROWS);
`endif

endmodule
