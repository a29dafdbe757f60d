// Synchronous FIFO with valid/ready on both sides and a registered head.
//
// The head entry always sits in an output register, so out_valid and out come
// straight from flops. Entries behind it wait in a flop ring or, with USE_RAM,
// in a bcf_ram_1r1w whose read data register acts as a second stage in front
// of the head. A push that finds nothing ahead of it goes straight to the head,
// so a lightly loaded FIFO adds one cycle of latency.
module bcf_fifo #(
    parameter type data_t = logic [31:0],
    parameter int unsigned DEPTH = 4,
    parameter int unsigned ALMOST_FULL = DEPTH,
    parameter bit USE_RAM = 1'b0,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic  in_valid,
    output logic  in_ready,
    input  data_t in,

    output logic  out_valid,
    input  logic  out_ready,
    output data_t out,

    output logic [COUNT_WIDTH-1:0] count,
    output logic                   almost_full
);

  // With RAM storage a steady push and pop every cycle keeps three entries in
  // the FIFO (head, read data and one in the RAM), so a fourth is needed to
  // keep in_ready high
  if (DEPTH < 1 || USE_RAM && DEPTH < 4) begin : g_bad_depth
    $error("bcf_fifo: DEPTH %0d is too small", DEPTH);
  end
  if (ALMOST_FULL < 1 || ALMOST_FULL > DEPTH) begin : g_bad_threshold
    $error("bcf_fifo: ALMOST_FULL %0d is outside 1 to DEPTH", ALMOST_FULL);
  end

  logic push;
  logic pop;
  logic out_free;

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign out_free = !out_valid || out_ready;

  // Occupancy
  logic [COUNT_WIDTH-1:0] count_next;

  always_comb begin
    count_next = count;
    if (push && !pop) begin
      count_next = count + 1'b1;
    end else if (pop && !push) begin
      count_next = count - 1'b1;
    end
  end

  // in_ready is low in reset and rises at the first clock edge after it, so
  // no push is taken while the FIFO is in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count       <= '0;
      in_ready    <= 1'b0;
      almost_full <= 1'b0;
    end else begin
      count       <= count_next;
      in_ready    <= count_next != COUNT_WIDTH'(DEPTH);
      almost_full <= count_next >= COUNT_WIDTH'(ALMOST_FULL);
    end
  end

  if (!USE_RAM) begin : g_flops
    localparam int unsigned RING_DEPTH = DEPTH > 1 ? DEPTH - 1 : 1;
    localparam int unsigned PTR_WIDTH = RING_DEPTH > 1 ? $clog2(RING_DEPTH) : 1;

    // Packed, so that synthesis maps the ring to flops at any size
    logic [RING_DEPTH-1:0][$bits(data_t)-1:0] ring;
    logic [ PTR_WIDTH-1:0]                    write_ptr;
    logic [ PTR_WIDTH-1:0]                    read_ptr;
    logic                                     ring_empty;
    logic                                     ring_write;
    logic                                     ring_read;

    // Every entry but the head is in the ring
    assign ring_empty = count == COUNT_WIDTH'(out_valid);
    assign ring_read  = out_free && !ring_empty;
    assign ring_write = push && !(out_free && ring_empty);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr <= '0;
        read_ptr  <= '0;
      end else begin
        if (ring_write) begin
          write_ptr <= write_ptr == PTR_WIDTH'(RING_DEPTH - 1) ? '0 : write_ptr + 1'b1;
        end
        if (ring_read) begin
          read_ptr <= read_ptr == PTR_WIDTH'(RING_DEPTH - 1) ? '0 : read_ptr + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (ring_write) begin
        ring[write_ptr] <= in;
      end
    end

    // Head register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid <= 1'b0;
      end else if (out_free) begin
        out_valid <= ring_read || push;
      end
    end

    always_ff @(posedge clk) begin
      if (ring_read) begin
        out <= data_t'(ring[read_ptr]);
      end else if (out_free && push) begin
        out <= in;
      end
    end

  end else begin : g_ram
    localparam int unsigned RAM_DEPTH = DEPTH - 1;
    localparam int unsigned PTR_WIDTH = RAM_DEPTH > 1 ? $clog2(RAM_DEPTH) : 1;

    logic [    PTR_WIDTH-1:0] write_ptr;
    logic [    PTR_WIDTH-1:0] read_ptr;
    logic                     ram_empty;
    logic                     ram_write;
    logic                     ram_read;
    logic                     held_valid;
    logic [$bits(data_t)-1:0] held;

    // Entries behind the head and the held read data are in the RAM
    assign ram_empty = count == COUNT_WIDTH'(out_valid) + COUNT_WIDTH'(held_valid);
    assign ram_read  = !ram_empty && (!held_valid || out_free);
    assign ram_write = push && !(out_free && !held_valid && ram_empty);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr  <= '0;
        read_ptr   <= '0;
        held_valid <= 1'b0;
      end else begin
        if (ram_write) begin
          write_ptr <= write_ptr == PTR_WIDTH'(RAM_DEPTH - 1) ? '0 : write_ptr + 1'b1;
        end
        if (ram_read) begin
          read_ptr <= read_ptr == PTR_WIDTH'(RAM_DEPTH - 1) ? '0 : read_ptr + 1'b1;
        end
        held_valid <= ram_read || held_valid && !out_free;
      end
    end

    // The read data register holds its entry until the head takes it
    bcf_ram_1r1w #(
        .WIDTH($bits(data_t)),
        .DEPTH(RAM_DEPTH)
    ) u_ram (
        .clk  (clk),
        .we   (ram_write),
        .waddr(write_ptr),
        .wdata(in),
        .re   (ram_read),
        .raddr(read_ptr),
        .rdata(held)
    );

    // Head register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid <= 1'b0;
      end else if (out_free) begin
        out_valid <= held_valid || ram_empty && push;
      end
    end

    always_ff @(posedge clk) begin
      if (out_free && held_valid) begin
        out <= data_t'(held);
      end else if (out_free && ram_empty && push) begin
        out <= in;
      end
    end

  end

  // Assertions
`ifndef SYNTHESIS
  logic stalled;
  logic count_full;
  assign stalled = out_valid && !out_ready;
  assign count_full = count == COUNT_WIDTH'(DEPTH);

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) count_full |-> !push);
  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0);
  out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) stalled |=> out_valid && $stable(out));
  ready_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> in_ready == !count_full);
  almost_full_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) almost_full == (32'(count) >= ALMOST_FULL));

  if (USE_RAM) begin : g_ram_checks
    ram_has_room :
    assert property (@(posedge clk) disable iff (!rst_n) g_ram.ram_write |->
      32'(count) < DEPTH - 1 + 32'(out_valid) + 32'(g_ram.held_valid));
  end else begin : g_flops_checks
    ring_has_room :
    assert property (@(posedge clk) disable iff (!rst_n) g_flops.ring_write |->
      32'(count) < DEPTH - 1 + 32'(out_valid));
  end
`endif

endmodule
