// Release side of bcf_egr_reord: one window entry per cycle to bcf_egr_reasm
//
// Runs from the window engine wait in a short FIFO. We hand on their entries one per cycle, lowest
// position first, and look up the segment map of every stored cell on the way. Skipped entries carry
// only the source, empty entries the flow they stood for, and restart drops the cell to be freed.
module bcf_egr_release
  import bcf_pkg::*;
  import bcf_egr_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter type release_t = bcf_release_t
) (
    input logic clk,
    input logic rst_n,

    input  logic     run_valid,
    output logic     run_room,
    input  bcf_run_t run,

    input logic                        map_write,
    input logic          [STORE_W-1:0] map_slot,
    input bcf_cell_map_t               map_data,

    output logic     released_valid,
    input  logic     released_ready,
    output release_t released,

    output logic skip_timeout,
    output logic skip_beyond,
    output logic restart_free
);

  localparam int unsigned RUN_DEPTH = 6;
  localparam int unsigned OUT_DEPTH = 4;

  // Runs in flight in the engine when it checks for room
  localparam int unsigned RUNS_IN_FLIGHT = 2;

  // The engine also stops while this many entries wait here or may still come from the two rows in
  // flight. Each cycle with room counts as a full row for the next two cycles, because the engine
  // tells us the size of a run only when it arrives. This keeps at most 19 entries ahead of a skip at
  // a busy release, well inside the timeout plus 64 cycles.
  localparam int unsigned ENTRY_LIMIT = 20;
  localparam int unsigned ENTRY_W = $clog2(RUN_DEPTH * ROW_ENTRIES + 1);

  logic     run_in_ready;
  logic     run_almost_full;
  logic     emit;
  logic     head_valid;
  logic     head_ready;
  bcf_run_t head;

  bcf_fifo #(
      .data_t     (bcf_run_t),
      .DEPTH      (RUN_DEPTH),
      .ALMOST_FULL(RUN_DEPTH - RUNS_IN_FLIGHT)
  ) u_runs (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (run_valid),
      .in_ready   (run_in_ready),
      .in         (run),
      .out_valid  (head_valid),
      .out_ready  (head_ready),
      .out        (head),
      .count      (),
      .almost_full(run_almost_full)
  );

  // Entries waiting in the runs
  logic [ENTRY_W-1:0] queued;
  logic [ENTRY_W-1:0] pushed;

  always_comb begin
    pushed = '0;
    for (int pos = 0; pos < ROW_ENTRIES; pos++) begin
      pushed = pushed + ENTRY_W'(run_valid && run.emit[pos]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      queued <= queued + pushed - ENTRY_W'(emit);
    end
  end

  logic room_last;
  logic room_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_last   <= 1'b0;
      room_before <= 1'b0;
    end else begin
      room_last   <= run_room;
      room_before <= room_last;
    end
  end

  assign run_room = !run_almost_full &&
      32'(queued) + ROW_ENTRIES * (32'(room_last) + 32'(room_before)) < ENTRY_LIMIT;

  // Unroll the head run
  logic [ROW_ENTRIES-1:0] taken;
  logic [ROW_ENTRIES-1:0] remaining;
  logic [ROW_ENTRIES-1:0] next;
  logic [      POS_W-1:0] next_pos;
  logic                   out_room;
  logic                   entry_empty;
  logic [     INFO_W-1:0] entry_info;

  assign remaining = head.emit & ~taken;
  assign next = remaining & (~remaining + 1'b1);

  always_comb begin
    next_pos = '0;
    for (int pos = 0; pos < ROW_ENTRIES; pos++) begin
      if (next[pos]) begin
        next_pos = POS_W'(pos);
      end
    end
  end

  assign emit = head_valid && out_room;
  assign head_ready = emit && remaining == next;
  assign entry_empty = head.entry[next_pos].empty;
  assign entry_info = head.entry[next_pos].info;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken <= '0;
    end else if (head_ready) begin
      taken <= '0;
    end else if (emit) begin
      taken <= taken | next;
    end
  end

  // Segment map of the cell
  logic          map_read;
  bcf_cell_map_t map_rdata;

  assign map_read = emit && !head.skip[next_pos] && !entry_empty;

  bcf_ram_1r1w #(
      .WIDTH($bits(bcf_cell_map_t)),
      .DEPTH(CFG.store_cells)
  ) u_map (
      .clk  (clk),
      .we   (map_write),
      .waddr(map_slot),
      .wdata(map_data),
      .re   (map_read),
      .raddr(STORE_W'(entry_info)),
      .rdata(map_rdata)
  );

  // Build the release
  typedef enum logic [1:0] {
    OUT_CELL,
    OUT_SKIP,
    OUT_EMPTY,
    OUT_DROP
  } out_kind_e;

  logic                   out_valid;
  out_kind_e              out_kind;
  logic                   out_beyond;
  logic      [NODE_W-1:0] out_src;
  logic      [INFO_W-1:0] out_info;
  release_t               out;
  logic                   fifo_in_ready;
  logic                   fifo_almost_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      out_src    <= head.src;
      out_info   <= entry_info;
      out_beyond <= head.beyond[next_pos];
      if (head.kind == RUN_DROP) begin
        out_kind <= OUT_DROP;
      end else if (head.skip[next_pos]) begin
        out_kind <= OUT_SKIP;
      end else if (entry_empty) begin
        out_kind <= OUT_EMPTY;
      end else begin
        out_kind <= OUT_CELL;
      end
    end
  end

  bcf_empty_info_t empty_info;

  assign empty_info = bcf_empty_info_t'(out_info);

  always_comb begin
    out          = '0;
    out.flow.src = out_src;
    case (out_kind)
      OUT_SKIP: begin
        out.skipped = 1'b1;
      end
      OUT_EMPTY: begin
        out.empty     = 1'b1;
        out.flow.port = empty_info.port;
        out.flow.tc   = empty_info.tc;
        out.mcast     = empty_info.mcast;
        out.vcount    = empty_info.vcount;
      end
      default: begin
        out.slot      = STORE_W'(out_info);
        out.flow.port = map_rdata.port;
        out.flow.tc   = map_rdata.tc;
        out.mcast     = map_rdata.mcast;
        out.vcount    = map_rdata.vcount;
        out.segmap    = map_rdata.segmap;
        out.drop      = out_kind == OUT_DROP;
      end
    endcase
  end

  // The FIFO keeps room for the entry in the build stage
  bcf_fifo #(
      .data_t     (release_t),
      .DEPTH      (OUT_DEPTH),
      .ALMOST_FULL(OUT_DEPTH - 1)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (out_valid),
      .in_ready   (fifo_in_ready),
      .in         (out),
      .out_valid  (released_valid),
      .out_ready  (released_ready),
      .out        (released),
      .count      (),
      .almost_full(fifo_almost_full)
  );

  assign out_room = !fifo_almost_full;

  assign skip_timeout = out_valid && out_kind == OUT_SKIP && !out_beyond;
  assign skip_beyond = out_valid && out_kind == OUT_SKIP && out_beyond;
  assign restart_free = out_valid && out_kind == OUT_DROP;

  // Assertions
`ifndef SYNTHESIS
  runs_never_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) run_valid |-> run_in_ready);
  releases_never_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> fifo_in_ready);
  runs_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> head.emit != '0);
  entries_counted :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid || queued == '0);
  released_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    released_valid && !released_ready |=> released_valid && $stable(
      released
  ));
`endif

endmodule
