// One bank of the per-queue pointer pipeline of bcf_ing_buf
//
// A row holds a queue's head, tail and buffer count. Enqueues have priority and a fixed latency, so
// their link writes land in the cycle the writer leaves the link RAM free. Closes and opens from
// the dequeue engine wait in two small queues, closes first, so a close always reaches its row
// before a later open of the same queue. Every op reads its row and writes it back one cycle later.
// A flush op of a mode change takes a row only in a cycle that no other op wants. A marking flush
// empties the queue and parks its chain in the row, and a later taking flush hands the chain out.
// A row that a pick holds open is marked as owed instead. It refuses new packets, and its close
// hands what the pick left straight out as a late chain. A reopening close moves a multicast row on
// to its next packet and keeps it open for the chained job of that packet. At the tail it also
// restarts succ and answers with the new head and tail. A copy of each row's buffer count in a RAM
// of its own answers table reads without taking a cycle from the ops.
module bcf_ing_ptr
  import bcf_pkg::*;
  import bcf_ing_pkg::*;
#(
    parameter int unsigned ROWS = 1026,
    parameter int unsigned OPEN_DEPTH = 4,
    parameter int unsigned CLOSE_DEPTH = 4,
    localparam int unsigned OPEN_COUNT_W = $clog2(OPEN_DEPTH + 1),
    localparam int unsigned CLOSE_COUNT_W = $clog2(CLOSE_DEPTH + 1),
    localparam int unsigned ADDR_W = $clog2(ROWS)
) (
    input logic             clk,
    input logic             rst_n,
    input logic [BUF_W-1:0] voq_cap,

    input logic                         enq_valid,
    input logic         [PTR_ROW_W-1:0] enq_row,
    input bcf_ing_enq_t                 enq,

    input  logic                                  open_valid,
    input  bcf_ing_open_op_t                      open_op,
    output logic              [ OPEN_COUNT_W-1:0] open_count,
    input  logic                                  close_valid,
    input  bcf_ing_close_op_t                     close_op,
    output logic              [CLOSE_COUNT_W-1:0] close_count,

    output logic                      link_we,
    output logic          [BUF_W-1:0] link_waddr,
    output bcf_ing_link_t             link_wdata,

    output logic                        opened_valid,
    output bcf_ing_opened_t             opened,
    output logic                        reopened_valid,
    output logic                        closed_valid,
    output logic            [TAG_W-1:0] closed_tag,

    input  logic                             flush_valid,
    output logic                             flush_ready,
    input  logic             [PTR_ROW_W-1:0] flush_row,
    input  logic                             flush_take,
    output logic                             flushed_valid,
    output bcf_ing_flushed_t                 flushed,

    output logic          late_valid,
    input  logic          late_ready,
    output bcf_ing_late_t late,

    input  logic [ADDR_W-1:0] cap_row,
    output logic              cap_flag,

    input  logic               held_valid,
    input  logic [ ADDR_W-1:0] held_row,
    output logic [COUNT_W-1:0] held_count
);

  typedef enum logic [1:0] {
    OP_ENQ   = 2'd0,
    OP_OPEN  = 2'd1,
    OP_CLOSE = 2'd2,
    OP_FLUSH = 2'd3
  } op_e;

  // Waiting opens and closes
  logic              open_ready;
  logic              open_head_valid;
  bcf_ing_open_op_t  open_head;
  logic              close_ready;
  logic              close_head_valid;
  bcf_ing_close_op_t close_head;
  logic              take_close;
  logic              take_open;

  // A close waits while a late chain is held, since it may be the close of an owed row
  logic              late_block;

  assign take_close  = !enq_valid && close_head_valid && !late_block;
  assign take_open   = !enq_valid && !close_head_valid && open_head_valid;
  assign flush_ready = !enq_valid && !close_head_valid && !open_head_valid;

  bcf_fifo #(
      .data_t(bcf_ing_open_op_t),
      .DEPTH (OPEN_DEPTH)
  ) u_open_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (open_valid),
      .in_ready   (open_ready),
      .in         (open_op),
      .out_valid  (open_head_valid),
      .out_ready  (take_open),
      .out        (open_head),
      .count      (open_count),
      .almost_full()
  );

  bcf_fifo #(
      .data_t(bcf_ing_close_op_t),
      .DEPTH (CLOSE_DEPTH)
  ) u_close_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (close_valid),
      .in_ready   (close_ready),
      .in         (close_op),
      .out_valid  (close_head_valid),
      .out_ready  (take_close),
      .out        (close_head),
      .count      (close_count),
      .almost_full()
  );

  // Read stage
  logic                 read_valid;
  logic [PTR_ROW_W-1:0] read_row;

  assign read_valid = enq_valid || take_close || take_open || flush_valid;

  always_comb begin
    read_row = open_head.row;
    if (enq_valid) begin
      read_row = enq_row;
    end else if (take_close) begin
      read_row = close_head.row;
    end else if (!take_open) begin
      read_row = flush_row;
    end
  end

  // Write-back stage
  logic                             write_valid;
  op_e                              write_kind;
  logic             [PTR_ROW_W-1:0] write_row;
  bcf_ing_enq_t                     write_enq;
  logic             [    TAG_W-1:0] write_tag;
  logic             [  COUNT_W-1:0] write_reads;
  logic             [  COUNT_W-1:0] write_packets;
  logic                             write_take;
  logic                             park;
  logic                             unpark;
  logic             [     ROWS-1:0] parked;
  logic                             write_at_tail;
  logic                             write_reopen;
  bcf_ing_head_t                    write_head;
  logic                             forward_hit;
  bcf_ing_ptr_row_t                 forward_row;
  bcf_ing_ptr_row_t                 ram_row;
  bcf_ing_ptr_row_t                 current;
  bcf_ing_ptr_row_t                 updated;
  bcf_ing_head_t                    succ_head;
  logic                             filled;
  logic                             filled_next;
  logic             [     ROWS-1:0] nonempty;
  logic             [     ROWS-1:0] over_cap;
  logic             [     ROWS-1:0] owed;
  logic                             owed_row;
  logic                             mark_open;
  logic                             late_load;
  bcf_ing_late_t                    late_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      write_kind  <= OP_ENQ;
      forward_hit <= 1'b0;
    end else begin
      write_valid <= read_valid;
      if (enq_valid) begin
        write_kind <= OP_ENQ;
      end else if (take_close) begin
        write_kind <= OP_CLOSE;
      end else if (take_open) begin
        write_kind <= OP_OPEN;
      end else begin
        write_kind <= OP_FLUSH;
      end
      forward_hit <= read_valid && write_valid && read_row == write_row;
    end
  end

  always_ff @(posedge clk) begin
    write_row     <= read_row;
    write_enq     <= enq;
    write_tag     <= take_close ? close_head.tag : open_head.tag;
    write_reads   <= close_head.reads;
    write_packets <= close_head.packets;
    write_take    <= flush_take;
    write_at_tail <= close_head.at_tail;
    write_reopen  <= close_head.reopen;
    write_head    <= close_head.head;
    forward_row   <= updated;
  end

  bcf_ram_1r1w #(
      .WIDTH($bits(bcf_ing_ptr_row_t)),
      .DEPTH(ROWS)
  ) u_rows (
      .clk  (clk),
      .we   (write_valid),
      .waddr(ADDR_W'(write_row)),
      .wdata(updated),
      .re   (read_valid),
      .raddr(ADDR_W'(read_row)),
      .rdata(ram_row)
  );

  // The RAM returns the old row when the op ahead wrote it in the read cycle
  assign current  = forward_hit ? forward_row : ram_row;
  assign filled   = nonempty[ADDR_W'(write_row)];
  assign owed_row = owed[ADDR_W'(write_row)];
  assign succ_head = '{
          buffer: current.succ.next,
          len: current.succ.len,
          dp: current.succ.dp,
          cont: 1'b0
      };

  always_comb begin
    updated     = current;
    filled_next = filled;
    link_we     = 1'b0;
    link_waddr  = current.tail;
    link_wdata  = '{next: write_enq.first, len: write_enq.len, dp: write_enq.dp};
    case (write_kind)
      OP_ENQ: begin
        filled_next = 1'b1;
        if (!filled) begin
          updated.head = '{
              buffer: write_enq.first,
              len: write_enq.len,
              dp: write_enq.dp,
              cont: 1'b0
          };
          updated.tail = write_enq.last;
          updated.count = COUNT_W'(write_enq.count);
          updated.packets = COUNT_W'(1);
          updated.open = 1'b0;
          updated.moved = 1'b0;
        end else begin
          link_we         = write_valid;
          updated.tail    = write_enq.last;
          updated.count   = current.count + COUNT_W'(write_enq.count);
          updated.packets = current.packets + 1'b1;
          if (!current.moved) begin
            updated.moved = 1'b1;
            updated.succ  = link_wdata;
          end
        end
      end
      OP_OPEN: begin
        updated.moved = 1'b0;
        updated.open  = filled;
      end
      OP_FLUSH: begin
        if (park) begin
          filled_next       = 1'b0;
          updated.count     = '0;
          updated.packets   = '0;
          updated.park_head = current.head.buffer;
          updated.park_tail = current.tail;
        end
      end
      default: begin
        updated.count   = current.count - write_reads;
        updated.packets = current.packets - write_packets;
        updated.open    = write_reopen;
        if (!write_at_tail) begin
          updated.head = write_head;
        end else if (current.moved) begin
          updated.head  = succ_head;
          updated.moved = !write_reopen;
        end else begin
          filled_next = 1'b0;
        end
        if (owed_row && !write_reopen) begin
          filled_next     = 1'b0;
          updated.count   = '0;
          updated.packets = '0;
        end
      end
    endcase
  end

  // Owed rows
  assign mark_open = write_valid && write_kind == OP_FLUSH && !write_take && filled && current.open;
  assign late_load = write_valid && write_kind == OP_CLOSE && owed_row && !write_reopen
      && !(write_at_tail && !current.moved);
  assign late_block = late_load || late_valid && !late_ready;

  always_comb begin
    late_next.row     = write_row;
    late_next.packets = current.packets - write_packets;
    late_next.head    = write_at_tail ? current.succ.next : write_head.buffer;
    late_next.tail    = current.tail;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed       <= '0;
      late_valid <= 1'b0;
    end else begin
      if (mark_open) begin
        owed[ADDR_W'(write_row)] <= 1'b1;
      end else if (write_valid && write_kind == OP_CLOSE && !write_reopen) begin
        owed[ADDR_W'(write_row)] <= 1'b0;
      end
      if (late_load) begin
        late_valid <= 1'b1;
      end else if (late_ready) begin
        late_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (late_load) begin
      late <= late_next;
    end
  end

  assign park = write_valid && write_kind == OP_FLUSH && !write_take && filled && !current.open;
  assign unpark = write_valid && write_kind == OP_FLUSH && write_take && parked[ADDR_W'(write_row)];

  // Occupancy flags. The cap flag follows a cycle later to keep its compare off the RAM path.
  logic               cap_valid;
  logic [ ADDR_W-1:0] cap_write_row;
  logic [COUNT_W-1:0] cap_count;
  logic               cap_filled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty  <= '0;
      parked    <= '0;
      over_cap  <= '0;
      cap_valid <= 1'b0;
    end else begin
      if (write_valid) begin
        nonempty[ADDR_W'(write_row)] <= filled_next;
      end
      if (park || unpark) begin
        parked[ADDR_W'(write_row)] <= park;
      end
      cap_valid <= write_valid;
      if (cap_valid) begin
        over_cap[cap_write_row] <= cap_filled && cap_count > COUNT_W'(voq_cap);
      end
    end
  end

  always_ff @(posedge clk) begin
    cap_write_row <= ADDR_W'(write_row);
    cap_count     <= updated.count;
    cap_filled    <= filled_next;
  end

  assign cap_flag = over_cap[cap_row] || owed[cap_row];

  // Buffer counts for table reads, one cycle after the query
  logic               held_filled;
  logic [COUNT_W-1:0] held_rdata;

  bcf_ram_1r1w #(
      .WIDTH(COUNT_W),
      .DEPTH(ROWS)
  ) u_counts (
      .clk  (clk),
      .we   (write_valid),
      .waddr(ADDR_W'(write_row)),
      .wdata(filled_next ? updated.count : '0),
      .re   (held_valid),
      .raddr(held_row),
      .rdata(held_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_filled <= 1'b0;
    end else if (held_valid) begin
      held_filled <= nonempty[held_row];
    end
  end

  assign held_count = held_filled ? held_rdata : '0;

  // Answers to the dequeue engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened_valid   <= 1'b0;
      reopened_valid <= 1'b0;
      closed_valid   <= 1'b0;
      flushed_valid  <= 1'b0;
    end else begin
      opened_valid   <= write_valid && write_kind == OP_OPEN;
      reopened_valid <= write_valid && write_kind == OP_CLOSE && write_reopen && write_at_tail;
      closed_valid   <= write_valid && write_kind == OP_CLOSE;
      flushed_valid  <= write_valid && write_kind == OP_FLUSH;
    end
  end

  always_ff @(posedge clk) begin
    opened.tag   <= write_tag;
    opened.empty <= !filled;
    opened.head <= write_kind == OP_OPEN ? current.head : succ_head;
    opened.tail <= current.tail;
    closed_tag <= write_tag;
    flushed <= '{
        taken: park,
        busy: !write_take && filled && current.open,
        listed: unpark,
        packets: current.packets,
        head: current.park_head,
        tail: current.park_tail
    };
  end

  // Assertions
`ifndef SYNTHESIS
  open_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) open_valid |-> open_ready);
  close_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> close_ready);
  row_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> 32'(read_row) < ROWS);
  close_needs_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && write_kind == OP_CLOSE |-> filled && write_reads != '0);
  close_takes_what_is_there :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && write_kind == OP_CLOSE |-> write_reads <= current.count);
  emptied_queue_has_no_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && write_kind == OP_CLOSE && write_at_tail && !current.moved
    |-> current.count == write_reads);
  resumed_queue_keeps_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && write_kind == OP_CLOSE && !(write_at_tail && !current.moved)
    |-> current.count > write_reads);
  close_takes_finished_packets :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && write_kind == OP_CLOSE |-> write_packets <= current.packets);
  emptied_queue_has_no_packets :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && write_kind == OP_CLOSE && write_at_tail && !current.moved
    |-> current.packets == write_packets);
  reopen_leaves_a_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && write_kind == OP_CLOSE && write_reopen |-> !(write_at_tail && !current.moved));
  close_of_an_open_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && write_kind == OP_CLOSE |-> current.open);
  flushed_queue_holds_a_packet :
  assert property (@(posedge clk) disable iff (!rst_n) park |-> current.packets != '0);
  one_parked_chain_per_row :
  assert property (@(posedge clk) disable iff (!rst_n) park |-> !parked[ADDR_W'(write_row)]);
  flush_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush_valid |-> flush_ready);
  enq_brings_buffers :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid |-> enq.count != '0);
  late_chain_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) late_load |-> !late_valid || late_ready);
  late_chain_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    late_valid && !late_ready |=> late_valid && $stable(
      late
  ));
  owed_row_takes_no_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_valid && write_kind == OP_ENQ |-> !owed_row);
  late_chain_holds_a_packet :
  assert property (@(posedge clk) disable iff (!rst_n) late_load |-> late_next.packets != '0);
`endif

endmodule
