// APB4 slave and the APB side of the register crossing
//
// ID and BRIDGE are answered from the setup phase without wait states. Every other access is handed
// to the core over a four-phase request/acknowledge pair, so an access cut by an APB reset still
// completes in the core and the next one waits until the pair is idle. Both resets reach the slave
// state and the request through a synchronizer, two pclk edges after they fall, so neither changes
// what the other domain's flops take between edges. Only PREADY, PRDATA and PSLVERR clear at once.
module bcf_regs_apb #(
    parameter logic [31:0] ID_VALUE = 32'hbcf0_0100
) (
    input logic pclk,
    input logic presetn,
    input logic bridge_rst_n,

    // The byte offset within a register is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [15:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    // Protection attributes are accepted and not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        pready,
    output logic [31:0] prdata,
    output logic        pslverr,

    // Crossing, APB side
    output logic        req,
    output logic [15:0] req_addr,
    output logic        req_write,
    output logic [31:0] req_wdata,
    output logic [ 3:0] req_strb,
    input  logic        ack_async,
    input  logic [31:0] ack_rdata,
    input  logic        ack_error,
    input  logic        core_ready_async
);

  localparam logic [13:0] WORD_ID = 14'h0000;
  localparam logic [13:0] WORD_BRIDGE = 14'h0001;

  // Resets on pclk edges
  // The two synchronizers are cleared at once only while both resets are asserted. Alone, each reset
  // passes through the other side's synchronizer as data and takes effect two pclk edges after it
  // falls, which is when the APB slave state and the request see it.
  logic pair_rst_n;
  logic apb_rst_sync_n;
  logic bridge_rst_sync_n;

  assign pair_rst_n = presetn || bridge_rst_n;

  bcf_sync2 #(
      .WIDTH(2)
  ) u_reset_sync (
      .clk  (pclk),
      .rst_n(pair_rst_n),
      .d    ({presetn, bridge_rst_n}),
      .q    ({apb_rst_sync_n, bridge_rst_sync_n})
  );

  // Acknowledge and CORE_READY
  // An APB reset alone must not hide a pending ack. A core reset reaches them through the core's own
  // flops, which clear at once and stay low for at least five clk cycles, more than two periods of
  // the fastest pclk.
  logic ack;
  logic core_ready_sync;
  logic core_ready;

  bcf_sync2 #(
      .WIDTH(2)
  ) u_sync (
      .clk  (pclk),
      .rst_n(pair_rst_n),
      .d    ({ack_async, core_ready_async}),
      .q    ({ack, core_ready_sync})
  );

  // After a short core reset the core can report ready before the bridge reset has left the
  // request flop, because that reset takes four pclk edges to come back and the core three clk
  // edges. We keep CORE_READY low until the request can be raised, or a launch in that gap would be
  // lost and the slave would wait for an acknowledge forever.
  assign core_ready = core_ready_sync && bridge_rst_sync_n;

  // Slave state
  typedef enum logic {
    APB_IDLE,
    APB_WAIT_ACK
  } apb_state_e;

  apb_state_e        state;
  apb_state_e        state_next;
  logic              live;
  logic              answered;
  logic       [13:0] word;
  logic              local_hit;
  logic              local_answer;
  logic       [31:0] local_data;
  logic              launch;
  logic              answer;
  logic              answer_error;
  logic       [31:0] answer_data;

  assign word = paddr[15:2];
  assign local_hit = word == WORD_ID || word == WORD_BRIDGE;
  assign launch = live && state == APB_IDLE && psel && !answered && !local_hit && core_ready
                && !req && !ack;

  // ID and BRIDGE
  // They are answered by the bus outputs alone, so they keep their zero wait states in the two
  // cycles after an APB reset in which the slave state is still held.
  assign local_answer = psel && !pready && local_hit;
  assign local_data = pwrite ? '0 : word == WORD_ID ? ID_VALUE : {31'd0, core_ready};

  // Core registers
  // A transfer is taken from its setup phase on. The crossing waits one more cycle after reset, for
  // live.
  always_comb begin
    state_next   = state;
    answer       = 1'b0;
    answer_error = 1'b0;
    answer_data  = '0;
    unique case (state)
      APB_IDLE: begin
        if (live && psel && !answered && !local_hit) begin
          if (!core_ready) begin
            answer       = 1'b1;
            answer_error = 1'b1;
          end else if (launch) begin
            state_next = APB_WAIT_ACK;
          end
        end
      end
      APB_WAIT_ACK: begin
        if (!core_ready) begin
          state_next   = APB_IDLE;
          answer       = 1'b1;
          answer_error = 1'b1;
        end else if (ack) begin
          state_next   = APB_IDLE;
          answer       = 1'b1;
          answer_error = ack_error;
          answer_data  = ack_error ? '0 : ack_rdata;
        end
      end
      default: state_next = APB_IDLE;
    endcase
  end

  always_ff @(posedge pclk or negedge apb_rst_sync_n) begin
    if (!apb_rst_sync_n) begin
      live     <= 1'b0;
      state    <= APB_IDLE;
      answered <= 1'b0;
    end else begin
      live     <= 1'b1;
      state    <= state_next;
      answered <= answer;
    end
  end

  // Bus outputs
  // They are low for the whole of an APB reset. The slave state never reads them, because they
  // clear between pclk edges.
  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      pready  <= 1'b0;
      prdata  <= '0;
      pslverr <= 1'b0;
    end else begin
      pready  <= local_answer || answer;
      prdata  <= local_answer ? local_data : answer_data;
      pslverr <= answer_error;
    end
  end

  // Crossing request
  always_ff @(posedge pclk or negedge bridge_rst_sync_n) begin
    if (!bridge_rst_sync_n) begin
      req <= 1'b0;
    end else if (launch) begin
      req <= 1'b1;
    end else if (ack) begin
      req <= 1'b0;
    end
  end

  // The fields follow the bus while the pair is idle and hold from the launch on. Loading them
  // without the launch as enable means a launch cut by a reset cannot leave a mix of two accesses.
  always_ff @(posedge pclk or negedge bridge_rst_sync_n) begin
    if (!bridge_rst_sync_n) begin
      req_addr  <= '0;
      req_write <= 1'b0;
      req_wdata <= '0;
      req_strb  <= '0;
    end else if (!req) begin
      req_addr  <= {word, 2'b00};
      req_write <= pwrite;
      req_wdata <= pwdata;
      req_strb  <= pstrb;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  request_held :
  assert property (@(posedge pclk) disable iff (!bridge_rst_sync_n) req && !ack |=> req);
  request_data_stable :
  assert property (@(posedge pclk) disable iff (!bridge_rst_sync_n) req && $past(
      req
  ) |-> $stable(
      {req_addr, req_write, req_wdata, req_strb}
  ));
  launch_when_idle :
  assert property (@(posedge pclk) disable iff (!bridge_rst_sync_n) launch |-> !req && !ack);
  launch_out_of_reset :
  assert property (@(posedge pclk) disable iff (!apb_rst_sync_n) launch |-> bridge_rst_sync_n);
  launch_takes_bus :
  assert property (@(posedge pclk) disable iff (!bridge_rst_sync_n)
    launch |=> req && {req_addr, req_write, req_wdata, req_strb} == $past(
      {word, 2'b00, pwrite, pwdata, pstrb}
  ));
  one_cycle_ready :
  assert property (@(posedge pclk) disable iff (!presetn) pready |=> !pready);
  ready_only_in_access :
  assert property (@(posedge pclk) disable iff (!presetn) pready |-> psel && penable);
  core_answer_on_bus :
  assert property (@(posedge pclk) disable iff (!presetn || !apb_rst_sync_n) answered |-> pready);
  one_answer :
  assert property (@(posedge pclk) disable iff (!presetn) !(local_answer && answer));
  wait_has_request :
  assert property (@(posedge pclk) disable iff (!apb_rst_sync_n || !bridge_rst_sync_n)
    state == APB_WAIT_ACK && !ack |-> req);
`endif

endmodule
