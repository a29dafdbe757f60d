// Packet verdicts for the testbench
#include <algorithm>
#include <map>
#include <set>
#include <sstream>
#include <stdexcept>
#include <tuple>
#include <unordered_map>

#include "bcf_model.h"

namespace bcf {

namespace {

uint64_t data_hash(const std::vector<uint8_t>& data) {
  uint64_t hash = 1469598103934665603ULL;
  for (uint8_t byte : data) {
    hash ^= byte;
    hash *= 1099511628211ULL;
  }
  return hash ^ data.size();
}

// Packets are delivered in order per {source, destination, port, class}, unicast and multicast apart. The
// cells of multicast copies are parsed per multicast stream {source, destination, class}, which runs across
// ports.
constexpr uint64_t kMcastFlow = uint64_t{1} << 24;
constexpr uint64_t kMcastStream = uint64_t{1} << 25;

uint64_t flow_key(int src, int dst, int port, int tc, bool mcast = false) {
  return (static_cast<uint64_t>(src) << 16) | (static_cast<uint64_t>(dst) << 8) |
         (static_cast<uint64_t>(port) << 3) | static_cast<uint64_t>(tc) | (mcast ? kMcastFlow : 0);
}

uint64_t stream_key(int src, int dst, int tc) {
  return (static_cast<uint64_t>(src) << 16) | (static_cast<uint64_t>(dst) << 8) | static_cast<uint64_t>(tc) |
         kMcastStream;
}

// A sent data cell, named by its pair, incarnations, sequence number and CRC
uint64_t cell_key(const CellHeader& h) {
  return (static_cast<uint64_t>(h.crc) << 32) | (static_cast<uint64_t>(h.src) << 26) |
         (static_cast<uint64_t>(h.dst) << 20) | (static_cast<uint64_t>(h.src_inc) << 18) |
         (static_cast<uint64_t>(h.dst_inc) << 16) | static_cast<uint64_t>(h.seq);
}

int record_length(int len) { return 4 + 4 * ((len + 3) / 4); }

}  // namespace

struct Scoreboard::Impl {
  enum class State { pending, delivered, skipped };

  struct SentCell {
    uint64_t key;
    int link;
    uint64_t cycle;
    int dst_inc;
    bool old_generation;
  };

  struct Record {
    Packet packet;
    uint64_t hash = 0;
    int len = 0;
    State state = State::pending;
    DropReason drop = DropReason::none;
    uint64_t delivered_cycle = 0;
    bool parsed = false;
    bool source_gap = false;
    bool in_gap = false;
    std::vector<SentCell> cells;
    std::string verdict;
    bool mismatch = false;
  };

  struct FlowState {
    std::vector<size_t> records;
    size_t deliver_cursor = 0;
    size_t parse_cursor = 0;
    bool gap_pending = false;
    size_t gap_from = 0;
    std::unordered_multimap<uint64_t, size_t> by_hash;

    // Packets the source never sent whole because cells of its stream are missing
    void mark_gap(std::vector<Record>& all, size_t to) {
      for (size_t i = gap_from; i < to && i < records.size(); ++i) {
        if (all[records[i]].cells.empty()) all[records[i]].in_gap = true;
      }
      gap_pending = false;
    }
  };

  // Source-side view of one VOQ byte stream, rebuilt from the cells that left the source
  struct Parser {
    bool synced = false;
    int expect_vcount = 0;
    bool open = false;
    int len = 0;
    int record_left = 0;
    std::vector<uint8_t> data;
    std::vector<SentCell> cells;
  };

  struct Waiting {
    Cell cell;
    int link;
    uint64_t cycle;
    bool old_generation;
  };

  struct Partition {
    bool started = false;
    uint64_t first_cycle = 0;
    uint64_t last_cycle = 0;
    std::vector<std::pair<int, Waiting>> held;
    uint64_t next = 0;
    std::map<uint64_t, Waiting> waiting;
  };

  std::vector<Record> records;
  std::unordered_map<uint64_t, std::pair<size_t, size_t>> by_id;
  std::vector<uint64_t> group_masks = std::vector<uint64_t>(kGroups);
  std::map<std::string, std::array<uint64_t, kNodes>> node_counts;
  std::unordered_map<uint64_t, FlowState> flows;
  std::unordered_map<uint64_t, Parser> parsers;
  // A reset of either end starts the pair's sequence again at 0, and after four resets the incarnations
  // carry their earlier values. So the first low sequence number after a reset opens a new generation of
  // the pair's partitions, and the cells of the earlier one keep theirs.
  static constexpr int kRestartSeq = 64;
  struct Generation {
    int number = 0;
    uint64_t resets = 0;
  };
  std::array<uint64_t, kNodes> node_resets{};
  std::map<std::pair<int, int>, Generation> generations;
  std::map<std::tuple<int, int, int, int, int>, Partition> partitions;
  std::multimap<uint64_t, std::string> faulted_cells;
  std::vector<Fault> faults;
  std::array<uint64_t, kNodes> counted_drops{};
  std::array<uint64_t, kNodes> counted_cell_drops{};
  std::vector<std::string> errors;
  std::vector<std::string> unexpected;
  uint64_t gap_wait = 40000;
  uint64_t late_cells = 0;
  uint64_t last_cycle = 0;

  // Budget of a node counter that explains lost copies. A lost copy needs at least one counted event, and
  // since it can lose only some of its cells to a cell counter, each counted event explains one copy.
  bool take(const std::string& name, int node) {
    auto it = node_counts.find(name);
    if (it == node_counts.end() || it->second[node] == 0) return false;
    it->second[node]--;
    return true;
  }

  // Smallest position in [from, to) of a flow whose record has this content hash and length
  template <typename Accept>
  long match(FlowState& flow, uint64_t hash, int len, size_t from, size_t to, Accept accept) {
    long best = -1;
    auto range = flow.by_hash.equal_range(hash);
    for (auto it = range.first; it != range.second; ++it) {
      size_t position = it->second;
      if (position < from || position >= to) continue;
      const Record& record = records[flow.records[position]];
      if (record.len != len || !accept(record)) continue;
      if (best < 0 || static_cast<long>(position) < best) best = static_cast<long>(position);
    }
    return best;
  }

  void parsed_packet(uint64_t key, Parser& parser, bool broken) {
    auto it = flows.find(key);
    if (it == flows.end()) return;
    FlowState& flow = it->second;
    long position = -1;
    if (!broken) {
      position = match(flow, data_hash(parser.data), static_cast<int>(parser.data.size()), flow.parse_cursor,
                       flow.records.size(), [](const Record& record) { return !record.parsed; });
    } else {
      // A packet cut by a gap at the source: match on length and the bytes seen
      for (size_t i = flow.parse_cursor; i < flow.records.size() && i < flow.parse_cursor + 256; ++i) {
        const Record& record = records[flow.records[i]];
        if (record.len != parser.len || record.parsed) continue;
        if (record.packet.data.size() < parser.data.size() && record.state == State::delivered) continue;
        if (std::equal(parser.data.begin(), parser.data.end(), record.packet.data.begin())) {
          position = static_cast<long>(i);
          break;
        }
      }
    }
    if (position < 0) return;
    if (flow.gap_pending) flow.mark_gap(records, static_cast<size_t>(position));
    Record& record = records[flow.records[static_cast<size_t>(position)]];
    record.parsed = true;
    record.source_gap = broken;
    record.cells.insert(record.cells.end(), parser.cells.begin(), parser.cells.end());
    flow.parse_cursor = static_cast<size_t>(position) + 1;
  }

  void parse_cell(const Waiting& waiting) {
    const Cell& cell = waiting.cell;
    uint64_t cycle = waiting.cycle;
    CellHeader h = read_header(cell);
    uint64_t key = h.mcast ? stream_key(h.src, h.dst, h.tc) : flow_key(h.src, h.dst, h.port, h.tc);
    Parser& parser = parsers[key];
    SentCell sent{cell_key(h), waiting.link, cycle, h.dst_inc, waiting.old_generation};
    const uint8_t* payload = cell.bytes.data() + kWordBytes;

    if (parser.synced && h.vcount != parser.expect_vcount) {
      if (parser.open) parsed_packet(key, parser, true);
      parser.open = false;
      parser.synced = false;
      auto it = flows.find(key);
      if (it != flows.end() && !it->second.gap_pending) {
        it->second.gap_pending = true;
        it->second.gap_from = it->second.parse_cursor;
      }
    }
    // A job stopped at a row boundary inside its last cell leaves no vcount gap, and the next segment header
    // then starts where the open packet has not ended
    if (parser.synced && parser.open) {
      int expected = parser.record_left < h.len ? parser.record_left : kNoSegment;
      if (h.first_seg != expected) {
        parsed_packet(key, parser, true);
        parser.open = false;
        parser.synced = false;
      }
    }
    int position = 0;
    if (!parser.synced) {
      if (h.first_seg == kNoSegment || h.first_seg >= h.len) return;
      parser.synced = true;
      position = h.first_seg;
    }
    parser.expect_vcount = (h.vcount + 1) & 0xFF;

    if (parser.open && position == 0) {
      int take = std::min(parser.record_left, h.len);
      int done = record_length(parser.len) - 4 - parser.record_left;
      for (int k = 0; k < take; ++k) {
        if (done + k < parser.len) parser.data.push_back(payload[k]);
      }
      parser.record_left -= take;
      parser.cells.push_back(sent);
      position = take;
      if (parser.record_left == 0) {
        parsed_packet(key, parser, false);
        parser.open = false;
      }
    }
    while (position + 4 <= h.len) {
      uint32_t word = 0;
      for (int k = 0; k < 4; ++k) word |= static_cast<uint32_t>(payload[position + k]) << (8 * k);
      int len = static_cast<int>(word & 0x3FFF);
      if ((word >> 24) != kSegmentMark || len < kPacketMin || len > kPacketMax) {
        errors.push_back("source " + std::to_string(h.src) + " sent a bad segment header to " +
                         std::to_string(h.dst) + " at cycle " + std::to_string(cycle));
        parser.synced = false;
        parser.open = false;
        return;
      }
      parser.open = true;
      parser.len = len;
      parser.record_left = record_length(len) - 4;
      parser.data.clear();
      parser.cells.clear();
      position += 4;
      int take = std::min(parser.record_left, h.len - position);
      for (int k = 0; k < take && k < len; ++k) parser.data.push_back(payload[position + k]);
      parser.record_left -= take;
      parser.cells.push_back(sent);
      position += take;
      if (parser.record_left == 0) {
        parsed_packet(key, parser, false);
        parser.open = false;
      }
    }
  }

  // Cells of one source and destination pair come out in sequence order. A number that never shows up
  // was dropped at the source, and we stop waiting for it after gap_wait cycles. A cell held in a link
  // queue through an XOFF of 30,000 cycles can leave about 32,500 cycles after a later cell of its pair.
  // The wait must be longer than that, or the held cell is taken as late and its packet is not tied to
  // the hold.
  // The first partition of a pair starts at sequence 0. Any later one (copies sent before the source knew
  // the destination's incarnation carry dst_inc 0) starts where the source had got to, so its first cells
  // are held a while and it starts at the oldest of them.
  static constexpr uint64_t kStartHold = 4000;
  static constexpr uint64_t kSwitchHold = 1000;

  void start(Partition& partition) {
    partition.started = true;
    int oldest = partition.held.front().first;
    for (const auto& entry : partition.held) {
      if (((oldest - entry.first) & (kSeqModulo - 1)) < kSeqModulo / 2) oldest = entry.first;
    }
    partition.next = static_cast<uint64_t>(oldest);
    for (auto& entry : partition.held) {
      uint64_t distance = (static_cast<uint64_t>(entry.first) - partition.next) & (kSeqModulo - 1);
      partition.waiting[partition.next + distance] = std::move(entry.second);
    }
    partition.held.clear();
  }

  void drain(Partition& partition, uint64_t cycle, bool all) {
    if (!partition.started) {
      if (partition.held.empty() || (!all && cycle < partition.first_cycle + kStartHold)) return;
      start(partition);
    }
    while (!partition.waiting.empty()) {
      auto first = partition.waiting.begin();
      if (first->first != partition.next) {
        if (!all && cycle < first->second.cycle + gap_wait) return;
        partition.next = first->first;
      }
      parse_cell(first->second);
      partition.waiting.erase(first);
      partition.next++;
    }
  }

  void sent(const Cell& cell, int link, uint64_t cycle) {
    last_cycle = std::max(last_cycle, cycle);
    CellHeader h = read_header(cell);
    if (h.kind != CellKind::data) return;
    Generation& generation = generations[{h.src, h.dst}];
    uint64_t resets = node_resets[h.src] + node_resets[h.dst];
    if (resets != generation.resets && h.seq < kRestartSeq) {
      generation.resets = resets;
      ++generation.number;
    }
    std::tuple<int, int, int, int, int> key{h.src, h.dst, generation.number, h.src_inc, h.dst_inc};
    bool old_generation = resets != generation.resets;

    // A restart moves a pair to a new partition, and a packet can be split across the two. The old partition
    // is parsed to its end first once it has gone quiet, so that the packet's cells are taken in order.
    for (auto it = partitions.lower_bound({h.src, h.dst, 0, 0, 0}); it != partitions.end(); ++it) {
      if (std::get<0>(it->first) != h.src || std::get<1>(it->first) != h.dst) break;
      Partition& other = it->second;
      if (it->first != key && (!other.waiting.empty() || !other.held.empty()) && other.last_cycle + kSwitchHold <= cycle)
        drain(other, cycle, true);
    }

    Partition& partition = partitions[key];
    partition.last_cycle = cycle;
    if (!partition.started) {
      if (h.dst_inc == 0 || h.seq == 0) {
        partition.started = true;
      } else {
        if (partition.held.empty()) partition.first_cycle = cycle;
        partition.held.push_back({h.seq, Waiting{cell, link, cycle, old_generation}});
        drain(partition, cycle, false);
        return;
      }
    }

    uint64_t distance = (static_cast<uint64_t>(h.seq) - partition.next) & (kSeqModulo - 1);
    uint64_t unwrapped;
    if (distance < kSeqModulo / 2) {
      unwrapped = partition.next + distance;
    } else {
      ++late_cells;
      return;
    }
    partition.waiting[unwrapped] = Waiting{cell, link, cycle, old_generation};
    drain(partition, cycle, false);
  }

  // Why a packet that was not delivered is missing, or an empty string when nothing explains it
  std::string explain(Record& record, std::array<uint64_t, kNodes>& drops_left,
                      std::array<uint64_t, kNodes>& cell_drops_left) {
    const Packet& p = record.packet;
    if (record.drop != DropReason::none) return std::string("dropped at ingress: ") + to_string(record.drop);
    for (const SentCell& sent : record.cells) {
      auto range = faulted_cells.equal_range(sent.key);
      for (auto it = range.first; it != range.second; ++it) {
        return "lost: " + it->second + " (cell sent on link " + std::to_string(sent.link) + " at cycle " +
               std::to_string(sent.cycle) + ")";
      }
    }
    // A reset loses what the node held, and at a destination only the cells sent before it or sent to its
    // old incarnation before the source took the restart. Data still queued at a source for the restarted
    // node asks again and must arrive.
    for (const Fault& f : faults) {
      if (f.kind != FaultKind::reset) continue;
      if (f.node == p.src && p.offered_cycle <= f.cycle)
        return "lost: source reset at cycle " + std::to_string(f.cycle);
      if (f.node != p.dst) continue;
      for (const SentCell& sent : record.cells) {
        if (sent.cycle <= f.cycle || sent.old_generation)
          return "lost: destination reset at cycle " + std::to_string(f.cycle) + ", a cell sent at cycle " +
                 std::to_string(sent.cycle) + " to its old incarnation";
      }
    }
    for (const Fault& f : faults) {
      if (f.kind != FaultKind::flush || f.node != p.src || !((f.classes >> p.tc) & 1) || p.offered_cycle > f.until)
        continue;
      if (take("ING:0100", p.src))
        return "flushed by the mode change requested at cycle " + std::to_string(f.cycle) + " (counted in ING:0100)";
    }
    if (record.source_gap || record.cells.empty()) {
      for (const Fault& f : faults) {
        if (f.kind == FaultKind::link_cut && f.node == p.src && p.offered_cycle <= f.cycle + 10000)
          return "lost at the source: link " + std::to_string(f.link) + " cut at cycle " + std::to_string(f.cycle);
      }
    }

    // Multicast copies: dropped or stopped toward an unready node, an own copy before the node knew its own
    // incarnation, and cells recorded as empty entries at the destination
    if (p.mcast) {
      // A copy whose cells took sequence numbers and were dropped before a link leaves a gap at its
      // destination, so the cell-drop count explains it ahead of ING:0302
      if (record.in_gap && record.cells.empty() && cell_drops_left[p.src] > 0) {
        cell_drops_left[p.src]--;
        return "lost at the source: " + std::to_string(counted_cell_drops[p.src]) + " data cells counted as dropped";
      }
      // A copy stopped before its first row sends nothing, so both counters explain copies without cells
      if ((record.cells.empty() || record.source_gap || record.in_gap) && take("ING:0302", p.src))
        return "copy dropped or stopped at the source: destination unready (counted in ING:0302 or ING:0033)";
      if (!record.cells.empty() && take("EGR:0001", p.dst))
        return "copy dropped at the destination before it knew the source's incarnation (counted in EGR:0001)";
      if (!record.cells.empty() && take("EGR:0004", p.dst))
        return "copy dropped at the destination as stale, its window having started behind the source (counted "
               "in EGR:0004)";
      if (!record.cells.empty() && take("EGR:0009", p.dst))
        return "copy lost at the egress: a cell recorded as an empty entry (counted in EGR:0009 or EGR:000A)";
    }
    // A dropped cell holds parts of at most five packets: a tail, three whole 64-byte packets and a head
    if ((record.source_gap || record.in_gap) && cell_drops_left[p.src] > 0) {
      cell_drops_left[p.src]--;
      return "lost at the source: " + std::to_string(counted_cell_drops[p.src]) + " data cells counted as dropped";
    }
    if (record.cells.empty() && !record.source_gap && drops_left[p.src] > 0) {
      drops_left[p.src]--;
      return "dropped at ingress (counted)";
    }
    return "";
  }
};

Scoreboard::Scoreboard() : impl_(std::make_unique<Impl>()) {}
Scoreboard::~Scoreboard() = default;

// A multicast packet is expected as one copy per node of its group, each a record of its own
void Scoreboard::expect(const Packet& packet) {
  Impl& m = *impl_;
  if (m.by_id.count(packet.id)) throw std::invalid_argument("bcf::Scoreboard: packet id offered twice");
  std::vector<int> destinations;
  if (packet.mcast) {
    uint64_t mask = m.group_masks.at(static_cast<size_t>(packet.group & (kGroups - 1)));
    for (; mask; mask &= mask - 1) destinations.push_back(__builtin_ctzll(mask));
  } else {
    destinations.push_back(packet.dst);
  }
  uint64_t hash = data_hash(packet.data);
  m.by_id[packet.id] = {m.records.size(), destinations.size()};
  for (int dst : destinations) {
    size_t index = m.records.size();
    m.records.emplace_back();
    Impl::Record& record = m.records.back();
    record.packet = packet;
    record.packet.dst = dst;
    record.len = static_cast<int>(packet.data.size());
    record.hash = hash;
    Impl::FlowState& flow = m.flows[flow_key(packet.src, dst, packet.port, packet.tc, packet.mcast)];
    flow.by_hash.insert({hash, flow.records.size()});
    flow.records.push_back(index);
    if (!packet.mcast) continue;
    Impl::FlowState& stream = m.flows[stream_key(packet.src, dst, packet.tc)];
    stream.by_hash.insert({hash, stream.records.size()});
    stream.records.push_back(index);
  }
}

void Scoreboard::drop(uint64_t id, DropReason reason) {
  auto it = impl_->by_id.find(id);
  if (it == impl_->by_id.end()) throw std::invalid_argument("bcf::Scoreboard: drop of a packet never offered");
  for (size_t i = 0; i < it->second.second; ++i) impl_->records[it->second.first + i].drop = reason;
}

void Scoreboard::group(int group, uint64_t mask) { impl_->group_masks.at(static_cast<size_t>(group)) = mask; }

void Scoreboard::node_count(int node, const std::string& name, uint64_t value) {
  impl_->node_counts[name].at(static_cast<size_t>(node)) = value;
}

void Scoreboard::drop_count(int node, uint64_t count) { impl_->counted_drops.at(static_cast<size_t>(node)) = count; }

void Scoreboard::cell_drop_count(int node, uint64_t cells) {
  impl_->counted_cell_drops.at(static_cast<size_t>(node)) = cells;
}

void Scoreboard::sent(const Cell& cell, int link, uint64_t cycle) { impl_->sent(cell, link, cycle); }

void Scoreboard::fault(const Fault& fault) {
  Impl& m = *impl_;
  m.faults.push_back(fault);
  if (fault.kind == FaultKind::reset && fault.node >= 0 && fault.node < kNodes) ++m.node_resets[fault.node];
  if (fault.kind == FaultKind::cell_dropped || fault.kind == FaultKind::cell_corrupted ||
      fault.kind == FaultKind::cell_held) {
    CellHeader h = read_header(fault.cell);
    if (h.kind == CellKind::data) {
      std::string what = fault.kind == FaultKind::cell_dropped     ? "cell dropped"
                         : fault.kind == FaultKind::cell_corrupted ? "cell corrupted"
                                                                   : "cell held under XOFF past the reorder timeout, released";
      m.faulted_cells.insert({cell_key(h), what + " at cycle " + std::to_string(fault.cycle)});
    }
  }
}

void Scoreboard::observe(const Packet& packet, uint64_t cycle) {
  Impl& m = *impl_;
  m.last_cycle = std::max(m.last_cycle, cycle);
  std::ostringstream where;
  where << (packet.mcast ? "multicast " : "") << "packet of " << packet.data.size() << " bytes from " << packet.src << " at " << packet.dst << " port "
        << packet.port << " class " << packet.tc << " at cycle " << cycle;
  auto it = m.flows.find(flow_key(packet.src, packet.dst, packet.port, packet.tc, packet.mcast));
  if (it == m.flows.end()) {
    m.unexpected.push_back("unexpected " + where.str() + " (no such flow)");
    return;
  }
  Impl::FlowState& flow = it->second;
  uint64_t hash = data_hash(packet.data);
  int len = static_cast<int>(packet.data.size());
  long position = m.match(flow, hash, len, flow.deliver_cursor, flow.records.size(),
                          [&](const Impl::Record& record) { return record.packet.data == packet.data; });
  if (position < 0) {
    long earlier = m.match(flow, hash, len, 0, flow.deliver_cursor, [](const Impl::Record&) { return true; });
    if (earlier >= 0) {
      Impl::Record& record = m.records[flow.records[static_cast<size_t>(earlier)]];
      std::string kind = record.state == Impl::State::delivered ? "duplicate" : "out of order";
      record.mismatch = true;
      record.verdict = "MISMATCH " + kind + ": delivered again at cycle " + std::to_string(cycle);
      return;
    }
    m.unexpected.push_back("corrupt or unexpected " + where.str());
    return;
  }
  for (size_t i = flow.deliver_cursor; i < static_cast<size_t>(position); ++i) {
    Impl::Record& skipped = m.records[flow.records[i]];
    if (skipped.state == Impl::State::pending) skipped.state = Impl::State::skipped;
  }
  flow.deliver_cursor = static_cast<size_t>(position) + 1;
  Impl::Record& record = m.records[flow.records[static_cast<size_t>(position)]];
  record.state = Impl::State::delivered;
  record.delivered_cycle = cycle;
  if (record.drop != DropReason::none) {
    record.mismatch = true;
    record.verdict = std::string("MISMATCH delivered although dropped at ingress as ") + to_string(record.drop);
  }
  record.packet.data.clear();
  record.packet.data.shrink_to_fit();
}

void Scoreboard::error(const std::string& what) { impl_->errors.push_back(what); }

uint64_t Scoreboard::mismatches() const {
  uint64_t count = impl_->errors.size() + impl_->unexpected.size();
  for (const auto& record : impl_->records) count += record.mismatch;
  return count;
}

uint64_t Scoreboard::undelivered(uint64_t sources, uint64_t destinations) const {
  uint64_t count = 0;
  for (const auto& record : impl_->records) {
    const Packet& p = record.packet;
    if (record.state == Impl::State::delivered || record.drop != DropReason::none) continue;
    if (((sources >> p.src) & 1) && ((destinations >> p.dst) & 1)) ++count;
  }
  return count;
}

uint64_t Scoreboard::pending() const {
  uint64_t count = 0;
  for (const auto& record : impl_->records)
    count += record.state == Impl::State::pending && record.drop == DropReason::none;
  return count;
}

int Scoreboard::report(std::ostream& log, std::ostream& console) {
  Impl& m = *impl_;
  for (auto& entry : m.partitions) m.drain(entry.second, m.last_cycle, true);
  for (auto& entry : m.flows) {
    if (entry.second.gap_pending) entry.second.mark_gap(m.records, entry.second.records.size());
  }

  std::array<uint64_t, kNodes> drops_left = m.counted_drops;
  std::array<uint64_t, kNodes> cell_drops_left{};
  for (int n = 0; n < kNodes; ++n) cell_drops_left[n] = 5 * m.counted_cell_drops[n];
  std::map<std::string, uint64_t> tally;
  uint64_t mismatches = 0;
  for (Impl::Record& record : m.records) {
    const Packet& p = record.packet;
    if (!record.mismatch) {
      if (record.state == Impl::State::delivered) {
        record.verdict = "delivered at cycle " + std::to_string(record.delivered_cycle);
        tally["delivered"]++;
      } else {
        std::string why = m.explain(record, drops_left, cell_drops_left);
        if (why.empty()) {
          record.mismatch = true;
          record.verdict = record.state == Impl::State::skipped ? "MISMATCH lost, later packets of the flow arrived"
                                                                 : "MISMATCH never delivered";
          if (record.cells.empty()) {
            record.verdict += " (no cell of it seen leaving the source)";
          } else {
            const Impl::SentCell& first = record.cells.front();
            record.verdict += " (" + std::to_string(record.cells.size()) + " cells sent, the first at cycle " +
                              std::to_string(first.cycle) + " on link " + std::to_string(first.link) +
                              " to incarnation " + std::to_string(first.dst_inc) + ")";
          }
        } else {
          record.verdict = why;
          std::string category = why.substr(0, why.find_first_of(":("));
          while (!category.empty() && category.back() == ' ') category.pop_back();
          tally[category]++;
        }
      }
    }
    if (record.mismatch) {
      ++mismatches;
      tally["MISMATCH"]++;
    }
    log << (p.mcast ? "copy " : "packet ") << p.id << " src " << p.src << " dst " << p.dst << " port " << p.port << " tc " << p.tc << " len "
        << record.len << " offered " << p.offered_cycle << ": " << record.verdict << "\n";
  }
  // Every packet a flush counted must be one that was lost
  for (const Fault& f : m.faults) {
    if (f.kind != FaultKind::flush) continue;
    auto it = m.node_counts.find("ING:0100");
    uint64_t left = it == m.node_counts.end() ? 0 : it->second[static_cast<size_t>(f.node)];
    if (left) {
      m.errors.push_back("node " + std::to_string(f.node) + " counted " + std::to_string(left) +
                         " flushed packets more than were lost");
      it->second[static_cast<size_t>(f.node)] = 0;
    }
  }
  for (const std::string& what : m.unexpected) log << "MISMATCH " << what << "\n";
  for (const std::string& what : m.errors) log << "ERROR " << what << "\n";
  mismatches += m.unexpected.size() + m.errors.size();

  console << "scoreboard: " << m.records.size() << " packets offered\n";
  for (const auto& entry : tally) console << "  " << entry.first << ": " << entry.second << "\n";
  if (!m.unexpected.empty()) console << "  unexpected deliveries: " << m.unexpected.size() << "\n";
  if (!m.errors.empty()) {
    console << "  errors: " << m.errors.size() << "\n";
    for (size_t i = 0; i < m.errors.size() && i < 5; ++i) console << "    " << m.errors[i] << "\n";
  }
  console << "  mismatches: " << mismatches << "\n";
  return static_cast<int>(std::min<uint64_t>(mismatches, 0x7FFFFFFF));
}

}  // namespace bcf
