// One bcf_fifo under random traffic, checked against a queue
module bcf_fifo_bench #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned ALMOST_FULL = DEPTH,
    parameter bit USE_RAM = 1'b0,
    parameter int unsigned PHASES = 60,
    parameter int unsigned PHASE_CYCLES = 300
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);
  // The RAM read data stage can leave the head empty for one cycle
  localparam int unsigned MAX_BUBBLE = USE_RAM ? 1 : 0;

  typedef struct packed {
    logic [15:0] serial;
    logic [20:0] payload;
  } item_t;

  logic                    rst_n;
  logic                    in_valid;
  logic                    in_ready;
  item_t                   in;
  logic                    out_valid;
  logic                    out_ready;
  item_t                   out;
  logic  [COUNT_WIDTH-1:0] count;
  logic                    almost_full;

  bcf_fifo #(
      .data_t     (item_t),
      .DEPTH      (DEPTH),
      .ALMOST_FULL(ALMOST_FULL),
      .USE_RAM    (USE_RAM)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in         (in),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out        (out),
      .count      (count),
      .almost_full(almost_full)
  );

  item_t              model       [$];
  logic               accepted;
  logic        [15:0] serial;
  int unsigned        since_reset;
  int unsigned        bubble;
  int unsigned        pops;

  function automatic string name();
    if (USE_RAM) begin
      return $sformatf("bcf_fifo ram DEPTH %0d", DEPTH);
    end
    return $sformatf("bcf_fifo flops DEPTH %0d", DEPTH);
  endfunction

  // Model and checks
  always @(negedge rst_n) begin
    model.delete();
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= 0;
      bubble      <= 0;
      accepted    <= 1'b0;
    end else begin
      since_reset <= since_reset + 1;

      if (32'(count) != model.size()) begin
        $fatal(1, "FAIL: %s count %0d, model %0d", name(), count, model.size());
      end
      if (since_reset > 0 && in_ready != (model.size() < DEPTH)) begin
        $fatal(1, "FAIL: %s in_ready %0d with %0d entries", name(), in_ready, model.size());
      end
      if (since_reset == 0 && in_ready) begin
        $fatal(1, "FAIL: %s ready in the first cycle after reset", name());
      end
      if (almost_full != (model.size() >= ALMOST_FULL)) begin
        $fatal(1, "FAIL: %s almost_full %0d with %0d entries", name(), almost_full, model.size());
      end

      if (out_valid && model.size() == 0) begin
        $fatal(1, "FAIL: %s out_valid while empty", name());
      end
      if (out_valid && out != model[0]) begin
        $fatal(1, "FAIL: %s out %h, model %h", name(), out, model[0]);
      end
      if (!out_valid && model.size() != 0) begin
        if (bubble == MAX_BUBBLE) begin
          $fatal(1, "FAIL: %s head empty with %0d entries", name(), model.size());
        end
        bubble <= bubble + 1;
      end else begin
        bubble <= 0;
      end

      if (out_valid && out_ready) begin
        void'(model.pop_front());
        pops <= pops + 1;
      end
      if (in_valid && in_ready) begin
        model.push_back(in);
      end
      accepted <= in_valid && in_ready;
    end
  end

  // Traffic
  task automatic drive(input int unsigned push_percent, input int unsigned pop_percent);
    @(negedge clk);
    // A producer holds its item until it is taken
    if (!in_valid || accepted) begin
      in_valid = $urandom_range(99) < push_percent;
      in       = {serial, 21'($urandom)};
      serial   = serial + 1'b1;
    end
    out_ready = $urandom_range(99) < pop_percent;
  endtask

  task automatic reset_now();
    // Reset lands between clock edges, in the middle of traffic
    repeat ($urandom_range(1, 4)) #1;
    rst_n = 1'b0;
    repeat ($urandom_range(1, 3)) @(negedge clk);
    rst_n     = 1'b1;
    // Access in the first cycle after reset
    in_valid  = 1'b1;
    in        = {serial, 21'($urandom)};
    serial    = serial + 1'b1;
    out_ready = 1'b1;
  endtask

  initial begin
    int unsigned push_percent;
    int unsigned pop_percent;
    int unsigned phase_pops;
    int unsigned full_rate;
    int unsigned first_pops;

    done       = 1'b0;
    rst_n      = 1'b0;
    in_valid   = 1'b0;
    in         = '0;
    out_ready  = 1'b0;
    serial     = '0;
    phase_pops = 0;
    // With one entry, in_ready is low while the entry waits, so only every
    // other cycle can push
    full_rate  = DEPTH > 1 ? PHASE_CYCLES - 21 : (PHASE_CYCLES - 21) / 2;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    first_pops = pops;

    for (int unsigned phase = 0; phase < PHASES; phase++) begin
      case (phase % 6)
        0: begin
          // Full rate both ways
          push_percent = 100;
          pop_percent  = 100;
        end
        1: begin
          // Fill
          push_percent = 90;
          pop_percent  = 20;
        end
        2: begin
          // Drain
          push_percent = 20;
          pop_percent  = 90;
        end
        default: begin
          push_percent = $urandom_range(100);
          pop_percent  = $urandom_range(100);
        end
      endcase

      for (int unsigned i = 0; i < PHASE_CYCLES; i++) begin
        drive(push_percent, pop_percent);
        if (i == 20) begin
          phase_pops = pops;
        end
        if (phase % 6 == 5 && i == PHASE_CYCLES / 2) begin
          reset_now();
        end
      end

      // Full rate must pop every cycle once the pipeline is primed
      if (phase % 6 == 0 && pops - phase_pops < full_rate) begin
        $fatal(1, "FAIL: %s popped %0d of %0d at full rate", name(), pops - phase_pops, full_rate);
      end
    end

    // Drain
    in_valid  = 1'b0;
    out_ready = 1'b1;
    repeat (DEPTH + 4) @(negedge clk);
    if (model.size() != 0 || out_valid) begin
      $fatal(1, "FAIL: %s did not drain", name());
    end
    if (pops - first_pops < PHASES * PHASE_CYCLES / 4) begin
      $fatal(1, "FAIL: %s moved only %0d items", name(), pops - first_pops);
    end
    done = 1'b1;
  end

endmodule
