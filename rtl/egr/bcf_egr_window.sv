// Per-source reorder windows and their in-order release
//
// Each source has 1,024 entries, eight to a row, and a log of its arrivals in arrival order. The release
// engine reads one row per cycle and lets go of the run from the head: cells in order, and missing
// entries while the oldest waiting cell has waited the reorder timeout or a cell beyond the window waits
// to fit. A restart walks the source's rows and hands its waiting cells on as drops.
module bcf_egr_window
  import bcf_pkg::*;
  import bcf_egr_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter type consume_t = bcf_consume_t,
    parameter type restart_t = bcf_restart_t
) (
    input logic     clk,
    input logic     rst_n,
    input bcf_csr_t csr,

    input  logic         arrival_valid,
    output logic         arrival_ready,
    input  bcf_arrival_t arrival,

    input logic [NODES-1:0][INC_W-1:0] peer_inc,
    input logic [NODES-1:0]            peer_known,

    output logic               local_free_valid,
    input  logic               local_free_ready,
    output logic [STORE_W-1:0] local_free_slot,
    output logic               local_free_mcast,

    output logic                        map_write,
    output logic          [STORE_W-1:0] map_slot,
    output bcf_cell_map_t               map_data,

    output logic     consume_valid,
    output consume_t consume,

    input logic     restart_valid,
    // The window restarts at 0 whatever the new incarnation is
    /* verilator lint_off UNUSEDSIGNAL */
    input restart_t restart,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic     run_valid,
    input  logic     run_room,
    output bcf_run_t run,

    output logic init_done,

    output logic drop_incarnation,
    output logic drop_stale,
    output logic drop_duplicate,
    output logic empty_mcast,
    output logic empty_full
);

  localparam int unsigned SOURCES = CFG.flows / (PORTS * CLASSES);
  localparam int unsigned SRC_W = $clog2(SOURCES);
  localparam int unsigned ROWS = SOURCES * WIN_ROWS;
  localparam int unsigned ROW_ADDR_W = SRC_W + WROW_W;
  localparam int unsigned WINDOW = 1 << WIN_W;
  localparam int unsigned BOUND_W = POS_W + 1;
  localparam int unsigned TIME_UNIT = 1 << TIME_SHIFT;

  typedef logic [SRC_W-1:0] src_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [WROW_W-1:0] wrow_t;
  typedef logic [ROW_ADDR_W-1:0] row_addr_t;
  typedef logic [TIME_W-1:0] stamp_t;

  if (SOURCES < 2 || CFG.window != WINDOW) begin : g_bad_config
    $error(
        "bcf_egr_window: %0d sources and a window of %0d are not supported", SOURCES, CFG.window
    );
  end

  // Coarse time
  logic   [      15:0] cycle;
  stamp_t              now;
  logic   [TIME_W : 0] threshold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 1'b1;
    end
  end

  assign now = cycle[15:TIME_SHIFT];

  // The timeout rounded up to whole units, plus one unit because a stamp drops up to a unit of the
  // arrival cycle. A skip never comes early, and at most two units late before the engine sees it.
  assign threshold = (TIME_W + 1)'((17'(csr.reorder_timeout) + 17'(TIME_UNIT - 1)) >> TIME_SHIFT) +
      (TIME_W + 1)'(1);

  // Clearing after reset
  row_addr_t init_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
      init_row  <= '0;
    end else if (!init_done) begin
      init_row <= init_row + 1'b1;
      if (init_row == row_addr_t'(ROWS - 1)) begin
        init_done <= 1'b1;
      end
    end
  end

  // Per-source state
  seq_t                             head        [SOURCES];
  logic           [    SOURCES-1:0] check;
  logic           [    SOURCES-1:0] pending;
  logic           [    SOURCES-1:0] ref_valid;
  seq_t                             ref_seq     [SOURCES];
  stamp_t                           ref_stamp   [SOURCES];
  logic           [    SOURCES-1:0] due;
  logic           [    SOURCES-1:0] force_valid;
  seq_t                             force_seq   [SOURCES];
  logic           [    SOURCES-1:0] walk_req;
  logic           [    SOURCES-1:0] log_full;
  logic           [    SOURCES-1:0] busy;
  logic           [    SOURCES-1:0] busy_check;

  // Window and tag RAMs, one per position in a row
  logic           [ROW_ENTRIES-1:0] win_we;
  row_addr_t      [ROW_ENTRIES-1:0] win_waddr;
  bcf_win_entry_t [ROW_ENTRIES-1:0] win_wdata;
  row_addr_t                        win_raddr;
  logic                             win_re;
  bcf_win_entry_t [ROW_ENTRIES-1:0] win_rdata;
  row_addr_t                        tag_raddr;
  bcf_win_tag_t   [ROW_ENTRIES-1:0] tag_rdata;

  for (genvar pos = 0; pos < ROW_ENTRIES; pos++) begin : g_win
    bcf_ram_1r1w #(
        .WIDTH($bits(bcf_win_entry_t)),
        .DEPTH(ROWS)
    ) u_entries (
        .clk  (clk),
        .we   (win_we[pos]),
        .waddr(win_waddr[pos]),
        .wdata(win_wdata[pos]),
        .re   (win_re),
        .raddr(win_raddr),
        .rdata(win_rdata[pos])
    );

    // A copy of present and lap, read by the intake for the duplicate check
    bcf_ram_1r1w #(
        .WIDTH($bits(bcf_win_tag_t)),
        .DEPTH(ROWS)
    ) u_tags (
        .clk  (clk),
        .we   (win_we[pos]),
        .waddr(win_waddr[pos]),
        .wdata({win_wdata[pos].present, win_wdata[pos].lap}),
        .re   (1'b1),
        .raddr(tag_raddr),
        .rdata(tag_rdata[pos])
    );
  end

  // ---------------------------------------------------------------------------
  // Intake stage
  // ---------------------------------------------------------------------------

  logic                             f_valid;
  bcf_arrival_t                     f_cell;
  logic                             f_take;
  logic                             f_done;
  src_t                             f_src;
  seq_t                             f_seq;
  seq_t                             f_rel;
  logic           [      POS_W-1:0] f_pos;
  logic                             f_in_window;
  logic                             f_beyond;
  logic                             f_stale;
  logic                             f_inc_ok;
  logic                             f_dup;
  logic                             f_blocked;
  logic                             f_stored;
  logic                             f_drop_inc;
  logic                             f_drop_stale;
  logic                             f_drop_dup;
  logic                             f_wait_beyond;
  logic                             f_try_insert;
  logic                             f_insert;
  logic                             f_drop;
  bcf_win_entry_t                   f_entry;
  src_t                             next_src;
  wrow_t                            next_row;
  logic                             last_valid;
  src_t                             last_src;
  seq_t                             last_seq;
  logic                             r3_valid;
  logic           [ROW_ENTRIES-1:0] r3_clear;

  assign f_src = src_t'(f_cell.tag.src);
  assign f_seq = f_cell.tag.seq;
  assign f_pos = f_seq[POS_W-1:0];
  assign f_rel = f_seq - head[f_src];

  // Distance from the head: 0 to 1,023 in the window, 1,024 to 2,047 beyond, the rest stale
  assign f_in_window = f_rel[SEQ_W-1-:LAP_W] == 2'b00;
  assign f_beyond = f_rel[SEQ_W-1-:LAP_W] == 2'b01;
  assign f_stale = f_rel[SEQ_W-1];

  assign f_inc_ok = peer_known[f_cell.tag.src] && peer_inc[f_cell.tag.src] == f_cell.tag.src_inc;

  // The tag was read last cycle, so an insert of that cycle is compared here
  assign f_dup = tag_rdata[f_pos].present && tag_rdata[f_pos].lap == f_seq[SEQ_W-1-:LAP_W] ||
      last_valid && last_src == f_src && last_seq == f_seq;

  assign f_blocked = !init_done || walk_req[f_src];
  assign f_stored = f_cell.tag.empty == EMPTY_NONE;
  assign f_drop_inc = f_valid && !f_blocked && !f_inc_ok;
  assign f_drop_stale = f_valid && !f_blocked && f_inc_ok && f_stale;
  assign f_wait_beyond = f_valid && !f_blocked && f_inc_ok && f_beyond;
  assign f_drop_dup = f_valid && !f_blocked && f_inc_ok && f_in_window && f_dup;
  assign f_try_insert = f_valid && !f_blocked && f_inc_ok && f_in_window && !f_dup;
  assign f_insert = f_try_insert && !(r3_valid && r3_clear[f_pos]) && !log_full[f_src];
  assign f_drop = f_drop_inc || f_drop_stale || f_drop_dup;
  assign f_done = f_insert || f_drop && (!f_stored || local_free_ready);
  assign f_take = !f_valid || f_done;
  assign arrival_ready = f_take;

  assign local_free_valid = f_drop && f_stored;
  assign local_free_slot = f_cell.tag.slot;
  assign local_free_mcast = f_cell.tag.mcast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_valid    <= 1'b0;
      last_valid <= 1'b0;
    end else begin
      if (f_take) begin
        f_valid <= arrival_valid;
      end
      last_valid <= f_insert;
    end
  end

  always_ff @(posedge clk) begin
    if (f_take) begin
      f_cell <= arrival;
    end
    last_src <= f_src;
    last_seq <= f_seq;
  end

  // Tag read for the cell that sits here next cycle
  assign next_src  = src_t'(f_take ? arrival.tag.src : f_cell.tag.src);
  assign next_row  = f_take ? arrival.tag.seq[WIN_W-1:POS_W] : f_cell.tag.seq[WIN_W-1:POS_W];
  assign tag_raddr = {next_src, next_row};

  always_comb begin
    f_entry = '0;
    f_entry.present = 1'b1;
    f_entry.lap = f_seq[SEQ_W-1-:LAP_W];
    f_entry.empty = !f_stored;
    f_entry.info    = f_stored ? INFO_W'(f_cell.tag.slot) :
        INFO_W'({f_cell.tag.mcast, f_cell.tag.tc, f_cell.tag.port, f_cell.tag.vcount});
  end

  // Every cell that passes the incarnation check consumes credit, stored or not
  assign consume_valid = f_done && !f_drop_inc;
  always_comb begin
    consume           = '0;
    consume.flow.src  = f_cell.tag.src;
    consume.flow.port = f_cell.tag.port;
    consume.flow.tc   = f_cell.tag.tc;
    consume.mcast     = f_cell.tag.mcast;
    consume.stored    = f_insert && f_stored;
  end

  assign map_write = f_insert && f_stored;
  assign map_slot = f_cell.tag.slot;
  assign map_data = '{
          port: f_cell.tag.port,
          tc: f_cell.tag.tc,
          mcast: f_cell.tag.mcast,
          vcount: f_cell.tag.vcount,
          segmap: f_cell.segmap
      };

  assign drop_incarnation = f_done && f_drop_inc;
  assign drop_stale = f_done && f_drop_stale;
  assign drop_duplicate = f_done && f_drop_dup;
  assign empty_mcast = f_insert && f_cell.tag.empty == EMPTY_MCAST;
  assign empty_full = f_insert && f_cell.tag.empty == EMPTY_FULL;

  // ---------------------------------------------------------------------------
  // Release engine
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_WAIT,
    WALK_READ,
    WALK_DRAIN
  } walk_state_e;

  walk_state_e               walk_state;
  src_t                      walk_src;
  wrow_t                     walk_row;
  logic        [        1:0] walk_drain;
  logic                      walk_issue;
  logic                      walk_final;

  logic        [SOURCES-1:0] want;
  logic        [SOURCES-1:0] pick;
  logic                      pick_valid;
  src_t                      pick_src;
  wrow_t                     pick_row;
  logic                      engine_go;

  // R0: pick a source whose head may move. Skips go first, so their timing does not depend on how
  // many sources are releasing.
  logic        [SOURCES-1:0] want_skip;
  logic                      any_skip;
  logic        [SOURCES-1:0] pick_skip;
  logic        [SOURCES-1:0] pick_check;
  src_t                      skip_src;
  src_t                      check_src;

  assign engine_go = init_done && run_room && !walk_issue;
  assign want_skip = (due | force_valid) & ~busy & ~walk_req & {SOURCES{engine_go}};
  assign want = check & ~busy & ~walk_req & {SOURCES{engine_go}};
  assign any_skip = |want_skip;

  bcf_egr_arbiter #(
      .N(SOURCES)
  ) u_pick_skip (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (want_skip),
      .advance    (1'b1),
      .grant      (pick_skip),
      .grant_index(skip_src)
  );

  // Checks take their turn only in cycles without a skip
  bcf_egr_arbiter #(
      .N(SOURCES)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (want),
      .advance    (!any_skip),
      .grant      (pick_check),
      .grant_index(check_src)
  );

  assign pick       = any_skip ? pick_skip : pick_check;
  assign pick_valid = any_skip || |want;
  assign pick_src   = any_skip ? skip_src : check_src;
  assign pick_row   = head[pick_src][WIN_W-1:POS_W];

  // R1: read the row, and work out how far missing entries may be skipped
  logic r1_valid;
  logic r1_walk;
  src_t r1_src;
  wrow_t r1_row;

  // Sources in R1 and R2 as masks, so that R0 needs no compare of their numbers
  logic [SOURCES-1:0] r1_busy;
  logic [SOURCES-1:0] r1_checking;
  logic [SOURCES-1:0] r2_busy;
  logic [SOURCES-1:0] r2_checking;
  logic [SOURCES-1:0] walk_select;

  always_comb begin
    walk_select = '0;
    walk_select[walk_src] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid    <= 1'b0;
      r1_busy     <= '0;
      r1_checking <= '0;
      r2_busy     <= '0;
      r2_checking <= '0;
    end else begin
      r1_valid    <= pick_valid || walk_issue;
      r1_busy     <= walk_issue ? walk_select : pick;
      r1_checking <= walk_issue ? '0 : pick;
      r2_busy     <= r1_busy;
      r2_checking <= r1_checking;
    end
  end

  always_ff @(posedge clk) begin
    r1_walk <= walk_issue;
    r1_src  <= walk_issue ? walk_src : pick_src;
    r1_row  <= walk_issue ? walk_row : pick_row;
  end

  assign win_re = r1_valid;
  assign win_raddr = {r1_src, r1_row};

  seq_t                                r1_head;
  seq_t                                r1_rel_ref;
  seq_t                                r1_rel_force;
  stamp_t                              r1_age;
  logic                                r1_due;
  logic   [    BOUND_W-1:0]            r1_bound_ref;
  logic   [    BOUND_W-1:0]            r1_bound_force;
  logic   [ROW_ENTRIES-1:0]            r1_skip_ref;
  logic   [ROW_ENTRIES-1:0]            r1_skip_force;
  logic   [ROW_ENTRIES-1:0][LAP_W-1:0] r1_lap;

  assign r1_head = head[r1_src];
  assign r1_rel_ref = ref_seq[r1_src] - r1_head;
  assign r1_rel_force = force_seq[r1_src] - r1_head - seq_t'(WINDOW - 1);
  assign r1_age = now - ref_stamp[r1_src];
  assign r1_due = ref_valid[r1_src] && r1_rel_ref < seq_t'(WINDOW) && (TIME_W + 1)'(r1_age) >= threshold;

  // How many entries from the head may go missing, at most a row
  always_comb begin
    r1_bound_ref = '0;
    if (r1_due) begin
      r1_bound_ref = r1_rel_ref >= seq_t'(ROW_ENTRIES) ? BOUND_W'(ROW_ENTRIES) : BOUND_W'(r1_rel_ref);
    end
    r1_bound_force = '0;
    if (force_valid[r1_src] && r1_rel_force < seq_t'(WINDOW)) begin
      r1_bound_force = r1_rel_force >= seq_t'(ROW_ENTRIES) ? BOUND_W'(ROW_ENTRIES) : BOUND_W'(r1_rel_force);
    end
    r1_skip_ref   = ROW_ENTRIES'(((1 << r1_bound_ref) - 1) << r1_head[POS_W-1:0]);
    r1_skip_force = ROW_ENTRIES'(((1 << r1_bound_force) - 1) << r1_head[POS_W-1:0]);
  end

  // Positions behind the head in its own row, and rows behind it, belong to the next lap
  always_comb begin
    for (int pos = 0; pos < ROW_ENTRIES; pos++) begin
      r1_lap[pos] = r1_head[SEQ_W-1-:LAP_W];
      if (r1_row < r1_head[WIN_W-1:POS_W] ||
          r1_row == r1_head[WIN_W-1:POS_W] && POS_W'(pos) < r1_head[POS_W-1:0]) begin
        r1_lap[pos] = r1_head[SEQ_W-1-:LAP_W] + 1'b1;
      end
    end
  end

  // R2: the run from the head
  logic                               r2_valid;
  logic                               r2_walk;
  src_t                               r2_src;
  wrow_t                              r2_row;
  seq_t                               r2_head;
  logic  [ROW_ENTRIES-1:0]            r2_skip_ref;
  logic  [ROW_ENTRIES-1:0]            r2_skip_force;
  logic  [ROW_ENTRIES-1:0][LAP_W-1:0] r2_lap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r2_valid <= 1'b0;
    end else begin
      r2_valid <= r1_valid;
    end
  end

  always_ff @(posedge clk) begin
    r2_walk       <= r1_walk;
    r2_src        <= r1_src;
    r2_row        <= r1_row;
    r2_head       <= r1_head;
    r2_skip_ref   <= r1_skip_ref;
    r2_skip_force <= r1_skip_force;
    r2_lap        <= r1_lap;
  end

  logic [ROW_ENTRIES-1:0] r2_present;
  logic [ROW_ENTRIES-1:0] r2_in_row;
  logic [ROW_ENTRIES-1:0] r2_pass;
  logic [ROW_ENTRIES-1:0] r2_reach;
  logic [ROW_ENTRIES-1:0] r2_full_run;
  logic [ROW_ENTRIES-1:0] r2_through_skip;
  logic [ROW_ENTRIES-1:0] r2_run;
  logic [ROW_ENTRIES-1:0] r2_skip;
  logic                   r2_cut;
  logic [ROW_ENTRIES-1:0] r2_drop;
  logic                   r2_no_skip;
  logic                   r2_row_end;
  logic [        POS_W:0] r2_count;
  seq_t                   r2_new_head;
  logic                   r2_check;

  // An insert for this source that the row read missed must not be skipped over. A cell of the source
  // waiting in the intake counts too, unless it is the one beyond the window that needs the skip.
  assign r2_no_skip = pending[r2_src] || f_valid && f_src == r2_src && !force_valid[r2_src];

  always_comb begin
    for (int pos = 0; pos < ROW_ENTRIES; pos++) begin
      r2_present[pos] = win_rdata[pos].present && win_rdata[pos].lap == r2_lap[pos];
      r2_in_row[pos]  = POS_W'(pos) >= r2_head[POS_W-1:0];
      r2_drop[pos]    = r2_present[pos] && !win_rdata[pos].empty;
    end
    r2_pass = r2_present | ~r2_in_row | (r2_no_skip ? '0 : r2_skip_ref | r2_skip_force);
    for (int pos = 0; pos < ROW_ENTRIES; pos++) begin
      r2_reach[pos] = &(r2_pass | ~ROW_ENTRIES'((2 << pos) - 1));
    end
    r2_full_run = r2_reach & r2_in_row;
    r2_skip     = r2_full_run & ~r2_present;

    // A run with skips ends at its last skip. The cells behind it go in a later run, so a skip never
    // queues a row of cells ahead of the skips of other sources.
    for (int pos = 0; pos < ROW_ENTRIES; pos++) begin
      r2_through_skip[pos] = |(r2_skip >> pos);
    end
    r2_run   = r2_skip == '0 ? r2_full_run : r2_full_run & r2_through_skip;
    r2_cut   = r2_run != r2_full_run;

    r2_count = '0;
    for (int pos = 0; pos < ROW_ENTRIES; pos++) begin
      r2_count = r2_count + (POS_W + 1)'(r2_run[pos]);
    end
  end

  assign r2_row_end = r2_reach[ROW_ENTRIES-1];
  assign r2_new_head = r2_head + seq_t'(r2_count);
  assign r2_check = r2_valid && !r2_walk;

  assign run_valid = r2_valid && (r2_walk ? |r2_drop : |r2_run);
  always_comb begin
    run        = '0;
    run.kind   = r2_walk ? RUN_DROP : RUN_RELEASE;
    run.src    = NODE_W'(r2_src);
    run.emit   = r2_walk ? r2_drop : r2_run;
    run.skip   = r2_walk ? '0 : r2_skip;
    run.beyond = r2_walk ? '0 : r2_skip & ~r2_skip_ref;
    run.entry  = win_rdata;
  end

  // R3: clear skipped entries, so a stale lap never looks present again
  src_t  r3_src;
  wrow_t r3_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r3_valid <= 1'b0;
    end else begin
      r3_valid <= r2_valid && (r2_walk || |r2_skip);
    end
  end

  always_ff @(posedge clk) begin
    r3_src   <= r2_src;
    r3_row   <= r2_row;
    r3_clear <= r2_walk ? '1 : r2_skip;
  end

  // Window writes: clearing after reset, then clears, then the intake
  always_comb begin
    for (int pos = 0; pos < ROW_ENTRIES; pos++) begin
      win_we[pos]    = 1'b0;
      win_waddr[pos] = {f_src, f_seq[WIN_W-1:POS_W]};
      win_wdata[pos] = f_entry;
      if (!init_done) begin
        win_we[pos]    = 1'b1;
        win_waddr[pos] = init_row;
        win_wdata[pos] = '0;
      end else if (r3_valid && r3_clear[pos]) begin
        win_we[pos]    = 1'b1;
        win_waddr[pos] = {r3_src, r3_row};
        win_wdata[pos] = '0;
      end else if (f_insert && f_pos == POS_W'(pos)) begin
        win_we[pos] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Oldest waiting cell from the arrival log
  // ---------------------------------------------------------------------------

  logic           [SOURCES-1:0][SEQ_W-1:0] head_vector;
  logic                                    found_valid;
  src_t                                    found_src;
  bcf_log_entry_t                          found;

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      head_vector[source] = head[source];
    end
  end

  bcf_egr_oldest #(
      .SOURCES(SOURCES)
  ) u_oldest (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (init_done),
      .log_valid  (f_insert),
      .log_src    (f_src),
      .log_entry  ('{seq: f_seq, stamp: now}),
      .log_full   (log_full),
      .head       (head_vector),
      .ref_valid  (ref_valid),
      .urgent     (~check),
      .hold       (walk_req),
      .clear_valid(walk_final),
      .clear_src  (walk_src),
      .found_valid(found_valid),
      .found_src  (found_src),
      .found      (found)
  );

  // A found cell that has waited the timeout already is due at once. Due only steers the pick, and R1
  // works the skip out again from the reference itself.
  logic found_due;

  assign found_due = (TIME_W + 1)'(stamp_t'(now - found.stamp)) >= threshold;

  // ---------------------------------------------------------------------------
  // Restart walk
  // ---------------------------------------------------------------------------

  assign busy = r1_busy | r2_busy;
  assign busy_check = r1_checking | r2_checking;

  src_t first_walk;

  always_comb begin
    first_walk = '0;
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (walk_req[source]) begin
        first_walk = src_t'(source);
      end
    end
  end

  assign walk_issue = walk_state == WALK_READ && run_room && init_done;
  assign walk_final = walk_state == WALK_DRAIN && walk_drain == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state <= WALK_IDLE;
      walk_src   <= '0;
      walk_row   <= '0;
      walk_drain <= '0;
    end else begin
      case (walk_state)
        WALK_IDLE: begin
          if (init_done && |walk_req) begin
            walk_src   <= first_walk;
            walk_state <= WALK_WAIT;
          end
        end
        WALK_WAIT: begin
          if (!busy[walk_src]) begin
            walk_row   <= '0;
            walk_state <= WALK_READ;
          end
        end
        WALK_READ: begin
          if (walk_issue) begin
            walk_row <= walk_row + 1'b1;
            if (walk_row == wrow_t'(WIN_ROWS - 1)) begin
              walk_drain <= 2'd3;
              walk_state <= WALK_DRAIN;
            end
          end
        end
        default: begin
          walk_drain <= walk_drain - 1'b1;
          if (walk_drain == '0) begin
            walk_state <= WALK_IDLE;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Per-source state updates
  // ---------------------------------------------------------------------------

  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    logic   inserted;
    logic   checked;
    logic   picked;
    logic   restarted;
    logic   finished;
    logic   live;
    stamp_t age;

    assign inserted = f_insert && f_src == src_t'(source);
    assign checked = r2_check && r2_src == src_t'(source);
    assign picked = pick[source];
    assign restarted = restart_valid && 32'(restart.node) == source;
    assign finished = walk_final && walk_src == src_t'(source);
    assign live = (ref_seq[source] - head[source]) < seq_t'(WINDOW);
    assign age = now - ref_stamp[source];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head[source]        <= '0;
        check[source]       <= 1'b0;
        pending[source]     <= 1'b0;
        ref_valid[source]   <= 1'b0;
        ref_seq[source]     <= '0;
        ref_stamp[source]   <= '0;
        due[source]         <= 1'b0;
        force_valid[source] <= 1'b0;
        force_seq[source]   <= '0;
        walk_req[source]    <= 1'b0;
      end else if (finished) begin
        head[source]        <= '0;
        check[source]       <= 1'b0;
        pending[source]     <= 1'b0;
        ref_valid[source]   <= 1'b0;
        due[source]         <= 1'b0;
        force_valid[source] <= 1'b0;
        walk_req[source]    <= restarted;
      end else begin
        // Head and its check request
        if (checked) begin
          head[source] <= r2_new_head;
        end
        if (inserted && (f_seq == head[source] || busy_check[source])) begin
          check[source] <= 1'b1;
        end else if (checked) begin
          check[source] <= r2_row_end || r2_cut || pending[source];
        end else if (picked) begin
          check[source] <= 1'b0;
        end
        if (inserted && r1_checking[source]) begin
          pending[source] <= 1'b1;
        end else if (checked) begin
          pending[source] <= 1'b0;
        end

        // Oldest waiting cell; a reference the head has passed is dropped
        if (found_valid && found_src == src_t'(source)) begin
          ref_valid[source] <= 1'b1;
          ref_seq[source]   <= found.seq;
          ref_stamp[source] <= found.stamp;
          due[source]       <= found_due;
        end else begin
          if (!live) begin
            ref_valid[source] <= 1'b0;
          end
          due[source] <= ref_valid[source] && live && (TIME_W + 1)'(age) >= threshold;
        end

        // A cell beyond the window waits in the intake stage
        if (f_wait_beyond && f_src == src_t'(source)) begin
          force_valid[source] <= 1'b1;
          force_seq[source]   <= f_seq;
        end else if (f_done && f_src == src_t'(source)) begin
          force_valid[source] <= 1'b0;
        end

        if (restarted) begin
          walk_req[source] <= 1'b1;
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  run_room_held :
  assert property (@(posedge clk) disable iff (!rst_n) run_valid |-> r2_valid);
  insert_avoids_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
    f_insert |-> init_done && !(r3_valid && r3_clear[f_pos]));
  head_moves_by_a_row_at_most :
  assert property (@(posedge clk) disable iff (!rst_n) r2_check |-> 32'(r2_count) <= ROW_ENTRIES);
  intake_stable_while_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    arrival_valid && !arrival_ready |=> arrival_valid && $stable(
      arrival
  ));
  stage_masks_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    (r1_valid ? r1_busy == SOURCES'(1) << r1_src : r1_busy == '0) &&
      (r2_valid ? r2_busy == SOURCES'(1) << r2_src : r2_busy == '0) &&
      r1_checking == (r1_walk ? '0 : r1_busy) && r2_checking == (r2_walk ? '0 : r2_busy));
  one_walk_op_per_source :
  assert property (@(posedge clk) disable iff (!rst_n) walk_issue |-> !pick_valid);
  walk_source_idle :
  assert property (@(posedge clk) disable iff (!rst_n) walk_issue |-> walk_req[walk_src]);

  // Release order, kept apart from the head: the expected head, the cells waiting and the
  // latest cycle at which a source had none waiting. The same properties are proved in
  // bcf_egr_window_proof.
  logic [           19:0] check_cycle;
  seq_t                   check_head    [SOURCES];
  logic [        WIN_W:0] check_waiting [SOURCES];
  logic [           19:0] check_since   [SOURCES];
  logic                   check_release;
  logic [        POS_W:0] check_cells;
  logic [ROW_ENTRIES-1:0] check_mask;

  assign check_release = run_valid && run.kind == RUN_RELEASE;

  always_comb begin
    check_cells = '0;
    for (int pos = 0; pos < ROW_ENTRIES; pos++) begin
      check_cells = check_cells + (POS_W + 1)'(r2_run[pos] && !r2_skip[pos]);
    end
    check_mask = ROW_ENTRIES'(((1 << r2_count) - 1) << check_head[r2_src][POS_W-1:0]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_cycle <= '0;
      for (int source = 0; source < SOURCES; source++) begin
        check_head[source]    <= '0;
        check_waiting[source] <= '0;
        check_since[source]   <= '0;
      end
    end else begin
      check_cycle <= check_cycle + 1'b1;
      for (int source = 0; source < SOURCES; source++) begin
        logic [WIN_W:0] left;
        left = check_waiting[source] -
            (check_release && r2_src == src_t'(source) ? (WIN_W + 1)'(check_cells) : '0);
        if (walk_final && walk_src == src_t'(source)) begin
          check_head[source]    <= '0;
          check_waiting[source] <= '0;
        end else begin
          check_waiting[source] <= left + (WIN_W + 1)'(f_insert && f_src == src_t'(source));
          if (check_release && r2_src == src_t'(source)) begin
            check_head[source] <= check_head[source] + seq_t'(r2_count);
          end
        end
        if (f_insert && f_src == src_t'(source) && left == '0) begin
          check_since[source] <= check_cycle;
        end
      end
    end
  end

  release_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_release |-> r2_head == check_head[r2_src] && r2_run == check_mask);
  skip_after_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_release && (r2_skip & ~run.beyond) != '0 |->
      check_waiting[r2_src] != '0 && check_cycle - check_since[r2_src] >= 20'(csr.reorder_timeout));
  skip_for_cell_beyond :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_release && run.beyond != '0 |-> force_valid[r2_src] && f_valid && f_src == r2_src);
`endif

endmodule
