// bcf_ctl message rates under small-packet traffic, both ways
module tb_ctl_rate;
  import bcf_pkg::*;

  localparam logic [NODE_W-1:0] OWN_NODE = 6'd9;
  localparam logic [INC_W-1:0] OWN_INC = 2'd2;
  localparam int unsigned WARMUP = 2000;
  localparam int unsigned WINDOW = 100000;
  localparam int unsigned DRAIN = 5000;

  // Offered rates in messages per thousand cycles, from plusargs
  int unsigned grant_rate;
  int unsigned other_rate;
  int unsigned gather_wait;

  `include "tb_ctl_dut.svh"

  // Source queues in front of the three inputs. Every message is unique: a grant carries a serial number
  // in its reserved bits, the other messages are vectors numbered in their remaining bits, with bit 0
  // telling the lane.
  typedef struct {
    logic [MSG_W-1:0]  msg;
    logic [NODE_W-1:0] node;
    int unsigned       offered;
  } pending_t;

  pending_t grant_source[$];
  pending_t other_source[MSG_LANES][$];
  // Kind 0 and 2 are the two lanes of other messages, kind 1 the grants
  int unsigned expected[3][NODES][$];
  int unsigned offered_at[3][NODES][$];
  int unsigned serial = 0;
  int unsigned offered_count = 0;
  int unsigned taken_window = 0;
  int unsigned delivered = 0;
  // The filler that ends our announcing toward a node, once per node as the last message of a cell
  bit filler_seen[NODES];
  int unsigned fillers = 0;
  int unsigned oldest = 0;
  int unsigned backlog_max = 0;
  longint unsigned control_bytes = 0;
  logic offering = 1'b0;
  logic window = 1'b0;

  function automatic logic [NODE_W-1:0] random_destination();
    logic [NODE_W-1:0] node;
    node = NODE_W'($urandom_range(NODES - 2));
    return node >= OWN_NODE ? node + 1'b1 : node;
  endfunction

  function automatic logic [MSG_W-1:0] new_grant();
    bcf_msg_grant_t message;
    message = '0;
    message.kind = MSG_GRANT;
    message.port = PORT_W'($urandom);
    message.tc = CLASS_W'($urandom);
    message.cells_m1 = 4'($urandom);
    message.rsvd = 17'(serial);
    serial++;
    return message;
  endfunction

  function automatic logic [MSG_W-1:0] new_other(input int lane);
    logic [MSG_W-1:0] message;
    message = {1'b1, (MSG_W - 2)'(serial), 1'(lane)};
    serial++;
    return message;
  endfunction

  int unsigned next_lane = 0;

  // Offered load: a whole number of messages per cycle and one more with the remaining probability
  task automatic offer(input int unsigned rate, input bit is_grant);
    int unsigned count;
    pending_t entry;
    count = rate / 1000 + ($urandom_range(999) < rate % 1000 ? 1 : 0);
    repeat (count) begin
      entry.node = random_destination();
      entry.msg = is_grant ? new_grant() : new_other(next_lane);
      entry.offered = cycle;
      if (is_grant) grant_source.push_back(entry);
      else begin
        other_source[next_lane].push_back(entry);
        next_lane = 1 - next_lane;
      end
      offered_count++;
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      if (offering) begin
        offer(grant_rate, 1'b1);
        offer(other_rate, 1'b0);
      end
      grant_msg_valid = grant_source.size() != 0;
      if (grant_msg_valid) begin
        grant_msg.node = grant_source[0].node;
        grant_msg.msg  = grant_source[0].msg;
      end
      status_msg_valid = other_source[0].size() != 0;
      if (status_msg_valid) begin
        status_msg.node = other_source[0][0].node;
        status_msg.msg  = other_source[0][0].msg;
      end
      lane_status_valid = other_source[1].size() != 0;
      if (lane_status_valid) begin
        lane_status_msg.node = other_source[1][0].node;
        lane_status_msg.msg  = other_source[1][0].msg;
      end
      if (backlog() > backlog_max) backlog_max = backlog();
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (grant_msg_valid && grant_msg_ready) begin
        expected[1][grant_msg.node].push_back(grant_msg.msg);
        offered_at[1][grant_msg.node].push_back(grant_source[0].offered);
        void'(grant_source.pop_front());
        if (window) taken_window++;
      end
      if (status_msg_valid && status_msg_ready) begin
        expected[0][status_msg.node].push_back(status_msg.msg);
        offered_at[0][status_msg.node].push_back(other_source[0][0].offered);
        void'(other_source[0].pop_front());
        if (window) taken_window++;
      end
      if (lane_status_valid && lane_status_ready) begin
        expected[2][lane_status_msg.node].push_back(lane_status_msg.msg);
        offered_at[2][lane_status_msg.node].push_back(other_source[1][0].offered);
        void'(other_source[1].pop_front());
        if (window) taken_window++;
      end
      if (ctl_cell_valid && ctl_cell_ready) check_cell(ctl_cell);
    end
  end

  function automatic int unsigned backlog();
    return grant_source.size() + other_source[0].size() + other_source[1].size();
  endfunction

  // Every message arrives once, in order per input and destination, grants first in a cell and then
  // the lanes in turn
  task automatic check_cell(input bcf_cell_t sent);
    bcf_cell_hdr_t header;
    int unsigned messages;
    int unsigned last_place;
    header   = sent.data[WORD_W-1:0];
    messages = header.len / 4;
    if (window) control_bytes += WORD_BYTES * sent.words;
    if (header.kind != KIND_CONTROL || header.src != OWN_NODE || header.dst == OWN_NODE
        || messages == 0 || messages > MSGS_PER_CELL || sent.words != 1 + (header.len + 15) / 16) begin
      fail($sformatf("bad control cell header %h words %0d", header, sent.words));
      return;
    end
    last_place = 0;
    for (int index = 0; index < int'(messages); index++) begin
      logic [MSG_W-1:0] seen;
      bcf_msg_grant_t as_grant;
      int unsigned kind;
      int unsigned place;
      seen = sent.data[WORD_W+MSG_W*index+:MSG_W];
      if (seen == '0 && index == int'(messages) - 1 && !filler_seen[header.dst] && !header.announce) begin
        filler_seen[header.dst] = 1'b1;
        fillers++;
        break;
      end
      as_grant = seen;
      kind = !as_grant.vector && as_grant.kind == MSG_GRANT ? 1 : seen[0] ? 2 : 0;
      // Place in the cell: grants, lane 0, lane 1
      place = kind == 1 ? 0 : kind == 0 ? 1 : 2;
      if (place < last_place) fail($sformatf("message %h out of its place in the cell", seen));
      last_place = place;
      if (expected[kind][header.dst].size() == 0 || expected[kind][header.dst][0] != seen) begin
        fail($sformatf("node %0d message %h out of order or not expected", header.dst, seen));
        return;
      end
      if (cycle - offered_at[kind][header.dst][0] > oldest) begin
        oldest = cycle - offered_at[kind][header.dst][0];
      end
      void'(expected[kind][header.dst].pop_front());
      void'(offered_at[kind][header.dst].pop_front());
      delivered++;
    end
  endtask

  // Receive side: cells from random peers on the 12 links at the same mix and rate
  int unsigned rx_offered = 0;
  int unsigned rx_taken_window = 0;
  int unsigned rx_wanted[logic [NODE_W+MSG_W-1:0]];
  logic [LINKS-1:0] rx_done = '0;
  real rx_budget = 0.0;

  function automatic bcf_cell_t new_rx_cell(input int unsigned messages);
    bcf_cell_hdr_t header;
    bcf_cell_t built;
    header = '0;
    header.kind = KIND_CONTROL;
    header.src = random_destination();
    header.dst = OWN_NODE;
    header.dst_inc = OWN_INC;
    header.answer = 1'b1;
    header.len = PAYLOAD_W'(4 * messages);
    built = '0;
    built.words = WORDS_W'(1 + (4 * messages + 15) / 16);
    built.data[WORD_W-1:0] = header;
    for (int index = 0; index < int'(messages); index++) begin
      logic            [MSG_W-1:0] message;
      bcf_msg_vector_t             vector;
      if ($urandom_range(grant_rate + other_rate - 1) < grant_rate) begin
        message = new_grant();
        message[16:0] = '0;
      end else begin
        // A status of 3 in either entry is malformed, so the random ones are folded onto 0 to 2
        vector = bcf_msg_vector_t'({1'b1, 31'($urandom)});
        vector.odd.status = bcf_status_e'(vector.odd.status % 3);
        vector.even.status = bcf_status_e'(vector.even.status % 3);
        message = vector;
      end
      built.data[WORD_W+MSG_W*index+:MSG_W] = message;
      rx_wanted[{header.src, message}]++;
    end
    return built;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      if (offering) rx_budget += real'(grant_rate + other_rate) / 1000.0;
      for (int link = 0; link < LINKS; link++) begin
        int unsigned messages;
        if (rx_done[link]) rx_ctl_valid[link] = 1'b0;
        messages = $urandom_range(1, MSGS_PER_CELL);
        if (!rx_ctl_valid[link] && offering && rx_budget >= real'(messages)) begin
          rx_budget -= real'(messages);
          rx_offered += messages;
          rx_ctl[link] = new_rx_cell(messages);
          rx_ctl_valid[link] = 1'b1;
        end
      end
    end
  end

  task automatic rx_delivered(input bcf_msg_t message);
    if (!rx_wanted.exists({message.node, message.msg}) || rx_wanted[{message.node, message.msg}] == 0)
    begin
      fail($sformatf("message %h from %0d not expected", message.msg, message.node));
      return;
    end
    rx_wanted[{message.node, message.msg}]--;
    if (window) rx_taken_window++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      rx_done <= rx_ctl_valid & rx_ctl_ready;
      if (grant_valid && grant_ready) rx_delivered(grant);
      if (lane_grant_valid && lane_grant_ready) rx_delivered(lane_grant);
      if (credit_msg_valid && credit_msg_ready) rx_delivered(credit_msg);
      if (lane_credit_valid && lane_credit_ready) rx_delivered(lane_credit_msg);
    end
  end

  logic [63:0] counter_value;

  task automatic read_counter(input int unsigned index, output logic [63:0] value);
    tbl_req_valid <= 1'b1;
    tbl_req.table_id <= TABLE_CTL_COUNTERS;
    tbl_req.index <= 16'(index);
    tbl_req.write <= 1'b0;
    @(negedge clk);
    tbl_req_valid <= 1'b0;
    #0.5;
    while (!tbl_rsp_valid) begin
      @(negedge clk);
      #0.5;
    end
    value = tbl_rsp.rdata;
  endtask

  real offered_rate;
  real taken_rate;
  real share;
  int unsigned unsent = 0;

  initial begin
    if (!$value$plusargs("grant_rate=%d", grant_rate)) grant_rate = 950;
    if (!$value$plusargs("other_rate=%d", other_rate)) other_rate = 1250;
    csr = '0;
    csr.node = OWN_NODE;
    csr.incarnation = OWN_INC;
    csr.classes8 = 1'b1;
    csr.enable = 1'b1;
    if (!$value$plusargs("gather_wait=%d", gather_wait)) gather_wait = 64;
    csr.gather_wait = 12'(gather_wait);
    status_msg_valid = 1'b0;
    lane_status_valid = 1'b0;
    grant_msg_valid = 1'b0;
    status_msg = '0;
    lane_status_msg = '0;
    lane_grant_ready = 1'b1;
    lane_credit_ready = 1'b1;
    grant_msg = '0;
    reach_vec = '1;
    ctl_cell_ready = 1'b1;
    rx_ctl_valid = '0;
    rx_ctl = '0;
    grant_ready = 1'b1;
    credit_msg_ready = 1'b1;
    tbl_req_valid = 1'b0;
    tbl_req = '0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    offering = 1'b1;
    repeat (WARMUP) @(negedge clk);
    window = 1'b1;
    repeat (WINDOW) @(negedge clk);
    window   = 1'b0;
    offering = 1'b0;
    repeat (DRAIN) @(negedge clk);

    // The input keeps up when it takes what is offered, within the spread of the random offer
    offered_rate = real'(grant_rate + other_rate) / 1000.0;
    taken_rate = real'(taken_window) / real'(WINDOW);
    share = real'(control_bytes) / real'(WINDOW) / real'(WORD_BYTES * LINKS);
    $display("rate: offered %0.3f messages per cycle, taken %0.3f over %0d cycles, %0d delivered",
             offered_rate, taken_rate, WINDOW, delivered);
    $display("rate: largest backlog %0d messages, oldest message sent %0d cycles after its offer",
             backlog_max, oldest);
    $display("rate: %0d fillers ended our announcing", fillers);
    $display(
        "rate: control cells %0.1f bytes per cycle, %0.2f%% of the %0d links' %0d bytes per cycle",
        real'(control_bytes) / real'(WINDOW), 100.0 * share, LINKS, WORD_BYTES * LINKS);
    if (taken_rate < offered_rate * 0.99) begin
      fail($sformatf("took %0.3f messages per cycle, %0.3f offered", taken_rate, offered_rate));
    end
    $display("rate: received %0.3f messages per cycle on the four lanes, %0d offered in all",
             real'(rx_taken_window) / real'(WINDOW), rx_offered);
    if (real'(rx_taken_window) / real'(WINDOW) < offered_rate * 0.99) begin
      fail($sformatf("handed on %0.3f messages per cycle, %0.3f offered",
                     real'(rx_taken_window) / real'(WINDOW), offered_rate));
    end
    foreach (rx_wanted[key]) begin
      if (rx_wanted[key] != 0) begin
        fail($sformatf("%0d received messages never handed on", rx_wanted[key]));
        break;
      end
    end
    foreach (expected[kind, node]) begin
      if (expected[kind][node].size() != 0) begin
        unsent += expected[kind][node].size();
      end
    end
    if (unsent != 0) fail($sformatf("%0d messages taken and never sent", unsent));
    if (backlog() != 0) fail($sformatf("%0d messages still not taken after the drain", backlog()));
    read_counter('hC, counter_value);
    if (counter_value != 0) fail($sformatf("%0d messages dropped at full nodes", counter_value));
    read_counter('h10, counter_value);
    if (counter_value != 0) fail($sformatf("%0d messages aged out", counter_value));
    read_counter('h11, counter_value);
    if (counter_value != 0) fail($sformatf("%0d received messages found a full queue", counter_value));
    read_counter('h12, counter_value);
    if (counter_value != 0) fail($sformatf("%0d received messages aged out", counter_value));

    if (errors == 0) $display("PASS");
    else begin
      $display("FAIL %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(2 * (WARMUP + WINDOW + DRAIN) + 200000);
    $display("FAIL watchdog");
    $fatal(1);
  end

endmodule
