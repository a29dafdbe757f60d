// Multicast replication engine
//
// Each multicast packet leaves a descriptor (port, group, length) in the queue of its class here
// when bcf_ing_buf enqueues it. Every class reads up to four of its packets and their group masks
// ahead, and a round robin takes the next packet in hand from the classes whose token bucket
// covers the copies still owed to it. The packet in hand then takes one node of its mask per
// cycle in ascending order: a ready node gets a copy job, an unready one is dropped and counted.
// The last copy job frees the buffers, and when no copy is left to do that a release job does.
module bcf_ing_mcast
  import bcf_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter type enq_t = bcf_mcast_enq_t,
    parameter type group_req_t = bcf_group_req_t,
    parameter type group_rsp_t = bcf_group_rsp_t,
    parameter type job_t = bcf_mcast_job_t,
    parameter type copy_t = bcf_mcast_copy_t,
    parameter type flush_t = bcf_voq_flush_t,
    parameter int unsigned DESC_DEPTH = 512,
    parameter int unsigned ADMIT_SLACK = 16,
    parameter int unsigned AHEAD_DEPTH = 4,
    parameter int unsigned LOOKUP_DEPTH = 4,
    parameter int unsigned JOB_DEPTH = 2,
    parameter int unsigned COPY_DEPTH = 16
) (
    input logic     clk,
    input logic     rst_n,
    input bcf_csr_t csr,

    input  logic               enq_valid,
    input  enq_t               enq,
    output logic [CLASSES-1:0] mcast_full,

    input logic [NODES-1:0] ready_vec,

    output logic       group_req_valid,
    input  logic       group_req_ready,
    output group_req_t group_req,
    input  logic       group_rsp_valid,
    input  group_rsp_t group_rsp,

    output logic job_valid,
    input  logic job_ready,
    output job_t job,

    output logic  copy_valid,
    input  logic  copy_ready,
    output copy_t copy,

    input  logic   flush_valid,
    input  flush_t flush,
    output logic   flush_done,

    output logic [31:0] dropped_count,
    output logic [31:0] empty_count,
    output logic        irq_drop
);

  localparam int unsigned PTR_W = $clog2(DESC_DEPTH);
  localparam int unsigned COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam int unsigned AHEAD_COUNT_W = $clog2(AHEAD_DEPTH + 1);
  localparam int unsigned LOOKUP_COUNT_W = $clog2(LOOKUP_DEPTH + 1);
  localparam int unsigned CELL_COUNT_W = COPY_CELLS_W;
  localparam int unsigned COPY_COUNT_W = $clog2(COPY_DEPTH + 1);
  localparam int unsigned STREAM_BYTES_W = LEN_W + 1;
  localparam int unsigned DWORDS_W = LEN_W;
  localparam int unsigned CELL_DWORDS = PAYLOAD_MAX / 4;
  // 2,185 / 2^17 is just above 1/60, close enough that the product floors to the exact quotient
  // for every dword count a packet can take.
  localparam int unsigned SIXTIETH = 2185;
  localparam int unsigned SIXTIETH_SHIFT = 17;

  if ((DESC_DEPTH & (DESC_DEPTH - 1)) != 0) begin : g_bad_depth
    $error("bcf_ing_mcast: DESC_DEPTH %0d is not a power of two", DESC_DEPTH);
  end
  if (ADMIT_SLACK >= DESC_DEPTH) begin : g_bad_slack
    $error("bcf_ing_mcast: ADMIT_SLACK %0d leaves no descriptors", ADMIT_SLACK);
  end

  typedef struct packed {
    logic [PORT_W-1:0]  port;
    logic [GROUP_W-1:0] group;
    logic [LEN_W-1:0]   len;
  } desc_t;

  typedef struct packed {
    logic [CLASS_W-1:0]        tc;
    logic [PORT_W-1:0]         port;
    logic [STREAM_BYTES_W-1:0] bytes;
    logic [CELL_COUNT_W-1:0]   cells;
  } lookup_t;

  typedef struct packed {
    logic [PORT_W-1:0]         port;
    logic [STREAM_BYTES_W-1:0] bytes;
    logic [CELL_COUNT_W-1:0]   cells;
    logic [NODES-1:0]          mask;
  } packet_t;

  // Copy size: the segment header and the packet padded to a dword, in 240-byte cells
  function automatic logic [DWORDS_W-1:0] stream_dwords(logic [LEN_W-1:0] len);
    return DWORDS_W'(1) + DWORDS_W'(((LEN_W + 1)'(len) + (LEN_W + 1)'(3)) >> 2);
  endfunction

  function automatic logic [CELL_COUNT_W-1:0] stream_cells(logic [DWORDS_W-1:0] dwords);
    logic [DWORDS_W+SIXTIETH_SHIFT-1:0] product;
    product = (DWORDS_W + SIXTIETH_SHIFT)'(dwords + DWORDS_W'(CELL_DWORDS - 1))
            * (DWORDS_W + SIXTIETH_SHIFT)'(SIXTIETH);
    return CELL_COUNT_W'(product >> SIXTIETH_SHIFT);
  endfunction

  function automatic logic [CLASS_W-1:0] class_index(logic [CLASSES-1:0] one_hot);
    logic [CLASS_W-1:0] index = '0;
    for (int tc = 0; tc < CLASSES; tc++) begin
      index |= one_hot[tc] ? CLASS_W'(tc) : '0;
    end
    return index;
  endfunction

  function automatic logic [NODE_W-1:0] node_index(logic [NODES-1:0] one_hot);
    logic [NODE_W-1:0] index = '0;
    for (int node = 0; node < NODES; node++) begin
      index |= one_hot[node] ? NODE_W'(node) : '0;
    end
    return index;
  endfunction

  // Descriptor queues, one region of the RAM per class
  logic  [CLASSES-1:0][  PTR_W-1:0] desc_head;
  logic  [CLASSES-1:0][  PTR_W-1:0] desc_tail;
  logic  [CLASSES-1:0][COUNT_W-1:0] desc_count;
  logic                             fetch;
  logic  [CLASSES-1:0]              fetch_grant;
  logic  [CLASS_W-1:0]              fetch_tc;
  desc_t                            desc_in;
  desc_t                            desc_out;

  assign desc_in = '{port: enq.port, group: enq.group, len: enq.len};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_head  <= '0;
      desc_tail  <= '0;
      desc_count <= '0;
    end else begin
      for (int tc = 0; tc < CLASSES; tc++) begin
        logic pushed;
        logic popped;
        pushed = enq_valid && enq.tc == CLASS_W'(tc);
        popped = fetch && fetch_grant[tc];
        if (pushed) begin
          desc_tail[tc] <= desc_tail[tc] + 1'b1;
        end
        if (flush_valid && flush.classes[tc]) begin
          desc_head[tc]  <= desc_tail[tc];
          desc_count[tc] <= '0;
        end else begin
          if (popped) begin
            desc_head[tc] <= desc_head[tc] + 1'b1;
          end
          desc_count[tc] <= desc_count[tc] + COUNT_W'(pushed) - COUNT_W'(popped);
        end
      end
    end
  end

  always_comb begin
    for (int tc = 0; tc < CLASSES; tc++) begin
      mcast_full[tc] = 32'(desc_count[tc]) >= DESC_DEPTH - ADMIT_SLACK;
    end
  end

  bcf_ram_1r1w #(
      .WIDTH($bits(desc_t)),
      .DEPTH(CLASSES * DESC_DEPTH)
  ) u_desc (
      .clk  (clk),
      .we   (enq_valid),
      .waddr({enq.tc, desc_tail[enq.tc]}),
      .wdata(desc_in),
      .re   (fetch),
      .raddr({fetch_tc, desc_head[fetch_tc]}),
      .rdata(desc_out)
  );

  // Read ahead
  // Fetching ignores the buckets. A class whose bucket is short simply keeps its own read-ahead
  // places full, and the other classes go on fetching past it.
  logic [       CLASSES-1:0][AHEAD_COUNT_W-1:0] ahead;
  logic [       CLASSES-1:0]                    ahead_pop;
  logic [       CLASSES-1:0]                    fetch_req;
  logic [LOOKUP_COUNT_W-1:0]                    lookups_owed;
  logic                                         lookup_valid;
  logic [       CLASS_W-1:0]                    lookup_tc;
  logic                                         lookup_free;
  logic                                         flushing;

  assign lookup_free = !lookup_valid || group_req_ready;

  always_comb begin
    for (int tc = 0; tc < CLASSES; tc++) begin
      fetch_req[tc] = desc_count[tc] != '0 && 32'(ahead[tc]) < AHEAD_DEPTH;
    end
  end

  assign fetch = csr.enable && !flushing && !flush_valid && lookup_free
               && 32'(lookups_owed) < LOOKUP_DEPTH && |fetch_req;
  assign fetch_tc = class_index(fetch_grant);

  bcf_rr_arb #(
      .N(CLASSES)
  ) u_fetch_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (fetch_req),
      .advance(fetch),
      .grant  (fetch_grant)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead        <= '0;
      lookups_owed <= '0;
      lookup_valid <= 1'b0;
    end else begin
      for (int tc = 0; tc < CLASSES; tc++) begin
        ahead[tc] <= ahead[tc] + AHEAD_COUNT_W'(fetch && fetch_grant[tc])
                   - AHEAD_COUNT_W'(ahead_pop[tc]);
      end
      lookups_owed <= lookups_owed + LOOKUP_COUNT_W'(fetch) - LOOKUP_COUNT_W'(group_rsp_valid);
      if (fetch) begin
        lookup_valid <= 1'b1;
      end else if (group_req_ready) begin
        lookup_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch) begin
      lookup_tc <= fetch_tc;
    end
  end

  // Group mask lookup
  // The descriptor stays in the RAM's read register until the request is taken, because no other
  // read starts while the lookup waits. The copy size is worked out here, off the load path.
  lookup_t                lookup_in;
  logic                   lookup_room;
  logic                   lookup_head_valid;
  lookup_t                lookup_head;
  logic    [DWORDS_W-1:0] lookup_dwords;

  assign group_req_valid = lookup_valid;
  assign group_req.group = desc_out.group;
  assign lookup_dwords = stream_dwords(desc_out.len);
  assign lookup_in = '{
          tc: lookup_tc,
          port: desc_out.port,
          bytes: STREAM_BYTES_W'({lookup_dwords, 2'b00}),
          cells: stream_cells(lookup_dwords)
      };

  bcf_fifo #(
      .data_t(lookup_t),
      .DEPTH (LOOKUP_DEPTH)
  ) u_lookups (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (lookup_valid && group_req_ready),
      .in_ready   (lookup_room),
      .in         (lookup_in),
      .out_valid  (lookup_head_valid),
      .out_ready  (group_rsp_valid),
      .out        (lookup_head),
      .count      (),
      .almost_full()
  );

  // Packets read ahead, one queue per class
  packet_t               packet_in;
  logic    [CLASSES-1:0] packet_room;
  logic    [CLASSES-1:0] packet_valid;
  packet_t [CLASSES-1:0] packet_out;
  logic    [CLASSES-1:0] take;
  logic    [CLASSES-1:0] discard;
  logic    [CLASSES-1:0] flush_classes;

  assign packet_in = '{
          port: lookup_head.port,
          bytes: lookup_head.bytes,
          cells: lookup_head.cells,
          mask: group_rsp.mask
      };
  assign discard = {CLASSES{flushing}} & flush_classes;

  for (genvar tc = 0; tc < CLASSES; tc++) begin : g_ahead
    bcf_fifo #(
        .data_t(packet_t),
        .DEPTH (AHEAD_DEPTH)
    ) u_packets (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (group_rsp_valid && lookup_head.tc == CLASS_W'(tc)),
        .in_ready   (packet_room[tc]),
        .in         (packet_in),
        .out_valid  (packet_valid[tc]),
        .out_ready  (take[tc] || discard[tc]),
        .out        (packet_out[tc]),
        .count      (),
        .almost_full()
    );

    assign ahead_pop[tc] = packet_valid[tc] && (take[tc] || discard[tc]);
  end

  // Class choice
  // A class may take its next packet in hand only while its bucket covers the copies that are
  // issued and not yet charged (the copy in the stage and the last one of the packet in hand).
  // Every earlier copy is then in the bucket, so no class falls below zero by more than the
  // copies of one packet, and a class alone can still take a packet every cycle.
  logic    [       CLASSES-1:0]                   bucket_ok;
  logic    [       CLASSES-1:0][STREAM_BYTES_W:0] held_bytes;
  logic    [       CLASSES-1:0]                   class_req;
  logic    [       CLASSES-1:0]                   class_grant;
  logic                                           load;
  logic                                           finish;
  logic                                           current_valid;
  logic    [       CLASS_W-1:0]                   current_tc;
  logic    [STREAM_BYTES_W-1:0]                   current_bytes;
  logic                                           stage_valid;
  logic    [       CLASS_W-1:0]                   stage_tc;
  logic    [STREAM_BYTES_W-1:0]                   stage_bytes;
  packet_t                                        packet;

  always_comb begin
    for (int tc = 0; tc < CLASSES; tc++) begin
      logic [STREAM_BYTES_W-1:0] staged;
      logic [STREAM_BYTES_W-1:0] in_hand;
      staged = stage_valid && stage_tc == CLASS_W'(tc) ? stage_bytes : '0;
      in_hand = current_valid && current_tc == CLASS_W'(tc) ? current_bytes : '0;
      held_bytes[tc] = (STREAM_BYTES_W + 1)'(staged) + (STREAM_BYTES_W + 1)'(in_hand);
      class_req[tc] = packet_valid[tc] && bucket_ok[tc];
    end
  end

  assign load = !flushing && |class_req && (!current_valid || finish);
  assign take = {CLASSES{load}} & class_grant;

  bcf_rr_arb #(
      .N(CLASSES)
  ) u_class_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (class_req),
      .advance(load),
      .grant  (class_grant)
  );

  always_comb begin
    packet = '0;
    for (int tc = 0; tc < CLASSES; tc++) begin
      packet |= class_grant[tc] ? packet_out[tc] : '0;
    end
  end

  // Packet in hand
  logic [      PORT_W-1:0] current_port;
  logic [CELL_COUNT_W-1:0] current_cells;
  logic [       NODES-1:0] current_left;
  logic                    current_freed;
  logic                    current_started;

  // One node of the mask per cycle
  logic [       NODES-1:0] node_bit;
  logic [       NODES-1:0] rest;
  logic [      NODE_W-1:0] node;
  logic                    node_ready;
  logic                    others_ready;
  logic                    group_empty;
  logic                    want_send;
  logic                    want_release;
  logic                    job_room;
  logic                    copy_room;
  logic                    step;
  logic                    send;
  logic                    release_job;
  logic                    free_now;
  logic                    drop;

  // Lowest set bit by a prefix OR of log depth, because this is the loop that closes every cycle
  logic [       NODES-1:0] lower_any;

  always_comb begin
    logic [NODES-1:0] prefix;
    prefix = current_left;
    for (int shift = 1; shift < NODES; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
    lower_any = prefix << 1;
  end

  assign node_bit = current_left & ~lower_any;
  assign rest = current_left & lower_any;
  assign node = node_index(node_bit);
  assign node_ready = |(node_bit & ready_vec);
  assign others_ready = |(rest & ready_vec);
  assign group_empty = current_left == '0;

  // A copy frees the buffers when no later node is ready now. An unready node with no ready node
  // after it, or an empty mask, needs a release job instead, unless a copy has freed them already.
  assign want_send = current_valid && !current_freed && !group_empty && node_ready;
  assign want_release = current_valid && !current_freed
                      && (group_empty || !node_ready && !others_ready);
  assign step = current_valid
              && (!(want_send || want_release) || job_room && (!want_send || copy_room));
  assign send = step && want_send;
  assign release_job = step && want_release;
  assign free_now = release_job || send && !others_ready;
  assign drop = step && !group_empty && (current_freed || !node_ready);
  assign finish = step && (group_empty || rest == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid   <= 1'b0;
      current_left    <= '0;
      current_freed   <= 1'b0;
      current_started <= 1'b0;
    end else if (load) begin
      current_valid   <= 1'b1;
      current_left    <= packet.mask;
      current_freed   <= 1'b0;
      current_started <= 1'b0;
    end else if (step) begin
      current_valid   <= !finish;
      current_left    <= rest;
      current_freed   <= current_freed || free_now;
      current_started <= current_started || send || release_job;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      current_tc    <= class_index(class_grant);
      current_port  <= packet.port;
      current_bytes <= packet.bytes;
      current_cells <= packet.cells;
    end
  end

  // Copy stage
  // A copy is stamped and charged a cycle after its node is chosen, which keeps the stream count
  // read and the bucket update off the node search. Back-to-back copies of one stream still chain,
  // because the count is read and written back in the same stage.
  logic [      NODE_W-1:0] stage_node;
  logic [      PORT_W-1:0] stage_port;
  logic [CELL_COUNT_W-1:0] stage_cells;
  logic [COPY_COUNT_W-1:0] copies_queued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= send;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      stage_node  <= node;
      stage_port  <= current_port;
      stage_tc    <= current_tc;
      stage_cells <= current_cells;
      stage_bytes <= current_bytes;
    end
  end

  assign copy_room = 32'(copies_queued) + 32'(stage_valid) < COPY_DEPTH;

  // Multicast stream cell counts, one per destination and class
  logic [NODES-1:0][CLASSES-1:0][VCOUNT_W-1:0] stream_vcount;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_vcount <= '0;
    end else if (stage_valid) begin
      stream_vcount[stage_node][stage_tc] <= stream_vcount[stage_node][stage_tc]
                                           + VCOUNT_W'(stage_cells);
    end
  end

  // Class buckets, charged with the payload bytes of every copy
  for (genvar tc = 0; tc < CLASSES; tc++) begin : g_bucket
    bcf_ing_mcast_bucket #(
        .CHARGE_W(STREAM_BYTES_W)
    ) u_bucket (
        .clk         (clk),
        .rst_n       (rst_n),
        .rate        (csr.mcast_rate[tc]),
        .charge_valid(stage_valid && stage_tc == CLASS_W'(tc)),
        .charge_bytes(stage_bytes),
        .held_bytes  (held_bytes[tc]),
        .ok          (bucket_ok[tc])
    );
  end

  // Jobs for the dequeue engine and copies for the packer
  job_t  job_in;
  copy_t copy_in;
  logic  copy_in_ready;

  assign job_in = '{tc: current_tc, first: !current_started, send: send, free: free_now};
  assign copy_in = '{
          node: stage_node,
          port: stage_port,
          tc: stage_tc,
          vcount: stream_vcount[stage_node][stage_tc],
          cells: stage_cells
      };

  bcf_fifo #(
      .data_t(job_t),
      .DEPTH (JOB_DEPTH)
  ) u_jobs (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (send || release_job),
      .in_ready   (job_room),
      .in         (job_in),
      .out_valid  (job_valid),
      .out_ready  (job_ready),
      .out        (job),
      .count      (),
      .almost_full()
  );

  bcf_fifo #(
      .data_t(copy_t),
      .DEPTH (COPY_DEPTH)
  ) u_copies (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (stage_valid),
      .in_ready   (copy_in_ready),
      .in         (copy_in),
      .out_valid  (copy_valid),
      .out_ready  (copy_ready),
      .out        (copy),
      .count      (copies_queued),
      .almost_full()
  );

  // Flush by a mode change
  // The descriptors of the flushed classes go at once, and so do their packets read ahead, as
  // their masks come back. No packet is taken in hand meanwhile. Done is reported once the packet
  // in hand has left as jobs, so that bcf_ing_buf takes those jobs before it frees what is left
  // in the queues.
  logic flushed_ahead;

  always_comb begin
    flushed_ahead = 1'b0;
    for (int tc = 0; tc < CLASSES; tc++) begin
      flushed_ahead |= flush_classes[tc] && ahead[tc] != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushing      <= 1'b0;
      flush_classes <= '0;
      flush_done    <= 1'b0;
    end else begin
      flush_done <= 1'b0;
      if (flush_valid) begin
        flushing      <= 1'b1;
        flush_classes <= flush.classes | (flushing ? flush_classes : '0);
      end else if (flushing && !flushed_ahead && !current_valid && !job_valid) begin
        flushing   <= 1'b0;
        flush_done <= 1'b1;
      end
    end
  end

  // Counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_count <= '0;
      empty_count   <= '0;
      irq_drop      <= 1'b0;
    end else begin
      // The events select the incremented count, which keeps ready_vec off the carry chain
      if (drop) begin
        dropped_count <= dropped_count + 1'b1;
      end
      if (release_job && group_empty) begin
        empty_count <= empty_count + 1'b1;
      end
      irq_drop <= drop || release_job && group_empty;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  no_enqueue_into_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_valid && enq_valid |-> !flush.classes[enq.tc]);
  descriptor_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    enq_valid |-> 32'(desc_count[enq.tc]) < DESC_DEPTH);
  lookup_room_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_valid && group_req_ready |-> lookup_room);
  mask_was_asked :
  assert property (@(posedge clk) disable iff (!rst_n) group_rsp_valid |-> lookup_head_valid);
  packet_room_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_rsp_valid |-> packet_room[lookup_head.tc]);
  lookups_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(lookups_owed) <= LOOKUP_DEPTH);
  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    group_req_valid && !group_req_ready |=> group_req_valid && $stable(
      group_req
  ));
  freed_once :
  assert property (@(posedge clk) disable iff (!rst_n) free_now |-> !current_freed);
  freed_at_finish :
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> current_freed || free_now);
  copy_queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid |-> copy_in_ready);
  copy_to_ready_node :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> ready_vec[node]);
  one_job_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !(send && release_job));
  copy_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    current_valid |-> current_cells >= 1 && 32'(current_cells) <= PKT_FULL_CELLS);
  load_in_bucket :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> $onehot(
      class_grant
  ) && (class_grant & packet_valid & bucket_ok) != '0);
  flush_leaves_nothing_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_done |-> (packet_valid & flush_classes) == '0);

  for (genvar tc = 0; tc < CLASSES; tc++) begin : g_ahead_checks
    ahead_within_depth :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(ahead[tc]) <= AHEAD_DEPTH);
    ahead_counts_packets :
    assert property (@(posedge clk) disable iff (!rst_n) packet_valid[tc] |-> ahead[tc] != '0);
  end
`endif

endmodule
