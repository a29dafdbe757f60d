// Remote adapter played by the testbench, for the control path toward one peer
module tb_top_remote
  import bcf_pkg::*;
  import tb_top_pkg::*;
#(
    parameter logic [NODE_W-1:0] NODE = 6'd1
) (
    input logic              clk,
    input logic [NODE_W-1:0] own_node
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned LOCAL_VOQS = 1 << LOCAL_VOQ_W;
  // A cell at least this often keeps the announce and answer exchange going
  localparam int unsigned CELL_PERIOD = 200;

  // Controls, set by the test
  bit active = 1'b0;
  int unsigned control_bound = 5120;

  // Incarnation state, as an adapter keeps it toward the node under test
  logic [INC_W-1:0] incarnation = 2'd1;
  bit announcing = 1'b1;
  bit answering = 1'b0;
  bit holding = 1'b0;
  longint unsigned hold_end = 0;
  bit node_known = 1'b0;
  logic [INC_W-1:0] node_inc = '0;
  // First cycle in which a cell left without announce since announcing ended
  longint unsigned quiet_since = 0;

  // Grant cells sent to each of the node's VOQs toward us under the present incarnation
  int unsigned granted[LOCAL_VOQS];
  logic [MSG_W-1:0] outgoing[$];
  longint unsigned last_cell = 0;
  int unsigned next_link = 0;
  longint unsigned cycle = 0;

  // What the node reported to us under the present incarnation
  longint unsigned restart_cycle = 0;
  int unsigned restarts = 0;
  int unsigned vector_messages = 0;
  int unsigned last_vector_index = 0;
  longint unsigned last_vector_cycle = 0;
  int unsigned reports_ahead = 0;

  // An armed restart goes out on the first vector message with an index from restart_index to
  // restart_index + 7, which is while the node's walk reads our VOQs
  bit restart_armed = 1'b0;
  int unsigned restart_index = 0;

  clocking cb @(posedge clk);
    default input #1step;
  endclocking

  function automatic void send_cell();
    logic [CELL_W-1:0] cell_data;
    bcf_cell_hdr_t header;
    int unsigned count;
    cell_data = '0;
    count = 0;
    while (outgoing.size() != 0 && count < MSGS_PER_CELL) begin
      cell_data[8*(WORD_BYTES+4*count)+:MSG_W] = outgoing.pop_front();
      count++;
    end

    // A filler keeps a cell with nothing to say legal
    if (count == 0) count = 1;
    header = '0;
    header.kind = KIND_CONTROL;
    header.src = NODE;
    header.dst = own_node;
    header.src_inc = incarnation;
    header.dst_inc = node_known ? node_inc : '0;
    header.len = PAYLOAD_W'(4 * count);
    header.announce = announcing;
    header.answer = answering;
    cell_data[WORD_W-1:0] = header;
    header.crc = cell_crc(cell_data, cell_words(header.len));
    cell_data[WORD_W-1:0] = header;
    injected_cells[next_link].push_back(cell_data);
    next_link = (next_link + 1) % LINKS;
    last_cell = cycle;
    if (!announcing && quiet_since == 0) quiet_since = cycle;
  endfunction

  // A report runs ahead when it counts more grant cells than we sent under this incarnation
  function automatic void check_report(input string what, input int unsigned local_voq,
                                       input logic [GCOUNT_W-1:0] received);
    logic [GCOUNT_W-1:0] ahead;
    ahead = received - GCOUNT_W'(granted[local_voq]);
    if (ahead == 0 || ahead >= 512) return;
    reports_ahead++;
    if (reports_ahead > 10) return;
    check(1'b0, $sformatf(
          "%s of local VOQ %0d (port %0d class %0d) with dst_inc %0d is %0d, %0d cells granted under that incarnation, %0d cycles after the restart was sent",
          what, local_voq, local_voq / CLASSES, local_voq % CLASSES, incarnation, received,
          granted[local_voq], cycle - restart_cycle));
  endfunction

  function automatic void take_control(input logic [CELL_W-1:0] cell_data);
    bcf_cell_hdr_t header;
    bcf_msg_vector_t vector;
    bcf_msg_status_t status;
    bcf_msg_return_t give_back;
    logic [MSG_W-1:0] message;
    int unsigned local_voq;
    header = cell_data[WORD_W-1:0];
    node_known = 1'b1;
    node_inc = header.src_inc;
    if (header.answer && header.dst_inc == incarnation && announcing && !holding) begin
      holding  = 1'b1;
      hold_end = cycle + control_bound;
    end
    answering = header.announce;
    if (header.dst_inc != incarnation) return;
    for (int index = 0; index < int'(header.len) / 4; index++) begin
      message = cell_message(cell_data, index);
      if (message == '0) continue;
      vector = message;
      status = message;
      give_back = message;
      if (vector.vector) begin
        local_voq = 2 * int'(vector.index);
        check_report("vector entry received count", local_voq, vector.even.received);
        check_report("vector entry received count", local_voq + 1, vector.odd.received);
        vector_messages++;
        last_vector_index = int'(vector.index);
        last_vector_cycle = cycle;

        // The rest of this cell was built for the incarnation before the restart
        if (restart_armed && vector.index >= restart_index && vector.index < restart_index + 8) begin
          restart_armed = 1'b0;
          restart();
          return;
        end
      end else if (status.kind == MSG_STATUS) begin
        check_report("status received count", int'({status.port, status.tc}), status.received);
      end else if (give_back.kind == MSG_RETURN) begin
        check_report("returned total", int'({give_back.port, give_back.tc}), give_back.total);
      end
    end
  endfunction

  // A core reset of the remote adapter, which comes back one incarnation on
  function automatic void restart();
    incarnation++;
    announcing = 1'b1;
    answering = 1'b0;
    holding = 1'b0;
    node_known = 1'b0;
    quiet_since = 0;
    foreach (granted[local_voq]) granted[local_voq] = 0;
    outgoing.delete();
    vector_messages = 0;
    restarts++;
    restart_cycle = cycle;
    $display("[%0t] remote node %0d restarts with incarnation %0d after vector index %0d", $realtime,
             NODE, incarnation, last_vector_index);
    send_cell();
  endfunction

  // Grants of the given cells to every VOQ of the node toward us
  function automatic void grant_all(input int unsigned cells);
    bcf_msg_grant_t grant;
    for (int local_voq = 0; local_voq < LOCAL_VOQS; local_voq++) begin
      grant = '0;
      grant.kind = MSG_GRANT;
      grant.port = PORT_W'(local_voq / CLASSES);
      grant.tc = CLASS_W'(local_voq % CLASSES);
      grant.cells_m1 = 4'(cells - 1);
      outgoing.push_back(grant);
      granted[local_voq] += cells;
    end
  endfunction

  function automatic void arm_restart(input int unsigned index);
    restart_armed = 1'b1;
    restart_index = index;
  endfunction

  initial begin
    logic [CELL_W-1:0] cell_data;
    bcf_cell_hdr_t header;
    foreach (granted[local_voq]) granted[local_voq] = 0;
    forever begin
      @(cb);
      cycle++;
      while (remote_cells.size() != 0) begin
        cell_data = remote_cells.pop_front();
        header = cell_data[WORD_W-1:0];
        if (header.dst == NODE && header.kind == KIND_CONTROL && active) take_control(cell_data);
      end
      if (holding && cycle >= hold_end) begin
        holding = 1'b0;
        announcing = 1'b0;
      end
      if (active && (outgoing.size() != 0 || cycle - last_cell >= CELL_PERIOD)) send_cell();
    end
  end

endmodule
