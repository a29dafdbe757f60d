// Descriptor queues per port and class, and the choice of the next packet to send
//
// Descriptors live in one RAM and each of the 128 queues is a pair of linked lists through a link RAM,
// which take the queue's descriptors in turn. A link entry also carries the beat count of the
// descriptor it points to, so the scheduler knows the charge of every list head without reading the
// descriptor. Each cycle we pick a port in turn among those with a queued descriptor and a bucket that
// is not negative, take its highest class, and charge the port bucket with the packet's beats.
// Back-to-back picks of one queue come from its two lists, so a list head read from the link RAM has a
// cycle to land in its flops.
module bcf_egr_queues
  import bcf_pkg::*;
  import bcf_egr_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL
) (
    input logic     clk,
    input logic     rst_n,
    input bcf_csr_t csr,

    input  logic      desc_valid,
    output logic      desc_ready,
    input  bcf_desc_t desc,

    output logic      out_valid,
    input  logic      out_room,
    output bcf_desc_t out
);

  // At most four descriptors end in one store cell (a lead and three short packets), and a cell stays
  // in the store until they have all gone
  localparam int unsigned DESCS = 4 * CFG.store_cells;
  localparam int unsigned INDEX_W = $clog2(DESCS);
  localparam int unsigned BUCKET_W = 25;
  localparam int unsigned RATE_SHIFT = 16;

  // Buckets hold at most 16 beats, in units of 1/65,536 beat
  localparam logic signed [BUCKET_W-1:0] BUCKET_CAP = BUCKET_W'(16 << RATE_SHIFT);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [OUT_QUEUE_W-1:0] queue_t;

  typedef struct packed {
    index_t             next;
    logic [BEATS_W-1:0] beats;
  } link_t;

  // Descriptor and link RAMs
  logic   desc_we;
  index_t desc_waddr;
  logic   desc_re;
  index_t desc_raddr;
  logic   link_we;
  index_t link_waddr;
  link_t  link_wdata;
  link_t  link_rdata;

  bcf_ram_1r1w #(
      .WIDTH($bits(bcf_desc_t)),
      .DEPTH(DESCS)
  ) u_descs (
      .clk  (clk),
      .we   (desc_we),
      .waddr(desc_waddr),
      .wdata(desc),
      .re   (desc_re),
      .raddr(desc_raddr),
      .rdata(out)
  );

  bcf_ram_1r1w #(
      .WIDTH($bits(link_t)),
      .DEPTH(DESCS)
  ) u_links (
      .clk  (clk),
      .we   (link_we),
      .waddr(link_waddr),
      .wdata(link_wdata),
      .re   (desc_re),
      .raddr(desc_raddr),
      .rdata(link_rdata)
  );

  // Free descriptors: never-used ones from a counter, then returned ones
  logic   [INDEX_W:0] fresh;
  logic               fresh_left;
  logic               spare_valid;
  logic               spare_ready;
  index_t             spare;
  logic               return_valid;
  index_t             return_index;
  logic               return_ready;
  index_t             alloc;
  logic               enqueue;

  assign fresh_left = fresh != (INDEX_W + 1)'(DESCS);
  assign desc_ready = fresh_left || spare_valid;
  assign enqueue = desc_valid && desc_ready;
  assign alloc = fresh_left ? index_t'(fresh) : spare;
  assign spare_ready = enqueue && !fresh_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh <= '0;
    end else if (enqueue && fresh_left) begin
      fresh <= fresh + 1'b1;
    end
  end

  bcf_fifo #(
      .data_t (index_t),
      .DEPTH  (DESCS),
      .USE_RAM(1'b1)
  ) u_spares (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (return_valid),
      .in_ready   (return_ready),
      .in         (return_index),
      .out_valid  (spare_valid),
      .out_ready  (spare_ready),
      .out        (spare),
      .count      (),
      .almost_full()
  );

  // List heads, tails and the head's beat count. Descriptors of a queue go to its lists in turn, and
  // leave from them in the same turn, so the queue stays in order.
  typedef logic [1:0] pair_t;

  index_t      [           1:0]              head          [OUT_QUEUES];
  index_t      [           1:0]              tail          [OUT_QUEUES];
  logic        [           1:0][BEATS_W-1:0] head_beats    [OUT_QUEUES];
  pair_t                                     listed        [OUT_QUEUES];
  logic        [OUT_QUEUES-1:0]              push_side;
  logic        [OUT_QUEUES-1:0]              pop_side;
  logic        [OUT_QUEUES-1:0]              filled;

  // A pick whose list keeps entries leaves the list's new head in the link RAM output for a cycle
  logic                                      pend_valid;
  queue_t                                    pend_queue;
  logic                                      pend_side;

  // Buckets
  logic signed [  BUCKET_W-1:0]              bucket        [     PORTS];

  // Pick: a port in turn, then its highest class
  logic        [     PORTS-1:0]              port_ready;
  logic        [     PORTS-1:0]              port_pick;
  logic                                      pick;
  logic        [    PORT_W-1:0]              pick_port;
  logic        [   CLASS_W-1:0]              pick_class;
  queue_t                                    pick_queue;
  logic                                      pick_side;
  index_t                                    pick_head;
  logic        [   BEATS_W-1:0]              pick_beats;
  logic                                      pick_empties;
  queue_t                                    enqueue_queue;
  logic                                      enqueue_side;

  always_comb begin
    for (int queue = 0; queue < OUT_QUEUES; queue++) begin
      filled[queue] = listed[queue][pop_side[queue]];
    end
    for (int port = 0; port < PORTS; port++) begin
      port_ready[port] = out_room && |filled[port*CLASSES+:CLASSES] && !bucket[port][BUCKET_W-1];
    end
  end

  bcf_rr_arb #(
      .N(PORTS)
  ) u_ports (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (port_ready),
      .advance(1'b1),
      .grant  (port_pick)
  );

  always_comb begin
    logic [CLASSES-1:0] classes;
    pick      = |port_pick;
    pick_port = '0;
    for (int port = 0; port < PORTS; port++) begin
      if (port_pick[port]) begin
        pick_port = PORT_W'(port);
      end
    end
    classes    = filled[pick_port*CLASSES+:CLASSES];
    pick_class = '0;
    for (int class_index = 0; class_index < CLASSES; class_index++) begin
      if (classes[class_index]) begin
        pick_class = CLASS_W'(class_index);
      end
    end
    pick_queue   = {pick_port, pick_class};
    pick_side    = pop_side[pick_queue];
    pick_head    = head[pick_queue][pick_side];
    pick_beats   = head_beats[pick_queue][pick_side];
    pick_empties = pick_head == tail[pick_queue][pick_side];
  end

  assign desc_re = pick;
  assign desc_raddr = pick_head;
  assign enqueue_queue = {desc.port, desc.tc};
  assign enqueue_side = push_side[enqueue_queue];

  // Enqueue: a new head for an empty list, else a link behind its tail
  logic enqueue_as_head;

  assign enqueue_as_head = !listed[enqueue_queue][enqueue_side] ||
      pick && pick_queue == enqueue_queue && pick_side == enqueue_side && pick_empties;
  assign desc_we = enqueue;
  assign desc_waddr = alloc;
  assign link_we = enqueue && !enqueue_as_head;
  assign link_waddr = tail[enqueue_queue][enqueue_side];
  assign link_wdata = '{next: alloc, beats: desc.beats};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int queue = 0; queue < OUT_QUEUES; queue++) begin
        listed[queue] <= '0;
      end
      push_side  <= '0;
      pop_side   <= '0;
      pend_valid <= 1'b0;
      pend_queue <= '0;
      pend_side  <= 1'b0;
    end else begin
      pend_valid <= pick && !pick_empties;
      pend_queue <= pick_queue;
      pend_side  <= pick_side;
      if (pick) begin
        pop_side[pick_queue] <= !pick_side;
        if (pick_empties) begin
          listed[pick_queue][pick_side] <= 1'b0;
        end
      end
      if (enqueue) begin
        push_side[enqueue_queue] <= !enqueue_side;
        listed[enqueue_queue][enqueue_side] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    // The link RAM output is the new head of the list picked last cycle
    if (pend_valid) begin
      head[pend_queue][pend_side]       <= link_rdata.next;
      head_beats[pend_queue][pend_side] <= link_rdata.beats;
    end
    if (enqueue && enqueue_as_head) begin
      head[enqueue_queue][enqueue_side]       <= alloc;
      head_beats[enqueue_queue][enqueue_side] <= desc.beats;
    end
    if (enqueue) begin
      tail[enqueue_queue][enqueue_side] <= alloc;
    end
  end

  // The picked descriptor leaves next cycle and its index goes back to the free list
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid    <= 1'b0;
      return_valid <= 1'b0;
    end else begin
      out_valid    <= pick;
      return_valid <= pick;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      return_index <= pick_head;
    end
  end

  // Buckets gain the port rate every cycle and pay whole beats when a packet is picked
  logic signed [BUCKET_W-1:0] bucket_next[PORTS];

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      bucket_next[port] = bucket[port] + BUCKET_W'(csr.port_rate[port]);
      if (bucket_next[port] > BUCKET_CAP) begin
        bucket_next[port] = BUCKET_CAP;
      end
      if (pick && pick_port == PORT_W'(port)) begin
        bucket_next[port] = bucket_next[port] - BUCKET_W'({pick_beats, RATE_SHIFT'(0)});
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        bucket[port] <= '0;
      end
    end else begin
      for (int port = 0; port < PORTS; port++) begin
        bucket[port] <= bucket_next[port];
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  returns_always_fit :
  assert property (@(posedge clk) disable iff (!rst_n) return_valid |-> return_ready);
  pick_from_filled_queue :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> filled[pick_queue]);
  pending_head_in_a_listed_side :
  assert property (@(posedge clk) disable iff (!rst_n) pend_valid |-> listed[pend_queue][pend_side]);
  pending_list_not_picked :
  assert property (@(posedge clk) disable iff (!rst_n)
    pend_valid && pick && pick_queue == pend_queue |-> pick_side != pend_side);
  for (genvar queue = 0; queue < OUT_QUEUES; queue++) begin : g_queue_checks
    lists_in_turn :
    assert property (@(posedge clk) disable iff (!rst_n) !filled[queue] |-> listed[queue] == '0);
  end
`endif

endmodule
