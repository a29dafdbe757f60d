// bcf_ctl outgoing message rate under small-packet traffic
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

  `include "tb_ctl_dut.svh"

  // Source queues in front of the two inputs. Every message is unique: a grant carries a serial number in
  // its reserved bits, the other messages are vectors numbered in their remaining bits.
  typedef struct {
    logic [MSG_W-1:0]  msg;
    logic [NODE_W-1:0] node;
    int unsigned       offered;
  } pending_t;

  pending_t grant_source[$];
  pending_t other_source[$];
  int unsigned expected[2][NODES][$];
  int unsigned offered_at[2][NODES][$];
  int unsigned serial = 0;
  int unsigned offered_count = 0;
  int unsigned taken_window = 0;
  int unsigned delivered = 0;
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

  function automatic logic [MSG_W-1:0] new_other();
    logic [MSG_W-1:0] message;
    message = {1'b1, (MSG_W - 1)'(serial)};
    serial++;
    return message;
  endfunction

  // Offered load: a whole number of messages per cycle and one more with the remaining probability
  task automatic offer(input int unsigned rate, input bit is_grant);
    int unsigned count;
    pending_t entry;
    count = rate / 1000 + ($urandom_range(999) < rate % 1000 ? 1 : 0);
    repeat (count) begin
      entry.node = random_destination();
      entry.msg = is_grant ? new_grant() : new_other();
      entry.offered = cycle;
      if (is_grant) grant_source.push_back(entry);
      else other_source.push_back(entry);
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
      status_msg_valid = other_source.size() != 0;
      if (status_msg_valid) begin
        status_msg.node = other_source[0].node;
        status_msg.msg  = other_source[0].msg;
      end
      if (grant_source.size() + other_source.size() > backlog_max) begin
        backlog_max = grant_source.size() + other_source.size();
      end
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
        offered_at[0][status_msg.node].push_back(other_source[0].offered);
        void'(other_source.pop_front());
        if (window) taken_window++;
      end
      if (ctl_cell_valid && ctl_cell_ready) check_cell(ctl_cell);
    end
  end

  // Every message arrives once, in order per input and destination, grants first in a cell
  task automatic check_cell(input bcf_cell_t sent);
    bcf_cell_hdr_t header;
    int unsigned messages;
    bit seen_other;
    header   = sent.data[WORD_W-1:0];
    messages = header.len / 4;
    if (window) control_bytes += WORD_BYTES * sent.words;
    if (header.kind != KIND_CONTROL || header.src != OWN_NODE || header.dst == OWN_NODE
        || messages == 0 || messages > MSGS_PER_CELL || sent.words != 1 + (header.len + 15) / 16) begin
      fail($sformatf("bad control cell header %h words %0d", header, sent.words));
      return;
    end
    seen_other = 1'b0;
    for (int index = 0; index < int'(messages); index++) begin
      logic [MSG_W-1:0] seen;
      bcf_msg_grant_t as_grant;
      int unsigned kind;
      seen = sent.data[WORD_W+MSG_W*index+:MSG_W];
      as_grant = seen;
      kind = !as_grant.vector && as_grant.kind == MSG_GRANT ? 1 : 0;
      if (kind == 1 && seen_other) fail("grant behind another message");
      if (kind == 0) seen_other = 1'b1;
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
    csr.gather_wait = 12'd64;
    status_msg_valid = 1'b0;
    grant_msg_valid = 1'b0;
    status_msg = '0;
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
    $display(
        "rate: control cells %0.1f bytes per cycle, %0.2f%% of the %0d links' %0d bytes per cycle",
        real'(control_bytes) / real'(WINDOW), 100.0 * share, LINKS, WORD_BYTES * LINKS);
    if (taken_rate < offered_rate * 0.99) begin
      fail($sformatf("took %0.3f messages per cycle, %0.3f offered", taken_rate, offered_rate));
    end
    foreach (expected[kind, node]) begin
      if (expected[kind][node].size() != 0) begin
        unsent += expected[kind][node].size();
      end
    end
    if (unsent != 0) fail($sformatf("%0d messages taken and never sent", unsent));
    if (grant_source.size() + other_source.size() != 0) begin
      fail($sformatf(
           "%0d messages still not taken after the drain", grant_source.size() + other_source.size()
           ));
    end
    read_counter('hC, counter_value);
    if (counter_value != 0) fail($sformatf("%0d messages dropped at full nodes", counter_value));
    read_counter('h10, counter_value);
    if (counter_value != 0) fail($sformatf("%0d messages aged out", counter_value));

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
