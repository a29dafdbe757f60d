// Self-test of the reference model
#include <algorithm>
#include <cstdio>
#include <fstream>
#include <functional>
#include <iostream>
#include <map>
#include <queue>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "bcf_model.h"

namespace {

int failures = 0;

void expect_true(bool condition, const std::string& what) {
  if (condition) return;
  ++failures;
  std::cout << "FAIL " << what << "\n";
}

std::string hex(const uint8_t* bytes, int count) {
  std::ostringstream out;
  for (int i = 0; i < count; ++i) {
    char text[4];
    std::snprintf(text, sizeof(text), "%02x", bytes[i]);
    out << (i ? " " : "") << text;
  }
  return out.str();
}

// Formats against the examples of the specification
void test_formats() {
  bcf::Cell cell;
  bcf::CellHeader header;
  header.kind = bcf::CellKind::control;
  header.src = 3;
  header.dst = 9;
  header.src_inc = 1;
  header.dst_inc = 2;
  header.first_seg = 0;
  header.len = 4;
  bcf::write_header(cell, header);
  uint32_t grant = bcf::make_grant(5, 2, 8);
  for (int k = 0; k < 4; ++k) cell.bytes[16 + k] = static_cast<uint8_t>(grant >> (8 * k));
  bcf::seal(cell);
  expect_true(hex(cell.bytes.data(), 32) ==
                  "31 24 09 00 00 00 00 04 00 00 00 00 53 5c 89 2f "
                  "00 00 4e 15 00 00 00 00 00 00 00 00 00 00 00 00",
              "control cell example bytes: " + hex(cell.bytes.data(), 32));
  expect_true(bcf::cell_crc(cell) == 0x2f895c53u && bcf::crc_ok(cell) && cell.words == 2, "control cell example CRC");

  // announce and answer are bits 64 and 65, under the CRC, and seal keeps them
  bcf::Cell flagged = cell;
  header.announce = true;
  header.answer = true;
  bcf::write_header(flagged, header);
  bcf::seal(flagged);
  bcf::CellHeader flags = bcf::read_header(flagged);
  expect_true(flagged.bytes[8] == 0x03 && flagged.bytes[9] == 0 && flags.announce && flags.answer &&
                  bcf::crc_ok(flagged) && bcf::cell_crc(flagged) != bcf::cell_crc(cell),
              "announce and answer bits: " + hex(flagged.bytes.data(), 16));
  header.announce = false;
  header.answer = false;

  bcf::Message grant_back = bcf::parse_message(grant);
  expect_true(grant_back.kind == bcf::MsgKind::grant && grant_back.port == 5 && grant_back.tc == 2 &&
                  grant_back.cells == 8,
              "grant round trip");

  uint32_t segment = bcf::make_segment_header(1500, 1);
  uint8_t segment_bytes[4];
  for (int k = 0; k < 4; ++k) segment_bytes[k] = static_cast<uint8_t>(segment >> (8 * k));
  expect_true(hex(segment_bytes, 4) == "dc 45 00 b5", "segment header example");

  bcf::LinkControl control;
  control.node = 9;
  control.xoff_data = true;
  control.keepalive = 0x2a;
  bcf::LinkWord word = bcf::make_link_word(control);
  expect_true(hex(word.bytes.data(), 16) == "92 04 2a 00 00 00 00 00 00 00 00 00 77 3a 97 13",
              "link-control word example: " + hex(word.bytes.data(), 16));
  bcf::LinkControl parsed;
  expect_true(bcf::parse_link_word(word, &parsed) && parsed.node == 9 && parsed.xoff_data && !parsed.xoff_ctl,
              "link-control word parse");
  word.bytes[3] ^= 1;
  expect_true(!bcf::parse_link_word(word, &parsed), "link-control word CRC error found");

  bcf::Message status = bcf::parse_message(bcf::make_status(15, 7, bcf::Status::slow, 1000, 600));
  expect_true(status.kind == bcf::MsgKind::status && status.port == 15 && status.tc == 7 &&
                  status.status == bcf::Status::slow && status.received == 1000 && status.backlog == 511,
              "status round trip with saturated backlog");
  bcf::Message ret = bcf::parse_message(bcf::make_return(3, 4, 300, 1001));
  expect_true(ret.kind == bcf::MsgKind::ret && ret.cells == 300 && ret.total == 1001, "return round trip");
  bcf::Message repeat = bcf::parse_message(bcf::make_return(3, 4, 0, 7));
  expect_true(repeat.kind == bcf::MsgKind::ret && repeat.cells == 0 && repeat.total == 7, "return repeat is well formed");
  bcf::Message vector = bcf::parse_message(
      bcf::make_vector(37, {bcf::Status::normal, 5}, {bcf::Status::off, 1023}));
  expect_true(vector.kind == bcf::MsgKind::vector && vector.index == 37 && vector.even.status == bcf::Status::normal &&
                  vector.even.received == 5 && vector.odd.status == bcf::Status::off && vector.odd.received == 1023,
              "vector round trip");
  expect_true(bcf::parse_message(0x30180000u).kind == bcf::MsgKind::malformed, "status value 3 is malformed");
  expect_true(bcf::parse_message(0xCA001800u).kind == bcf::MsgKind::malformed,
              "status value 3 in an even vector entry is malformed");
  expect_true(bcf::parse_message(0xCB800000u).kind == bcf::MsgKind::malformed,
              "status value 3 in an odd vector entry is malformed");
  expect_true(bcf::parse_message(0x50000000u).kind == bcf::MsgKind::malformed, "kind 5 is malformed");
  expect_true(bcf::parse_message(0u).kind == bcf::MsgKind::none, "an all-zero message is a filler");
  expect_true(bcf::parse_message(0x00200000u).kind == bcf::MsgKind::malformed, "kind 0 with a field set is malformed");

  std::vector<bcf::LinkWord> words = bcf::to_words(cell);
  bcf::Cell rebuilt;
  expect_true(words.size() == 2 && words[0].start && !words[1].start && bcf::from_words(words, &rebuilt) &&
                  rebuilt.bytes == cell.bytes,
              "cell to words and back");
}

// The scoreboard must flag what it cannot explain and accept what a logged fault explains
void test_scoreboard() {
  std::mt19937_64 rng(3);
  std::vector<bcf::Packet> packets;
  for (int i = 0; i < 6; ++i) {
    bcf::Packet p;
    p.id = 100 + i;
    p.src = 1;
    p.dst = 2;
    p.port = 4;
    p.tc = 3;
    p.data.resize(200 + 10 * i);
    for (auto& byte : p.data) byte = static_cast<uint8_t>(rng());
    packets.push_back(p);
  }

  // Packet 0 travels in a cell that the fabric dropped. Packets 2 and 5 are never sent and one ingress drop
  // is counted, so one of them stays unexplained.
  bcf::Scoreboard board;
  for (const auto& p : packets) board.expect(p);
  bcf::Cell cell;
  bcf::CellHeader header;
  header.src = 1;
  header.dst = 2;
  header.port = 4;
  header.tc = 3;
  header.first_seg = 0;
  header.len = 4 + static_cast<int>(packets[0].data.size());
  bcf::write_header(cell, header);
  uint32_t segment = bcf::make_segment_header(static_cast<int>(packets[0].data.size()), 0);
  for (int k = 0; k < 4; ++k) cell.bytes[16 + k] = static_cast<uint8_t>(segment >> (8 * k));
  std::copy(packets[0].data.begin(), packets[0].data.end(), cell.bytes.begin() + 20);
  bcf::seal(cell);
  board.sent(cell, 2, 10);
  bcf::Fault fault;
  fault.kind = bcf::FaultKind::cell_dropped;
  fault.cycle = 20;
  fault.cell = cell;
  board.fault(fault);
  board.drop_count(1, 1);

  // Packet 2 is skipped, packet 3 arrives twice, packet 4 arrives corrupted, and one packet has no flow
  board.observe(packets[1], 100);
  board.observe(packets[3], 110);
  board.observe(packets[3], 120);
  bcf::Packet corrupt = packets[4];
  corrupt.data[7] ^= 0x10;
  board.observe(corrupt, 130);
  bcf::Packet stray = packets[1];
  stray.port = 9;
  board.observe(stray, 140);

  std::ostringstream log;
  std::ostringstream console;
  int mismatches = board.report(log, console);
  std::string text = log.str();
  expect_true(text.find("packet 100 ") != std::string::npos && text.find("lost: cell dropped") != std::string::npos,
              "scoreboard: a dropped cell explains its packet");
  expect_true(text.find("dropped at ingress (counted)") != std::string::npos,
              "scoreboard: a counted ingress drop explains one unsent packet");
  expect_true(text.find("MISMATCH lost") != std::string::npos || text.find("MISMATCH never") != std::string::npos,
              "scoreboard: the other unsent packet is a mismatch");
  expect_true(text.find("duplicate") != std::string::npos, "scoreboard: a duplicate is a mismatch");
  expect_true(text.find("corrupt or unexpected") != std::string::npos, "scoreboard: a corrupted packet is a mismatch");
  expect_true(text.find("no such flow") != std::string::npos, "scoreboard: a packet on a wrong port is a mismatch");
  expect_true(mismatches == 5, "scoreboard: five mismatches counted, got " + std::to_string(mismatches));
}

// Packets lost in a cell that the source itself counted as dropped are explained only by that count
void test_scoreboard_cell_drops() {
  std::mt19937_64 rng(4);
  std::vector<bcf::Packet> packets;
  for (int i = 0; i < 4; ++i) {
    bcf::Packet p;
    p.id = 200 + i;
    p.src = 3;
    p.dst = 7;
    p.port = 1;
    p.tc = 2;
    p.data.resize(100 + 4 * i);
    for (auto& byte : p.data) byte = static_cast<uint8_t>(rng());
    packets.push_back(p);
  }
  auto cell_of = [](const bcf::Packet& p, int vcount) {
    bcf::Cell cell;
    bcf::CellHeader header;
    header.src = p.src;
    header.dst = p.dst;
    header.port = p.port;
    header.tc = p.tc;
    header.seq = vcount;
    header.vcount = vcount;
    header.first_seg = 0;
    header.len = 4 + static_cast<int>(p.data.size());
    bcf::write_header(cell, header);
    uint32_t segment = bcf::make_segment_header(static_cast<int>(p.data.size()), 0);
    for (int k = 0; k < 4; ++k) cell.bytes[16 + k] = static_cast<uint8_t>(segment >> (8 * k));
    std::copy(p.data.begin(), p.data.end(), cell.bytes.begin() + 20);
    bcf::seal(cell);
    return cell;
  };

  // Cells 1 and 2 never reach a link, so packets 1 and 2 leave a gap in the stream
  for (int counted = 0; counted < 2; ++counted) {
    bcf::Scoreboard board;
    for (const auto& p : packets) board.expect(p);
    board.sent(cell_of(packets[0], 0), 0, 10);
    board.sent(cell_of(packets[3], 3), 1, 40);
    board.observe(packets[0], 500);
    board.observe(packets[3], 540);
    if (counted) board.cell_drop_count(3, 2);
    std::ostringstream log;
    std::ostringstream console;
    int mismatches = board.report(log, console);
    if (counted) {
      expect_true(mismatches == 0 && log.str().find("data cells counted as dropped") != std::string::npos,
                  "scoreboard: counted cell drops explain the packets in the gap");
    } else {
      expect_true(mismatches == 2, "scoreboard: a gap without counted drops is two mismatches, got " +
                                       std::to_string(mismatches));
    }
  }
}

// One adapter driven cycle by cycle, fed with hand-made control cells. It records the messages and data
// cells it sends. The hand-made cells carry answer unless told otherwise, as from a peer that has taken our
// announce.
struct Bench {
  struct Sent {
    int node;
    bcf::Message message;
  };

  bcf::Settings settings;
  bcf::Adapter adapter;
  uint64_t cycle = 0;
  bool hold_tx = false;
  std::vector<Sent> sent;
  std::vector<bcf::CellHeader> data;
  std::vector<bcf::CellHeader> control;

  Bench(const bcf::Settings& s, uint64_t reach) : settings(s), adapter(s) {
    for (int l = 0; l < bcf::kLinks; ++l) adapter.set_link_state(l, true, false, false, reach);
    step();
  }

  void receive(int src, int src_inc, const std::vector<uint32_t>& words, bool answer = true, bool announce = false) {
    bcf::Cell cell;
    bcf::CellHeader header;
    header.kind = bcf::CellKind::control;
    header.src = src;
    header.dst = settings.node;
    header.src_inc = src_inc;
    header.dst_inc = settings.incarnation;
    header.answer = answer;
    header.announce = announce;
    header.len = 4 * static_cast<int>(words.size());
    bcf::write_header(cell, header);
    for (size_t m = 0; m < words.size(); ++m) {
      for (int k = 0; k < 4; ++k) cell.bytes[16 + 4 * m + k] = static_cast<uint8_t>(words[m] >> (8 * k));
    }
    bcf::seal(cell);
    adapter.rx_cell(0, cell);
  }

  // One 64-byte unicast cell with the whole of a packet
  void receive_data(int src, int src_inc, int port, int tc, int seq) {
    bcf::Cell cell;
    bcf::CellHeader header;
    header.kind = bcf::CellKind::data;
    header.src = src;
    header.dst = settings.node;
    header.src_inc = src_inc;
    header.dst_inc = settings.incarnation;
    header.port = port;
    header.tc = tc;
    header.seq = seq;
    header.vcount = seq;
    header.first_seg = 0;
    header.len = 64;
    bcf::write_header(cell, header);
    uint32_t segment = bcf::make_segment_header(60, 0);
    for (int k = 0; k < 4; ++k) cell.bytes[16 + k] = static_cast<uint8_t>(segment >> (8 * k));
    bcf::seal(cell);
    adapter.rx_cell(0, cell);
  }

  uint64_t counter(const std::string& name) const { return adapter.counters().get(name); }

  void step() {
    adapter.tick(cycle);
    for (int l = 0; l < bcf::kLinks && !hold_tx; ++l) {
      bcf::Cell cell;
      if (!adapter.tx_cell(l, cell)) continue;
      bcf::CellHeader header = bcf::read_header(cell);
      if (header.kind == bcf::CellKind::data) {
        data.push_back(header);
        continue;
      }
      control.push_back(header);
      for (int m = 0; m < header.len / 4; ++m) {
        uint32_t word = 0;
        for (int k = 0; k < 4; ++k) word |= static_cast<uint32_t>(cell.bytes[16 + 4 * m + k]) << (8 * k);
        sent.push_back({header.dst, bcf::parse_message(word)});
      }
    }
    ++cycle;
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) step();
  }

  int granted(int node, int port, int tc) const {
    int cells = 0;
    for (const Sent& s : sent) {
      if (s.node == node && s.message.kind == bcf::MsgKind::grant && s.message.port == port && s.message.tc == tc)
        cells += s.message.cells;
    }
    return cells;
  }
};

// The example of the specification: a normal flow that reports 20 cells gets 24 and waits for the next
// report, which a vector can be
void test_grants_in_flight() {
  bcf::Settings s;
  s.node = 1;
  s.incarnation = 2;
  Bench bench(s, ~uint64_t{0});
  bench.receive(5, 1, {bcf::make_status(2, 3, bcf::Status::normal, 0, 20)});
  bench.run(3000);
  int first = bench.granted(5, 2, 3);
  expect_true(first == 24, "grants in flight: a report of 20 cells gets 24, got " + std::to_string(first));

  bench.receive(5, 1, {bcf::make_vector(9, {bcf::Status::off, 0}, {bcf::Status::normal, 24})});
  bench.run(3000);
  int second = bench.granted(5, 2, 3) - first;
  expect_true(second == 24, "grants in flight: a vector with all 24 received opens 24 more, got " +
                                std::to_string(second));
  expect_true(bench.adapter.flow_outstanding(5, 2, 3) == 48, "grants in flight: 48 cells outstanding");
}

// While we announce toward a peer, the messages of its control cells without answer and its data cells are
// dropped as wrong incarnation. The peer's first answer ends the data drops at once, but announcing lasts
// through the hold that the answer starts, and that hold also keeps off a restart of the peer.
void test_announce_drops() {
  bcf::Settings s;
  s.node = 1;
  s.incarnation = 2;
  s.control_bound = 5120;
  Bench bench(s, ~uint64_t{0});
  bench.receive(5, 1, {bcf::make_status(2, 3, bcf::Status::normal, 0, 20)}, false);
  bench.run(100);
  bench.receive_data(5, 1, 2, 3, 0);
  bench.run(s.control_bound);
  expect_true(bench.counter("CTL:0008") == 1 && bench.counter("CTL:0005") == 0,
              "announce: a status without answer is dropped as wrong incarnation");
  expect_true(bench.counter("EGR:0001") == 1, "announce: a data cell is dropped as wrong incarnation");
  expect_true(bench.granted(5, 2, 3) == 0, "announce: nothing granted against the dropped status, got " +
                                               std::to_string(bench.granted(5, 2, 3)));

  // First answer, after the first-contact hold is over
  uint64_t answer_cycle = bench.cycle;
  bench.receive(5, 1, {bcf::make_status(2, 3, bcf::Status::normal, 0, 20)});
  bench.run(1000);
  expect_true(bench.counter("CTL:0008") == 1 && bench.counter("CTL:0005") == 1,
              "announce: the status with answer is taken");
  int first = bench.granted(5, 2, 3);
  expect_true(first == 24, "announce: a report of 20 cells gets 24 once answered, got " + std::to_string(first));

  bench.receive_data(5, 1, 2, 3, 0);
  bench.run(100);
  expect_true(bench.counter("EGR:0001") == 1, "announce: a data cell in the hold of the first answer is taken");

  bench.receive(5, 1, {bcf::make_vector(9, {bcf::Status::off, 0}, {bcf::Status::normal, 0})}, false);
  bench.run(100);
  expect_true(bench.counter("CTL:0008") == 2 && bench.counter("CTL:0006") == 0,
              "announce: a vector without answer in the hold of the first answer is dropped");

  bench.receive(5, 2, {bcf::make_vector(9, {bcf::Status::off, 0}, {bcf::Status::normal, 0})});
  bench.run(100);
  expect_true(bench.counter("CTL:0007") == 1 && bench.counter("CTL:000D") == 0,
              "announce: a restart in the hold of the first answer is dropped as stale");

  // Announcing ends with that hold
  expect_true(bench.cycle < answer_cycle + s.control_bound, "announce: the checks above fell in the hold");
  bench.run(answer_cycle + s.control_bound + 100 - bench.cycle);
  bench.receive(5, 1, {bcf::make_vector(9, {bcf::Status::off, 0}, {bcf::Status::normal, 0})}, false);
  bench.receive_data(5, 1, 2, 3, 1);
  bench.run(1000);
  expect_true(bench.counter("CTL:0008") == 2 && bench.counter("CTL:0006") == 1,
              "announce: after the hold of the first answer a vector without answer is taken");
  expect_true(bench.counter("EGR:0001") == 1, "announce: after the hold of the first answer a data cell is taken");
  expect_true(bench.counter("CTL:000D") == 0, "announce: no restart taken");
}

// CONTROL_BOUND 0 gives no hold, so the first answer ends announcing at once
void test_announce_no_hold() {
  bcf::Settings s;
  s.node = 1;
  s.incarnation = 2;
  s.control_bound = 0;
  Bench bench(s, ~uint64_t{0});
  bench.receive(5, 1, {bcf::make_status(2, 3, bcf::Status::normal, 0, 20)});
  bench.run(100);
  bench.receive(5, 1, {bcf::make_vector(9, {bcf::Status::off, 0}, {bcf::Status::normal, 0})}, false);
  bench.run(100);
  expect_true(bench.counter("CTL:0005") == 1 && bench.counter("CTL:0006") == 1 && bench.counter("CTL:0008") == 0,
              "announce without hold: a vector without answer right after the answer is taken");
}

// An announcing cell of the incarnation we hold that arrives in the hold after the peer's first cell without
// announce is a late cell. Its messages are taken, answering stays clear and the hold goes on, so the
// peer's next announcing cell after that hold is a restart back to the same value.
void test_late_announce() {
  bcf::Settings s;
  s.node = 1;
  s.incarnation = 2;
  s.control_bound = 5120;
  Bench bench(s, ~uint64_t{0});
  const uint32_t vector = bcf::make_vector(9, {bcf::Status::off, 0}, {bcf::Status::normal, 0});
  bench.receive(5, 1, {vector}, true, true);
  bench.run(s.control_bound + 100);

  bool answered = false;
  for (const bcf::CellHeader& header : bench.control) answered = answered || (header.dst == 5 && header.answer);
  expect_true(answered, "late announce: our cells carried answer before the peer's cell without announce");

  uint64_t plain_cycle = bench.cycle;
  bench.receive(5, 1, {vector});
  bench.run(1000);
  bench.control.clear();
  bench.receive(5, 1, {bcf::make_status(4, 1, bcf::Status::normal, 0, 20)}, true, true);
  bench.run(1000);
  expect_true(bench.counter("CTL:0007") == 0 && bench.counter("CTL:0005") == 1,
              "late announce: the late cell in the hold is taken with its status");
  expect_true(bench.granted(5, 4, 1) == 24, "late announce: its status is granted, got " +
                                                std::to_string(bench.granted(5, 4, 1)));
  int cells = 0;
  for (const bcf::CellHeader& header : bench.control) {
    if (header.dst != 5) continue;
    ++cells;
    expect_true(!header.answer, "late announce: our cells after the late cell carry no answer");
  }
  expect_true(cells > 0, "late announce: the grant went out in a cell");

  bench.run(plain_cycle + s.control_bound + 100 - bench.cycle);
  bench.receive(5, 1, {vector}, true, true);
  bench.run(100);
  expect_true(bench.counter("CTL:000D") == 1 && bench.counter("CTL:0007") == 0,
              "late announce: the next announcing cell after the hold is a restart");
}

// When our announcing toward a peer ends with nothing waiting for it, one filler message goes to the peer in
// a cell without announce, and none after that
void test_announce_filler() {
  bcf::Settings s;
  s.node = 1;
  s.incarnation = 2;
  s.control_bound = 5120;
  Bench bench(s, ~uint64_t{0});
  bench.receive(5, 1, {bcf::make_vector(9, {bcf::Status::off, 0}, {bcf::Status::normal, 0})}, true, true);
  uint64_t answer_cycle = bench.cycle;
  bench.run(s.control_bound - 10);
  bench.control.clear();
  bench.sent.clear();
  bench.run(10 + s.gather_wait + 40);
  int fillers = 0;
  bool announced = false;
  for (const Bench::Sent& sent : bench.sent) fillers += sent.node == 5 && sent.message.kind == bcf::MsgKind::none;
  for (const bcf::CellHeader& header : bench.control) announced = announced || (header.dst == 5 && header.announce);
  expect_true(fillers == 1 && bench.control.size() == 1,
              "announce filler: one cell with one filler when announcing ends, got " + std::to_string(fillers) +
                  " fillers in " + std::to_string(bench.control.size()) + " cells");
  expect_true(!announced, "announce filler: the filler's cell lacks announce");
  expect_true(bench.cycle > answer_cycle + s.control_bound, "announce filler: the check fell after the hold");
  bench.sent.clear();
  bench.run(20000);
  fillers = 0;
  for (const Bench::Sent& sent : bench.sent) fillers += sent.node == 5 && sent.message.kind == bcf::MsgKind::none;
  expect_true(fillers == 0, "announce filler: no second filler");
  expect_true(bench.counter("CTL:000B") == 0, "announce filler: nothing counted as malformed");
}

// Grants whose credit comes back unused must not leave their room set aside, or the port stops granting
void test_set_aside_returned() {
  bcf::Settings s;
  s.node = 1;
  s.incarnation = 2;
  s.port_share[4] = 512;
  Bench bench(s, ~uint64_t{0});
  int served = 0;
  for (int src = 10; src < 50; ++src) {
    bench.receive(src, 0, {bcf::make_status(4, 0, bcf::Status::normal, 0, 16)});
    bench.run(300);
    int cells = bench.granted(src, 4, 0);
    if (cells == 16) ++served;
    bench.receive(src, 0, {bcf::make_return(4, 0, cells > 0 ? cells : 1, cells > 0 ? cells : 1), bcf::make_status(4, 0, bcf::Status::off, cells, 0)});
    bench.run(10);
  }
  expect_true(served == 40, "set-aside: 40 flows whose grants came back are each served, got " +
                                std::to_string(served));
  const bcf::PortCredit& credit = bench.adapter.port_credit(4);
  expect_true(credit.outstanding == 0 && bcf::conserved(credit), "set-aside: port 4 conserved with nothing outstanding");
}

// Returns apply their total against the flow's returned count: a lost return is repaired by the next one, a
// repeat and an overtaken total change nothing. A report that runs ahead of the grant count resynchronizes.
void test_return_totals() {
  bcf::Settings s;
  s.node = 1;
  s.incarnation = 2;
  Bench bench(s, ~uint64_t{0});
  bench.receive(5, 1, {bcf::make_status(2, 3, bcf::Status::normal, 0, 16)});
  bench.run(300);
  int granted = bench.granted(5, 2, 3);
  expect_true(granted == 16 && bench.adapter.flow_outstanding(5, 2, 3) == 16, "return totals: 16 cells granted");
  bench.receive(5, 1, {bcf::make_return(2, 3, 5, 5)});
  bench.run(10);
  bench.receive(5, 1, {bcf::make_return(2, 3, 0, 5), bcf::make_return(2, 3, 200, (5 - 100) & 1023)});
  bench.run(10);
  expect_true(bench.adapter.flow_outstanding(5, 2, 3) == 11 && bench.adapter.counters().get("EGR:0207") == 1,
              "return totals: a repeat and an overtaken total change nothing, the overtaken one counted, outstanding " +
                  std::to_string(bench.adapter.flow_outstanding(5, 2, 3)) + ", stale " +
                  std::to_string(bench.adapter.counters().get("EGR:0207")));
  bench.receive(5, 1, {bcf::make_return(2, 3, 1, 9)});
  bench.run(10);
  expect_true(bench.adapter.flow_outstanding(5, 2, 3) == 7,
              "return totals: a return after a lost one takes both off, outstanding " +
                  std::to_string(bench.adapter.flow_outstanding(5, 2, 3)));
  bench.receive(5, 1, {bcf::make_status(2, 3, bcf::Status::normal, 20, 16)});
  bench.run(300);
  expect_true(bench.adapter.counters().get("EGR:0206") == 1 && bench.granted(5, 2, 3) > granted,
              "resync: a report 4 cells ahead of the grant count is counted and the flow is granted again");
  const bcf::PortCredit& credit = bench.adapter.port_credit(2);
  expect_true(bcf::conserved(credit), "return totals: port 2 conserved");
}

// A report more than 512 cells behind the grant count reads as ahead modulo 1,024. While the flow holds
// more than 1,024 minus that difference outstanding, it is not taken as ahead.
void test_resync_outstanding() {
  bcf::Settings s;
  s.node = 1;
  s.incarnation = 2;
  Bench bench(s, ~uint64_t{0});
  for (int k = 0; k < 4; ++k) {
    bench.receive(5, 1, {bcf::make_status(2, 3, bcf::Status::normal, 0, 511)});
    bench.run(2000);
  }
  int granted = bench.granted(5, 2, 3);
  int outstanding = bench.adapter.flow_outstanding(5, 2, 3);
  expect_true(outstanding > 600 && granted == outstanding,
              "resync outstanding: over 600 cells outstanding, got " + std::to_string(outstanding));

  // 100 ahead modulo 1,024 is 924 behind, which the outstanding allows
  bench.receive(5, 1, {bcf::make_status(2, 3, bcf::Status::normal, (granted + 100) & 1023, 0)});
  bench.run(300);
  expect_true(bench.adapter.counters().get("EGR:0206") == 0,
              "resync outstanding: a report 924 behind is not taken as 100 ahead");
}

// After a backstop write-off the returned count is unknown, so the next return takes only its own cells
void test_return_after_backstop() {
  bcf::Settings s;
  s.node = 1;
  s.incarnation = 2;
  s.writeoff_limit = 6000;
  Bench bench(s, ~uint64_t{0});
  bench.receive(5, 1, {bcf::make_status(2, 3, bcf::Status::normal, 0, 16)});
  bench.run(300);
  bench.receive(5, 1, {bcf::make_status(2, 3, bcf::Status::off, 16, 0)});
  bench.run(12000);
  expect_true(bench.adapter.flow_outstanding(5, 2, 3) == 0 && bench.adapter.counters().get("EGR:0202") == 1,
              "backstop: the 16 cells of a lost return are written off");
  bench.receive(5, 1, {bcf::make_status(2, 3, bcf::Status::normal, 16, 16)});
  bench.run(300);
  bench.receive(5, 1, {bcf::make_return(2, 3, 2, 18), bcf::make_status(2, 3, bcf::Status::off, 32, 0)});
  bench.run(10);
  expect_true(bench.adapter.flow_outstanding(5, 2, 3) == 14,
              "backstop: the next return takes only its own 2 cells, outstanding " +
                  std::to_string(bench.adapter.flow_outstanding(5, 2, 3)));
  bench.receive(5, 1, {bcf::make_return(2, 3, 3, 21)});
  bench.run(10);
  expect_true(bench.adapter.flow_outstanding(5, 2, 3) == 11, "backstop: the distance applies again after that");
}

// A slow flow whose grant equals its backlog turns off once its outstanding falls to 0, with no off message
void test_covered_slow() {
  bcf::Settings s;
  s.node = 1;
  s.incarnation = 2;
  Bench bench(s, ~uint64_t{0});
  bench.receive(7, 0, {bcf::make_status(1, 0, bcf::Status::slow, 0, 1)});
  bench.run(100);
  expect_true(bench.granted(7, 1, 0) == 1, "covered: one cell granted to a slow flow of backlog 1");
  bench.receive(7, 0, {bcf::make_return(1, 0, 1, 1)});
  bench.run(3 * s.reorder_timeout);
  expect_true(bench.granted(7, 1, 0) == 1 && bench.adapter.flow_outstanding(7, 1, 0) == 0,
              "covered: the flow is off once its outstanding is 0, granted " + std::to_string(bench.granted(7, 1, 0)));
}

// A source repeats the latest return of a VOQ with its next vector, as a return of 0 cells
void test_return_repeat() {
  bcf::Settings s;
  s.node = 1;
  s.incarnation = 2;
  s.refresh_period = 3000;
  Bench bench(s, ~uint64_t{0});
  bench.receive(9, 0, {bcf::make_grant(4, 2, 8)});
  bench.run(200);
  int returns = 0;
  for (const Bench::Sent& sent : bench.sent) {
    if (sent.node == 9 && sent.message.kind == bcf::MsgKind::ret && sent.message.cells == 8 && sent.message.total == 8)
      ++returns;
  }
  expect_true(returns == 1, "return repeat: the unused grant comes back with total 8");
  bench.run(4000);
  int repeats = 0;
  for (const Bench::Sent& sent : bench.sent) {
    if (sent.node == 9 && sent.message.kind == bcf::MsgKind::ret && sent.message.port == 4 && sent.message.tc == 2 &&
        sent.message.cells == 0 && sent.message.total == 8)
      ++repeats;
  }
  expect_true(repeats == 1, "return repeat: sent once with the next vector, seen " + std::to_string(repeats));
}

// The grant bucket pays 240 bytes per cell at issue, so a 100 Gb/s port gets its rate in grants even while
// no cell is consumed
void test_grant_bucket() {
  bcf::Settings s;
  s.node = 1;
  s.incarnation = 2;
  s.port_rate[6] = 14222;
  Bench bench(s, ~uint64_t{0});
  for (int src = 20; src < 28; ++src) bench.receive(src, 0, {bcf::make_status(6, 0, bcf::Status::normal, 0, 511)});
  const uint64_t cycles = 5000;
  bench.run(cycles);
  int cells = 0;
  for (int src = 20; src < 28; ++src) cells += bench.granted(src, 6, 0);
  double expected = (16.0 * 65536 + static_cast<double>(cycles) * 14222) / (240.0 * 512);
  std::printf("  grant bucket: %d cells granted in %llu cycles, %.0f expected\n", cells,
              static_cast<unsigned long long>(cycles), expected);
  expect_true(cells >= expected - 8 && cells <= expected + 16, "grant bucket: grants paced at the port rate");
}

// The only link toward a destination stops sending: the ready bit falls once the link holds more than two
// data cells, the cells already on their way still find room in the queue, and none is lost. Once no link
// reaches the destination, a cell with no candidate is dropped and counted.
void test_spray_wait() {
  bcf::Settings s;
  s.node = 0;
  s.incarnation = 1;
  Bench bench(s, 0);
  for (int l = 0; l < bcf::kLinks; ++l) bench.adapter.set_link_state(l, l == 0, false, false, l == 0 ? 0x4 : 0);
  bench.hold_tx = true;
  std::mt19937_64 rng(6);
  for (int i = 0; i < 4; ++i) {
    bcf::Packet p;
    p.id = 300 + i;
    p.src = 0;
    p.dst = 2;
    p.port = 1;
    p.data.resize(1500);
    for (auto& byte : p.data) byte = static_cast<uint8_t>(rng());
    bcf::DropReason reason;
    expect_true(bench.adapter.offer(p, &reason), "spray wait: packet admitted");
  }
  bench.run(100);
  bench.receive(2, 3, {bcf::make_grant(1, 0, 16), bcf::make_grant(1, 0, 16)});
  bench.run(3000);
  expect_true(bench.adapter.counters().get("LINK:0C00") == 0, "spray wait: no cell dropped while the queue is full");
  bench.hold_tx = false;
  bench.run(3000);
  bool contiguous = !bench.data.empty();
  for (size_t i = 0; i < bench.data.size(); ++i) contiguous = contiguous && bench.data[i].seq == static_cast<int>(i);
  uint64_t built = bench.adapter.counters().get("ING:0300");
  expect_true(contiguous && bench.data.size() == built && built >= 25,
              "spray wait: every cell leaves, in sequence, after the queue drains (" + std::to_string(bench.data.size()) +
                  " of " + std::to_string(built) + ")");

  bench.hold_tx = true;
  for (int i = 0; i < 2; ++i) {
    bcf::Packet p;
    p.id = 310 + i;
    p.src = 0;
    p.dst = 2;
    p.port = 1;
    p.data.resize(1500);
    bcf::DropReason reason;
    bench.adapter.offer(p, &reason);
  }
  bench.run(100);
  uint64_t before = bench.adapter.counters().get("ING:0300");
  bench.receive(2, 3, {bcf::make_grant(1, 0, 16)});
  for (int i = 0; i < 200 && bench.adapter.counters().get("ING:0300") == before; ++i) bench.run(1);
  bench.adapter.set_link_state(0, true, false, false, 0x8);
  bench.run(100);
  expect_true(bench.adapter.counters().get("LINK:0C00") >= 1,
              "spray wait: a cell on its way when its last link stops reaching the destination is dropped and counted");
}

// A fabric stand-in of 12 planes, each forwarding a cell to the same link of its destination after a
// random delay
struct Fabric {
  struct Flight {
    uint64_t time;
    uint64_t order;
    int node;
    int link;
    bcf::Cell cell;
    bool operator>(const Flight& other) const {
      return time != other.time ? time > other.time : order > other.order;
    }
  };

  std::mt19937_64 rng;
  uint64_t min_delay = 200;
  uint64_t max_delay = 1200;
  uint64_t order = 0;
  std::priority_queue<Flight, std::vector<Flight>, std::greater<Flight>> flights;
  std::vector<std::array<uint64_t, bcf::kLinks>> out_free;
  std::function<int64_t(const bcf::Cell&, int, int, uint64_t)> hook;

  Fabric(int nodes, uint64_t seed) : rng(seed), out_free(static_cast<size_t>(nodes)) {
    for (auto& node : out_free) node.fill(0);
  }

  // The hook returns -1 to drop the cell, 0 to pass it or a cycle to hold it until
  bool accept(int node, int link, const bcf::Cell& cell, uint64_t cycle) {
    int dst = static_cast<int>(bcf::get_bits(cell.bytes.data(), 10, 6));
    int64_t verdict = hook ? hook(cell, node, link, cycle) : 0;
    if (verdict < 0) return false;
    std::uniform_int_distribution<uint64_t> delay(min_delay, max_delay);
    uint64_t time = std::max(cycle + delay(rng), out_free[dst][link]);
    if (verdict > 0) {
      time = std::max(time, static_cast<uint64_t>(verdict));
    } else {
      out_free[dst][link] = time + static_cast<uint64_t>(cell.words);
    }
    flights.push({time, order++, dst, link, cell});
    return true;
  }
};

struct Generator {
  bool active = false;
  double load = 0.95;
  int min_len = 64;
  int max_len = 9216;
  std::vector<int> destinations;
  int fixed_port = -1;
  int fixed_tc = -1;
  uint64_t next = 0;
  double idle = 0;
};

// Several model adapters joined by the fabric stand-in, with a scoreboard and the target measurements
struct System {
  int count;
  std::vector<bcf::Settings> settings;
  std::vector<bcf::Adapter> nodes;
  Fabric fabric;
  bcf::Scoreboard scoreboard;
  bcf::Stats stats;
  std::vector<Generator> generators;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  uint64_t next_id = 1;
  uint64_t reach = 0;
  std::vector<uint64_t> blocked_until;
  int blocked_node = -1;
  std::function<void(int, const bcf::Cell&, int)> on_sent;
  int cut_node = -1;
  int cut_link = -1;
  uint64_t cut_at = 0;
  uint64_t cut_down = 0;

  System(int nodes_count, uint64_t seed, const bcf::Settings& base)
      : count(nodes_count), fabric(nodes_count, seed * 7 + 1), generators(static_cast<size_t>(nodes_count)), rng(seed) {
    reach = (uint64_t{1} << count) - 1;
    for (int n = 0; n < count; ++n) {
      bcf::Settings s = base;
      s.node = n;
      s.incarnation = n % 4;
      settings.push_back(s);
      nodes.emplace_back(s);
      for (int l = 0; l < bcf::kLinks; ++l) nodes.back().set_link_state(l, true, false, false, reach);
      for (int d = 0; d < count; ++d) generators[n].destinations.push_back(d);
    }
    blocked_until.assign(static_cast<size_t>(count), 0);
  }

  bcf::Packet make_packet(int src, const Generator& g) {
    bcf::Packet p;
    p.id = next_id++;
    p.src = src;
    p.dst = g.destinations[rng() % g.destinations.size()];
    p.port = g.fixed_port >= 0 ? g.fixed_port : static_cast<int>(rng() % bcf::kPorts);
    p.tc = g.fixed_tc >= 0 ? g.fixed_tc : static_cast<int>(rng() % bcf::kClasses);
    p.dp = static_cast<int>(rng() % 4);
    int len = g.min_len + static_cast<int>(rng() % static_cast<uint64_t>(g.max_len - g.min_len + 1));
    p.data.resize(static_cast<size_t>(len));
    for (auto& byte : p.data) byte = static_cast<uint8_t>(rng());
    for (int k = 0; k < 8; ++k) p.data[k] = static_cast<uint8_t>(p.id >> (8 * k));
    p.offered_cycle = cycle;
    return p;
  }

  void offer(int n, const bcf::Packet& p) {
    if (offered_at.size() <= p.id) offered_at.resize(p.id + 1);
    offered_at[p.id] = cycle;
    scoreboard.expect(p);
    stats.offered(p, cycle);
    bcf::DropReason reason;
    if (!nodes[n].offer(p, &reason)) scoreboard.drop(p.id, reason);
  }

  void traffic(int n) {
    Generator& g = generators[n];
    if (!g.active || cycle < g.next || nodes[n].ingress_free() > cycle) return;
    bcf::Packet p = make_packet(n, g);
    int beats = static_cast<int>((p.data.size() + 127) / 128);
    offer(n, p);
    std::exponential_distribution<double> gap(1.0);
    g.idle += beats * (1.0 / g.load - 1.0) * gap(rng);
    uint64_t whole = static_cast<uint64_t>(g.idle);
    g.idle -= static_cast<double>(whole);
    g.next = nodes[n].ingress_free() + whole;
  }

  // A reset node is out of every reachability map until its links come back
  void update_reach() {
    uint64_t visible = reach;
    for (int n = 0; n < count; ++n) {
      if (cycle < blocked_until[n]) visible &= ~(uint64_t{1} << n);
    }
    bool cut_seen = cut_node >= 0 && cycle >= cut_down;
    for (int n = 0; n < count; ++n) {
      bool up = cycle >= blocked_until[n];
      for (int l = 0; l < bcf::kLinks; ++l) {
        bool severed = cut_seen && l == cut_link;
        uint64_t link_reach = severed ? visible & ~(uint64_t{1} << cut_node) : visible;
        nodes[n].set_link_state(l, up && !(severed && n == cut_node), false, false, link_reach);
      }
    }
  }

  void reset(int n) {
    settings[n].incarnation = (settings[n].incarnation + 1) % 4;
    nodes[n] = bcf::Adapter(settings[n]);
    nodes[n].tick(cycle);
    bcf::Fault fault;
    fault.kind = bcf::FaultKind::reset;
    fault.cycle = cycle;
    fault.node = n;
    fault.incarnation = settings[n].incarnation;
    scoreboard.fault(fault);
    blocked_until[n] = cycle + 1000;
    update_reach();
  }

  void step() {
    for (int n = 0; n < count; ++n) {
      if (blocked_until[n] && cycle == blocked_until[n]) {
        update_reach();
        blocked_until[n] = 0;
      }
    }
    for (int n = 0; n < count; ++n) nodes[n].tick(cycle);
    if (cut_node >= 0 && cycle == cut_down) link_down();
    while (!fabric.flights.empty() && fabric.flights.top().time <= cycle) {
      const Fabric::Flight& flight = fabric.flights.top();
      if (cut_node == flight.node && cut_link == flight.link && cycle >= cut_at) {
        log_drop(flight.cell, flight.node, flight.link);
      } else {
        nodes[flight.node].rx_cell(flight.link, flight.cell);
      }
      fabric.flights.pop();
    }
    for (int n = 0; n < count; ++n) traffic(n);
    for (int n = 0; n < count; ++n) {
      for (int l = 0; l < bcf::kLinks; ++l) {
        bcf::Cell cell;
        if (!nodes[n].tx_cell(l, cell)) continue;
        scoreboard.sent(cell, l, cycle);
        if (on_sent) on_sent(n, cell, l);
        bool cut = n == cut_node && l == cut_link && cycle >= cut_at;
        if (cut || !fabric.accept(n, l, cell, cycle)) log_drop(cell, n, l);
      }
      bcf::Packet out;
      if (nodes[n].egress(out)) {
        uint64_t id = 0;
        for (int k = 0; k < 8 && k < static_cast<int>(out.data.size()); ++k) id |= uint64_t{out.data[k]} << (8 * k);
        out.offered_cycle = id < offered_at.size() ? offered_at[id] : 0;
        scoreboard.observe(out, cycle);
        stats.delivered(out, cycle);
      }
    }
    if (cycle % 997 == 0) check_nodes();
    track_recovery();
    ++cycle;
  }

  std::vector<uint64_t> offered_at;

  // The last data cell of each source and destination pair lost to the cut, and the cycle at which the
  // receiver released the cell after it
  struct PairGap {
    int last_seq = 0;
    uint64_t resumed = 0;
  };
  std::map<std::pair<int, int>, PairGap> cut_gaps;

  void track_recovery() {
    if (cut_node < 0 || cycle < cut_at || cycle >= cut_at + 20000) return;
    for (auto& [pair, gap] : cut_gaps) {
      if (gap.resumed) continue;
      int past = (nodes[pair.second].reorder_head(pair.first) - gap.last_seq - 2) & (bcf::kSeqModulo - 1);
      if (past < bcf::kSeqModulo / 2) gap.resumed = cycle;
    }
  }

  // Longest time from the cut to the first release after the last gap of a pair, or 0 when a pair never
  // resumed
  uint64_t recovery(size_t* pairs) const {
    uint64_t longest = 0;
    *pairs = cut_gaps.size();
    for (const auto& entry : cut_gaps) {
      if (!entry.second.resumed) return 0;
      longest = std::max(longest, entry.second.resumed - cut_at);
    }
    return longest;
  }

  void log_drop(const bcf::Cell& cell, int node, int link) {
    bcf::CellHeader header = bcf::read_header(cell);
    if (node == cut_node && link == cut_link && cycle >= cut_at && header.kind == bcf::CellKind::data) {
      auto [entry, added] = cut_gaps.try_emplace({header.src, header.dst});
      int later = (header.seq - entry->second.last_seq) & (bcf::kSeqModulo - 1);
      if (added || (later > 0 && later < bcf::kSeqModulo / 2)) entry->second = {header.seq, 0};
    }
    bcf::Fault fault;
    fault.kind = bcf::FaultKind::cell_dropped;
    fault.cycle = cycle;
    fault.node = node;
    fault.link = link;
    fault.cell = cell;
    scoreboard.fault(fault);
  }

  // Cuts a link between an adapter and its fabric plane. Both ends notice after three missed keepalives.
  void cut(int node, int link) {
    cut_node = node;
    cut_link = link;
    cut_at = cycle;
    cut_down = cycle + 3 * settings[node].keepalive_interval + 16;
    bcf::Fault fault;
    fault.kind = bcf::FaultKind::link_cut;
    fault.cycle = cycle;
    fault.node = node;
    fault.link = link;
    scoreboard.fault(fault);
  }

  void link_down() {
    nodes[cut_node].set_link_state(cut_link, false, false, false, 0);
    for (int n = 0; n < count; ++n) {
      if (n != cut_node) nodes[n].set_link_state(cut_link, true, false, false, reach & ~(uint64_t{1} << cut_node));
    }
  }

  void check_nodes() {
    for (int n = 0; n < count; ++n) {
      std::string why;
      if (!nodes[n].check(&why))
        scoreboard.error("node " + std::to_string(n) + " at cycle " + std::to_string(cycle) + ": " + why);
    }
  }

  void run(uint64_t cycles) {
    uint64_t end = cycle + cycles;
    while (cycle < end) step();
  }

  // Stops the traffic and runs until every packet is out or the limit passes
  bool drain(uint64_t limit) {
    for (auto& g : generators) g.active = false;
    uint64_t end = cycle + limit;
    while (cycle < end) {
      step();
      if (cycle % 1000 == 0 && fabric.flights.empty()) {
        bool idle = true;
        for (auto& node : nodes) idle = idle && node.idle();
        if (idle) break;
      }
    }
    check_nodes();
    for (auto& node : nodes) stats.reorder_waits(node.counters().reorder_wait);
    bool idle = true;
    for (auto& node : nodes) idle = idle && node.idle();
    return idle;
  }

  int finish(const std::string& name, std::ofstream& log) {
    for (int n = 0; n < count; ++n) {
      const bcf::Counters& counters = nodes[n].counters();
      scoreboard.cell_drop_count(n, counters.get("LINK:0C00") + counters.get("LINK:0C0C"));
    }
    log << "== " << name << "\n";
    std::cout << name << ": ";
    return scoreboard.report(log, std::cout);
  }
};

uint64_t node_counter(System& system, int n, const char* name) { return system.nodes[n].counters().get(name); }

// Random traffic among four adapters
void test_uniform(std::ofstream& log) {
  bcf::Settings base;
  System system(4, 11, base);
  for (auto& g : system.generators) g.active = true;
  const uint64_t warmup = 30000;
  const uint64_t traffic = 230000;
  system.run(traffic);
  bool drained = system.drain(400000);
  expect_true(drained, "uniform: adapters drained");
  int mismatches = system.finish("uniform, 4 adapters", log);
  expect_true(mismatches == 0, "uniform: every packet delivered in order");

  double throughput = system.stats.throughput(warmup, traffic - 10000);
  uint64_t wait = system.stats.reorder_wait_percentile(0.999);
  std::printf("  delivered over offered %.4f, reorder wait 99.9th percentile %llu cycles\n", throughput,
              static_cast<unsigned long long>(wait));

    expect_true(throughput >= 0.99, "uniform: delivered at least 99% of offered");
  expect_true(wait <= 1064, "uniform: 99.9th-percentile reorder wait at most 1,064 cycles");

  for (int n = 0; n < 4; ++n) {
    const bcf::Counters& counters = system.nodes[n].counters();
    for (int p = 0; p < bcf::kPorts; ++p) {
      expect_true(bcf::conserved(counters.port[p]), "uniform: conservation at node " + std::to_string(n));
    }
    expect_true(counters.buffers_free + counters.buffers_used == bcf::kBuffers, "uniform: buffer accounting");
    uint64_t drops = 0;
    for (uint64_t d : counters.drops) drops += d;
    expect_true(drops == 0, "uniform: no ingress drops at node " + std::to_string(n));
    expect_true(counters.get("EGR:0103") + counters.get("EGR:0104") + counters.get("EGR:0105") == 0,
                "uniform: no reassembly discards");
  }
}

// Two adapters, one direction, with a fabric hook that drops chosen data cells
struct PairRun {
  System system;
  explicit PairRun(uint64_t seed, int max_len) : system(2, seed, bcf::Settings()) {
    Generator& g = system.generators[0];
    g.active = true;
    g.destinations = {1};
    g.max_len = max_len;
    g.load = 0.6;
  }
};

void test_lost_cell(std::ofstream& log) {
  PairRun run(21, 2000);
  System& s = run.system;
  int data_cells = 0;
  s.fabric.hook = [&](const bcf::Cell& cell, int node, int, uint64_t) -> int64_t {
    bcf::CellHeader h = bcf::read_header(cell);
    if (node != 0 || h.kind != bcf::CellKind::data) return 0;
    return ++data_cells == 400 ? -1 : 0;
  };
  s.run(40000);
  expect_true(s.drain(100000), "lost cell: drained");
  int mismatches = s.finish("lost data cell", log);
  expect_true(mismatches == 0, "lost cell: only packets with a cell in the lost cell are lost");
  const bcf::Counters& counters = s.nodes[1].counters();
  uint64_t timeout = s.settings[1].reorder_timeout;
  uint64_t longest = 0;
  for (size_t w = 0; w < counters.reorder_wait.size(); ++w) {
    if (counters.reorder_wait[w]) longest = w;
  }
  std::printf("  skipped %llu, longest reorder wait %llu cycles\n",
              static_cast<unsigned long long>(counters.get("EGR:0007")), static_cast<unsigned long long>(longest));
  expect_true(counters.get("EGR:0007") == 1, "lost cell: one entry skipped on timeout");
  expect_true(longest >= timeout - 1000 && longest <= timeout + 64, "lost cell: skip within the timeout window");
}

// Two cells lost just before the sequence wraps cost a single timeout
void test_sequence_wrap(std::ofstream& log) {
  PairRun run(33, 9216);
  System& s = run.system;
  run.system.generators[0].load = 0.5;
  std::vector<int> lost_seq = {4093, 4095};
  bool wrapped = false;
  s.fabric.hook = [&](const bcf::Cell& cell, int node, int, uint64_t) -> int64_t {
    bcf::CellHeader h = bcf::read_header(cell);
    if (node != 0 || h.kind != bcf::CellKind::data || wrapped) return 0;
    if (h.seq == 4095) wrapped = true;
    return std::find(lost_seq.begin(), lost_seq.end(), h.seq) != lost_seq.end() ? -1 : 0;
  };
  uint64_t limit = 60000;
  while (!wrapped && s.cycle < limit) s.step();
  expect_true(wrapped, "sequence wrap: reached sequence 4,095");
  s.run(20000);
  expect_true(s.drain(100000), "sequence wrap: drained");
  int mismatches = s.finish("sequence wrap with cells missing", log);
  expect_true(mismatches == 0, "sequence wrap: release correct across 4,095 to 0");
  const bcf::Counters& counters = s.nodes[1].counters();
  uint64_t longest = 0;
  for (size_t w = 0; w < counters.reorder_wait.size(); ++w) {
    if (counters.reorder_wait[w]) longest = w;
  }
  std::printf("  skipped %llu, longest reorder wait %llu cycles\n",
              static_cast<unsigned long long>(counters.get("EGR:0007")), static_cast<unsigned long long>(longest));
  std::printf("  skipped by a cell beyond the window %llu\n",
              static_cast<unsigned long long>(counters.get("EGR:0008")));
  expect_true(counters.get("EGR:0007") == 2, "sequence wrap: both missing entries skipped on the timeout");
  expect_true(longest <= s.settings[1].reorder_timeout + 64, "sequence wrap: two losses cost one timeout");
}

// A packet that ends exactly at a cell boundary, then a 9,216-byte packet over 39 full cells
void test_cell_boundary(std::ofstream& log) {
  std::mt19937_64 rng(5);
  bcf::Settings receiver_settings;
  receiver_settings.node = 1;
  receiver_settings.incarnation = 2;
  bcf::Adapter receiver(receiver_settings);
  for (int l = 0; l < bcf::kLinks; ++l) receiver.set_link_state(l, true, false, false, 0x3);

  std::vector<uint8_t> a(236), b(9216);
  for (auto& byte : a) byte = static_cast<uint8_t>(rng());
  for (auto& byte : b) byte = static_cast<uint8_t>(rng());
  std::vector<uint8_t> stream;
  auto append = [&](const std::vector<uint8_t>& data, int dp) {
    uint32_t header = bcf::make_segment_header(static_cast<int>(data.size()), dp);
    for (int k = 0; k < 4; ++k) stream.push_back(static_cast<uint8_t>(header >> (8 * k)));
    stream.insert(stream.end(), data.begin(), data.end());
    while (stream.size() % 4) stream.push_back(0);
  };
  append(a, 0);
  append(b, 3);

  bcf::CellHeader header;
  header.src = 0;
  header.dst = 1;
  header.src_inc = 1;
  header.dst_inc = 2;
  header.port = 6;
  header.tc = 5;

  // A status message first, so the receiver knows the sender's incarnation. It carries answer, as from a
  // sender that has taken the receiver's announce, or the receiver would drop the data cells.
  bcf::Cell control;
  header.kind = bcf::CellKind::control;
  header.answer = true;
  header.first_seg = 0;
  header.len = 4;
  bcf::write_header(control, header);
  uint32_t status = bcf::make_status(6, 5, bcf::Status::off, 0, 0);
  for (int k = 0; k < 4; ++k) control.bytes[16 + k] = static_cast<uint8_t>(status >> (8 * k));
  bcf::seal(control);

  std::vector<bcf::Cell> cells;
  size_t offset = 0;
  std::vector<size_t> headers = {0, 240};
  header.kind = bcf::CellKind::data;
  while (offset < stream.size()) {
    bcf::Cell cell;
    int len = static_cast<int>(std::min<size_t>(240, stream.size() - offset));
    header.seq = static_cast<int>(cells.size());
    header.vcount = static_cast<int>(cells.size());
    header.len = len;
    header.first_seg = bcf::kNoSegment;
    for (size_t h : headers) {
      if (h >= offset && h < offset + static_cast<size_t>(len)) {
        header.first_seg = static_cast<int>(h - offset);
        break;
      }
    }
    bcf::write_header(cell, header);
    std::copy(stream.begin() + static_cast<long>(offset), stream.begin() + static_cast<long>(offset) + len,
              cell.bytes.begin() + 16);
    bcf::seal(cell);
    cells.push_back(cell);
    offset += static_cast<size_t>(len);
  }
  expect_true(cells.size() == 40, "cell boundary: 1 cell for the 236-byte packet and 39 for the 9,216-byte one");
  expect_true(bcf::read_header(cells[1]).first_seg == 0 && bcf::read_header(cells[39]).len == 100,
              "cell boundary: second packet starts a cell, last cell holds 100 bytes");

  // Deliver in a shuffled order over several links
  std::vector<size_t> order(cells.size());
  for (size_t i = 0; i < order.size(); ++i) order[i] = i;
  std::shuffle(order.begin(), order.end(), rng);
  uint64_t cycle = 0;
  receiver.tick(cycle++);
  receiver.rx_cell(0, control);
  for (size_t i : order) {
    receiver.tick(cycle++);
    receiver.rx_cell(static_cast<int>(i % bcf::kLinks), cells[i]);
  }
  std::vector<bcf::Packet> out;
  for (int n = 0; n < 2000; ++n) {
    receiver.tick(cycle++);
    bcf::Packet packet;
    if (receiver.egress(packet)) out.push_back(packet);
  }
  expect_true(out.size() == 2 && out[0].data == a && out[1].data == b && out[0].port == 6 && out[1].tc == 5 &&
                  out[1].src == 0,
              "cell boundary: both packets leave intact and in order");
  std::string why;
  expect_true(receiver.check(&why), "cell boundary: receiver invariants " + why);
  expect_true(receiver.counters().port[6].late == 40, "cell boundary: cells without credit count as late");

  // The model's own packer on the same pair of packets, sent adapter to adapter
  System s(2, 9, bcf::Settings());
  bcf::Packet first;
  first.id = s.next_id++;
  first.src = 0;
  first.dst = 1;
  first.port = 6;
  first.tc = 5;
  first.data = a;
  bcf::Packet second = first;
  second.id = s.next_id++;
  second.data = b;
  second.dp = 3;
  std::vector<bcf::CellHeader> sent;
  s.on_sent = [&](int node, const bcf::Cell& cell, int) {
    bcf::CellHeader h = bcf::read_header(cell);
    if (node == 0 && h.kind == bcf::CellKind::data) sent.push_back(h);
  };
  s.run(10);
  s.offer(0, first);
  s.offer(0, second);
  s.run(20000);
  expect_true(s.drain(50000), "packer: drained");
  int mismatches = s.finish("cell boundary", log);
  expect_true(mismatches == 0, "packer: both packets delivered");
  std::sort(sent.begin(), sent.end(), [](const bcf::CellHeader& x, const bcf::CellHeader& y) { return x.seq < y.seq; });
  bool rules = !sent.empty();
  for (const auto& h : sent) {
    rules = rules && h.len % 4 == 0 && h.len > 0 && h.len <= 240 &&
            (h.first_seg == bcf::kNoSegment || (h.first_seg % 4 == 0 && h.first_seg < h.len));
  }
  expect_true(rules, "packer: every cell length and first_seg follows the rules");
  expect_true(!sent.empty() && sent[0].len == 240 && sent[0].first_seg == 0, "packer: first packet fills one cell");
  expect_true(sent.size() >= 2 && sent[1].first_seg == 0, "packer: second packet starts the next cell");
  std::printf("  packer used %zu cells for the pair\n", sent.size());
}

// One node restarts mid-traffic. A control cell from before the restart arrives 3,000 cycles after it, which
// is after node 0 took the restart and within the CONTROL_BOUND hold that the take started, and a data cell
// from before it arrives 12,000 cycles after it.
void test_restart(std::ofstream& log) {
  bcf::Settings base;
  System s(4, 41, base);
  for (auto& g : s.generators) {
    g.active = true;
    g.load = 0.5;
  }
  const uint64_t reset_at = 40000;
  bool held_control = false;
  bool held_data = false;
  s.fabric.hook = [&](const bcf::Cell& cell, int node, int, uint64_t cycle) -> int64_t {
    bcf::CellHeader h = bcf::read_header(cell);
    if (node != 3 || h.dst != 0 || cycle + 2000 < reset_at || cycle >= reset_at) return 0;
    if (h.kind == bcf::CellKind::control && !held_control) {
      held_control = true;
      return static_cast<int64_t>(reset_at + 3000);
    }
    if (h.kind == bcf::CellKind::data && !held_data) {
      held_data = true;
      return static_cast<int64_t>(reset_at + 12000);
    }
    return 0;
  };
  s.run(reset_at);
  uint64_t stale_before = node_counter(s, 0, "CTL:0007");
  uint64_t wrong_before = node_counter(s, 0, "EGR:0001");
  s.reset(3);
  s.run(40000);
  expect_true(s.drain(200000), "restart: drained");
  int mismatches = s.finish("restart of node 3", log);
  expect_true(mismatches == 0, "restart: losses only where the restart explains them");
  expect_true(held_control && held_data, "restart: a pre-restart control and data cell were held back");
  for (int n = 0; n < 3; ++n) {
    expect_true(node_counter(s, n, "CTL:000D") == 1, "restart: node " + std::to_string(n) + " saw one restart");
  }
  expect_true(node_counter(s, 0, "CTL:0007") > stale_before, "restart: delayed control cell dropped as stale");
  expect_true(node_counter(s, 0, "EGR:0001") > wrong_before, "restart: delayed data cell dropped as wrong incarnation");
  std::printf("  stale control cells %llu, wrong-incarnation data cells %llu at node 0\n",
              static_cast<unsigned long long>(node_counter(s, 0, "CTL:0007")),
              static_cast<unsigned long long>(node_counter(s, 0, "EGR:0001")));
}

// Node 3 restarts several times 300 cycles apart, within the 1,000 cycles its links take to come back, so no
// cell of the incarnations in between gets out. It comes back that many incarnations ahead, and after four
// restarts with the value its peers hold. Every peer must take one restart, and the pairs must resume.
void test_restarts_ahead(std::ofstream& log, int restarts) {
  System s(4, 60 + static_cast<uint64_t>(restarts), bcf::Settings());
  for (auto& g : s.generators) {
    g.active = true;
    g.load = 0.5;
  }
  const std::string name = "restart: node 3 restarted " + std::to_string(restarts) + " times";
  s.run(40000);
  std::vector<uint64_t> restarts_before;
  for (int n = 0; n < 3; ++n) restarts_before.push_back(node_counter(s, n, "CTL:000D"));
  for (int k = 0; k < restarts; ++k) {
    s.reset(3);
    s.run(300);
  }
  s.run(40000);
  expect_true(s.drain(200000), name + ": drained, no VOQ left holding data");
  int mismatches = s.finish(name, log);
  expect_true(mismatches == 0, name + ": losses only where the restarts explain them");
  for (int n = 0; n < 3; ++n) {
    uint64_t taken = node_counter(s, n, "CTL:000D") - restarts_before[n];
    expect_true(taken == 1, name + ": node " + std::to_string(n) + " took one restart, counted " + std::to_string(taken));
  }
  expect_true(node_counter(s, 3, "EGR:0100") > 0, name + ": node 3 receives packets again");
  std::printf("  %d restarts: node 3 at incarnation %d received %llu packets after them\n", restarts,
              s.settings[3].incarnation, static_cast<unsigned long long>(node_counter(s, 3, "EGR:0100")));
}

// Node 3 restarts, comes back and announces, and restarts again 3,000 cycles later. Every control cell of the
// incarnation in between is held until 4,200 cycles after the second restart, which is after each peer took
// that restart and within the hold the take started. They must be dropped as stale and declare no restart.
void test_restart_delayed_announce(std::ofstream& log) {
  System s(4, 71, bcf::Settings());
  for (auto& g : s.generators) {
    g.active = true;
    g.load = 0.5;
  }
  const uint64_t reset_at = 40000;
  const uint64_t gap = 3000;
  const uint64_t release = reset_at + gap + 4200;
  int middle = -1;
  uint64_t held = 0;
  uint64_t announcing = 0;
  s.fabric.hook = [&](const bcf::Cell& cell, int node, int, uint64_t cycle) -> int64_t {
    bcf::CellHeader h = bcf::read_header(cell);
    if (node != 3 || h.dst == 3 || h.kind != bcf::CellKind::control || h.src_inc != middle || cycle < reset_at) return 0;
    ++held;
    if (h.announce) ++announcing;
    return static_cast<int64_t>(release);
  };
  s.run(reset_at);
  std::vector<uint64_t> restarts_before;
  std::vector<uint64_t> stale_before;
  for (int n = 0; n < 3; ++n) {
    restarts_before.push_back(node_counter(s, n, "CTL:000D"));
    stale_before.push_back(node_counter(s, n, "CTL:0007"));
  }
  s.reset(3);
  middle = s.settings[3].incarnation;
  s.run(gap);
  s.reset(3);
  middle = -1;
  s.run(40000);
  expect_true(s.drain(200000), "delayed announce: drained, no VOQ left holding data");
  int mismatches = s.finish("delayed announce from an incarnation in between", log);
  expect_true(mismatches == 0, "delayed announce: losses only where the restarts explain them");
  expect_true(held > 0 && announcing == held, "delayed announce: the control cells in between were held, all announcing");
  uint64_t stale = 0;
  for (int n = 0; n < 3; ++n) {
    uint64_t taken = node_counter(s, n, "CTL:000D") - restarts_before[n];
    stale += node_counter(s, n, "CTL:0007") - stale_before[n];
    expect_true(taken == 1, "delayed announce: node " + std::to_string(n) + " took one restart, counted " +
                                std::to_string(taken));
  }
  expect_true(stale >= held, "delayed announce: every held cell dropped as stale");
  std::printf("  %llu held cells with announce, %llu control cells dropped as stale at the peers\n",
              static_cast<unsigned long long>(held), static_cast<unsigned long long>(stale));
}

// Node 3 restarts, and every control cell toward it is lost for its first 3,000 cycles back, so it announces
// on while its peers answer. The repeated announcing cells must not count as further restarts.
void test_restart_lost_answers(std::ofstream& log) {
  System s(4, 81, bcf::Settings());
  for (auto& g : s.generators) {
    g.active = true;
    g.load = 0.5;
  }
  const uint64_t reset_at = 40000;
  const uint64_t back = reset_at + 1000;
  uint64_t lost = 0;
  s.fabric.hook = [&](const bcf::Cell& cell, int node, int, uint64_t cycle) -> int64_t {
    bcf::CellHeader h = bcf::read_header(cell);
    if (node == 3 || h.dst != 3 || h.kind != bcf::CellKind::control || cycle < back || cycle >= back + 3000) return 0;
    ++lost;
    return -1;
  };
  s.run(reset_at);
  std::vector<uint64_t> restarts_before;
  for (int n = 0; n < 3; ++n) restarts_before.push_back(node_counter(s, n, "CTL:000D"));
  s.reset(3);
  s.run(40000);
  expect_true(s.drain(200000), "lost answers: drained, no VOQ left holding data");
  int mismatches = s.finish("answers to a restarted node lost", log);
  expect_true(mismatches == 0, "lost answers: losses only where the restart and the lost cells explain them");
  expect_true(lost > 0, "lost answers: control cells toward node 3 were lost");
  for (int n = 0; n < 3; ++n) {
    uint64_t taken = node_counter(s, n, "CTL:000D") - restarts_before[n];
    expect_true(taken == 1, "lost answers: node " + std::to_string(n) + " took one restart, counted " +
                                std::to_string(taken));
  }
  std::printf("  %llu control cells toward node 3 lost while it announced\n", static_cast<unsigned long long>(lost));
}

// A link cut at high load loses only the packets with a cell on that link
void test_link_cut(std::ofstream& log) {
  System s(4, 51, bcf::Settings());
  for (auto& g : s.generators) {
    g.active = true;
    g.load = 0.9;
  }
  const uint64_t cut_at = 40000;
  s.run(cut_at);
  s.cut(0, 3);
  s.run(40000);
  expect_true(s.drain(200000), "link cut: drained");
  int mismatches = s.finish("link 3 of node 0 cut", log);
  expect_true(mismatches == 0, "link cut: only packets with a cell on the cut link are lost");
  uint64_t skipped = 0;
  for (int n = 0; n < 4; ++n) skipped += node_counter(s, n, "EGR:0007") + node_counter(s, n, "EGR:0008");
  std::printf("  entries skipped %llu, source drops at link down %llu, resume after %llu cycles\n",
              static_cast<unsigned long long>(skipped),
              static_cast<unsigned long long>(node_counter(s, 0, "LINK:0C0C")),
              static_cast<unsigned long long>(s.stats.resume_time(cut_at)));
  expect_true(skipped > 0, "link cut: lost cells were skipped");
  // The cut link stays in use until three keepalive intervals pass, so the last lost cell can be sent that
  // late and arrive a full fabric delay later before its timeout starts.
  const bcf::Settings& cfg = s.settings[0];
  uint64_t bound = 3 * cfg.keepalive_interval + 16 + s.fabric.max_delay + cfg.reorder_timeout + 64 + 128;
  expect_true(s.stats.resume_time(cut_at) <= bound, "link cut: every source resumes within the skip bound");

  // This stand-in fabric keeps each output in order, so a cell after the last gap arrives close to the
  // longest delay. The figure is printed only, and bcf_tb judges the recovery target.
  size_t pairs = 0;
  uint64_t recovery = s.recovery(&pairs);
  std::printf("  every pair resumed %llu cycles after the cut, over %zu pairs\n", static_cast<unsigned long long>(recovery),
              pairs);
  expect_true(pairs > 0 && recovery > 0, "link cut: every pair with a lost cell resumed");
  for (int n = 0; n < 4; ++n) {
    std::string why;
    expect_true(s.nodes[n].check(&why), "link cut: invariants at node " + std::to_string(n) + " " + why);
  }
}

void run_all(std::ofstream& log) {
  test_formats();
  test_scoreboard();
  test_scoreboard_cell_drops();
  test_grants_in_flight();
  test_announce_drops();
  test_announce_no_hold();
  test_late_announce();
  test_announce_filler();
  test_set_aside_returned();
  test_return_totals();
  test_resync_outstanding();
  test_covered_slow();
  test_return_after_backstop();
  test_return_repeat();
  test_grant_bucket();
  test_spray_wait();
  test_cell_boundary(log);
  test_lost_cell(log);
  test_sequence_wrap(log);
  test_restart(log);
  for (int restarts = 2; restarts <= 3; ++restarts) test_restarts_ahead(log, restarts);
  test_restart_delayed_announce(log);
  test_restart_lost_answers(log);
  test_link_cut(log);
  test_uniform(log);
}

}  // namespace

int main(int argc, char** argv) {
  std::string log_name = argc > 1 ? argv[1] : "build/model/model_test.log";
  std::string only = argc > 2 ? argv[2] : "";
  std::ofstream log(log_name);
  try {
    if (only == "restart-same") {
      test_restarts_ahead(log, 4);
    } else if (!only.empty()) {
      std::cout << "FAIL unknown case " << only << "\n";
      return 1;
    } else {
      run_all(log);
    }
  } catch (const std::exception& error) {
    std::cout << "FAIL exception: " << error.what() << "\n";
    return 1;
  }
  if (failures) {
    std::cout << "FAIL " << failures << " checks failed, verdicts in " << log_name << "\n";
    return 1;
  }
  std::cout << "PASS model self-test" << (only.empty() ? "" : " " + only) << ", verdicts in " << log_name << "\n";
  return 0;
}

