// Ingress packet source and egress checker of the top-level testbench
module tb_top_stream
  import bcf_pkg::*;
  import tb_top_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic          [NODE_W-1:0] own_node,
    output logic                       s_axis_tvalid,
    input  logic                       s_axis_tready,
    output logic                       s_axis_tlast,
    output logic          [DATA_W-1:0] s_axis_tdata,
    output logic          [KEEP_W-1:0] s_axis_tkeep,
    output bcf_in_user_t               s_axis_tuser,
    input  logic                       m_axis_tvalid,
    output logic                       m_axis_tready,
    input  logic                       m_axis_tlast,
    input  logic          [DATA_W-1:0] m_axis_tdata,
    input  logic          [KEEP_W-1:0] m_axis_tkeep,
    input  logic          [PORT_W-1:0] m_axis_tdest,
    input  bcf_out_user_t              m_axis_tuser
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned FLOWS_HERE = PORTS * CLASSES;

  // Controls, set by the test
  bit run = 1'b0;
  int unsigned load_percent = 30;
  int unsigned ready_percent = 85;
  int unsigned length_min = PKT_MIN;
  int unsigned length_max = 700;
  int unsigned gap_percent = 10;
  bit loss_allowed = 1'b0;
  int unsigned next_length = 0;
  bit long_packets = 1'b1;
  int unsigned class_limit = CLASSES;
  int unsigned class_first = 0;
  int unsigned port_limit = PORTS;
  bit mcast = 1'b0;
  logic [GROUP_W-1:0] mcast_group = '0;
  bit mcast_to_self = 1'b0;

  // Statistics
  int unsigned sent = 0;
  int unsigned sent_bad_length = 0;
  int unsigned aborted = 0;
  int unsigned delivered = 0;
  int unsigned lost = 0;
  int unsigned losses_seen = 0;
  int unsigned written_off = 0;
  int unsigned sent_mcast = 0;
  int unsigned delivered_mcast = 0;
  int unsigned next_id = 1;

  clocking cb @(posedge clk);
    default input #1step output #0.1;
    input s_axis_tready, m_axis_tvalid, m_axis_tlast, m_axis_tdata, m_axis_tkeep, m_axis_tdest;
    input m_axis_tuser, rst_n;
    output s_axis_tvalid, s_axis_tlast, s_axis_tdata, s_axis_tkeep, s_axis_tuser, m_axis_tready;
  endclocking

  // Packets accepted by the ingress and not yet delivered, per {port, class}
  int unsigned expected[FLOWS_HERE][$];
  int unsigned length_of[int unsigned];
  int unsigned flow_of[int unsigned];
  bit mcast_of[int unsigned];
  int unsigned expected_mcast[FLOWS_HERE][$];

  // Packet being sent
  bit in_packet = 1'b0;
  bit valid_out = 1'b0;
  int unsigned packet_id = 0;
  int unsigned packet_len = 0;
  int unsigned packet_beat = 0;
  bcf_in_user_t packet_user;

  // Packet being received
  logic [7:0] rx_bytes[$];
  bit rx_open = 1'b0;
  logic [PORT_W-1:0] rx_dest;
  bcf_out_user_t rx_user;
  bit stall_seen = 1'b0;
  logic stall_last;
  logic [DATA_W-1:0] stall_data;
  logic [KEEP_W-1:0] stall_keep;
  logic [PORT_W-1:0] stall_dest;
  bcf_out_user_t stall_user;
  bit ready_out = 1'b0;

  function automatic int unsigned beat_count(input int unsigned len);
    return (len + BEAT_BYTES - 1) / BEAT_BYTES;
  endfunction

  // Drop everything in flight, as the core does at its reset
  function automatic void core_reset();
    if (in_packet) aborted++;
    in_packet = 1'b0;
    valid_out = 1'b0;
    rx_open   = 1'b0;
    rx_bytes.delete();
    stall_seen = 1'b0;
    for (int flow = 0; flow < FLOWS_HERE; flow ++) begin
      expected[flow].delete();
      expected_mcast[flow].delete();
    end
  endfunction

  function automatic int unsigned pending();
    int unsigned count = 0;
    for (int flow = 0; flow < FLOWS_HERE; flow ++) begin
      count += expected[flow].size() + expected_mcast[flow].size();
    end
    return count;
  endfunction

  // Packets still expected are given up as lost, for a test that accounts for its drops
  function automatic int unsigned write_off_pending();
    int unsigned count;
    count = pending();
    written_off += count;
    for (int flow = 0; flow < FLOWS_HERE; flow ++) begin
      expected[flow].delete();
      expected_mcast[flow].delete();
    end
    return count;
  endfunction

  function automatic void new_packet();
    int unsigned len;
    len = $urandom_range(length_max, length_min);
    if (long_packets && $urandom_range(15) == 0) len = $urandom_range(1500, length_min);
    if (next_length != 0) len = next_length;
    next_length = 0;
    packet_id = next_id++;
    packet_len = len;
    packet_beat = 0;
    packet_user = '0;
    packet_user.node = own_node;
    packet_user.port = PORT_W'($urandom_range(port_limit - 1));
    packet_user.tc = CLASS_W'($urandom_range(class_limit - 1, class_first));
    packet_user.mcast = mcast;
    packet_user.group = mcast ? mcast_group : '0;
    in_packet = 1'b1;
  endfunction

  // TUSER of later beats is noise, since only the first beat counts
  task automatic drive_beat();
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    int unsigned base;
    base = packet_beat * BEAT_BYTES;
    data = '0;
    keep = '0;
    for (int index = 0; index < BEAT_BYTES; index++) begin
      if (base + index < packet_len) begin
        data[8*index+:8] = packet_byte(packet_id, base + index);
        keep[index] = 1'b1;
      end
    end
    cb.s_axis_tvalid <= 1'b1;
    cb.s_axis_tdata  <= data;
    cb.s_axis_tkeep  <= keep;
    cb.s_axis_tlast  <= packet_beat + 1 == beat_count(packet_len);
    cb.s_axis_tuser  <= packet_beat == 0 ? packet_user : bcf_in_user_t'($urandom);
    valid_out = 1'b1;
  endtask

  task automatic source_step();
    if (valid_out && cb.s_axis_tready === 1'b1 && cb.rst_n === 1'b1) begin
      packet_beat++;
      if (packet_beat == beat_count(packet_len) &&
          (packet_len < PKT_MIN || packet_len > PKT_MAX)) begin
        sent_bad_length++;
        in_packet = 1'b0;
      end else if (packet_beat == beat_count(packet_len)) begin
        length_of[packet_id] = packet_len;
        flow_of[packet_id]   = int'({packet_user.port, packet_user.tc});
        mcast_of[packet_id]  = packet_user.mcast;
        if (!packet_user.mcast) begin
          expected[{packet_user.port, packet_user.tc}].push_back(packet_id);
          sent++;
        end else begin
          if (mcast_to_self) expected_mcast[{packet_user.port, packet_user.tc}].push_back(packet_id);
          sent_mcast++;
        end
        in_packet = 1'b0;
      end
      valid_out = 1'b0;
    end
    if (valid_out) return;
    if (!in_packet && run && cb.rst_n === 1'b1 && $urandom_range(99) < load_percent) new_packet();
    if (in_packet && $urandom_range(99) >= gap_percent) begin
      drive_beat();
    end else begin
      cb.s_axis_tvalid <= 1'b0;
      cb.s_axis_tlast  <= 1'b0;
    end
  endtask

  // A copy to the own node must come once, in the order of its class
  function automatic void take_copy(input string head, input int unsigned id,
                                    input int unsigned flow);
    int position;
    position = -1;
    foreach (expected_mcast[flow][index]) begin
      if (expected_mcast[flow][index] == id) begin
        position = index;
        break;
      end
    end
    if (position < 0) begin
      check(1'b0, $sformatf("%s multicast copy not expected, or delivered twice", head));
      return;
    end
    if (position > 0 && !loss_allowed) begin
      check(1'b0, $sformatf("%s multicast copy overtakes %0d earlier copies of its flow", head,
                            position));
    end
    lost += position;
    for (int index = 0; index <= position; index++) void'(expected_mcast[flow].pop_front());
    delivered_mcast++;
  endfunction

  function automatic void finish_packet();
    int unsigned id;
    int unsigned flow;
    int position;
    string head;
    id = 0;
    for (int index = 0; index < 4 && index < rx_bytes.size(); index++) begin
      id[8*index+:8] = rx_bytes[index];
    end
    head = $sformatf(
        "egress packet %0d (port %0d class %0d, %0d bytes):",
        id,
        rx_dest,
        rx_user.tc,
        rx_bytes.size()
    );
    if (!length_of.exists(id)) begin
      check(1'b0, $sformatf("%s no such packet was sent", head));
      return;
    end
    flow = int'({rx_dest, rx_user.tc});
    check(flow == flow_of[id] && rx_user.src == own_node && rx_user.mcast == mcast_of[id], $sformatf(
          "%s src %0d mcast %0d flow %0d, expected flow %0d from node %0d",
          head,
          rx_user.src,
          rx_user.mcast,
          flow,
          flow_of[id],
          own_node
          ));
    check(rx_bytes.size() == length_of[id], $sformatf("%s length, expected %0d", head, length_of[id]
          ));
    for (int index = 0; index < rx_bytes.size() && index < length_of[id]; index++) begin
      if (rx_bytes[index] != packet_byte(id, index)) begin
        check(1'b0, $sformatf(
              "%s byte %0d is 0x%02h, expected 0x%02h",
              head,
              index,
              rx_bytes[index],
              packet_byte(
                  id, index
              )
              ));
        break;
      end
    end
    flow = flow_of[id];
    if (mcast_of[id]) begin
      take_copy(head, id, flow);
      return;
    end
    position = -1;
    foreach (expected[flow][index]) begin
      if (expected[flow][index] == id) begin
        position = index;
        break;
      end
    end
    if (position < 0) begin
      check(1'b0, $sformatf("%s delivered twice or after a core reset", head));
      return;
    end
    if (position > 0) begin
      if (!loss_allowed) begin
        losses_seen++;
        if (losses_seen <= 10) begin
          check(1'b0, $sformatf(
                "%s overtakes %0d earlier packets of its flow, first %0d (%0d bytes)",
                head,
                position,
                expected[flow][0],
                length_of[expected[flow][0]]
                ));
        end else begin
          fail_once("egress loss", "more packets lost, counted below");
        end
      end
      lost += position;
    end
    for (int index = 0; index <= position; index++) void'(expected[flow].pop_front());
    delivered++;
  endfunction

  function automatic void take_beat();
    int unsigned count;
    count = 0;
    for (int index = 0; index < KEEP_W; index++) count += int'(cb.m_axis_tkeep[index]);
    if (!cb.m_axis_tlast) begin
      check(&cb.m_axis_tkeep, $sformatf(
            "egress TKEEP 0x%032h on a beat before the last", cb.m_axis_tkeep));
    end else begin
      check(count != 0 && cb.m_axis_tkeep == KEEP_W'((KEEP_W'(1) << count) - 1) || count == KEEP_W,
            $sformatf("egress TKEEP 0x%032h on the last beat", cb.m_axis_tkeep));
    end
    if (rx_open) begin
      check(cb.m_axis_tdest == rx_dest && cb.m_axis_tuser == rx_user, $sformatf(
            "egress TDEST or TUSER changed inside a packet: %0d/%03h after %0d/%03h",
            cb.m_axis_tdest,
            cb.m_axis_tuser,
            rx_dest,
            rx_user
            ));
    end else begin
      rx_open = 1'b1;
      rx_dest = cb.m_axis_tdest;
      rx_user = cb.m_axis_tuser;
    end
    for (int index = 0; index < KEEP_W; index++) begin
      if (cb.m_axis_tkeep[index]) rx_bytes.push_back(cb.m_axis_tdata[8*index+:8]);
    end
    if (cb.m_axis_tlast) begin
      finish_packet();
      rx_bytes.delete();
      rx_open = 1'b0;
    end
  endfunction

  // A stalled beat must hold until it is taken
  task automatic sink_step();
    bit moved;
    moved = cb.m_axis_tvalid === 1'b1 && ready_out;
    if (stall_seen && cb.rst_n === 1'b1) begin
      check(
          cb.m_axis_tvalid === 1'b1 && cb.m_axis_tlast == stall_last &&
                cb.m_axis_tdata == stall_data && cb.m_axis_tkeep == stall_keep &&
                cb.m_axis_tdest == stall_dest && cb.m_axis_tuser == stall_user,
          "egress beat changed or withdrawn while TREADY was low");
    end
    stall_seen = cb.m_axis_tvalid === 1'b1 && !ready_out && cb.rst_n === 1'b1;
    stall_last = cb.m_axis_tlast;
    stall_data = cb.m_axis_tdata;
    stall_keep = cb.m_axis_tkeep;
    stall_dest = cb.m_axis_tdest;
    stall_user = cb.m_axis_tuser;
    if (moved && cb.rst_n === 1'b1) take_beat();
    ready_out = $urandom_range(99) < ready_percent;
    cb.m_axis_tready <= ready_out;
  endtask

  initial begin
    void'($value$plusargs("length_min=%d", length_min));
    void'($value$plusargs("length_max=%d", length_max));
    void'($value$plusargs("gap_percent=%d", gap_percent));
    void'($value$plusargs("ready_percent=%d", ready_percent));
    forever begin
      @(cb);
      if (!powered_up) begin
        cb.s_axis_tvalid <= 1'b0;
        cb.m_axis_tready <= 1'b0;
        continue;
      end
      if (cb.rst_n !== 1'b1 || rst_n !== 1'b1) core_reset();
      source_step();
      sink_step();
    end
  end

endmodule
