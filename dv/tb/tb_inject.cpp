// Directed errors at the RTL top: malformed packets and cells, link errors, reorder and reassembly drops
#include "tb_inject.h"

#include <algorithm>
#include <cstdio>
#include <utility>
#include <vector>

#include "bcf_regs.h"

namespace tb {

namespace {

// Traffic cycles of the steps. The store flood runs under a reorder timeout of 12,000 cycles, so that every
// flood cell is in the store before the first skip frees any. The later steps run under the reset value.
constexpr uint64_t kSlowAt = 200;
constexpr uint64_t kOffAt = 600;
constexpr uint64_t kIsolateAt = 700;
constexpr uint64_t kNormalAt = 900;
constexpr uint64_t kFixedAt = 1000;
constexpr uint64_t kReportAt = 12000;
constexpr uint64_t kTimeoutBackAt = 14000;
constexpr uint64_t kDuplicateAt = 23500;
constexpr uint64_t kStaleAt = 26500;
constexpr uint64_t kReassemblyAt = 29500;
constexpr uint64_t kFifoAt = 33000;
constexpr uint64_t kFifoEnd = 36000;
constexpr uint64_t kDisableAt = 37000;

constexpr uint32_t kFloodTimeout = 12000;
constexpr uint32_t kIdleLimit = 2000;
constexpr uint32_t kWriteoffLimit = 16384;

// Sources and their flows at the DUT's egress. Node 2 takes the window and reassembly cases, nodes 3 to 11 fill
// the store, 12 and 13 the multicast share, and 14 overruns the data RX FIFOs.
constexpr int kWindowSource = 2;
constexpr int kFloodFirst = 3;
constexpr int kFloodSources = 9;
constexpr int kFloodCells = 1023;
constexpr int kMcastFirst = 12;
constexpr int kMcastSources = 2;
constexpr int kMcastCells = 550;
constexpr int kFifoSource = 14;
constexpr int kFifoCells = 600;
constexpr int kFifoFirstLink = 6;
constexpr int kReturnCells = 7;

// Node 15 takes the credit cases. Its flows on ports 9 and 10 report slow with one cell and are granted one
// cell each, which never reaches it. Both then report off. Node 15 is cut off from the fabric, its flow on
// port 11 reports normal with 100 cells, and the 13 grants of 8 cells that follow are dropped by bcf_ctl. A
// later report on port 9 shows its grant lost, and the other two flows are left to the backstop.
constexpr int kCreditSource = 15;
constexpr int kNormalBacklog = 100;
constexpr int kGrantCells = 8;

// A node that no run of 16 to 20 nodes has, so its ready bit is 0, and the groups of the multicast cases
constexpr int kAbsentNode = 20;
constexpr int kGroupAbsent = 4001;
constexpr int kGroupEmpty = 4002;

// Class 3 at drop precedence 3 is refused at admission: no guaranteed and no shared buffers
constexpr int kRefusedClass = 3;
constexpr int kRefusedPrecedence = 3;

constexpr int kStoreCells = 8192;
constexpr int kMcastShare = 1024;

// Status value 3 in status and vector messages of node 2. They name its flows on port 12, which nothing else
// reports or grants, so that the good messages sent beside them change nothing at the DUT.
constexpr auto kStatusThree = static_cast<bcf::Status>(3);
constexpr int kStatusPort = 12;
constexpr int kStatusPair = kStatusPort * bcf::kClasses / 2;

// A node's control cells built before it took the DUT's announce lack answer and carry dst_inc 0, so the DUT
// drops their messages and counts them in CTL:0008, the DUT's own returned cells included. Each of them
// reaches the DUT within 202 + F cycles of being built, so within that time of the node's first cell with
// answer. The base is read 1,000 cycles after the last node's first answer, well past that bound at the
// fabric delay of this run.
constexpr uint64_t kContactSettle = 1000;

}  // namespace

ErrorProgram::ErrorProgram(Fabric* fabric, Dut* dut, PeerLookup peer, int nodes, int dut_incarnation)
    : fabric_(fabric), dut_(dut), peer_(std::move(peer)), dut_inc_(dut_incarnation),
      answered_at_(static_cast<size_t>(nodes), 0) {}

void ErrorProgram::configure(DutSetup* setup) {
  bcf::Settings& s = setup->settings;
  s.reorder_timeout = kFloodTimeout;
  s.idle_limit = kIdleLimit;
  s.writeoff_limit = kWriteoffLimit;
  s.groups[kGroupAbsent] = uint64_t{1} << kAbsentNode;
  s.guaranteed[kRefusedClass] = 0;
  s.shared_threshold[kRefusedClass][kRefusedPrecedence] = 0;
  setup->writes.push_back({static_cast<uint16_t>(BCF_REG_WRITEOFF_LIMIT), kWriteoffLimit});
  setup->writes.push_back({static_cast<uint16_t>(BCF_REG_GUARANTEED(kRefusedClass)), 0});
  setup->writes.push_back({static_cast<uint16_t>(BCF_REG_SHARED_THRESHOLD(kRefusedClass, kRefusedPrecedence)), 0});
}

bcf::Cell ErrorProgram::data_cell(int src, int seq, int port, int tc, int vcount, int first_seg, int len,
                                  bool mcast) const {
  bcf::CellHeader h;
  h.kind = bcf::CellKind::data;
  h.mcast = mcast;
  h.src = src;
  h.dst = 0;
  h.src_inc = peer_(src).settings().incarnation;
  h.dst_inc = dut_inc_;
  h.seq = seq & (bcf::kSeqModulo - 1);
  h.port = port;
  h.tc = tc;
  h.vcount = vcount & 0xFF;
  h.first_seg = first_seg;
  h.len = len;
  bcf::Cell cell;
  bcf::write_header(cell, h);
  bcf::seal(cell);
  return cell;
}

// Control cells carry the announce and answer flags the peer itself would send now, so that the DUT takes them
bcf::Cell ErrorProgram::control_cell(int src, const std::vector<uint32_t>& messages) const {
  const bcf::Adapter& peer = peer_(src);
  bcf::CellHeader h;
  h.kind = bcf::CellKind::control;
  h.src = src;
  h.dst = 0;
  h.src_inc = peer.settings().incarnation;
  h.dst_inc = dut_inc_;
  h.announce = peer.announcing(0);
  h.answer = peer.answering(0);
  h.first_seg = 0;
  h.len = static_cast<int>(4 * messages.size());
  bcf::Cell cell;
  for (size_t m = 0; m < messages.size(); ++m) {
    for (int k = 0; k < 4; ++k) cell.bytes[bcf::kWordBytes + 4 * m + k] = static_cast<uint8_t>(messages[m] >> (8 * k));
  }
  bcf::write_header(cell, h);
  bcf::seal(cell);
  return cell;
}

void ErrorProgram::queue_packet(int dst, int port, int tc, int dp, bool mcast, int group, int len, int keep_hole) {
  RawPacket raw;
  bcf::Packet& p = raw.packet;
  p.id = 0xE000000000000000ull + next_id_++;
  p.src = 0;
  p.dst = dst;
  p.port = port;
  p.tc = tc;
  p.dp = dp;
  p.mcast = mcast;
  p.group = group;
  p.data.assign(static_cast<size_t>(len), 0x5A);
  for (int k = 0; k < 8 && k < len; ++k) p.data[static_cast<size_t>(k)] = static_cast<uint8_t>(p.id >> (8 * k));
  raw.keep_hole = keep_hole;
  ingress_.push_back(raw);
}

// Ingress packets that must be dropped, control and data cells that must be dropped, and link errors
void ErrorProgram::fixed_errors(uint64_t cycle) {
  queue_packet(1, 1, 6, 0, false, 0, 256, -1);
  queue_packet(kAbsentNode, 1, 0, 0, false, 0, 256, -1);
  queue_packet(1, 2, 0, 0, false, 0, 200, 5);
  queue_packet(1, 2, 0, 0, false, 0, 32, -1);
  queue_packet(1, 2, kRefusedClass, kRefusedPrecedence, false, 0, 256, -1);
  ingress_drops_ = 5;
  queue_packet(0, 3, 0, 0, true, kGroupEmpty, 256, -1);
  queue_packet(0, 3, 0, 0, true, kGroupAbsent, 256, -1);

  // Malformed message (kind 5), wrong dst_inc, another node, length not in dwords, return beyond the outstanding
  fabric_->inject(0, kWindowSource, control_cell(kWindowSource, {0x50000000u}), cycle);
  bcf::Cell wrong = control_cell(kWindowSource, {0});
  bcf::set_bits(wrong.bytes.data(), 18, 2, static_cast<uint64_t>((dut_inc_ + 1) & 3));
  bcf::seal(wrong);
  fabric_->inject(1, kWindowSource, wrong, cycle);
  bcf::Cell other = control_cell(kWindowSource, {0});
  bcf::set_bits(other.bytes.data(), 10, 6, 3);
  bcf::seal(other);
  fabric_->inject(2, kWindowSource, other, cycle, 0);
  bcf::Cell odd = control_cell(kWindowSource, {0, 0});
  bcf::set_bits(odd.bytes.data(), 56, 8, 6);
  bcf::seal(odd);
  fabric_->inject(0, kWindowSource, odd, cycle);
  fabric_->inject(1, kWindowSource, control_cell(kWindowSource, {bcf::make_return(4, 1, kReturnCells, kReturnCells)}),
                  cycle);

  // Status value 3 in a status message and in the even and the odd entry of a vector, each beside a good one
  const bcf::Status off = bcf::Status::off;
  fabric_->inject(6, kWindowSource,
                  control_cell(kWindowSource, {bcf::make_status(kStatusPort, 1, off, 0, 0),
                                               bcf::make_status(kStatusPort, 0, kStatusThree, 0, 1)}),
                  cycle);
  fabric_->inject(7, kWindowSource,
                  control_cell(kWindowSource, {bcf::make_vector(kStatusPair, {kStatusThree, 0}, {off, 0}),
                                               bcf::make_vector(kStatusPair + 1, {off, 0}, {off, 0})}),
                  cycle);
  fabric_->inject(8, kWindowSource,
                  control_cell(kWindowSource, {bcf::make_vector(kStatusPair, {off, 0}, {off, 0}),
                                               bcf::make_vector(kStatusPair + 1, {off, 0}, {kStatusThree, 0})}),
                  cycle);

  // Data cells with the wrong incarnation and for another node
  bcf::Cell stale_inc = data_cell(kWindowSource, 100, 5, 1, 0, bcf::kNoSegment, 16, false);
  bcf::set_bits(stale_inc.bytes.data(), 16, 2, static_cast<uint64_t>((peer_(kWindowSource).settings().incarnation + 1) & 3));
  bcf::seal(stale_inc);
  fabric_->inject(2, kWindowSource, stale_inc, cycle);
  bcf::Cell elsewhere = data_cell(kWindowSource, 101, 5, 1, 0, bcf::kNoSegment, 16, false);
  bcf::set_bits(elsewhere.bytes.data(), 10, 6, 3);
  bcf::seal(elsewhere);
  fabric_->inject(2, kWindowSource, elsewhere, cycle, 0);

  // A bad link-control word CRC on link 3, a kind 3 start word on link 4 and a cell CRC error on link 5
  fabric_->corrupt_link_word(3);
  bcf::Cell invalid = data_cell(kWindowSource, 102, 5, 1, 0, bcf::kNoSegment, 16, false);
  bcf::set_bits(invalid.bytes.data(), 0, 2, 3);
  bcf::seal(invalid);
  fabric_->inject(4, kWindowSource, invalid, cycle);
  bcf::Cell corrupt = data_cell(kWindowSource, 103, 5, 1, 0, bcf::kNoSegment, 16, false);
  corrupt.bytes[bcf::kWordBytes + 3] ^= 0x04;
  fabric_->inject(5, kWindowSource, corrupt, cycle);
}

// Every flood cell waits behind its missing sequence number 0 until the timeout
void ErrorProgram::store_flood(uint64_t cycle) {
  for (int seq = 1; seq <= kFloodCells; ++seq) {
    for (int s = 0; s < kFloodSources; ++s) {
      fabric_->inject(next_link_, kFloodFirst + s, data_cell(kFloodFirst + s, seq, 7, 2, seq, bcf::kNoSegment, 16, false),
                      cycle);
      next_link_ = (next_link_ + 1) % bcf::kLinks;
    }
  }
}

// A duplicate, then a stale cell and one beyond the window, each against the head the step before left
void ErrorProgram::window_errors(uint64_t t, uint64_t cycle) {
  if (t == kDuplicateAt) {
    fabric_->inject(0, kWindowSource, data_cell(kWindowSource, 5, 5, 1, 0, bcf::kNoSegment, 16, false), cycle);
    fabric_->inject(6, kWindowSource, data_cell(kWindowSource, 5, 5, 1, 0, bcf::kNoSegment, 16, false), cycle);
  } else {
    fabric_->inject(0, kWindowSource, data_cell(kWindowSource, 2, 5, 1, 0, bcf::kNoSegment, 16, false), cycle);
    fabric_->inject(1, kWindowSource, data_cell(kWindowSource, 6 + bcf::kWindow, 5, 1, 0, bcf::kNoSegment, 16, false),
                    cycle);
  }
}

// From a head of 1,031 on: an open packet and a vcount gap, an open packet and a first_seg that is not a
// multiple of 4, and an open packet on another flow left to go idle. The multicast share fills beside them.
void ErrorProgram::reassembly_errors(uint64_t cycle) {
  const int head = 7 + bcf::kWindow;
  auto opening = [&](int seq, int port, int vcount) {
    bcf::Cell cell = data_cell(kWindowSource, seq, port, 1, vcount, 0, bcf::kPayloadMax, false);
    uint32_t segment = bcf::make_segment_header(1000, 0);
    for (int k = 0; k < 4; ++k) cell.bytes[bcf::kWordBytes + k] = static_cast<uint8_t>(segment >> (8 * k));
    bcf::seal(cell);
    return cell;
  };
  fabric_->inject(0, kWindowSource, opening(head, 5, 0), cycle);
  fabric_->inject(0, kWindowSource, data_cell(kWindowSource, head + 1, 5, 1, 2, bcf::kNoSegment, bcf::kPayloadMax, false),
                  cycle);
  fabric_->inject(0, kWindowSource, opening(head + 2, 5, 3), cycle);
  fabric_->inject(0, kWindowSource, data_cell(kWindowSource, head + 3, 5, 1, 4, 2, bcf::kPayloadMax, false), cycle);
  fabric_->inject(0, kWindowSource, opening(head + 4, 6, 0), cycle);

  for (int seq = 1; seq <= kMcastCells; ++seq) {
    for (int s = 0; s < kMcastSources; ++s) {
      fabric_->inject(1 + next_link_ % (bcf::kLinks - 1), kMcastFirst + s,
                      data_cell(kMcastFirst + s, seq, 7, 2, seq, bcf::kNoSegment, 16, true), cycle);
      ++next_link_;
    }
  }
}

// Short data cells on six links that start whatever XOFF the DUT sends, more than its egress takes. The last
// sequence number goes on link 0, so the window's skip covers every cell lost in the FIFOs.
void ErrorProgram::fifo_flood(uint64_t cycle) {
  for (int l = kFifoFirstLink; l < bcf::kLinks; ++l) fabric_->ignore_xoff(l, true);
  for (int seq = 1; seq <= kFifoCells; ++seq) {
    int link = kFifoFirstLink + (seq - 1) % (bcf::kLinks - kFifoFirstLink);
    fabric_->inject(link, kFifoSource, data_cell(kFifoSource, seq, 7, 2, seq, bcf::kNoSegment, 16, false), cycle);
  }
  fabric_->inject(0, kFifoSource, data_cell(kFifoSource, kFifoCells + 1, 7, 2, 0, bcf::kNoSegment, 16, false), cycle);
}

void ErrorProgram::watch(const LinkBus& rx, uint64_t cycle) {
  if (contact_done_) return;
  for (int l = 0; l < bcf::kLinks; ++l) {
    if (!rx.has(l) || !rx.word[l].start || word_kind(rx.word[l]) != bcf::CellKind::control) continue;
    bcf::Cell cell;
    std::copy(rx.word[l].bytes.begin(), rx.word[l].bytes.end(), cell.bytes.begin());
    bcf::CellHeader h = bcf::read_header(cell);
    if (h.dst != 0 || !h.answer || h.dst_inc != dut_inc_ || h.src >= static_cast<int>(answered_at_.size())) continue;
    uint64_t& at = answered_at_[static_cast<size_t>(h.src)];
    if (!at) at = cycle;
  }
  uint64_t last = 0;
  for (uint64_t at : answered_at_) {
    if (!at) return;
    last = std::max(last, at);
  }
  contact_done_ = last;
}

// Counters that bring-up can move, read before the first error as the base of their expected change. The
// others start from 0.
const char* const kCheckedCounters[] = {"CTL:0008", "CTL:000C", "CTL:000F", "CTL:0010", "EGR:0001",
                                        "LINK:0307", "LINK:0409", "LINK:0506"};

uint64_t ErrorProgram::base(const std::string& name) const {
  uint64_t value = 0;
  for (const auto& [counter, slot] : base_) {
    if (counter == name && dut_->counter_result(slot, &value)) return value;
  }
  return 0;
}

bool ErrorProgram::step(uint64_t now, uint64_t cycle) {
  // Every quiet source sends a status vector at once. The base is read once a cell with answer has come in
  // from every node, the DUT's own returned cells included, and the cells built before it are in too.
  if (now == 0) {
    for (int node = kWindowSource; node <= kCreditSource; ++node) peer_(node).refresh();
  }
  if (!base_requested_) {
    if (!contact_done_ || cycle < contact_done_ + kContactSettle) return false;
    for (const char* name : kCheckedCounters) base_.push_back({name, dut_->request_counter(name)});
    base_requested_ = true;
  }
  if (!started_) {
    if (!dut_->registers_idle()) return false;
    started_ = true;
    start_ = now;
  }
  const uint64_t t = now - start_;
  const bcf::Status slow = bcf::Status::slow;
  const bcf::Status off = bcf::Status::off;
  if (t == kSlowAt) {
    fabric_->drop_control_to(kCreditSource, cycle + kIsolateAt - kSlowAt);
    fabric_->inject(0, kCreditSource,
                    control_cell(kCreditSource, {bcf::make_status(9, 1, slow, 0, 1), bcf::make_status(10, 1, slow, 0, 1)}),
                    cycle);
  }
  if (t == kOffAt) {
    fabric_->inject(0, kCreditSource,
                    control_cell(kCreditSource, {bcf::make_status(9, 1, off, 0, 0), bcf::make_status(10, 1, off, 0, 0)}),
                    cycle);
  }
  if (t == kIsolateAt) fabric_->isolate(kCreditSource, cycle);
  if (t == kNormalAt) {
    fabric_->inject(0, kCreditSource,
                    control_cell(kCreditSource, {bcf::make_status(11, 1, bcf::Status::normal, 0, kNormalBacklog)}), cycle);
  }
  if (t == kReportAt) fabric_->inject(0, kCreditSource, control_cell(kCreditSource, {bcf::make_status(9, 1, off, 0, 0)}), cycle);
  if (t == kFixedAt) {
    fixed_errors(cycle);
    store_flood(cycle);
  }
  if (t == kTimeoutBackAt) dut_->write_register(BCF_REG_REORDER_TIMEOUT, BCF_REORDER_TIMEOUT_RESET);
  if (t == kDuplicateAt || t == kStaleAt) window_errors(t, cycle);
  if (t == kReassemblyAt) reassembly_errors(cycle);
  if (t == kFifoAt) fifo_flood(cycle);
  if (t == kFifoEnd) {
    for (int l = kFifoFirstLink; l < bcf::kLinks; ++l) fabric_->ignore_xoff(l, false);
  }

  // Cells received while ENABLE is 0: one data cell and one control cell, in the middle of 800 cycles
  if (t == kDisableAt) dut_->write_register(BCF_REG_CTRL, 0);
  if (t == kDisableAt + 300) {
    fabric_->inject(0, kWindowSource, data_cell(kWindowSource, 1100, 6, 2, 0, bcf::kNoSegment, 16, false), cycle);
    fabric_->inject(1, kWindowSource, control_cell(kWindowSource, {0}), cycle);
  }
  if (t == kDisableAt + 800) dut_->write_register(BCF_REG_CTRL, BCF_CTRL_ENABLE);

  if (ingress_.empty() || !dut_->can_offer(cycle)) return false;
  const RawPacket& raw = ingress_.front();
  if (raw.keep_hole >= 0) dut_->break_keep(raw.keep_hole);
  dut_->offer(raw.packet, cycle, nullptr);
  ingress_.pop_front();
  return true;
}

void ErrorProgram::check(bcf::Scoreboard* scoreboard, std::ostream& console) const {
  auto read = [&](const std::string& name) -> uint64_t {
    uint64_t value = 0;
    if (!dut_->counter(name, &value)) scoreboard->error("errors: counter " + name + " could not be read");
    return value;
  };
  if (!started_) {
    scoreboard->error("errors: the program never started, because not every node answered the DUT");
    return;
  }
  uint64_t fifo_lost = 0;
  for (int l = kFifoFirstLink; l < bcf::kLinks; ++l) {
    char name[16];
    std::snprintf(name, sizeof name, "LINK:%02X0A", l);
    fifo_lost += read(name) - base(name);
  }

  // Expected values. The window of node 2 skips entries 0 to 4 on timeout, 6 for the cell beyond it and 7 to
  // 1,029 on timeout. Every flood source skips its entry 0, and the FIFO source also every cell it lost.
  uint64_t flood = static_cast<uint64_t>(kFloodSources) * kFloodCells;
  uint64_t mcast = static_cast<uint64_t>(kMcastSources) * kMcastCells;
  uint64_t grants = (kNormalBacklog + kGrantCells - 1) / kGrantCells;
  uint64_t unsent = read("CTL:000C") + read("CTL:0010");
  struct Expectation {
    std::string name;
    uint64_t value;
    bool at_least;
    std::string what;
  };
  const std::vector<Expectation> expected = {
      {"ING:0003", 1, false, "class 6 packet with 4 classes"},
      {"ING:0004", 1, false, "packet to absent node 20"},
      {"ING:0006", 1, false, "TKEEP hole on the first beat"},
      {"ING:0007", 1, false, "32-byte packet"},
      {"ING:0008", 1, false, "class 3 at drop precedence 3 with no buffers allowed"},
      {"ING:0302", 1, false, "copy to absent node 20"},
      {"ING:0303", 1, false, "multicast packet of an empty group"},
      {"CTL:0008", 1, false, "control cell with a wrong dst_inc"},
      {"CTL:0009", 1, false, "control cell for node 3"},
      {"CTL:000A", 1, false, "control cell with len 6"},
      {"CTL:000B", 4, false, "message of kind 5, and status 3 in a status, an even and an odd vector entry"},
      {"CTL:000F", 1, true, "control cells while ENABLE is 0"},
      {"CTL:000C+0010", grants, true, "grants for node 15 after it was cut off, beside messages already on their way"},
      {"EGR:0001", 1, false, "data cell with a wrong src_inc"},
      {"EGR:0002", 1, false, "data cell for node 3"},
      {"EGR:0004", 1, false, "stale sequence 2"},
      {"EGR:0005", 1, false, "sequence 5 twice"},
      {"EGR:0006", 1, false, "data cell while ENABLE is 0"},
      {"EGR:0007", 5 + (bcf::kWindow - 1) + kFloodSources + kMcastSources + 1 + fifo_lost, false,
       "entries skipped on timeout"},
      {"EGR:0008", 1, false, "sequence 1,030 beyond a head of 6"},
      {"EGR:0009", mcast - kMcastShare, false, "multicast cells past MCAST_SHARE"},
      {"EGR:000A", flood - kStoreCells, false, "flood cells past the store"},
      {"EGR:0103", 1, false, "vcount gap in an open packet"},
      {"EGR:0104", 1, false, "first_seg 2"},
      {"EGR:0105", 1, false, "open packet left idle"},
      {"EGR:0204", kReturnCells, false, "return of 7 cells with none outstanding"},
      {"EGR:0201", 1, false, "report of node 15's flow on port 9 after its grant was lost"},
      {"EGR:0202", 2, false, "node 15's flows on ports 10 and 11 left to the backstop"},
      {"PORT_CREDIT:written_off", 2 + grants * kGrantCells, false, "cells written off at node 15's flows"},
      {"PORT_CREDIT:late", flood + 2 + 2 + 5 + kFifoCells + 1 - fifo_lost, false, "unicast cells with none outstanding"},
      {"LINK:0307", 1, false, "link-control word with a bad CRC on link 3"},
      {"LINK:0409", 1, false, "kind 3 start word on link 4"},
      {"LINK:0506", 1, false, "cell with a bad CRC on link 5"},
  };
  console << "  errors: steps from traffic cycle " << start_ << ", once the base counts were read, " << fifo_lost
          << " cells dropped with the data RX FIFOs of links 6 to 11 full. The counts below are changes from the base.\n";
  if (fifo_lost == 0) scoreboard->error("errors: no data RX FIFO overflowed, so that case did not happen");
  for (const Expectation& e : expected) {
    uint64_t seen = e.name == "CTL:000C+0010" ? unsent - base("CTL:000C") - base("CTL:0010") : read(e.name) - base(e.name);
    bool ok = e.at_least ? seen >= e.value : seen == e.value;
    console << "  errors: " << e.name << " " << seen << (e.at_least ? ", at least " : ", expected ") << e.value << " ("
            << e.what << ")" << (ok ? "" : " MISMATCH") << "\n";
    if (!ok)
      scoreboard->error("errors: " + e.name + " reads " + std::to_string(seen) + (e.at_least ? ", at least " : ", expected ") +
                        std::to_string(e.value) + " (" + e.what + ")");
  }
}

}  // namespace tb
