// APB4 slave and the APB side of the register crossing
//
// ID and BRIDGE are answered here. Every other access is handed to the core over a four-phase
// request/acknowledge pair, with address and data held steady in flops while the request is up. The core
// side answers with read data and an error flag. An access ends with PSLVERR when the core is not ready at
// its start or falls out of ready while it waits.
module bcf_regs_apb #(
    parameter logic [31:0] ID_VALUE = 32'hbcf0_0100
) (
    input logic pclk,
    input logic presetn,

    input  logic [15:0] paddr,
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

  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_BRIDGE = 16'h0004;

  logic ack;
  logic core_ready;

  bcf_sync2 #(
      .WIDTH(2)
  ) u_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .d    ({ack_async, core_ready_async}),
      .q    ({ack, core_ready})
  );

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_WAIT_ACK,
    APB_WAIT_RELEASE
  } apb_state_e;

  apb_state_e state;
  logic       access;
  logic       local_hit;

  // The access phase starts with psel and penable; a new core request waits for the last ack to drop
  assign access = psel && penable;
  assign local_hit = paddr == ADDR_ID || paddr == ADDR_BRIDGE;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      state <= APB_IDLE;
      req <= 1'b0;
      req_addr <= '0;
      req_write <= 1'b0;
      req_wdata <= '0;
      req_strb <= '0;
      pready <= 1'b0;
      prdata <= '0;
      pslverr <= 1'b0;
    end else begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= '0;
      unique case (state)
        APB_IDLE: begin
          if (access && !pready) begin
            if (local_hit) begin
              pready  <= 1'b1;
              prdata  <= paddr == ADDR_ID ? ID_VALUE : {31'd0, core_ready};
              pslverr <= pwrite;
            end else if (!core_ready) begin
              pready  <= 1'b1;
              pslverr <= 1'b1;
            end else if (!ack) begin
              state <= APB_WAIT_ACK;
              req <= 1'b1;
              req_addr <= paddr;
              req_write <= pwrite;
              req_wdata <= pwdata;
              req_strb <= pstrb;
            end
          end
        end
        APB_WAIT_ACK: begin
          if (!core_ready) begin
            state <= APB_WAIT_RELEASE;
            req <= 1'b0;
            pready <= 1'b1;
            pslverr <= 1'b1;
          end else if (ack) begin
            state <= APB_WAIT_RELEASE;
            req <= 1'b0;
            pready <= 1'b1;
            pslverr <= ack_error;
            prdata <= ack_error ? '0 : ack_rdata;
          end
        end
        APB_WAIT_RELEASE: begin
          if (!ack) begin
            state <= APB_IDLE;
          end
        end
        default: state <= APB_IDLE;
      endcase
    end
  end

  // Assertions
`ifndef SYNTHESIS
  request_held :
  assert property (@(posedge pclk) disable iff (!presetn) req && !ack |=> req || !core_ready);
  request_data_stable :
  assert property (@(posedge pclk) disable iff (!presetn) req && $past(
      req
  ) |-> $stable(
      {req_addr, req_write, req_wdata, req_strb}
  ));
  one_cycle_ready :
  assert property (@(posedge pclk) disable iff (!presetn) pready |=> !pready);
  ready_only_in_access :
  assert property (@(posedge pclk) disable iff (!presetn) pready |-> psel && penable);
`endif

endmodule
