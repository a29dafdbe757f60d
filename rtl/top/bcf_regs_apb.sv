// APB4 slave and the APB side of the register crossing
//
// ID and BRIDGE are decoded in the setup phase and answered without wait states. Every other access is
// handed to the core over a four-phase request/acknowledge pair. The request and its address and data
// sit in the bridge reset domain, which follows the core reset and not presetn, so an access cut by an
// APB reset still completes in the core and the next access waits until the pair is idle again.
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

  // Synchronizers, in the bridge domain so that an APB reset does not hide a pending ack
  logic ack;
  logic core_ready;

  bcf_sync2 #(
      .WIDTH(2)
  ) u_sync (
      .clk  (pclk),
      .rst_n(bridge_rst_n),
      .d    ({ack_async, core_ready_async}),
      .q    ({ack, core_ready})
  );

  // Slave state
  typedef enum logic {
    APB_IDLE,
    APB_WAIT_ACK
  } apb_state_e;

  apb_state_e        state;
  logic              live;
  logic       [13:0] word;
  logic              local_hit;
  logic              launch;

  assign word = paddr[15:2];
  assign local_hit = word == WORD_ID || word == WORD_BRIDGE;
  assign launch = live && state == APB_IDLE && psel && !pready && !local_hit && core_ready
                && !req && !ack;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  // A transfer is taken from its setup phase on, so a local register is ready in the first access
  // cycle. The crossing waits one more cycle after reset, for live.
  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      state   <= APB_IDLE;
      pready  <= 1'b0;
      prdata  <= '0;
      pslverr <= 1'b0;
    end else begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= '0;
      unique case (state)
        APB_IDLE: begin
          if (psel && !pready) begin
            if (local_hit) begin
              pready <= 1'b1;
              if (!pwrite) begin
                prdata <= word == WORD_ID ? ID_VALUE : {31'd0, core_ready};
              end
            end else if (!core_ready) begin
              pready  <= 1'b1;
              pslverr <= 1'b1;
            end else if (launch) begin
              state <= APB_WAIT_ACK;
            end
          end
        end
        APB_WAIT_ACK: begin
          if (!core_ready) begin
            state   <= APB_IDLE;
            pready  <= 1'b1;
            pslverr <= 1'b1;
          end else if (ack) begin
            state   <= APB_IDLE;
            pready  <= 1'b1;
            pslverr <= ack_error;
            prdata  <= ack_error ? '0 : ack_rdata;
          end
        end
        default: state <= APB_IDLE;
      endcase
    end
  end

  // Crossing request, raised at launch and dropped once the core has answered
  always_ff @(posedge pclk or negedge bridge_rst_n) begin
    if (!bridge_rst_n) begin
      req       <= 1'b0;
      req_addr  <= '0;
      req_write <= 1'b0;
      req_wdata <= '0;
      req_strb  <= '0;
    end else if (launch) begin
      req       <= 1'b1;
      req_addr  <= {word, 2'b00};
      req_write <= pwrite;
      req_wdata <= pwdata;
      req_strb  <= pstrb;
    end else if (ack) begin
      req <= 1'b0;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  request_held :
  assert property (@(posedge pclk) disable iff (!bridge_rst_n) req && !ack |=> req);
  request_data_stable :
  assert property (@(posedge pclk) disable iff (!bridge_rst_n) req && $past(
      req
  ) |-> $stable(
      {req_addr, req_write, req_wdata, req_strb}
  ));
  launch_when_idle :
  assert property (@(posedge pclk) disable iff (!bridge_rst_n) launch |-> !req && !ack);
  one_cycle_ready :
  assert property (@(posedge pclk) disable iff (!presetn) pready |=> !pready);
  ready_only_in_access :
  assert property (@(posedge pclk) disable iff (!presetn) pready |-> psel && penable);
  wait_has_request :
  assert property (@(posedge pclk) disable iff (!presetn || !bridge_rst_n)
    state == APB_WAIT_ACK && !ack |-> req);
`endif

endmodule
