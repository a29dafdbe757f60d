// Transmitter front: descriptors become per-cell pieces, and pieces get their cells from the store
//
// A descriptor yields its first two pieces at once from the slots it carries, and any further cells
// through the link RAM, whose output is the next read address. Pieces wait in a ring in order. The
// reader issues up to two store reads per cycle for the oldest pieces, in different banks, and the cell
// data lands in the ring when it returns. The beat builder takes pieces from the head of the ring.
module bcf_egr_walk
  import bcf_pkg::*;
  import bcf_egr_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter type store_rd_t = bcf_store_rd_t,
    localparam int unsigned RING = 16
) (
    input logic clk,
    input logic rst_n,

    input  logic      desc_push,
    input  bcf_desc_t desc_in,
    output logic      desc_room,

    output logic               link_read,
    output logic [STORE_W-1:0] link_addr,
    input  logic [STORE_W-1:0] link_next,

    output logic      [STORE_RD_PORTS-1:0]             store_rd_valid,
    output store_rd_t [STORE_RD_PORTS-1:0]             store_rd,
    input  logic      [STORE_RD_PORTS-1:0][CELL_W-1:0] store_data,

    output logic       [1:0]                   head_ready,
    output bcf_piece_t [1:0]                   head_piece,
    output logic       [1:0][PAYLOAD_BITS-1:0] head_payload,
    output logic       [1:0][   PAYLOAD_W-1:0] head_len,
    input  logic       [1:0]                   head_pop
);

  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(RING);

  typedef logic [PTR_W-1:0] ptr_t;

  // Descriptors in order; one may be on its way from the queues
  logic      desc_valid;
  logic      desc_ready;
  bcf_desc_t desc;
  logic      desc_almost_full;
  logic      desc_in_ready;

  bcf_fifo #(
      .data_t     (bcf_desc_t),
      .DEPTH      (DESC_DEPTH),
      .ALMOST_FULL(DESC_DEPTH - 1)
  ) u_descs (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (desc_push),
      .in_ready   (desc_in_ready),
      .in         (desc_in),
      .out_valid  (desc_valid),
      .out_ready  (desc_ready),
      .out        (desc),
      .count      (),
      .almost_full(desc_almost_full)
  );

  assign desc_room = !desc_almost_full;

  // Piece ring
  bcf_piece_t                                   piece       [RING];
  logic       [     RING-1:0]                   ready;
  // Kept in flops, packed, because the head reads two entries at any position each cycle
  logic       [     RING-1:0][PAYLOAD_BITS-1:0] payload;
  logic       [PAYLOAD_W-1:0]                   cell_len    [RING];
  ptr_t                                         wp;
  ptr_t                                         ip;
  ptr_t                                         rp;
  logic       [      PTR_W:0]                   used;

  // Walker: a new descriptor gives one or two pieces, a chain walk one more per cycle
  logic                                         walking;
  bcf_desc_t                                    walk_desc;
  logic                                         room;
  logic       [          1:0]                   emit;
  bcf_piece_t [          1:0]                   emit_piece;
  logic                                         start;
  logic                                         single;
  logic                                         second_last;

  // The ring keeps two entries free for the pieces of this cycle
  assign room = 32'(used) + 2 <= RING;

  // Pieces take only the flow and range fields of a descriptor
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bcf_piece_t piece_of(bcf_desc_t source, logic [STORE_W-1:0] slot);
    bcf_piece_t result;
    result        = '0;
    result.drop   = source.drop;
    result.slot   = slot;
    result.mcast  = source.mcast;
    result.src    = source.src;
    result.port   = source.port;
    result.tc     = source.tc;
    result.to_end = 1'b1;
    result.ends   = 1'b1;
    return result;
  endfunction

  // Ending piece of a descriptor: its bytes, or to the end of the cell
  function automatic bcf_piece_t last_of(bcf_piece_t base, bcf_desc_t source);
    bcf_piece_t result;
    result        = base;
    result.last   = 1'b1;
    result.to_end = source.last_to_end;
    result.bytes  = source.last_bytes;
    result.ends   = source.last_ends;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign single = desc.first_slot == desc.last_slot;
  assign second_last = desc.second_slot == desc.last_slot;
  assign start = desc_valid && !walking && room;
  assign desc_ready = start;

  always_comb begin
    emit          = '0;
    emit_piece[0] = piece_of(walk_desc, link_next);
    emit_piece[1] = emit_piece[0];
    link_read     = 1'b0;
    link_addr     = link_next;
    if (walking) begin
      if (room) begin
        emit[0] = 1'b1;
        if (link_next == walk_desc.last_slot) begin
          emit_piece[0] = last_of(emit_piece[0], walk_desc);
        end else begin
          link_read = 1'b1;
        end
      end
    end else if (start) begin
      emit[0]             = 1'b1;
      emit_piece[0]       = piece_of(desc, desc.first_slot);
      emit_piece[0].start = desc.first_offset;
      if (single) begin
        emit_piece[0] = last_of(emit_piece[0], desc);
      end else begin
        emit[1]       = 1'b1;
        emit_piece[1] = piece_of(desc, desc.second_slot);
        if (second_last) begin
          emit_piece[1] = last_of(emit_piece[1], desc);
        end else begin
          link_read = 1'b1;
          link_addr = desc.second_slot;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking <= 1'b0;
    end else if (walking) begin
      walking <= !(room && link_next == walk_desc.last_slot);
    end else begin
      walking <= start && !single && !second_last;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      walk_desc <= desc;
    end
  end

  // Reader: the two oldest pieces not yet read, in different banks
  logic [                 1:0]                     take;
  logic [                 1:0]                     take_read;
  ptr_t [                 1:0]                     take_index;
  logic [  STORE_RD_PORTS-1:0]                     read_q;
  ptr_t [  STORE_RD_PORTS-1:0]                     read_index_q;
  logic [STORE_RD_LATENCY-1:0][STORE_RD_PORTS-1:0] data_valid_q;
  ptr_t [STORE_RD_LATENCY-1:0][STORE_RD_PORTS-1:0] data_index_q;

  always_comb begin
    logic [BANK_W-1:0] first_bank;
    take          = '0;
    take_read     = '0;
    take_index[0] = ip;
    take_index[1] = ip + 1'b1;
    first_bank    = piece[ip].slot[BANK_W-1:0];
    if (ip != wp) begin
      take[0]      = 1'b1;
      take_read[0] = !piece[ip].drop;
      if (take_index[1] != wp) begin
        // A second read must use another bank
        if (piece[take_index[1]].drop) begin
          take[1] = 1'b1;
        end else if (!take_read[0] || piece[take_index[1]].slot[BANK_W-1:0] != first_bank) begin
          take[1]      = 1'b1;
          take_read[1] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q       <= '0;
      data_valid_q <= '0;
    end else begin
      read_q       <= take_read;
      data_valid_q <= {data_valid_q[STORE_RD_LATENCY-2:0], read_q};
    end
  end

  always_ff @(posedge clk) begin
    read_index_q <= take_index;
    store_rd[0].slot <= piece[take_index[0]].slot;
    store_rd[1].slot <= piece[take_index[1]].slot;
    data_index_q <= {data_index_q[STORE_RD_LATENCY-2:0], read_index_q};
  end

  assign store_rd_valid = read_q;

  // Ring updates; a second piece always comes with a first
  ptr_t [1:0] emit_at;

  assign emit_at[0] = wp;
  assign emit_at[1] = wp + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wp    <= '0;
      ip    <= '0;
      rp    <= '0;
      used  <= '0;
      ready <= '0;
    end else begin
      for (int index = 0; index < 2; index++) begin
        if (emit[index]) begin
          ready[emit_at[index]] <= 1'b0;
        end
      end
      wp <= wp + ptr_t'(emit[0]) + ptr_t'(emit[1]);
      ip <= ip + ptr_t'(take[0]) + ptr_t'(take[1]);
      for (int index = 0; index < 2; index++) begin
        if (take[index] && !take_read[index]) begin
          ready[take_index[index]] <= 1'b1;
        end
      end
      for (int port = 0; port < STORE_RD_PORTS; port++) begin
        if (data_valid_q[STORE_RD_LATENCY-1][port]) begin
          ready[data_index_q[STORE_RD_LATENCY-1][port]] <= 1'b1;
        end
      end
      rp <= rp + ptr_t'(head_pop[0]) + ptr_t'(head_pop[1]);
      used <= used + (PTR_W + 1)'(emit[0]) + (PTR_W + 1)'(emit[1]) - (PTR_W + 1)'(head_pop[0]) -
          (PTR_W + 1)'(head_pop[1]);
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < 2; index++) begin
      if (emit[index]) begin
        piece[emit_at[index]] <= emit_piece[index];
      end
    end
    for (int port = 0; port < STORE_RD_PORTS; port++) begin
      if (data_valid_q[STORE_RD_LATENCY-1][port]) begin
        payload[data_index_q[STORE_RD_LATENCY-1][port]]  <= store_data[port][CELL_W-1:WORD_W];
        cell_len[data_index_q[STORE_RD_LATENCY-1][port]] <= store_data[port][63:56];
      end
    end
  end

  // Head of the ring for the beat builder
  always_comb begin
    for (int index = 0; index < 2; index++) begin
      ptr_t position;
      position            = rp + ptr_t'(index);
      head_ready[index]   = 32'(used) > index && ready[position];
      head_piece[index]   = piece[position];
      head_payload[index] = payload[position];
      head_len[index]     = cell_len[position];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  descriptors_never_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) desc_push |-> desc_in_ready);
  reads_in_different_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
    &store_rd_valid |-> store_rd[0].slot[BANK_W-1:0] != store_rd[1].slot[BANK_W-1:0]);
  pops_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop[1] |-> head_pop[0]);
  pops_only_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    (head_pop[0] |-> head_ready[0]) and (head_pop[1] |-> head_ready[1]));
  ring_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(used) <= RING);
`endif

endmodule
