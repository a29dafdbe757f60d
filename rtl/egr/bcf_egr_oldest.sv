// Arrival log per source and the search for its oldest waiting cell
//
// Every cell that enters a window is logged with its arrival time, so each source's log is in arrival
// order, and the oldest cell still waiting is the first logged one the head has not passed. When a
// source has no live reference, we read its log from the front, drop entries the head has passed, and
// hand on the first live one. Reads of one source can run back to back, each one entry past the last.
module bcf_egr_oldest
  import bcf_pkg::*;
  import bcf_egr_pkg::*;
#(
    parameter  int unsigned SOURCES = 64,
    localparam int unsigned SRC_W   = $clog2(SOURCES)
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    input  logic                         log_valid,
    input  logic           [  SRC_W-1:0] log_src,
    input  bcf_log_entry_t               log_entry,
    output logic           [SOURCES-1:0] log_full,

    input logic [SOURCES-1:0][SEQ_W-1:0] head,
    input logic [SOURCES-1:0]            ref_valid,
    input logic [SOURCES-1:0]            urgent,
    input logic [SOURCES-1:0]            hold,

    input logic             clear_valid,
    input logic [SRC_W-1:0] clear_src,

    output logic                       found_valid,
    output logic           [SRC_W-1:0] found_src,
    output bcf_log_entry_t             found
);

  localparam int unsigned WINDOW = 1 << WIN_W;

  typedef logic [SRC_W-1:0] src_t;
  typedef logic [WIN_W-1:0] ptr_t;
  typedef logic [WIN_W:0] count_t;

  // One ring of WINDOW entries per source
  ptr_t                             write_ptr   [SOURCES];
  ptr_t                             read_ptr    [SOURCES];
  count_t                           count       [SOURCES];

  logic                             read;
  logic                             issue_valid;
  src_t                             issue_src;
  ptr_t                             issue_addr;
  logic           [SRC_W+WIN_W-1:0] read_addr;
  bcf_log_entry_t                   read_data;

  bcf_ram_1r1w #(
      .WIDTH($bits(bcf_log_entry_t)),
      .DEPTH(SOURCES * WINDOW)
  ) u_log (
      .clk  (clk),
      .we   (log_valid),
      .waddr({log_src, write_ptr[log_src]}),
      .wdata(log_entry),
      .re   (issue_valid),
      .raddr(read_addr),
      .rdata(read_data)
  );

  // A source without a live reference reads the front of its log, those whose head is missing first
  logic [SOURCES-1:0] want;
  logic [SOURCES-1:0] want_urgent;
  logic               any_urgent;
  src_t               urgent_src;
  src_t               other_src;
  logic               pick_valid;
  src_t               pick_src;
  ptr_t               pick_addr;
  logic               p1_valid;
  src_t               p1_src;
  ptr_t               p1_addr;
  logic               p1_pop;

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      want[source]     = enable && !ref_valid[source] && !hold[source] && count[source] != '0;
      log_full[source] = count[source][WIN_W];
    end
  end

  assign want_urgent = want & urgent;
  assign any_urgent  = |want_urgent;

  bcf_egr_arbiter #(
      .N(SOURCES)
  ) u_pick_urgent (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (want_urgent),
      .advance    (1'b1),
      .grant      (),
      .grant_index(urgent_src)
  );

  // The other sources take their turn only in cycles without an urgent one
  bcf_egr_arbiter #(
      .N(SOURCES)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (want),
      .advance    (!any_urgent),
      .grant      (),
      .grant_index(other_src)
  );

  assign pick_valid = |want;
  assign pick_src   = any_urgent ? urgent_src : other_src;

  // Reads of one source run back to back, each one entry past the newest read in flight, and only
  // into entries that exist
  always_comb begin
    pick_addr = read_ptr[pick_src];
    if (issue_valid && issue_src == pick_src) begin
      pick_addr = issue_addr + 1'b1;
    end else if (p1_valid && p1_src == pick_src) begin
      pick_addr = p1_addr + 1'b1;
    end
    read = pick_valid && count_t'(pick_addr - read_ptr[pick_src]) < count[pick_src];
  end

  // The read is registered before it reaches the log, whose enables fan out to hundreds of tiles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
      p1_valid    <= 1'b0;
    end else begin
      issue_valid <= read;
      p1_valid    <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    issue_src  <= pick_src;
    issue_addr <= pick_addr;
    p1_src     <= issue_src;
    p1_addr    <= issue_addr;
  end

  assign read_addr = {issue_src, issue_addr};

  // A read counts only if it is still the front entry and no live cell was found meanwhile
  assign p1_pop = p1_valid && !hold[p1_src] && !ref_valid[p1_src] && p1_addr == read_ptr[p1_src] &&
      count[p1_src] != '0;
  assign found_valid = p1_pop && (read_data.seq - head[p1_src]) < SEQ_W'(WINDOW);
  assign found_src = p1_src;
  assign found = read_data;

  // Pointers
  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    logic logged;
    logic popped;

    assign logged = log_valid && log_src == src_t'(source);
    assign popped = p1_pop && p1_src == src_t'(source);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr[source] <= '0;
        read_ptr[source]  <= '0;
        count[source]     <= '0;
      end else if (clear_valid && clear_src == src_t'(source)) begin
        write_ptr[source] <= '0;
        read_ptr[source]  <= '0;
        count[source]     <= '0;
      end else begin
        write_ptr[source] <= write_ptr[source] + ptr_t'(logged);
        read_ptr[source]  <= read_ptr[source] + ptr_t'(popped);
        count[source]     <= count[source] + count_t'(logged) - count_t'(popped);
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  log_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) log_valid |-> !log_full[log_src]);
  found_only_without_reference :
  assert property (@(posedge clk) disable iff (!rst_n) found_valid |-> !ref_valid[found_src]);
`endif

endmodule
