// Proof wrapper for the credit latency of bcf_egr_credit_sched
module bcf_egr_credit_sched_proof
  import bcf_pkg::*;
  import bcf_egr_credit_pkg::*;
#(
    // Rows of flows other than the watched one may be busy in the banks
    parameter bit BUSY = 1'b0
) (
    input logic                                         clk,
    input logic               [BANKS-1:0]               mirror_valid,
    input logic               [BANKS-1:0][   ROW_W-1:0] mirror_row,
    input bcf_credit_mirror_t [BANKS-1:0]               mirror,
    input logic               [BANKS-1:0][       1:0]   busy_valid,
    input logic               [BANKS-1:0][1:0][ROW_W-1:0] busy_row
);

  // Two sources. Flows of port 0 and classes 0 and 1 ask for credit, four in all.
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
  localparam logic [GRANT_W-1:0] CREDIT = GRANT_W'(16);
  localparam int unsigned BOUND = 12;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // DRR among the classes with equal weights, and a store gate with room everywhere
  bcf_csr_t csr;

  always_comb begin
    csr = '0;
  end

  logic                 pick_fire;
  logic [FLOW_W-1:0]    pick_flow;

  /* verilator lint_off PINCONNECTEMPTY */
  bcf_egr_credit_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr            (csr),
      .enable         (1'b1),
      .credit_cells   (CREDIT),
      .mirror_valid   (mirror_valid),
      .mirror_row     (mirror_row),
      .mirror         (mirror),
      .busy_valid     (busy_valid),
      .busy_row       (busy_row),
      .pass_valid     (1'b0),
      .pass_group     ('0),
      .headroom       ({PORTS{HEAD_W'(4096)}}),
      .claims         ('0),
      .reserve        ('0),
      .holder_valid   ('0),
      .holder_flow    ('0),
      .bucket_ok      ('1),
      .global_headroom(HEAD_W'(4096)),
      .pick_fire      (pick_fire),
      .pick_port      (),
      .pick_flow      (pick_flow),
      .pick_held      (),
      .pick_drawn     (),
      .pick_reserve   (),
      .pick_valid     (),
      .pick           (),
      .flow_waiting   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The watched flow, chosen freely among those that may ask
  logic [FLOW_W-1:0] watch;

  always_ff @(posedge clk) begin
    watch <= watch;
  end

  logic [BANK_W-1:0] watch_bank;
  logic [ ROW_W-1:0] watch_row;

  assign watch_bank = bank_of(watch);
  assign watch_row  = watch[FLOW_W-1:BANK_W];

  // Bank writes name existing flows, only the four flows ask, and the watched row is never busy
  always_comb begin
    assume (watch[FLOW_W-1:LOCAL_VOQ_W] < NODE_W'(2) && watch[LOCAL_VOQ_W-1:CLASS_W] == '0 &&
            watch[CLASS_W-1:0] < CLASS_W'(2));
    for (int b = 0; b < BANKS; b++) begin
      logic [FLOW_W-1:0] flow;
      flow = flow_of(BANK_W'(b), mirror_row[b]);
      if (mirror_valid[b]) begin
        assume (flow[FLOW_W-1:LOCAL_VOQ_W] < NODE_W'(2));
        if (mirror[b].request) begin
          assume (flow[LOCAL_VOQ_W-1:CLASS_W] == '0 && flow[CLASS_W-1:0] < CLASS_W'(2));
        end
      end
      for (int slot = 0; slot < 2; slot++) begin
        assume (BUSY || !busy_valid[b][slot]);
        if (busy_valid[b][slot] && BANK_W'(b) == watch_bank) begin
          assume (busy_row[b][slot] != watch_row);
        end
      end
    end
  end

  // The watched flow's request bit as the scheduler holds it, and how long it has waited
  logic       asking;
  logic [7:0] waited;
  logic       granted;

  assign granted = pick_fire && pick_flow == watch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asking <= 1'b0;
      waited <= '0;
    end else begin
      if (mirror_valid[watch_bank] && mirror_row[watch_bank] == watch_row) begin
        asking <= mirror[watch_bank].request;
      end
      if (granted) begin
        asking <= 1'b0;
      end
      waited <= asking && !granted ? waited + 1'b1 : '0;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (32'(waited) < BOUND);
    end
  end

endmodule
