// Transmitter back: cell pieces packed into 1,024-bit beats
//
// Each cycle we take bytes from the head piece and, when it runs out inside the beat, from the next
// piece of the same packet, and a beat leaves when it holds 128 bytes or the packet ends. Bytes that two
// pieces cannot bring to a full beat (a short cell inside a packet) wait in an accumulator. A piece that
// reaches the end of its cell frees the cell.
module bcf_egr_beat
  import bcf_pkg::*;
  import bcf_egr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic       [1:0]                   head_ready,
    input  bcf_piece_t [1:0]                   head_piece,
    input  logic       [1:0][PAYLOAD_BITS-1:0] head_payload,
    input  logic       [1:0][   PAYLOAD_W-1:0] head_len,
    output logic       [1:0]                   head_pop,

    input  logic             free_room,
    output logic       [1:0] free_valid,
    output bcf_piece_t [1:0] free_piece,

    output logic          beat_valid,
    input  logic          beat_ready,
    output bcf_beat_out_t beat,

    output logic                    sent_valid,
    output logic                    sent_last,
    output logic [      PORT_W-1:0] sent_port,
    output logic                    sent_mcast,
    output logic [BEAT_BYTES_W-1:0] sent_bytes
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned COUNT_W = BEAT_BYTES_W;

  typedef logic [COUNT_W-1:0] count_t;

  // Plan
  logic                       out_almost_full;
  logic                       go;
  count_t                     fill;
  count_t                     used1;
  count_t                     size1;
  count_t                     size2;
  count_t                     left1;
  count_t                     space;
  count_t                     take1;
  count_t                     take2;
  count_t                     total;
  logic                       done1;
  logic                       done2;
  logic                       use2;
  logic                       ends;
  logic                       flush;
  // The slot of a piece matters only for its free, which takes it from head_piece
  /* verilator lint_off UNUSEDSIGNAL */
  bcf_piece_t                 first;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       second_drop;
  logic                       second_last;
  logic                       second_to_end;
  logic       [PAYLOAD_W-1:0] second_start;
  logic       [PAYLOAD_W-1:0] second_bytes;

  assign first = head_piece[0];
  assign second_drop = head_piece[1].drop;
  assign second_last = head_piece[1].last;
  assign second_to_end = head_piece[1].to_end;
  assign second_start = head_piece[1].start;
  assign second_bytes = head_piece[1].bytes;
  assign go = head_ready[0] && !out_almost_full && free_room;

  always_comb begin
    count_t gap;
    size1 = first.to_end ? count_t'(head_len[0] - first.start) : count_t'(first.bytes);
    size2 = second_to_end ? count_t'(head_len[1] - second_start) : count_t'(second_bytes);
    left1 = size1 - used1;
    space = count_t'(BEAT_BYTES) - fill;
    take1 = left1 < space ? left1 : space;
    done1 = take1 == left1;
    gap   = space - take1;
    use2  = done1 && !first.last && head_ready[1] && !second_drop && gap != '0;
    take2 = use2 ? (size2 < gap ? size2 : gap) : '0;
    done2 = use2 && take2 == size2;
    total = fill + take1 + take2;
    ends  = done1 && first.last || done2 && second_last;
    flush = total == count_t'(BEAT_BYTES) || ends;
  end

  always_comb begin
    head_pop = '0;
    if (go) begin
      head_pop[0] = first.drop || done1;
      head_pop[1] = !first.drop && done2;
    end
  end

  assign free_valid[0] = head_pop[0] && first.ends;
  assign free_valid[1] = head_pop[1] && head_piece[1].ends;
  assign free_piece = head_piece;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill  <= '0;
      used1 <= '0;
    end else if (go && !first.drop) begin
      fill <= flush ? '0 : total;
      if (!done1) begin
        used1 <= used1 + take1;
      end else if (use2 && !done2) begin
        used1 <= take2;
      end else begin
        used1 <= '0;
      end
    end
  end

  // Shift stage
  logic                             x_valid;
  logic                             x_flush;
  logic                             x_last;
  count_t                           x_fill;
  count_t                           x_middle;
  count_t                           x_total;
  logic          [   PAYLOAD_W-1:0] x_shift1;
  logic          [   PAYLOAD_W-1:0] x_shift2;
  logic          [PAYLOAD_BITS-1:0] x_payload1;
  logic          [PAYLOAD_BITS-1:0] x_payload2;
  logic          [      PORT_W-1:0] x_port;
  bcf_out_user_t                    x_user;
  logic          [      DATA_W-1:0] accumulator;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_valid <= 1'b0;
    end else begin
      x_valid <= go && !first.drop;
    end
  end

  always_ff @(posedge clk) begin
    if (go && !first.drop) begin
      x_flush    <= flush;
      x_last     <= ends;
      x_fill     <= fill;
      x_middle   <= fill + take1;
      x_total    <= total;
      x_shift1   <= first.start + PAYLOAD_W'(used1);
      x_shift2   <= second_start;
      x_payload1 <= head_payload[0];
      x_payload2 <= head_payload[1];
      x_port     <= first.port;
      x_user     <= '{mcast: first.mcast, src: first.src, tc: first.tc};
    end
  end

  function automatic logic [KEEP_W-1:0] below(count_t bytes);
    return bytes >= count_t'(BEAT_BYTES) ? '1 : (KEEP_W'(1) << bytes) - 1'b1;
  endfunction

  function automatic logic [DATA_W-1:0] widen(logic [KEEP_W-1:0] keep);
    logic [DATA_W-1:0] mask;
    for (int index = 0; index < KEEP_W; index++) begin
      mask[8*index+:8] = {8{keep[index]}};
    end
    return mask;
  endfunction

  logic [DATA_W-1:0] part1;
  logic [DATA_W-1:0] part2;
  logic [KEEP_W-1:0] keep_old;
  logic [KEEP_W-1:0] keep_first;
  logic [KEEP_W-1:0] keep_all;
  logic [DATA_W-1:0] merged;

  assign part1 = DATA_W'(x_payload1 >> (32'(x_shift1) * 8)) << (32'(x_fill) * 8);
  assign part2 = DATA_W'(x_payload2 >> (32'(x_shift2) * 8)) << (32'(x_middle) * 8);
  assign keep_old = below(x_fill);
  assign keep_first = below(x_middle);
  assign keep_all = below(x_total);
  assign merged = accumulator & widen(
      keep_old
  ) | part1 & widen(
      keep_first & ~keep_old
  ) | part2 & widen(
      keep_all & ~keep_first
  );

  always_ff @(posedge clk) begin
    if (x_valid) begin
      accumulator <= x_flush ? '0 : merged;
    end
  end

  // Output
  logic          out_valid;
  bcf_beat_out_t out;
  logic          out_ready;

  assign out_valid = x_valid && x_flush;
  always_comb begin
    out      = '0;
    out.data = merged;
    out.keep = keep_all;
    out.last = x_last;
    out.dest = x_port;
    out.user = x_user;
  end

  bcf_fifo #(
      .data_t     (bcf_beat_out_t),
      .DEPTH      (OUT_DEPTH),
      .ALMOST_FULL(OUT_DEPTH - 1)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (out_valid),
      .in_ready   (out_ready),
      .in         (out),
      .out_valid  (beat_valid),
      .out_ready  (beat_ready),
      .out        (beat),
      .count      (),
      .almost_full(out_almost_full)
  );

  assign sent_valid = out_valid;
  assign sent_last  = x_last;
  assign sent_port  = x_port;
  assign sent_mcast = x_user.mcast;
  assign sent_bytes = x_total;

  // Assertions
`ifndef SYNTHESIS
  beats_always_fit :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_ready);
  beat_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> x_total != '0);
  piece_within_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_ready[0] && !first.drop |-> 32'(first.start) + 32'(size1) <= PAYLOAD_MAX);
  beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && !beat_ready |=> $stable(beat));
`endif

endmodule
