// Proof wrapper for in-order release in bcf_egr_window
module bcf_egr_window_proof
  import bcf_pkg::*;
  import bcf_egr_pkg::*;
#(
    // Cells one window ahead of the head, which force skips
    parameter bit BEYOND = 1'b1,
    // Cycles after reset in which cells arrive, 0 for no limit
    parameter int unsigned ARRIVAL_CYCLES = 0
) (
    input logic         clk,
    input logic         arrival_valid,
    input bcf_arrival_t arrival,
    input logic         local_free_ready,
    input logic         run_room
);

  // Two sources, the smallest the window supports
  localparam bcf_cfg_t CFG = '{
      nodes: 64,
      ports: 16,
      classes: 8,
      voqs: 256,
      buffers: 256,
      store_cells: 8192,
      window: 1024,
      links: 12,
      groups: 4096,
      flows: 256
  };
  localparam int unsigned SOURCES = 2;
  // The largest timeout below one coarse time unit (8 cycles). Its first skip comes as early as with 0,
  // at step 18, and the check that a skip waited the timeout does not hold trivially.
  localparam logic [15:0] TIMEOUT = 16'd7;
  localparam logic [SEQ_W-1:0] WINDOW = SEQ_W'(1 << WIN_W);

  typedef logic [SEQ_W-1:0] seq_t;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  bcf_csr_t csr;

  always_comb begin
    csr = '0;
    csr.reorder_timeout = TIMEOUT;
  end

  logic arrival_ready;
  logic run_valid;
  bcf_run_t run;
  logic consume_valid;
  bcf_consume_t consume;
  logic drop_stale;
  logic drop_duplicate;

  /* verilator lint_off PINCONNECTEMPTY */
  bcf_egr_window #(
      .CFG(CFG)
  ) u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr             (csr),
      .arrival_valid   (arrival_valid),
      .arrival_ready   (arrival_ready),
      .arrival         (arrival),
      .peer_inc        ('0),
      .peer_known      ('1),
      .local_free_valid(),
      .local_free_ready(local_free_ready),
      .local_free_slot (),
      .local_free_mcast(),
      .map_write       (),
      .map_slot        (),
      .map_data        (),
      .consume_valid   (consume_valid),
      .consume         (consume),
      .restart_valid   (1'b0),
      .restart         ('0),
      .run_valid       (run_valid),
      .run_room        (run_room),
      .run             (run),
      .init_done       (),
      .drop_incarnation(),
      .drop_stale      (drop_stale),
      .drop_duplicate  (drop_duplicate),
      .empty_mcast     (),
      .empty_full      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Inputs: two sources, a stored cell's slot is its sequence number, and a held arrival is stable
  logic         held_valid;
  bcf_arrival_t held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      held_valid <= arrival_valid && !arrival_ready;
    end
    held <= arrival;
  end

  always_comb begin
    assume (arrival.tag.src < NODE_W'(SOURCES));
    // The first two rows of the window, and with BEYOND the same rows one window ahead and stale
    // numbers
    if (BEYOND) begin
      assume (arrival.tag.seq[SEQ_W-2:4] == '0 || arrival.tag.seq[SEQ_W-2:4] == 7'h40);
    end else begin
      assume (arrival.tag.seq[SEQ_W-1:4] == '0);
    end
    assume (arrival.tag.empty == EMPTY_NONE ? arrival.tag.slot == STORE_W'(arrival.tag.seq) : 1'b1);
    assume (arrival.tag.empty != 2'd3);
    if (held_valid) begin
      assume (arrival_valid && arrival == held);
    end
  end

  // The cell in the intake stage is the last one taken
  bcf_arrival_t intake;

  always_ff @(posedge clk) begin
    if (arrival_valid && arrival_ready) begin
      intake <= arrival;
    end
  end

  // One watched sequence number of one source, chosen freely
  logic watch_src;
  seq_t watch_seq;

  always_ff @(posedge clk) begin
    watch_src <= watch_src;
    watch_seq <= watch_seq;
  end

  // Reference: the head, the cells waiting and when the oldest of them arrived at the latest
  logic [15:0] cycle;
  seq_t        head                                                            [SOURCES];
  logic [11:0] waiting                                                         [SOURCES];
  logic [15:0] busy_since                                                      [SOURCES];
  logic        watch_waiting;
  logic        watch_done;

  logic        inserted;
  logic        run_release;
  logic [ 3:0] run_first;
  logic [ 3:0] run_count;
  logic [ 3:0] run_cells;
  logic [ 7:0] run_expect;

  assign inserted = consume_valid && !drop_stale && !drop_duplicate;
  assign run_release = run_valid && run.kind == RUN_RELEASE;

  always_comb begin
    run_first = 4'd8;
    run_count = '0;
    run_cells = '0;
    for (int pos = ROW_ENTRIES - 1; pos >= 0; pos--) begin
      if (run.emit[pos]) begin
        run_first = 4'(pos);
      end
    end
    for (int pos = 0; pos < ROW_ENTRIES; pos++) begin
      run_count = run_count + 4'(run.emit[pos]);
      run_cells = run_cells + 4'(run.emit[pos] && !run.skip[pos]);
    end
    run_expect = 8'(((16'd1 << run_count) - 16'd1) << run_first);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle         <= '0;
      watch_waiting <= 1'b0;
      watch_done    <= 1'b0;
      for (int source = 0; source < SOURCES; source++) begin
        head[source]       <= '0;
        waiting[source]    <= '0;
        busy_since[source] <= '0;
      end
    end else begin
      cycle <= cycle + 1'b1;
      for (int source = 0; source < SOURCES; source++) begin
        logic [11:0] left;
        logic        here_in;
        logic        here_out;
        here_in  = inserted && consume.flow.src == NODE_W'(source);
        here_out = run_release && run.src == NODE_W'(source);
        left     = waiting[source] - (here_out ? 12'(run_cells) : '0);
        waiting[source] <= left + 12'(here_in);
        if (here_in && left == '0) begin
          busy_since[source] <= cycle;
        end
        if (here_out) begin
          head[source] <= head[source] + seq_t'(run_count);
        end
      end
      if (inserted && consume.flow.src == NODE_W'(watch_src) && intake.tag.seq == watch_seq) begin
        watch_waiting <= 1'b1;
      end
      if (run_release && run.src == NODE_W'(watch_src) && watch_seq - head[watch_src] < seq_t'(run_count)) begin
        watch_waiting <= 1'b0;
        watch_done    <= 1'b1;
      end
    end
  end

  // Arrivals stop after ARRIVAL_CYCLES, apart from one held at the intake
  always_comb begin
    if (ARRIVAL_CYCLES != 0 && 32'(cycle) >= ARRIVAL_CYCLES && !held_valid) begin
      assume (!arrival_valid);
    end
  end

  // Properties
  logic [2:0] watch_pos;
  logic       watch_in_run;
  logic       beyond_waiting;

  assign watch_pos = watch_seq[2:0];
  assign watch_in_run = run_release && run.src == NODE_W'(watch_src) &&
      watch_seq - head[watch_src] < seq_t'(run_count);
  assign beyond_waiting = intake.tag.src == run.src &&
      intake.tag.seq - head[run.src[0]] >= WINDOW && intake.tag.seq - head[run.src[0]] < 2 * WINDOW;

  always_comb begin
    if (rst_n && run_release) begin
      // In order: every run starts at the head and is contiguous
      assert (run.src < NODE_W'(SOURCES));
      assert (run.emit != '0 && run_first == 4'(head[run.src[0]][2:0]) && run.emit == run_expect);
      assert ((run.skip & ~run.emit) == '0);
      // A released cell is the one with that sequence number
      for (int pos = 0; pos < ROW_ENTRIES; pos++) begin
        if (run.emit[pos] && !run.skip[pos]) begin
          assert (run.entry[pos].present);
          if (!run.entry[pos].empty) begin
            assert (run.entry[pos].info[SEQ_W-1:0] == head[run.src[0]] + seq_t'(pos - int'(run_first)));
          end
        end
      end
      // Skips only after the timeout, or for a cell beyond the window
      if ((run.skip & ~run.beyond) != '0) begin
        assert (waiting[run.src[0]] != '0 && cycle - busy_since[run.src[0]] >= TIMEOUT);
      end
      if (run.beyond != '0) begin
        assert (beyond_waiting);
      end
      cover ((run.skip & ~run.beyond) != '0);
    end
    // Once: the watched cell is released exactly when it waits, and never skipped while it waits
    if (rst_n && watch_in_run) begin
      assert (!watch_done);
      assert (run.skip[watch_pos] ? !watch_waiting : watch_waiting);
    end
  end

endmodule
