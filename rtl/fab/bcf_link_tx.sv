// Link transmitter: cell serializer with link-control words between cells
//
// A cell is taken whole from the control or data handshake at a cell boundary, control first,
// and sent one word per cycle from a registered output. A link-control word goes out in the
// first free slot between cells whenever the advertised XOFF differs from ours or the
// keepalive timer has run, so it never splits a cell. Nothing is sent before NODE_CFG.
module bcf_link_tx
  import bcf_pkg::*;
  import bcf_crc_pkg::*;
#(
    parameter type cell_t = bcf_cell_t,
    parameter type word_t = bcf_word_t,
    parameter type lcw_t  = bcf_lcw_t
) (
    input logic clk,
    input logic rst_n,

    input logic              configured,
    input logic [NODE_W-1:0] node,
    input logic [      15:0] keepalive_interval,
    input logic              up,
    input logic              peer_xoff_data,
    input logic              peer_xoff_ctl,
    input logic              xoff_data,
    input logic              xoff_ctl,

    input  logic  tx_data_valid,
    output logic  tx_data_ready,
    input  cell_t tx_data,
    input  logic  tx_ctl_valid,
    output logic  tx_ctl_ready,
    input  cell_t tx_ctl,

    output logic  tx_valid,
    output word_t tx,

    output logic sent_data,
    output logic sent_ctl,
    output logic sent_lcw
);

  // A cell already started can hold a due link-control word back by a whole cell, so the
  // timer fires this many cycles early to keep every gap inside the interval.
  localparam int unsigned KEEPALIVE_SLACK = 2 * CELL_WORDS;
  localparam int unsigned INDEX_W = $clog2(CELL_WORDS);

  typedef logic [CELL_WORDS-1:0][WORD_W-1:0] cell_words_t;

  // Keepalive timer
  logic [15:0] since_lcw;
  logic [15:0] keepalive_limit;
  logic        keepalive_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keepalive_limit <= '0;
    end else begin
      keepalive_limit <= 32'(keepalive_interval) > KEEPALIVE_SLACK
                       ? keepalive_interval - 16'(KEEPALIVE_SLACK) : '0;
    end
  end

  assign keepalive_due = keepalive_interval != '0 && since_lcw >= keepalive_limit;

  // Link-control word
  logic       sent_xoff_data;
  logic       sent_xoff_ctl;
  logic [7:0] keepalive_count;
  logic       lcw_due;
  lcw_t       lcw;

  assign lcw_due = keepalive_due || xoff_data != sent_xoff_data || xoff_ctl != sent_xoff_ctl;

  always_comb begin
    lcw           = '0;
    lcw.kind      = KIND_LINK;
    lcw.sender    = SENDER_ADAPTER;
    lcw.node      = node;
    lcw.xoff_data = xoff_data;
    lcw.xoff_ctl  = xoff_ctl;
    lcw.keepalive = keepalive_count;
    lcw.crc       = crc32_bytes12(WORD_W'(lcw));
  end

  // Serializer
  logic                      sending;
  cell_words_t               cell_words;
  logic        [INDEX_W-1:0] index;
  logic        [INDEX_W-1:0] last_index;
  logic                      last_word;
  logic                      boundary;
  logic                      ctl_ok;
  logic                      data_ok;
  logic                      take_ctl;
  logic                      take_data;
  logic                      send_lcw;

  assign last_word = sending && index == last_index;
  assign boundary  = !sending || last_word && !lcw_due;
  assign ctl_ok    = tx_ctl_valid && !peer_xoff_ctl;
  assign data_ok   = tx_data_valid && !peer_xoff_data;
  assign take_ctl  = boundary && up && ctl_ok;
  assign take_data = boundary && up && data_ok && !ctl_ok;
  assign send_lcw  = configured && !sending && lcw_due;

  assign tx_ctl_ready  = take_ctl;
  assign tx_data_ready = take_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sending    <= 1'b0;
      index      <= '0;
      last_index <= '0;
    end else if (take_ctl || take_data) begin
      sending    <= 1'b1;
      index      <= '0;
      last_index <= INDEX_W'((take_ctl ? tx_ctl.words : tx_data.words) - 1'b1);
    end else if (sending) begin
      sending <= !last_word;
      index   <= index + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take_ctl) begin
      cell_words <= cell_words_t'(tx_ctl.data);
    end else if (take_data) begin
      cell_words <= cell_words_t'(tx_data.data);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_lcw       <= '1;
      sent_xoff_data  <= 1'b0;
      sent_xoff_ctl   <= 1'b0;
      keepalive_count <= '0;
    end else if (send_lcw) begin
      since_lcw       <= '0;
      sent_xoff_data  <= xoff_data;
      sent_xoff_ctl   <= xoff_ctl;
      keepalive_count <= keepalive_count + 1'b1;
    end else if (since_lcw != '1) begin
      since_lcw <= since_lcw + 1'b1;
    end
  end

  // Output register
  logic              tx_start;
  logic [WORD_W-1:0] tx_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid <= 1'b0;
      tx_start <= 1'b0;
    end else begin
      tx_valid <= sending || send_lcw;
      tx_start <= sending ? index == '0 : send_lcw;
    end
  end

  always_ff @(posedge clk) begin
    if (sending) begin
      tx_word <= cell_words[index];
    end else if (send_lcw) begin
      tx_word <= WORD_W'(lcw);
    end
  end

  always_comb begin
    tx       = '0;
    tx.data  = tx_word;
    tx.start = tx_start;
  end

  assign sent_data = take_data;
  assign sent_ctl  = take_ctl;
  assign sent_lcw  = send_lcw;

  // Assertions
`ifndef SYNTHESIS
  // Lint takes disable iff for a synchronous use of the asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  ctl_words_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_ctl_valid |-> 32'(tx_ctl.words) inside {[2 : CELL_WORDS]});
  data_words_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_data_valid |-> 32'(tx_data.words) inside {[2 : CELL_WORDS]});
  control_before_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_data |-> !(tx_ctl_valid && !peer_xoff_ctl));
  no_cell_under_xoff :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(take_data && peer_xoff_data) && !(take_ctl && peer_xoff_ctl));
  cells_unbroken :
  assert property (@(posedge clk) disable iff (!rst_n) sending |=> tx_valid);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
