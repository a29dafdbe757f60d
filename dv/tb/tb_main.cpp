// obj/bcf_tb: the DUT among remote model adapters and 12 fabric planes, checked against the model
#include <sys/stat.h>

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <functional>
#include <iostream>
#include <map>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "bcf_model.h"
#include "bcf_regs.h"
#include "tb_dut.h"
#include "tb_fabric.h"
#include "tb_inject.h"
#include "tb_measure.h"
#include "tb_options.h"
#include "tb_traffic.h"

namespace tb {

namespace {

constexpr int kExitMismatch = 1;
constexpr int kExitTargetMissed = 3;
constexpr uint64_t kShareWindow = 50000;
constexpr uint64_t kRecoveryMargin = 1000;
constexpr uint64_t kResetGap = 300;

// Ingress drop counters ING:0002 to ING:0009
constexpr int kIngressDropFirst = 2;
constexpr int kIngressDropLast = 9;

// A link's data queue of 129 cells drains within this many cycles once its XOFF ends
constexpr uint64_t kHeldDrain = 2500;
constexpr uint32_t kHotspotVoqCap = 512;

// strictidle: one 1 KB grant per 491 cycles on the port, and an idle limit the starved packet would pass
constexpr uint32_t kStrictPortRate = 1000;
constexpr uint32_t kStrictIdleLimit = 20000;

std::string grouped(uint64_t value) {
  std::string digits = std::to_string(value);
  std::string out;
  for (size_t i = 0; i < digits.size(); ++i) {
    if (i && (digits.size() - i) % 3 == 0) out += ',';
    out += digits[i];
  }
  return out;
}

std::string hex(int value, int digits) {
  char text[16];
  std::snprintf(text, sizeof(text), "%0*X", digits, value);
  return text;
}

std::string fixed(double value, int places) {
  char text[32];
  std::snprintf(text, sizeof(text), "%.*f", places, value);
  return text;
}

void make_parent(const std::string& path) {
  for (size_t slash = path.find('/'); slash != std::string::npos; slash = path.find('/', slash + 1))
    mkdir(path.substr(0, slash).c_str(), 0755);
}

enum class Verdict { met, missed, measured, none };

struct TargetLine {
  std::string name;
  std::string measured;
  Verdict verdict;
  std::string requirement;
};

class Run {
 public:
  Run(const Options& options, int argc, char** argv);
  int execute();

 private:
  bcf::Settings settings_for(int node) const;
  bool ready_for_traffic() const;
  void step();
  void offer(int node);
  void deliver(bcf::Packet& packet);
  void watch_remotes();
  void cut_loss(const bcf::Cell& cell, int link, uint64_t cycle);
  int reorder_head(int dst, int src) const;
  void add(const std::string& name, const std::string& measured, Verdict verdict, const std::string& requirement);
  void report_targets();
  std::string describe() const;
  bool stopped(std::string* why) const {
    for (size_t i = 0; i < duts_.size(); ++i) {
      if (!duts_[i]->stopped(why)) continue;
      if (duts_.size() > 1) *why = "node " + std::to_string(dut_nodes_[i]) + ": " + *why;
      return true;
    }
    return false;
  }
  bool final_done() const {
    for (const auto& dut : duts_) {
      if (!dut->final_done()) return false;
    }
    return true;
  }

  Options options_;
  int dut_node_;
  uint64_t all_nodes_;
  uint16_t cut_at_start_ = 0;
  bool faults_in_run_ = false;

  bcf::Scoreboard scoreboard_;
  bcf::Stats stats_in_;
  bcf::Stats stats_out_;
  bcf::Stats stats_other_;
  ReorderMeter meter_;
  Traffic traffic_;
  std::vector<bcf::Adapter> remotes_;
  std::vector<int> remote_index_;
  std::vector<std::unique_ptr<Dut>> duts_;
  std::vector<int> dut_at_;
  std::vector<int> dut_nodes_;
  Dut* dut_ = nullptr;
  std::unique_ptr<Fabric> fabric_;

  std::vector<LinkBus> to_dut_;
  std::vector<LinkBus> from_dut_;

  // The node reset by --reset-at, and the packets among the other nodes
  int reset_node_ = -1;
  int resets_done_ = 0;
  bcf::Stats stats_others_;

  // Directed cases: data cells seen leaving every node, parsed per VOQ stream
  struct StreamWatch {
    int record_left = 0;
    int len = 0;
    int cells = 0;
    bool synced = false;
  };
  std::map<uint64_t, StreamWatch> streams_;
  uint64_t strict_low_first_sent_ = ~uint64_t{0};
  uint64_t strict_high_first_ = ~uint64_t{0};
  uint64_t strict_low_delivered_ = 0;
  uint64_t strict_high_last_ = 0;
  std::array<uint64_t, 2> cell_boundary_ends_{};
  std::array<uint64_t, 2> spans_39_{};
  void watch_cell(const bcf::Cell& cell);
  void directed_checks();
  uint64_t cycle_ = 0;
  uint64_t origin_ = 0;
  uint64_t last_delivery_ = 0;
  uint64_t window_from_ = ~uint64_t{0};
  uint64_t window_to_ = 0;
  std::vector<uint64_t> offered_at_;
  uint64_t offered_out_bytes_ = 0;
  uint64_t delivered_out_bytes_ = 0;
  // Words on the DUT's links in the window, into the DUT [0] and out of it [1]: control cells, data cells and
  // link-control words
  void count_words(const LinkBus& bus, int side);
  std::array<uint64_t, 2> control_words_{};
  std::array<uint64_t, 2> data_words_{};
  std::array<uint64_t, 2> link_words_{};

  // Mode changes: which are requested, the link mask the DUT may send on once a link change is done, and the
  // grants the DUT sent after a credit change
  void mode_changes();
  void mode_checks();
  std::vector<bool> changes_issued_;
  uint32_t sending_mask_ = 0xFFF;
  uint64_t mask_violations_ = 0;
  uint64_t grants_checked_ = 0;
  uint64_t held_cells_ = 0;
  std::array<uint64_t, 3> dut_returns_{};
  uint64_t grants_too_big_ = 0;

  // The DUT's data cells that leave a link after a later cell of their stream once a long XOFF on that link
  // ends. They were queued before the XOFF reached the DUT, and the receiver skips them on timeout.
  void watch_held(uint64_t cycle);
  std::map<int, int> newest_seq_;
  uint64_t held_late_ = 0;

  // Nodes still holding data after the drain, and the control messages the remote adapters dropped unsent
  std::string busy_after_drain_;
  uint64_t remote_aged_ = 0;
  std::vector<uint32_t> latency_in_;
  std::vector<uint32_t> latency_out_;
  std::vector<uint8_t> group_of_;

  // The last cell of a source and destination pair lost to a cut, and when the receiver first released a
  // cell after it
  struct PairGap {
    int last_seq = 0;
    uint64_t resumed = 0;
  };

  struct CutWatch {
    uint64_t cycle = 0;
    int link = 0;
    std::vector<std::vector<uint64_t>> before;
    uint64_t longest_remote = 0;
    std::map<std::pair<int, int>, PairGap> gaps;
    bool taken = false;
    bool done = false;
  };
  std::vector<CutWatch> watches_;

  std::vector<TargetLine> targets_;
  std::vector<LinkFault> directed_;

  // Multicast: the DUT's copy payload bytes sent and asked for in the window, and copies delivered
  void watch_sent(const bcf::Cell& cell);
  void mcast_checks();
  uint64_t mcast_sent_bytes_ = 0;
  uint64_t mcast_demand_bytes_ = 0;
  uint64_t mcast_copies_delivered_ = 0;
  uint64_t mcast_own_delivered_ = 0;
  uint64_t mcast_nodes_reached_ = 0;
  std::map<int, uint64_t> group_masks_;

  // Directed control cases with the DUT's first peer: its vectors at fixed times, and its control cell with
  // messages of classes 5 and 6 after a change to 4 classes
  int peer_ = 0;
  void send_vectors();
  void inject_late_class();
  void control_checks();
  int vectors_sent_ = 0;
  uint64_t vector_messages_before_ = 0;

  // Restart handshake cases: write-offs under late announcing cells, and the quiet node's control cells
  // before its first reset and its packets once it is back
  void restart_checks();
  void watch_quiet(const bcf::CellHeader& header);
  bool late_announce_ = false;
  uint64_t first_reset_ = 0;
  uint64_t back_at_ = 0;
  std::array<uint64_t, bcf::kNodes> quiet_announcing_{};
  std::array<uint64_t, bcf::kNodes> quiet_plain_{};
  std::array<uint64_t, bcf::kNodes> quiet_first_plain_{};
  std::array<uint64_t, bcf::kNodes> quiet_answered_{};

  // Fillers in the DUTs' control cells per sender and destination since the sender's last core reset, the
  // most seen for one pair, and those in cells with announce set
  std::vector<int> fillers_ = std::vector<int>(bcf::kNodes * bcf::kNodes, 0);
  std::vector<int> fillers_total_ = std::vector<int>(bcf::kNodes, 0);
  int fillers_most_ = 0;
  uint64_t fillers_announcing_ = 0;

  // The cycles of each DUT's last control cell with and without announce per destination, since its last
  // core reset
  std::vector<uint64_t> last_announcing_ = std::vector<uint64_t>(bcf::kNodes * bcf::kNodes, 0);
  std::vector<uint64_t> last_plain_ = std::vector<uint64_t>(bcf::kNodes * bcf::kNodes, 0);
  std::map<uint64_t, bool> after_back_;
  uint64_t late_injected_at_ = 0;
  uint64_t late_grants_ = 0;

  // The directed error program (--inject=errors)
  std::unique_ptr<ErrorProgram> errors_;
};

// Cycles from the end of the class change to the peer's control cell, and the classes of its messages
constexpr uint64_t kLateClassDelay = 100;
constexpr int kLateStatusClass = 5;
constexpr int kLateGrantClass = 6;

Run::Run(const Options& options, int argc, char** argv)
    : options_(options),
      dut_node_(options.dut_node),
      all_nodes_(options.nodes == 64 ? ~uint64_t{0} : (uint64_t{1} << options.nodes) - 1),
      meter_(options.dut_node, bcf::Settings().reorder_timeout),
      traffic_(options, options.seed * 1000003 + 17) {
  for (const FaultSpec& fault : options_.faults) {
    if (fault.type == FaultType::link_down && fault.cycle == 0) cut_at_start_ = static_cast<uint16_t>(cut_at_start_ | (1u << fault.link));
    bool rated = fault.type == FaultType::crc || fault.type == FaultType::drop;
    if (rated ? fault.rate > 0 : fault.type != FaultType::link_down || fault.cycle > 0) faults_in_run_ = true;
  }

  // Remote adapters, never reallocated once the fabric holds their addresses
  remotes_.reserve(static_cast<size_t>(options_.nodes));
  remote_index_.assign(static_cast<size_t>(options_.nodes), -1);
  std::vector<bcf::Adapter*> adapters(static_cast<size_t>(options_.nodes), nullptr);
  dut_at_.assign(static_cast<size_t>(options_.nodes), -1);
  for (int n = 0; n < options_.nodes; ++n) {
    if (n == dut_node_ || options_.system > 1) {
      dut_at_[n] = static_cast<int>(dut_nodes_.size());
      dut_nodes_.push_back(n);
    }
  }
  for (int n = 0; n < options_.nodes; ++n) {
    if (dut_at_[n] >= 0) continue;
    bcf::Settings settings = settings_for(n);

    // Adapters of a chassis come up at different times, so their refreshes are spread over the period
    if (!options_.sync_refresh) settings.refresh_phase = static_cast<uint64_t>(n) * settings.refresh_period / bcf::kNodes;

    // The hot sources hold a short backlog so that the oversubscribed port drains soon after traffic stops
    if (options_.traffic.kind == TrafficKind::hotspot) settings.voq_cap = kHotspotVoqCap;
    remote_index_[n] = static_cast<int>(remotes_.size());
    remotes_.emplace_back(settings);
  }
  for (int n = 0; n < options_.nodes; ++n) {
    if (remote_index_[n] >= 0) adapters[n] = &remotes_[static_cast<size_t>(remote_index_[n])];
  }

  uint64_t word_ports = 0;
  for (int node : dut_nodes_) {
    DutSetup setup;
    setup.settings = settings_for(node);
    if (options_.traffic.kind == TrafficKind::hotspot) setup.settings.port_rate[options_.traffic.port] = 14222;
    if (options_.traffic.kind == TrafficKind::strict_idle) {
      setup.settings.class_strict = 0x80;
      setup.settings.port_rate[options_.traffic.port] = kStrictPortRate;
      setup.settings.idle_limit = kStrictIdleLimit;
    }
    setup.expected_links = static_cast<uint16_t>(0xFFF & (node == dut_node_ ? ~cut_at_start_ : 0xFFF));
    // In mesh mode no link reaches the own node, so its ready bit stays 0
    setup.all_nodes = options_.mesh ? all_nodes_ & ~(uint64_t{1} << node) : all_nodes_;
    setup.backpressure = options_.backpressure;
    setup.seed = options_.seed + static_cast<uint64_t>(node) * 1000;
    setup.argc = argc;
    setup.argv = argv;
    if (options_.inject_errors && node == dut_node_) ErrorProgram::configure(&setup);
    if (options_.drain_timeout && node == dut_node_) setup.writes.push_back({static_cast<uint16_t>(BCF_REG_DRAIN_TIMEOUT), options_.drain_timeout});
    duts_.push_back(options_.dut == DutKind::rtl ? make_rtl_dut(setup) : make_model_dut(setup));
    word_ports |= uint64_t{1} << node;
  }
  dut_ = duts_.front().get();
  to_dut_.resize(duts_.size());
  from_dut_.resize(duts_.size());
  if (options_.reset_at) reset_node_ = 1;
  peer_ = dut_node_ == 0 ? 1 : 0;

  FabricConfig fabric;
  fabric.nodes = options_.nodes;
  fabric.dut = dut_node_;
  fabric.word_ports = word_ports;
  fabric.delay_min = options_.delay_min;
  fabric.delay_max = options_.delay_max;
  fabric.keepalive_interval = settings_for(dut_node_).keepalive_interval;
  fabric.xoff_words = options_.fe_xoff_words;
  fabric.seed = options_.seed * 7 + 1;
  if (options_.mesh) {
    // Each adapter splits its 12 links evenly among its peers, in node order: with two peers the DUT's links
    // 0 to 5 go to node 1 and 6 to 11 to node 2, and nodes 1 and 2 meet on their links 6 to 11
    fabric.mesh = true;
    int nodes = options_.nodes;
    int share = bcf::kLinks / (nodes - 1);
    std::array<int, bcf::kLinks> none;
    none.fill(-1);
    fabric.far_node.assign(static_cast<size_t>(nodes), none);
    fabric.far_link.assign(static_cast<size_t>(nodes), none);
    for (int a = 0; a < nodes; ++a) {
      for (int b = a + 1; b < nodes; ++b) {
        int slot_a = b - 1;
        int slot_b = a;
        for (int k = 0; k < share; ++k) {
          int la = slot_a * share + k;
          int lb = slot_b * share + k;
          fabric.far_node[a][la] = b;
          fabric.far_link[a][la] = lb;
          fabric.far_node[b][lb] = a;
          fabric.far_link[b][lb] = la;
        }
      }
    }
  }
  fabric_ = std::make_unique<Fabric>(fabric, adapters, &scoreboard_, &meter_);
  fabric_->on_cut_loss([this](const bcf::Cell& cell, int link, uint64_t cycle) { cut_loss(cell, link, cycle); });
  fabric_->on_sent([this](const bcf::Cell& cell) { watch_sent(cell); });
  for (const auto& entry : traffic_.groups()) {
    scoreboard_.group(entry.first, entry.second);
    group_masks_[entry.first] = entry.second;
  }
  for (const FaultSpec& spec : options_.faults) {
    LinkFault fault;
    fault.link = spec.link;
    fault.cycle = spec.cycle;
    fault.source = spec.source;
    fault.seq = spec.seq;
    switch (spec.type) {
      case FaultType::cut_cell: fault.kind = LinkFault::Kind::cut_cell; break;
      case FaultType::gap: fault.kind = LinkFault::Kind::gap; break;
      case FaultType::early_start: fault.kind = LinkFault::Kind::early_start; break;
      case FaultType::pcs_low: fault.kind = LinkFault::Kind::pcs_low; break;
      case FaultType::control_drop: fault.kind = LinkFault::Kind::control_drop; break;
      case FaultType::return_drop: fault.kind = LinkFault::Kind::return_drop; break;
      case FaultType::seq_drop: fault.kind = LinkFault::Kind::seq_drop; break;
      default: continue;
    }
    directed_.push_back(fault);
    fabric_->add_fault(fault);
  }
  for (int l = 0; l < bcf::kLinks; ++l) {
    if ((cut_at_start_ >> l) & 1) fabric_->cut(l, 0);
  }
  for (const FaultSpec& fault : options_.faults) {
    if (fault.type != FaultType::late_announce) continue;
    late_announce_ = true;
    if (fault.cycle == 0) fabric_->hold_announcing(fault.source, 0);
  }
  sending_mask_ = settings_for(dut_node_).link_mask;
  changes_issued_.assign(options_.mode_changes.size(), false);
  if (options_.inject_errors) {
    errors_ = std::make_unique<ErrorProgram>(
        fabric_.get(), dut_, [this](int node) -> bcf::Adapter& { return remotes_[static_cast<size_t>(remote_index_[node])]; },
        options_.nodes, settings_for(dut_node_).incarnation);
  }
}

bool Run::ready_for_traffic() const {
  for (size_t i = 0; i < duts_.size(); ++i) {
    if (!duts_[i]->ready_for_traffic()) return false;
    for (int l = 0; l < bcf::kLinks; ++l) {
      bool cut = dut_nodes_[i] == dut_node_ && ((cut_at_start_ >> l) & 1);
      if (!cut && !fabric_->dut_up(dut_nodes_[i], l)) return false;
    }
  }
  return true;
}

bcf::Settings Run::settings_for(int node) const {
  bcf::Settings s;
  s.node = node;
  s.incarnation = (node + 1) % 4;
  s.classes8 = options_.classes == 8;
  s.credit = options_.credit_bytes == 1024 ? 0 : options_.credit_bytes == 4096 ? 2 : 1;
  s.link_mask = options_.dut_link_mask && node == dut_node_ ? options_.dut_link_mask : options_.link_mask;
  s.mode = options_.mesh ? bcf::Mode::mesh : bcf::Mode::fabric;
  s.mcast_rate[options_.traffic.mcast_tc] = options_.traffic.mcast_rate;
  for (const auto& entry : traffic_.groups()) s.groups[static_cast<size_t>(entry.first)] = entry.second;
  return s;
}

void Run::offer(int node) {
  int group = kGroupUniform;
  bcf::Packet packet = traffic_.make(node, cycle_, &group);
  if (offered_at_.size() <= packet.id) {
    offered_at_.resize(packet.id * 2 + 1024);
    group_of_.resize(packet.id * 2 + 1024);
  }
  offered_at_[packet.id] = cycle_;
  group_of_[packet.id] = static_cast<uint8_t>(group);

  scoreboard_.expect(packet);
  if (packet.mcast) {
    if (packet.src == dut_node_ && cycle_ >= window_from_ && cycle_ < window_to_) {
      uint64_t record = 4 + 4 * ((packet.data.size() + 3) / 4);
      mcast_demand_bytes_ += record * static_cast<uint64_t>(__builtin_popcountll(group_masks_[packet.group]));
    }
  } else {
    if (reset_node_ >= 0 && packet.src != reset_node_ && packet.dst != reset_node_) stats_others_.offered(packet, cycle_);
    if (packet.dst == dut_node_) stats_in_.offered(packet, cycle_);
    if (packet.src == dut_node_) stats_out_.offered(packet, cycle_);
    if (packet.src == dut_node_ && cycle_ >= window_from_ && cycle_ < window_to_) offered_out_bytes_ += packet.data.size();
    if (group == kGroupOther) stats_other_.offered(packet, cycle_);
  }

  bcf::DropReason reason = bcf::DropReason::none;
  uint64_t free;
  if (dut_at_[node] >= 0) {
    free = duts_[static_cast<size_t>(dut_at_[node])]->offer(packet, cycle_, &reason);
  } else {
    bcf::Adapter& adapter = remotes_[static_cast<size_t>(remote_index_[node])];
    adapter.offer(packet, &reason);
    free = adapter.ingress_free();
  }
  if (reason != bcf::DropReason::none) scoreboard_.drop(packet.id, reason);
  int quiet = options_.traffic.quiet_node;
  if (back_at_ && !packet.mcast && (packet.src == quiet || packet.dst == quiet) && reason == bcf::DropReason::none)
    after_back_[packet.id] = false;
  traffic_.taken(node, free);
}

void Run::deliver(bcf::Packet& packet) {
  uint64_t id = 0;
  for (size_t k = 0; k < 8 && k < packet.data.size(); ++k) id |= static_cast<uint64_t>(packet.data[k]) << (8 * k);
  int group = -1;
  if (id < offered_at_.size()) {
    packet.offered_cycle = offered_at_[id];
    group = group_of_[id];
  }
  if (packet.mcast) {
    ++mcast_copies_delivered_;
    if (packet.src == packet.dst) ++mcast_own_delivered_;
    if (packet.src == dut_node_) mcast_nodes_reached_ |= uint64_t{1} << packet.dst;
    scoreboard_.observe(packet, cycle_);
    last_delivery_ = cycle_;
    return;
  }
  if (reset_node_ >= 0 && packet.src != reset_node_ && packet.dst != reset_node_) stats_others_.delivered(packet, cycle_);
  auto waited = after_back_.find(id);
  if (waited != after_back_.end()) waited->second = true;
  if (packet.dst == dut_node_) stats_in_.delivered(packet, cycle_);
  if (packet.src == dut_node_) stats_out_.delivered(packet, cycle_);
  if (packet.src == dut_node_ && cycle_ >= window_from_ && cycle_ < window_to_) delivered_out_bytes_ += packet.data.size();
  if (id < offered_at_.size() && packet.offered_cycle >= window_from_ && packet.offered_cycle < window_to_) {
    uint32_t latency = static_cast<uint32_t>(cycle_ - packet.offered_cycle);
    if (packet.dst == dut_node_) latency_in_.push_back(latency);
    if (packet.src == dut_node_) latency_out_.push_back(latency);
  }
  if (group == kGroupOther && packet.dst == dut_node_) stats_other_.delivered(packet, cycle_);
  if (options_.traffic.kind == TrafficKind::strict_idle && packet.dst == dut_node_) {
    if (packet.tc == 0) strict_low_delivered_ = cycle_;
    if (packet.tc == 7) strict_high_last_ = cycle_;
  }
  scoreboard_.observe(packet, cycle_);
  last_delivery_ = cycle_;
}

int Run::reorder_head(int dst, int src) const {
  if (dst == dut_node_) return meter_.head(src);
  if (remote_index_[dst] < 0) return 0;
  return remotes_[static_cast<size_t>(remote_index_[dst])].reorder_head(src);
}

void Run::cut_loss(const bcf::Cell& cell, int link, uint64_t cycle) {
  bcf::CellHeader header = bcf::read_header(cell);
  if (header.kind != bcf::CellKind::data || header.mcast || header.dst >= options_.nodes) return;
  for (CutWatch& watch : watches_) {
    if (watch.link != link || cycle < watch.cycle || cycle >= watch.cycle + ReorderMeter::kWatchSpan) continue;
    auto [entry, added] = watch.gaps.try_emplace({header.src, header.dst});
    PairGap& gap = entry->second;
    int later = (header.seq - gap.last_seq) & (bcf::kSeqModulo - 1);
    if (added || (later > 0 && later < bcf::kSeqModulo / 2)) {
      gap.last_seq = header.seq;
      gap.resumed = 0;
    }
  }
}

// Reorder waits at the remote adapters over the span after each link cut, and the first release after the
// last gap of every pair. The window head passes last_seq + 1 when the cell after the gap is released.
void Run::watch_remotes() {
  for (CutWatch& watch : watches_) {
    if (!watch.taken || watch.done) continue;
    for (auto& [pair, gap] : watch.gaps) {
      if (gap.resumed) continue;
      int head = reorder_head(pair.second, pair.first);
      int past = (head - gap.last_seq - 2) & (bcf::kSeqModulo - 1);
      if (past < bcf::kSeqModulo / 2) gap.resumed = cycle_;
    }
  }
  for (CutWatch& watch : watches_) {
    if (!watch.taken && cycle_ >= watch.cycle) {
      for (const bcf::Adapter& adapter : remotes_) watch.before.push_back(adapter.counters().reorder_wait);
      watch.taken = true;
    }
    if (watch.taken && !watch.done && (cycle_ >= watch.cycle + ReorderMeter::kWatchSpan || !traffic_.running())) {
      for (size_t i = 0; i < remotes_.size(); ++i) {
        const std::vector<uint64_t>& after = remotes_[i].counters().reorder_wait;
        for (size_t wait = after.size(); wait-- > 0;) {
          if (after[wait] > watch.before[i][wait]) {
            watch.longest_remote = std::max<uint64_t>(watch.longest_remote, wait);
            break;
          }
        }
      }
      watch.before.clear();
      watch.done = true;
    }
  }
}

void Run::step() {
  const uint64_t cycle = cycle_;
  for (bcf::Adapter& adapter : remotes_) adapter.tick(cycle);

  fabric_->release(cycle);
  for (size_t i = 0; i < duts_.size(); ++i) {
    fabric_->to_dut(dut_nodes_[i], cycle, &to_dut_[i]);
    duts_[i]->step(cycle, to_dut_[i], &from_dut_[i]);
    fabric_->from_dut(dut_nodes_[i], cycle, from_dut_[i]);
  }
  watch_held(cycle);
  if (cycle >= window_from_ && cycle < window_to_) {
    count_words(to_dut_[0], 0);
    count_words(from_dut_[0], 1);
  }
  if (!options_.mode_changes.empty()) mode_changes();
  fabric_->collect(cycle);
  fabric_->serve(cycle);
  fabric_->end_cycle(cycle);
  meter_.tick(cycle);

  if (options_.traffic.kind == TrafficKind::vectors && traffic_.running()) send_vectors();
  if (errors_) errors_->watch(to_dut_[0], cycle);
  if (errors_ && traffic_.running()) errors_->step(cycle - origin_, cycle);
  if (traffic_.running()) {
    for (int n = 0; n < options_.nodes; ++n) {
      if (!traffic_.due(n, cycle) || traffic_.quiet(n, cycle)) continue;
      bool free = dut_at_[n] >= 0 ? duts_[static_cast<size_t>(dut_at_[n])]->can_offer(cycle)
                                  : remotes_[static_cast<size_t>(remote_index_[n])].ingress_free() <= cycle;
      if (free) offer(n);
    }
  }

  bcf::Packet packet;
  for (auto& dut : duts_) {
    while (dut->egress(&packet)) deliver(packet);
  }
  for (bcf::Adapter& adapter : remotes_) {
    if (adapter.egress(packet)) deliver(packet);
  }

  for (auto& dut : duts_) dut->sample(cycle);

  // The reset of one node, restarted by software with the next incarnation. Repeated resets come before
  // the node's links are back, so no cell of the incarnations in between gets out.
  if (reset_node_ >= 0 && resets_done_ < options_.resets && traffic_.running() &&
      cycle == origin_ + options_.reset_at + kResetGap * static_cast<uint64_t>(resets_done_)) {
    ++resets_done_;
    if (!first_reset_) first_reset_ = cycle;
    std::fill_n(fillers_.begin() + reset_node_ * bcf::kNodes, bcf::kNodes, 0);
    std::fill_n(last_announcing_.begin() + reset_node_ * bcf::kNodes, bcf::kNodes, 0);
    std::fill_n(last_plain_.begin() + reset_node_ * bcf::kNodes, bcf::kNodes, 0);
    int incarnation = (settings_for(reset_node_).incarnation + resets_done_) & 3;
    fabric_->node_reset(reset_node_, cycle);
    if (!duts_[static_cast<size_t>(dut_at_[reset_node_])]->reset(cycle, incarnation))
      scoreboard_.error("the DUT at node " + std::to_string(reset_node_) + " cannot be reset in the middle of a run");
    bcf::Fault fault;
    fault.kind = bcf::FaultKind::reset;
    fault.cycle = cycle;
    fault.node = reset_node_;
    fault.incarnation = incarnation;
    scoreboard_.fault(fault);
  }
  if (reset_node_ >= 0 && resets_done_ == options_.resets && !back_at_ && options_.traffic.quiet_node == reset_node_ &&
      cycle > first_reset_ + kResetGap * static_cast<uint64_t>(options_.resets) &&
      duts_[static_cast<size_t>(dut_at_[reset_node_])]->ready_for_traffic())
    back_at_ = cycle;
  if (cycle % 50021 == 0) {
    for (const bcf::Adapter& adapter : remotes_) {
      std::string why;
      if (!adapter.check(&why))
        scoreboard_.error("remote node " + std::to_string(adapter.settings().node) + " invariant at cycle " +
                          std::to_string(cycle) + ": " + why);
    }
  }
  if (!watches_.empty()) watch_remotes();
  ++cycle_;
}

// Each change is requested at its traffic cycle. Once a link change is done, no cell may start on a link
// outside the new mask.
void Run::mode_changes() {
  for (size_t i = 0; i < options_.mode_changes.size(); ++i) {
    const ModeChange& change = options_.mode_changes[i];
    if (changes_issued_[i] || !traffic_.running() || cycle_ != origin_ + change.cycle) continue;
    changes_issued_[i] = true;
    if (!dut_->mode_change(change, cycle_)) scoreboard_.error("the DUT cannot make mode change " + std::to_string(i));
  }
  for (const ModeResult& result : dut_->mode_results()) {
    if (result.change.kind == ModeChange::Kind::links && result.finished && result.done <= cycle_)
      sending_mask_ = result.change.value;
  }
  const LinkBus& bus = from_dut_[0];

  // Data cells that waited through a held XOFF on a link that a change removes leave in the first cycles
  // after it ends
  uint32_t removed = 0;
  for (const ModeChange& change : options_.mode_changes) {
    if (change.kind == ModeChange::Kind::links) removed |= settings_for(dut_node_).link_mask & ~change.value;
  }
  for (const FaultSpec& fault : options_.faults) {
    uint64_t release = origin_ + fault.cycle + kXoffHold;
    if (fault.type != FaultType::xoff || !((removed >> fault.link) & 1) || cycle_ < release || cycle_ >= release + 500)
      continue;
    if (bus.has(fault.link) && bus.word[fault.link].start && word_kind(bus.word[fault.link]) == bcf::CellKind::data)
      ++held_cells_;
  }
  if (options_.traffic.kind == TrafficKind::late_class && !late_injected_at_) inject_late_class();
  for (int l = 0; l < bcf::kLinks; ++l) {
    if (!bus.has(l) || !bus.word[l].start || ((sending_mask_ >> l) & 1)) continue;
    bcf::CellKind kind = word_kind(bus.word[l]);
    if (kind == bcf::CellKind::data || kind == bcf::CellKind::control) ++mask_violations_;
  }
}

void Run::watch_held(uint64_t cycle) {
  const LinkBus& bus = from_dut_[0];
  const uint32_t timeout = settings_for(dut_node_).reorder_timeout;
  for (int l = 0; l < bcf::kLinks; ++l) {
    if (!bus.has(l) || !bus.word[l].start || word_kind(bus.word[l]) != bcf::CellKind::data) continue;
    bcf::Cell cell;
    std::copy(bus.word[l].bytes.begin(), bus.word[l].bytes.end(), cell.bytes.begin());
    bcf::CellHeader h = bcf::read_header(cell);
    if (h.mcast) continue;
    auto [entry, added] = newest_seq_.try_emplace((h.dst << 2) | h.dst_inc, h.seq);
    int behind = (entry->second - h.seq) & (bcf::kSeqModulo - 1);
    if (!added && behind >= bcf::kSeqModulo / 2) entry->second = h.seq;
    if (added || behind == 0 || behind >= bcf::kSeqModulo / 2) continue;

    // Only a cell queued through a hold longer than the timeout; the queue drains within kHeldDrain cycles
    bool held = false;
    for (const FaultSpec& fault : options_.faults) {
      uint64_t release = origin_ + fault.cycle + kXoffHold;
      held = held || (fault.type == FaultType::xoff && fault.link == l && kXoffHold > timeout && cycle >= release &&
                      cycle < release + kHeldDrain);
    }
    if (!held) continue;
    bcf::Fault fault;
    fault.kind = bcf::FaultKind::cell_held;
    fault.cycle = cycle;
    fault.node = dut_node_;
    fault.link = l;
    fault.cell = cell;
    scoreboard_.fault(fault);
    ++held_late_;
  }
}

// The peer's refresh at every vector_period cycles of traffic, vector_count times
void Run::send_vectors() {
  const TrafficSpec& t = options_.traffic;
  uint64_t since = cycle_ - origin_;
  if (since == 0 || since % t.vector_period != 0 || vectors_sent_ >= t.vector_count) return;
  bcf::Adapter& peer = remotes_[static_cast<size_t>(remote_index_[peer_])];
  if (vectors_sent_ == 0) vector_messages_before_ = peer.counters().get("ING:0205");
  peer.refresh();
  ++vectors_sent_;
}

// Once the change to 4 classes is done, the peer sends a status of class 5 for one of our ports (slow, one
// cell, nothing received) and a grant of class 6 for our VOQ toward it, in one control cell
void Run::inject_late_class() {
  bool done = false;
  for (const ModeResult& result : dut_->mode_results()) {
    if (result.change.kind == ModeChange::Kind::classes && result.change.value == 4 && result.finished &&
        cycle_ >= result.done + kLateClassDelay)
      done = true;
  }
  if (!done) return;
  const int port = options_.traffic.port;
  const bcf::Adapter& peer = remotes_[static_cast<size_t>(remote_index_[peer_])];
  uint32_t words[2] = {bcf::make_status(port, kLateStatusClass, bcf::Status::slow, 0, 1),
                       bcf::make_grant(port, kLateGrantClass, peer.settings().credit_cells())};
  bcf::Cell cell;
  for (int m = 0; m < 2; ++m) {
    for (int k = 0; k < 4; ++k) cell.bytes[bcf::kWordBytes + 4 * m + k] = static_cast<uint8_t>(words[m] >> (8 * k));
  }
  bcf::CellHeader header;
  header.kind = bcf::CellKind::control;
  header.src = peer_;
  header.dst = dut_node_;
  header.src_inc = peer.settings().incarnation;
  header.dst_inc = settings_for(dut_node_).incarnation;
  // Announce and answer as on the peer's own cells toward us
  header.announce = peer.announcing(dut_node_);
  header.answer = peer.answering(dut_node_);
  header.first_seg = 0;
  header.len = 8;
  bcf::write_header(cell, header);
  bcf::seal(cell);
  fabric_->inject(0, peer_, cell, cycle_);
  late_injected_at_ = cycle_;
}

// The flush of each finished change is a fault that its counted packets are tied to
void Run::mode_checks() {
  const std::vector<ModeResult>& results = dut_->mode_results();
  for (size_t i = 0; i < options_.mode_changes.size(); ++i) {
    const ModeChange& change = options_.mode_changes[i];
    std::string name = "mode change " + std::to_string(i + 1);
    if (i >= results.size()) {
      add(name, "never requested", Verdict::missed, "the change is made in mid-traffic");
      scoreboard_.error(name + " was never requested");
      continue;
    }
    const ModeResult& result = results[i];
    uint32_t classes = 0;
    if (change.kind == ModeChange::Kind::classes && change.value == 4) classes = 0xF0;
    if (change.kind == ModeChange::Kind::mode) classes = 0xFF;
    if (result.finished && classes) {
      bcf::Fault fault;
      fault.kind = bcf::FaultKind::flush;
      fault.node = dut_node_;
      fault.cycle = result.requested;
      fault.until = result.done;
      fault.classes = classes;
      scoreboard_.fault(fault);
    }
    for (const std::string& problem : result.problems) scoreboard_.error(name + ": " + problem);
    if (!result.finished) scoreboard_.error(name + " did not finish");
    std::string measured = result.finished ? "done " + grouped(result.done - result.requested) + " cycles after the request" +
                                                 (result.flushed ? ", flushed" : ", drained")
                                           : std::string("not finished");
    add(name, measured, result.finished && result.problems.empty() ? Verdict::met : Verdict::missed,
        "drain, flush and IRQ_MODE_DONE once, then the new values");
  }
  if (mask_violations_)
    scoreboard_.error(grouped(mask_violations_) + " cells started on links outside the mask after a link change");
  if (grants_too_big_)
    scoreboard_.error(grouped(grants_too_big_) + " grants of more than the new credit size after a credit change");
  uint64_t flushed = 0;
  uint64_t cells = 0;
  dut_->counter("ING:0100", &flushed);
  dut_->counter("LINK:0C0E", &cells);
  bool held = false;
  for (const FaultSpec& fault : options_.faults) held = held || fault.type == FaultType::xoff;
  if (held) {
    std::cout << "  mode changes: " << held_cells_
              << " data cells left the removed links in the 500 cycles after their XOFF ended, " << held_late_
              << " after a later cell of their stream\n";
    if (held_cells_ == 0 && cells == 0)
      scoreboard_.error("no cell waited through the XOFF on a link that left the mask, so the case did not happen");
  }
  std::cout << "  mode changes: " << grouped(flushed) << " packets flushed (ING:0100), " << grouped(cells)
            << " cells flushed from link queues (LINK:0C0E), " << grouped(grants_checked_)
            << " grants checked against a new credit size\n";
}

// A cell's words are counted at its first word from the kind and len fields of its header
void Run::count_words(const LinkBus& bus, int side) {
  for (int l = 0; l < bcf::kLinks; ++l) {
    if (!bus.has(l) || !bus.word[l].start) continue;
    const bcf::LinkWord& word = bus.word[l];
    uint64_t words = static_cast<uint64_t>(bcf::cell_words(word.bytes[7]));
    switch (word_kind(word)) {
      case bcf::CellKind::control: control_words_[side] += words; break;
      case bcf::CellKind::data: data_words_[side] += words; break;
      case bcf::CellKind::link: ++link_words_[side]; break;
      default: break;
    }
  }
}

void Run::add(const std::string& name, const std::string& measured, Verdict verdict, const std::string& requirement) {
  targets_.push_back({name, measured, verdict, requirement});
}

std::string Run::describe() const {
  std::ostringstream out;
  if (options_.system > 1) out << "system of " << options_.system << " adapters, ";
  out << "dut " << dut_->name() << " at node " << dut_node_ << ", " << options_.nodes << " nodes, "
      << (options_.mesh ? "mesh" : "fabric") << " mode, links 0x"
      << std::hex << options_.link_mask << std::dec
      << (options_.dut_link_mask ? " (DUT 0x" + hex(static_cast<int>(options_.dut_link_mask), 3) + ")" : std::string())
      << ", " << options_.classes << " classes, credit "
      << options_.credit_bytes << " B, traffic " << options_.traffic.text << " (load " << fixed(options_.traffic.load, 2)
      << ", " << options_.traffic.min_len << " to " << options_.traffic.max_len << " B), fabric delay "
      << options_.delay_min << " to " << options_.delay_max << " cycles, seed " << options_.seed;
  for (const auto& entry : traffic_.groups()) {
    out << (&entry == &traffic_.groups().front() ? ", multicast groups" : "") << " " << entry.first << ":0x" << std::hex
        << entry.second << std::dec;
    if (&entry - &traffic_.groups().front() == 3 && traffic_.groups().size() > 4) {
      out << " and " << traffic_.groups().size() - 4 << " more";
      break;
    }
  }
  for (const FaultSpec& fault : options_.faults) {
    out << (&fault == &options_.faults.front() ? ", faults " : " ");
    switch (fault.type) {
      case FaultType::link_down: out << "linkdown:" << fault.link << "@" << fault.cycle; break;
      case FaultType::crc: out << "crc:" << fault.link << "@" << fault.rate; break;
      case FaultType::drop: out << "drop:" << fault.link << "@" << fault.rate; break;
      case FaultType::cut_cell: out << "cutcell:" << fault.link << "@" << fault.cycle; break;
      case FaultType::gap: out << "gap:" << fault.link << "@" << fault.cycle; break;
      case FaultType::early_start: out << "early:" << fault.link << "@" << fault.cycle; break;
      case FaultType::pcs_low: out << "pcs:" << fault.link << "@" << fault.cycle; break;
      case FaultType::control_drop: out << "ctldrop:" << fault.link << "@" << fault.cycle; break;
      case FaultType::return_drop: out << "retdrop:" << fault.link << "@" << fault.cycle; break;
      case FaultType::xoff: out << "xoff:" << fault.link << "@" << fault.cycle; break;
      case FaultType::seq_drop: out << "seqdrop:" << fault.source << "@" << fault.seq; break;
      case FaultType::isolate: out << "isolate:" << fault.source << "@" << fault.cycle; break;
      case FaultType::late_announce:
        out << "announce:" << (fault.source < 0 ? std::string("all") : std::to_string(fault.source)) << "@" << fault.cycle;
        break;
    }
  }
  if (options_.reset_at) out << ", node " << reset_node_ << " reset at traffic cycle " << options_.reset_at;
  if (options_.resets > 1) out << " and " << options_.resets - 1 << " more times " << kResetGap << " cycles apart";
  static const char* const kinds[] = {"links", "tcs", "credit", "reorder", "mode"};
  for (const ModeChange& change : options_.mode_changes) {
    out << (&change == &options_.mode_changes.front() ? ", mode changes " : " ")
        << kinds[static_cast<int>(change.kind)] << ":";
    if (change.kind == ModeChange::Kind::links) {
      out << "0x" << std::hex << change.value << std::dec;
    } else if (change.kind == ModeChange::Kind::mode) {
      out << (change.value ? "mesh" : "fabric");
    } else {
      out << change.value;
    }
    out << "@" << change.cycle;
  }
  return out.str();
}

// Per VOQ stream, packets whose record ends exactly with a full cell and 9,216-byte packets in 39 cells
void Run::watch_cell(const bcf::Cell& cell) {
  bcf::CellHeader h = bcf::read_header(cell);
  if (h.kind != bcf::CellKind::data) return;
  uint64_t key = (static_cast<uint64_t>(h.src) << 16) | (static_cast<uint64_t>(h.dst) << 8) |
                 (static_cast<uint64_t>(h.port) << 3) | static_cast<uint64_t>(h.tc);
  StreamWatch& stream = streams_[key];
  size_t side = h.src == dut_node_ ? 0 : 1;
  const uint8_t* payload = cell.bytes.data() + bcf::kWordBytes;
  int position = 0;
  if (!stream.synced) {
    if (h.first_seg == bcf::kNoSegment) return;
    stream.synced = true;
    stream.record_left = 0;
    position = h.first_seg;
  }
  if (stream.record_left > 0) {
    int take = std::min(stream.record_left, h.len);
    stream.record_left -= take;
    ++stream.cells;
    position = take;
    if (stream.record_left == 0) {
      if (position == h.len && h.len == bcf::kPayloadMax) ++cell_boundary_ends_[side];
      if (stream.len == bcf::kPacketMax && stream.cells == 39) ++spans_39_[side];
    }
  }
  while (position + 4 <= h.len) {
    uint32_t word = 0;
    for (int k = 0; k < 4; ++k) word |= static_cast<uint32_t>(payload[position + k]) << (8 * k);
    stream.len = static_cast<int>(word & 0x3FFF);
    stream.record_left = 4 * ((stream.len + 3) / 4);
    stream.cells = 1;
    position += 4;
    int take = std::min(stream.record_left, h.len - position);
    stream.record_left -= take;
    position += take;
    if (stream.record_left == 0 && position == h.len && h.len == bcf::kPayloadMax) ++cell_boundary_ends_[side];
  }
}

// Every data cell any node puts on a link: the directed traffic kinds and the DUT's multicast rate
void Run::watch_sent(const bcf::Cell& cell) {
  const TrafficKind kind = options_.traffic.kind;
  if (kind == TrafficKind::boundary) watch_cell(cell);
  bcf::CellHeader h = bcf::read_header(cell);
  if (h.kind == bcf::CellKind::control && (h.src == options_.traffic.quiet_node || h.dst == options_.traffic.quiet_node))
    watch_quiet(h);
  if (h.kind == bcf::CellKind::control && h.src < options_.nodes && dut_at_[static_cast<size_t>(h.src)] >= 0) {
    const size_t pair = static_cast<size_t>(h.src * bcf::kNodes + h.dst);
    (h.announce ? last_announcing_ : last_plain_)[pair] = cycle_;
    for (int m = 0; m < h.len / 4; ++m) {
      uint32_t word = 0;
      for (int k = 0; k < 4; ++k) word |= static_cast<uint32_t>(cell.bytes[bcf::kWordBytes + 4 * m + k]) << (8 * k);
      if (word != 0) continue;
      int& count = fillers_[static_cast<size_t>(h.src * bcf::kNodes + h.dst)];
      fillers_most_ = std::max(fillers_most_, ++count);
      ++fillers_total_[static_cast<size_t>(h.src)];
      if (h.announce) ++fillers_announcing_;
    }
  }
  if (h.kind == bcf::CellKind::control && h.src == dut_node_) {
    for (int m = 0; m < h.len / 4; ++m) {
      uint32_t word = 0;
      for (int k = 0; k < 4; ++k) word |= static_cast<uint32_t>(cell.bytes[bcf::kWordBytes + 4 * m + k]) << (8 * k);
      bcf::Message message = bcf::parse_message(word);
      if (message.kind != bcf::MsgKind::ret) continue;
      ++dut_returns_[message.cells == 0 ? 1 : 0];
      if (message.total == 0) ++dut_returns_[2];
    }
  }
  if (h.kind == bcf::CellKind::control && h.src == dut_node_ && h.dst == peer_ && late_injected_at_) {
    for (int m = 0; m < h.len / 4; ++m) {
      uint32_t word = 0;
      for (int k = 0; k < 4; ++k) word |= static_cast<uint32_t>(cell.bytes[bcf::kWordBytes + 4 * m + k]) << (8 * k);
      bcf::Message message = bcf::parse_message(word);
      if (message.kind == bcf::MsgKind::grant && message.port == options_.traffic.port && message.tc == kLateStatusClass)
        ++late_grants_;
    }
  }
  if (h.kind == bcf::CellKind::control && h.src == dut_node_ && !options_.mode_changes.empty()) {
    int limit = 0;
    for (const ModeResult& result : dut_->mode_results()) {
      if (result.change.kind == ModeChange::Kind::credit && result.finished && result.done + 2000 <= cycle_)
        limit = static_cast<int>(result.change.value / 256);
    }
    for (int m = 0; limit && m < h.len / 4; ++m) {
      uint32_t word = 0;
      for (int k = 0; k < 4; ++k) word |= static_cast<uint32_t>(cell.bytes[bcf::kWordBytes + 4 * m + k]) << (8 * k);
      bcf::Message message = bcf::parse_message(word);
      if (message.kind != bcf::MsgKind::grant) continue;
      ++grants_checked_;
      if (message.cells > limit) ++grants_too_big_;
    }
  }
  if (h.kind != bcf::CellKind::data) return;
  if (kind == TrafficKind::strict_idle && h.dst == dut_node_) {
    uint64_t& first = h.tc == 0 ? strict_low_first_sent_ : strict_high_first_;
    first = std::min(first, cycle_);
  }
  if (h.mcast && h.src == dut_node_ && cycle_ >= window_from_ && cycle_ < window_to_)
    mcast_sent_bytes_ += static_cast<uint64_t>(h.len);
}

// The counters that explain lost copies, from every node, and the directed multicast cases
void Run::mcast_checks() {
  static const char* const kNames[] = {"EGR:0001", "EGR:0004"};
  auto feed = [&](int node, const std::function<uint64_t(const char*)>& get) {
    for (const char* name : kNames) scoreboard_.node_count(node, name, get(name));
    scoreboard_.node_count(node, "ING:0302", get("ING:0302") + get("ING:0033"));
    scoreboard_.node_count(node, "EGR:0009", get("EGR:0009") + get("EGR:000A"));
  };
  for (size_t i = 0; i < duts_.size(); ++i) {
    feed(dut_nodes_[i], [&](const char* name) {
      uint64_t value = 0;
      return duts_[i]->counter(name, &value) ? value : 0;
    });
  }
  for (const bcf::Adapter& adapter : remotes_) {
    const bcf::Counters& counters = adapter.counters();
    feed(adapter.settings().node, [&](const char* name) { return counters.get(name); });
  }

  const TrafficSpec& t = options_.traffic;
  if (t.kind != TrafficKind::mcast) return;
  uint64_t unready = 0;
  bool read = dut_->counter("ING:0302", &unready);
  std::cout << "  multicast: " << mcast_copies_delivered_ << " copies delivered, " << mcast_own_delivered_
            << " to the sending node itself, " << (read ? std::to_string(unready) : std::string("unread"))
            << " copies dropped toward unready nodes\n";
  uint64_t mask = traffic_.groups().empty() ? 0 : traffic_.groups().front().second;
  uint64_t expected = mask;
  for (const FaultSpec& fault : options_.faults) {
    if (fault.type != FaultType::isolate) continue;
    expected &= ~(uint64_t{1} << fault.source);
    if (!read || unready == 0) scoreboard_.error("no copy toward isolated node " + std::to_string(fault.source) + " was counted as dropped");
  }
  if ((mcast_nodes_reached_ & expected) != expected)
    scoreboard_.error("some nodes of the group received no copy (mask 0x" + hex(static_cast<int>(expected & 0xFFFF), 4) + "...)");
  if (((mask >> dut_node_) & 1) && mcast_own_delivered_ == 0)
    scoreboard_.error("the group holds the DUT itself and no copy came back to it");
}

// Each directed fault must have happened, and the DUT must have counted what it saw
void Run::directed_checks() {
  const FabricCounters& counters = fabric_->counters();
  bool link_breaks = false;
  for (const LinkFault& fault : directed_) {
    if (fault.kind != LinkFault::Kind::control_drop && fault.kind != LinkFault::Kind::return_drop &&
        fault.kind != LinkFault::Kind::seq_drop)
      link_breaks = true;
    if (!fabric_->fault_done(fault))
      scoreboard_.error("the directed fault on link " + std::to_string(fault.link) + " at cycle " +
                        std::to_string(fault.cycle) + " never found its cell");
  }
  if (link_breaks) {
    for (int l = 0; l < bcf::kLinks; ++l) {
      uint64_t seen = 0;
      if (!dut_->counter("LINK:" + hex(l, 2) + "08", &seen)) {
        scoreboard_.error("the cut-short counter of link " + std::to_string(l) + " could not be read");
      } else if (seen != counters.cut_short_expected[l]) {
        scoreboard_.error("link " + std::to_string(l) + " counted " + std::to_string(seen) + " cut-short cells, " +
                          std::to_string(counters.cut_short_expected[l]) + " were broken");
      }
    }
    std::cout << "  directed: " << counters.broken_cells << " cells broken in the middle, cut-short counts checked\n";
  }
  for (const LinkFault& fault : directed_) {
    if (fault.kind == LinkFault::Kind::control_drop) {
      std::cout << "  directed: " << counters.control_dropped << " control cells lost carrying " << counters.grants_dropped
                << " grants and " << counters.statuses_dropped << " status or vector messages\n";
      if (counters.grants_dropped + counters.statuses_dropped == 0)
        scoreboard_.error("the lost control cells carried no grant and no status message");
      break;
    }
  }
  // Lost returns are repaired by the totals of later returns, so nothing stays outstanding after the drain
  for (const LinkFault& fault : directed_) {
    if (fault.kind != LinkFault::Kind::return_drop) continue;
    std::cout << "  directed: " << counters.control_dropped << " control cells lost carrying " << counters.returns_dropped
              << " returns; the DUT sent " << dut_returns_[0] << " returns and " << dut_returns_[1] << " repeats, "
              << dut_returns_[2] << " of them with total 0\n";
    if (counters.returns_dropped == 0) scoreboard_.error("the lost control cells carried no return");
    int64_t remote = 0;
    for (const bcf::Adapter& adapter : remotes_) {
      for (int p = 0; p < bcf::kPorts; ++p) remote += adapter.port_credit(p).outstanding;
    }
    int64_t own = 0;
    bool read = dut_->outstanding(&own);
    std::cout << "  directed: credit outstanding after the drain, " << (read ? std::to_string(own) : std::string("not read"))
              << " cells at the DUT and " << remote << " at remote adapters\n";
    if (!read || own != 0 || remote != 0)
      scoreboard_.error("credit is still outstanding after the drain, so a lost return was not repaired");
    break;
  }
  for (const LinkFault& fault : directed_) {
    if (fault.kind != LinkFault::Kind::seq_drop) continue;
    uint64_t timeout = 0;
    uint64_t beyond = 0;
    bool read = dut_->counter("EGR:0007", &timeout) && dut_->counter("EGR:0008", &beyond);
    std::cout << "  directed: cell " << fault.seq << " of source " << fault.source << " lost, window entries skipped "
              << timeout << " on timeout and " << beyond << " by a cell beyond the window\n";
    if (!read || timeout + beyond != 1)
      scoreboard_.error("one lost cell should cost exactly one skipped window entry, the DUT counted " +
                        std::to_string(timeout + beyond));
    break;
  }
}

// The DUT's drops in its receive lanes under the peer's vectors, and its handling of the late classes
void Run::control_checks() {
  const TrafficSpec& t = options_.traffic;
  if (t.kind == TrafficKind::vectors) {
    const bcf::Adapter& peer = remotes_[static_cast<size_t>(remote_index_[peer_])];
    uint64_t messages = peer.counters().get("ING:0205") - vector_messages_before_;
    uint64_t aged = 0;
    uint64_t full = 0;
    bool read = dut_->counter("CTL:0012", &aged) && dut_->counter("CTL:0011", &full);
    std::cout << "  vectors: node " << peer_ << " sent " << vectors_sent_ << " refreshes, " << grouped(messages)
              << " vector messages; received messages dropped, CTL:0012 "
              << (read ? grouped(aged) : std::string("not read")) << ", CTL:0011 "
              << (read ? grouped(full) : std::string("not read")) << "\n";
    if (vectors_sent_ < t.vector_count || messages < static_cast<uint64_t>(t.vector_count) * 64)
      scoreboard_.error("node " + std::to_string(peer_) + " did not send its " + std::to_string(t.vector_count) +
                        " vectors, so the case did not happen");
    if (!read) {
      scoreboard_.error("CTL:0011 and CTL:0012 could not be read");
    } else if (aged + full != 0) {
      scoreboard_.error("the DUT dropped " + grouped(aged) + " received messages by age (CTL:0012) and " +
                        grouped(full) + " with both lanes full (CTL:0011) at 0.16 messages per cycle");
    }
  }
  if (t.kind == TrafficKind::late_class) {
    uint64_t malformed = 0;
    uint64_t dropped = 0;
    bool read = dut_->counter("CTL:000B", &malformed) && dut_->counter("ING:0201", &dropped);
    std::cout << "  late classes: control cell injected " << (late_injected_at_ ? "at cycle " + grouped(late_injected_at_) : std::string("never"))
              << ", CTL:000B " << (read ? grouped(malformed) : std::string("not read")) << ", ING:0201 "
              << (read ? grouped(dropped) : std::string("not read")) << ", " << grouped(late_grants_)
              << " grants of class " << kLateStatusClass << " on port " << t.port << " to node " << peer_ << "\n";
    if (!late_injected_at_) {
      scoreboard_.error("the change to 4 classes did not finish, so the peer's control cell was not sent");
      return;
    }
    if (!read) {
      scoreboard_.error("CTL:000B and ING:0201 could not be read");
    } else {
      if (malformed != 0)
        scoreboard_.error("messages of classes 5 and 6 counted as malformed (CTL:000B " + grouped(malformed) + ")");
      if (dropped != 1)
        scoreboard_.error("the grant for a disabled VOQ should be counted once in ING:0201, which reads " + grouped(dropped));
    }
    if (late_grants_ == 0)
      scoreboard_.error("the status of class " + std::to_string(kLateStatusClass) + " was not applied: no grant followed it");
  }
}

// Before the quiet node's first reset: the first answer that each peer sent it, and the quiet node's control
// cells toward each peer in its quiet span, the last one with announce set and how many went without it
void Run::watch_quiet(const bcf::CellHeader& header) {
  const TrafficSpec& t = options_.traffic;
  if (first_reset_ && cycle_ >= first_reset_) return;
  if (header.dst == t.quiet_node) {
    uint64_t& first = quiet_answered_[static_cast<size_t>(header.src)];
    if (!first && header.answer && header.dst_inc == settings_for(t.quiet_node).incarnation) first = cycle_;
    return;
  }
  if (!traffic_.running() || cycle_ < origin_ + t.quiet_from) return;
  if (header.announce) {
    quiet_announcing_[static_cast<size_t>(header.dst)] = cycle_;
  } else {
    if (!quiet_plain_[static_cast<size_t>(header.dst)]++) quiet_first_plain_[static_cast<size_t>(header.dst)] = cycle_;
  }
}

// No grant may be written off when announcing cells arrive late or when a quiet node restarts. Such a node
// must be taken as restarted by every peer even after four resets, and its packets after it is back must
// arrive.
void Run::restart_checks() {
  const int quiet = options_.traffic.quiet_node;

  // Every run: a DUT sends a peer at most one filler after each core reset, in a cell without announce
  if (fillers_most_ > 1)
    scoreboard_.error("a DUT sent one peer " + std::to_string(fillers_most_) + " fillers after one core reset");
  if (fillers_announcing_ > 0)
    scoreboard_.error(grouped(fillers_announcing_) + " fillers left a DUT in cells with announce set");
  if (late_announce_ || quiet >= 0) {
    std::cout << "  fillers sent:";
    for (int node : dut_nodes_) std::cout << " node " << node << " " << fillers_total_[static_cast<size_t>(node)] << ",";
    std::cout << " at most " << fillers_most_ << " to one peer after a core reset, " << fillers_announcing_
              << " in cells with announce set\n";

    // Once a DUT's announcing toward a node ends, a cell without announce follows, the filler or a waiting
    // message, so no node can be left answering the DUT. A run cut short by a stop is still announcing.
    std::string why;
    for (int src : stopped(&why) ? std::vector<int>() : dut_nodes_) {
      for (int dst = 0; dst < options_.nodes; ++dst) {
        const size_t pair = static_cast<size_t>(src * bcf::kNodes + dst);
        if (last_announcing_[pair] && last_plain_[pair] < last_announcing_[pair])
          scoreboard_.error("node " + std::to_string(src) + " sent node " + std::to_string(dst) +
                            " no control cell without announce after its last announcing cell at cycle " +
                            grouped(last_announcing_[pair]));
      }
    }
  }

  if (late_announce_) {
    const FabricCounters& fabric = fabric_->counters();
    std::cout << "  late announce: " << grouped(fabric.announcing_held) << " announcing control cells held toward a DUT, "
              << grouped(fabric.announcing_overtaken) << " overtaken by a later cell without announce, "
              << grouped(fabric.announcing_overtaken_credit) << " of them with grants or returns\n";
    if (fabric.announcing_overtaken_credit == 0)
      scoreboard_.error("no announcing cell with grants or returns was overtaken, so the case did not happen");
  }
  if (late_announce_ || quiet >= 0) {
    for (size_t i = 0; i < duts_.size(); ++i) {
      const std::string node = "node " + std::to_string(dut_nodes_[i]);
      uint64_t stale = 0;
      uint64_t lost = 0;
      uint64_t backstop = 0;
      if (!duts_[i]->counter("CTL:0007", &stale) || !duts_[i]->counter("EGR:0201", &lost) ||
          !duts_[i]->counter("EGR:0202", &backstop)) {
        scoreboard_.error(node + ": CTL:0007, EGR:0201 and EGR:0202 could not be read");
        continue;
      }
      uint64_t cause = 0;
      bool irq = duts_[i]->adapter() == nullptr;
      if (irq && !duts_[i]->counter("IRQ_CAUSE", &cause)) scoreboard_.error(node + ": IRQ_CAUSE could not be read");
      bool credit_lost = (cause >> 8) & 1;
      std::cout << "  write-offs, " << node << ": CTL:0007 " << grouped(stale) << ", EGR:0201 " << grouped(lost)
                << ", EGR:0202 " << grouped(backstop)
                << (irq ? std::string(", IRQ_CREDIT_LOST ") + (credit_lost ? "set" : "clear") : std::string()) << "\n";
      if (lost + backstop != 0 || credit_lost)
        scoreboard_.error(node + " wrote credit off (EGR:0201 " + grouped(lost) + ", EGR:0202 " +
                          grouped(backstop) + (credit_lost ? ", IRQ_CREDIT_LOST set" : "") + ")");
    }
    for (const bcf::Adapter& adapter : remotes_) {
      uint64_t written = adapter.counters().get("EGR:0201") + adapter.counters().get("EGR:0202");
      if (written != 0)
        scoreboard_.error("remote node " + std::to_string(adapter.settings().node) + " wrote off " + grouped(written) +
                          " grants");
    }
  }

  if (quiet < 0 || quiet != reset_node_) return;

  // A peer's first answer reaches the quiet node within 202 + F cycles of leaving, and the quiet node's
  // announcing toward that peer ends CONTROL_BOUND later. Before that the reset would be the open case of
  // a restart while the peer still answers. The filler (or a waiting message) then leaves within 711 cycles
  // in a cell without announce.
  const uint64_t announcing_end = 202 + options_.delay_max + settings_for(quiet).control_bound;
  const uint64_t filler_sent = announcing_end + 711;
  std::cout << "  quiet node " << quiet << " before its first reset at cycle " << grouped(first_reset_) << ":";
  for (int n = 0; n < options_.nodes; ++n) {
    if (n == quiet) continue;
    const size_t k = static_cast<size_t>(n);
    std::cout << " node " << n << " answered at " << (quiet_answered_[k] ? grouped(quiet_answered_[k]) : std::string("none"))
              << ", last announcing cell to it at " << (quiet_announcing_[k] ? grouped(quiet_announcing_[k]) : std::string("none"))
              << ", " << quiet_plain_[k] << " cells without announce"
              << (quiet_plain_[k] ? " from " + grouped(quiet_first_plain_[k]) : std::string()) << ";";
  }
  std::cout << "\n";
  for (int n = 0; n < options_.nodes; ++n) {
    const size_t k = static_cast<size_t>(n);
    if (n == quiet) continue;
    if (!quiet_answered_[k] || first_reset_ < quiet_answered_[k] + filler_sent) {
      scoreboard_.error("node " + std::to_string(quiet) + " could still announce toward node " + std::to_string(n) +
                        " at its first reset, or its filler was not due yet, so the case did not happen");
    } else if (quiet_plain_[k] == 0) {
      scoreboard_.error("node " + std::to_string(quiet) + " sent node " + std::to_string(n) +
                        " no control cell without announce once its announcing ended (no filler)");
    }
  }
  uint64_t arrived = 0;
  for (const auto& entry : after_back_) arrived += entry.second ? 1 : 0;
  std::cout << "  quiet node " << quiet << " back at cycle " << (back_at_ ? grouped(back_at_) : std::string("never")) << ", "
            << grouped(arrived) << " of " << grouped(after_back_.size()) << " packets to or from it offered since then delivered\n";
  if (!back_at_ || after_back_.empty()) {
    scoreboard_.error("node " + std::to_string(quiet) + " was not back with traffic after its resets, so the case did not happen");
  } else if (arrived != after_back_.size()) {
    scoreboard_.error(grouped(after_back_.size() - arrived) + " packets to or from node " + std::to_string(quiet) +
                      " offered after it was back were not delivered");
  }
}

void Run::report_targets() {
  const TrafficSpec& t = options_.traffic;
  uint64_t from = origin_ + options_.warmup;
  uint64_t to = from + options_.cycles;
  uint32_t timeout = bcf::Settings().reorder_timeout;
  int links_in_use = __builtin_popcount(settings_for(dut_node_).link_mask & 0xFFFu & ~static_cast<uint32_t>(cut_at_start_));

  // Throughput and ingress rate, judged on the run the requirement names
  bool uniform_run = t.kind == TrafficKind::uniform && t.min_len == 64 && t.max_len == 9216 && t.load >= 0.95 &&
                     options_.cycles >= 200000 && options_.nodes == 64 && !faults_in_run_ && links_in_use >= 10;
  Verdict judged_measure = uniform_run ? Verdict::met : Verdict::measured;
  const std::string throughput_rule = "at least 0.99 of offered at 95% load, uniform 64 to 9,216 B to 64 nodes, "
                                      "all links or any 2 down, over 200,000 cycles";
  double into = stats_in_.throughput(from, to);
  double out = stats_out_.throughput(from, to);
  auto judge = [&](bool ok) { return judged_measure == Verdict::met ? (ok ? Verdict::met : Verdict::missed) : Verdict::measured; };
  add("throughput into DUT", fixed(into, 4) + " delivered/offered", judge(into >= 0.99), throughput_rule);
  add("throughput out of DUT", fixed(out, 4) + " delivered/offered", judge(out >= 0.99), throughput_rule);
  // Control cells on the DUT's links against the capacity of the links in use, each 16 bytes per cycle
  bool small_run = t.kind == TrafficKind::uniform && t.min_len == t.max_len && t.load >= 0.95 && !faults_in_run_;
  double capacity = static_cast<double>(links_in_use) * static_cast<double>(options_.cycles);
  for (int side = 0; side < 2; ++side) {
    double words = static_cast<double>(control_words_[side] + data_words_[side] + link_words_[side]);
    double share = capacity > 0 ? static_cast<double>(control_words_[side]) / capacity : 0;
    double carried = words > 0 ? static_cast<double>(control_words_[side]) / words : 0;
    add(side == 0 ? "control bytes into DUT" : "control bytes out of DUT",
        fixed(100 * share, 2) + "% of " + std::to_string(links_in_use) + " links, " + fixed(100 * carried, 2) +
            "% of words sent",
        uniform_run || small_run ? (share < 0.05 ? Verdict::met : Verdict::missed) : Verdict::measured,
        "control cells under 5% of the link bytes at 95% load");
  }

  // Fixed-size packets at 95% load, judged like the throughput target
  if (small_run) {
    add("small-packet throughput", fixed(into, 4) + " in, " + fixed(out, 4) + " out",
        into >= 0.99 && out >= 0.99 ? Verdict::met : Verdict::missed,
        "at least 0.99 of offered at 95% load with packets of " + std::to_string(t.min_len) + " B");
  }

  uint64_t stalls = dut_->ingress_stalls();
  add("ingress beat rate", grouped(stalls) + " cycles TVALID without TREADY", judge(stalls == 0),
      "ingress accepts one beat per cycle");

  // Reordering
  bcf::Stats waits;
  waits.reorder_waits(meter_.histogram());
  uint64_t wait = waits.reorder_wait_percentile(0.999);
  bool reorder_run = options_.delay_min == 200 && options_.delay_max == 1200 && !faults_in_run_ && cut_at_start_ == 0;
  uint64_t measured_cells = 0;
  for (uint64_t count : meter_.histogram()) measured_cells += count;
  // The wait at the DUT is the reorder rule replayed on the cells the DUT received, so the DUT's own release
  // latency is not in it
  const std::string reorder_rule = "at most 1,064 cycles with fabric delay 200 to 1,200 cycles (rule replayed on "
                                   "the DUT's arrivals)";
  if (measured_cells == 0) {
    add("reorder wait, replayed", "no data cell reached the DUT in the window", Verdict::measured, reorder_rule);
  } else {
    add("reorder wait, replayed", "99.9th percentile " + grouped(wait) + " cycles",
        reorder_run ? (wait <= 1064 ? Verdict::met : Verdict::missed) : Verdict::measured, reorder_rule);
  }
  if (const bcf::Adapter* model = dut_->adapter()) {
    bcf::Stats own;
    own.reorder_waits(model->counters().reorder_wait);
    add("reorder wait (model)", "99.9th percentile " + grouped(own.reorder_wait_percentile(0.999)) + " cycles",
        Verdict::measured, "the DUT model's own count over the whole run");
  }

  // A single VOQ at full rate, at 450 MHz
  if (t.kind == TrafficKind::single) {
    double scale = 8.0 * 0.45 / static_cast<double>(options_.cycles);
    double rate = delivered_out_bytes_ * scale;
    bool judged = !t.into_dut && offered_out_bytes_ * scale >= 400.0;
    add("single VOQ rate", fixed(rate, 1) + " of " + fixed(offered_out_bytes_ * scale, 1) + " Gb/s offered",
        judged ? (rate >= 400.0 ? Verdict::met : Verdict::missed) : Verdict::measured,
        "400 Gb/s for one VOQ (design review case DR-15)");
  }

  // Multicast class budget: the payload of the DUT's copy cells against MCAST_RATE, when the copies asked for
  // exceed it
  if (t.mcast_load > 0 || t.kind == TrafficKind::mcast) {
    double window = static_cast<double>(options_.cycles);
    double budget = t.mcast_rate / 512.0;
    double sent = static_cast<double>(mcast_sent_bytes_) / window;
    double demand = static_cast<double>(mcast_demand_bytes_) / window;
    bool backlogged = demand >= 1.1 * budget;
    double error = budget > 0 ? std::abs(sent - budget) / budget : 0;
    std::string measured = fixed(sent, 2) + " of " + fixed(budget, 2) + " B/cycle, asked " + fixed(demand, 2);
    add("multicast class rate", measured, backlogged && t.kind == TrafficKind::uniform ? (error <= 0.02 ? Verdict::met : Verdict::missed) : Verdict::measured,
        "a backlogged class gets MCAST_RATE within 2%");
  }

  // Isolation
  if (t.kind == TrafficKind::hotspot) {
    bool isolation_run = t.sources == 8 && t.oversubscription == 4.0 && options_.cycles >= kShareWindow;
    double error = stats_in_.share_error(dut_node_, t.port, t.sources, from, to, kShareWindow);
    double other = stats_other_.throughput(from, to);
    auto verdict = [&](bool ok) { return isolation_run ? (ok ? Verdict::met : Verdict::missed) : Verdict::measured; };
    add("isolation share", "worst source off 1/" + std::to_string(t.sources) + " by " + fixed(100 * error, 2) + "%",
        verdict(error <= 0.03), "each of 8 sources within 3% of one eighth in every 50,000-cycle window");
    add("isolation other ports", fixed(other, 4) + " delivered/offered", verdict(other >= 0.99),
        "other ports lose nothing and stay at 99% or more");
  } else {
    add("isolation", "not run", Verdict::none, "hotspot traffic only");
  }

  // Recovery after each link cut, from the cut to the first release after the last gap of every pair
  bool any_cut = false;
  for (const CutWatch& watch : watches_) {
    any_cut = true;
    uint64_t stall = std::max(meter_.longest_after(watch.cycle), watch.longest_remote);
    uint64_t longest = 0;
    int waiting = 0;
    std::pair<int, int> slowest{-1, -1};
    for (const auto& entry : watch.gaps) {
      uint64_t took = entry.second.resumed ? entry.second.resumed - watch.cycle : ReorderMeter::kWatchSpan;
      if (!entry.second.resumed) ++waiting;
      if (took >= longest) {
        longest = took;
        slowest = entry.first;
      }
    }
    std::string measured = grouped(longest) + " cycles over " + std::to_string(watch.gaps.size()) + " pairs";
    if (slowest.first >= 0) measured += ", slowest " + std::to_string(slowest.first) + " to " + std::to_string(slowest.second);
    if (waiting) measured += ", " + std::to_string(waiting) + " not resumed";
    measured += " (reorder stall " + grouped(stall) + ")";
    add("recovery, link " + std::to_string(watch.link) + " cut", measured,
        longest <= timeout + kRecoveryMargin ? Verdict::met : Verdict::missed,
        "every pair resumes within REORDER_TIMEOUT plus 1,000 cycles (" + grouped(timeout + kRecoveryMargin) +
            "), pairs toward the DUT replayed on its arrivals");
  }
  if (!any_cut) add("recovery", "not run", Verdict::none, "a link cut during traffic only");

  // The system run: the nodes other than the reset one keep their traffic and lose nothing
  if (reset_node_ >= 0) {
    double others = stats_others_.throughput(from, to);
    uint64_t mask = all_nodes_ & ~(uint64_t{1} << reset_node_);
    uint64_t lost = scoreboard_.undelivered(mask, mask);
    add("others' throughput", fixed(others, 4) + " delivered/offered", others >= 0.99 ? Verdict::met : Verdict::missed,
        "the nodes other than the reset one keep 99% or more of offered load");
    add("others' losses", grouped(lost) + " packets", lost == 0 ? Verdict::met : Verdict::missed,
        "no packet between the other nodes is lost");
    int seen = 0;
    for (size_t i = 0; i < duts_.size(); ++i) {
      uint64_t restarts = 0;
      if (dut_nodes_[i] != reset_node_ && duts_[i]->counter("CTL:000D", &restarts) && restarts == 1) ++seen;
    }
    add("restart seen", std::to_string(seen) + " of " + std::to_string(duts_.size() - 1) + " peers counted it once",
        seen == static_cast<int>(duts_.size()) - 1 ? Verdict::met : Verdict::missed,
        "every peer takes the restart actions of the specification");
  }

  // Status incast: messages may be dropped by age and throughput may fall, but every VOQ empties
  if (t.incast != TrafficSpec::Incast::none) {
    uint64_t aged = 0;
    uint64_t value = 0;
    for (const char* name : {"CTL:000C", "CTL:0010", "CTL:0011", "CTL:0012", "LINK:0C0F"}) {
      if (dut_->counter(name, &value)) aged += value;
    }
    add("incast, control dropped", grouped(aged) + " at the DUT, " + grouped(remote_aged_) + " at remote adapters",
        Verdict::measured, "messages that reach an age limit are dropped and counted");
    add("incast, VOQs emptied", busy_after_drain_.empty() ? "every node empty after the drain" : "holding:" + busy_after_drain_,
        busy_after_drain_.empty() ? Verdict::met : Verdict::missed,
        "no VOQ is left holding data after the drain");
  }

  // Directed traffic kinds
  if (t.kind == TrafficKind::all_voqs) {
    uint64_t out_voqs = stats_out_.flows_served();
    uint64_t in_flows = stats_in_.flows_served();
    uint64_t expected = static_cast<uint64_t>(options_.nodes) * bcf::kPorts * static_cast<uint64_t>(options_.classes);
    add("VOQs served", grouped(out_voqs) + " of " + grouped(expected), out_voqs == expected ? Verdict::met : Verdict::missed,
        "every VOQ of the DUT turned on at once is served");
    add("flows served", grouped(in_flows) + " of " + grouped(expected), in_flows == expected ? Verdict::met : Verdict::missed,
        "every flow into the DUT turned on at once is served");
  }
  if (t.kind == TrafficKind::strict_idle) {
    uint64_t idle = 0;
    bool read = dut_->counter("EGR:0105", &idle);
    add("idle discards", read ? grouped(idle) : std::string("not read"), read && idle == 0 ? Verdict::met : Verdict::missed,
        "a packet waiting for credit behind a strict class is not discarded as idle");
    bool starved = strict_low_delivered_ > strict_high_last_ && strict_low_first_sent_ < strict_high_first_;
    add("class 0 starved", starved ? "open before class 7, delivered after it" : "the case did not happen",
        starved ? Verdict::met : Verdict::missed, "the class 0 packet was open while class 7 took every grant");
  }
  if (t.kind == TrafficKind::boundary) {
    for (size_t side = 0; side < 2; ++side) {
      std::string way = side == 0 ? " (from DUT)" : " (into DUT)";
      add("cell boundary" + way, grouped(cell_boundary_ends_[side]) + " packets ended a full cell",
          cell_boundary_ends_[side] > 0 ? Verdict::met : Verdict::missed, "a packet ends exactly at a cell boundary");
      add("39-cell packets" + way, grouped(spans_39_[side]) + " packets of 9,216 B in 39 cells",
          spans_39_[side] > 0 ? Verdict::met : Verdict::missed, "next to it a 9,216-byte packet spans 39 cells");
    }
  }

  uint64_t peak = 0;
  if (dut_->peak_reservation(&peak)) {
    add("peak store reservation", grouped(peak) + " of 8,192 cells", peak <= 8192 ? Verdict::measured : Verdict::missed,
        "store cells used plus outstanding plus reserves, as the model reports it");
  } else {
    add("peak store reservation", "not reported", Verdict::none, "the model reports it, the RTL does not");
  }
}

int Run::execute() {
  std::cout << "bcf_tb: " << describe() << "\n";

  // Bring-up: reset, configuration, links up and every node ready
  // A mode change at bring-up can take up to DRAIN_TIMEOUT (262,144 cycles at reset) on the RTL
  uint64_t limit = options_.dut == DutKind::rtl ? 400000 : 20000;
  std::string why;
  while (cycle_ < limit && !ready_for_traffic() && !stopped(&why)) step();
  if (cycle_ >= limit || !why.empty()) {
    std::cout << "bcf_tb: FAIL, the DUT was not ready for traffic after " << grouped(cycle_) << " cycles"
              << (why.empty() ? "" : " (" + why + ")") << "\n";
    for (size_t i = 0; i < duts_.size(); ++i) {
      std::string waiting = duts_[i]->waiting_for();
      if (!waiting.empty()) std::cout << "  node " << dut_nodes_[i] << " waits for " << waiting << "\n";
    }
    return kExitMismatch;
  }

  // Traffic, with the faults placed relative to its start
  origin_ = cycle_;
  fabric_->set_bring_up(false);
  traffic_.start(origin_);
  uint64_t from = origin_ + options_.warmup;
  uint64_t end = from + options_.cycles;
  meter_.set_window(from, end);
  window_from_ = from;
  window_to_ = end;
  std::array<double, bcf::kLinks> corrupt{};
  std::array<double, bcf::kLinks> drop{};
  for (const FaultSpec& fault : options_.faults) {
    if (fault.type == FaultType::isolate) fabric_->isolate(fault.source, origin_ + fault.cycle);
    if (fault.type == FaultType::late_announce && fault.cycle > 0) fabric_->hold_announcing(fault.source, origin_ + fault.cycle);
    if (fault.type == FaultType::xoff) fabric_->hold_xoff(fault.link, origin_ + fault.cycle, origin_ + fault.cycle + kXoffHold);
    if (fault.type == FaultType::crc) corrupt[fault.link] = fault.rate;
    if (fault.type == FaultType::drop) drop[fault.link] = fault.rate;
    if (fault.type != FaultType::link_down || fault.cycle == 0) continue;
    fabric_->cut(fault.link, origin_ + fault.cycle);
    meter_.watch(origin_ + fault.cycle);
    CutWatch watch;
    watch.cycle = origin_ + fault.cycle;
    watch.link = fault.link;
    watches_.push_back(watch);
  }
  for (int l = 0; l < bcf::kLinks; ++l) fabric_->set_error_rates(l, corrupt[l], drop[l]);
  while (cycle_ < end && !stopped(&why)) step();

  // Drain until every packet is out, every adapter and the fabric hold nothing more, or nothing has been
  // delivered for longer than it takes unused credit to age out and come back
  traffic_.stop();
  uint64_t drain_end = cycle_ + options_.drain;
  uint64_t quiet = bcf::Settings().age_limit + 4 * options_.delay_max + 8192;
  last_delivery_ = cycle_;
  bool dut_empty = false;
  while (cycle_ < drain_end && !stopped(&why)) {
    step();
    dut_empty = true;
    for (auto& dut : duts_) dut_empty = dut->drained(cycle_) && dut_empty;
    if (cycle_ % 1000 != 0 || !fabric_->idle()) continue;
    if (scoreboard_.pending() == 0 || cycle_ >= last_delivery_ + quiet) break;
    bool empty = dut_empty;
    for (const bcf::Adapter& adapter : remotes_) empty = empty && adapter.idle();
    if (empty) break;
  }
  // The last packets can still be on the egress stream, whose cells are freed after their last beat
  for (uint64_t tail = cycle_ + 2000; why.empty() && !dut_empty && cycle_ < tail;) {
    step();
    dut_empty = true;
    for (auto& dut : duts_) dut_empty = dut->drained(cycle_) && dut_empty;
  }
  uint64_t drained = cycle_;
  if (why.empty()) {
    for (auto& dut : duts_) dut->begin_final(cycle_);
    uint64_t final_end = cycle_ + 200000;
    while (!final_done() && cycle_ < final_end && !stopped(&why)) step();
    if (!final_done()) scoreboard_.error("the end-of-run register reads did not finish");
  }
  if (!why.empty()) scoreboard_.error(why + " at cycle " + std::to_string(cycle_));

  uint64_t remote_aged = 0;
  uint64_t remote_lost_grants = 0;
  for (size_t i = 0; i < remotes_.size(); ++i) {
    std::string problem;
    if (!remotes_[i].check(&problem))
      scoreboard_.error("remote node " + std::to_string(remotes_[i].settings().node) + " invariant at the end: " + problem);
    const bcf::Counters& counters = remotes_[i].counters();
    scoreboard_.cell_drop_count(remotes_[i].settings().node, counters.get("LINK:0C00") + counters.get("LINK:0C0C"));
    remote_aged += counters.get("CTL:0010") + counters.get("CTL:000C");
    remote_lost_grants += counters.get("EGR:0201") + counters.get("EGR:0202");
  }

  // Report
  make_parent(options_.log);
  std::ofstream log(options_.log);
  if (!log) {
    std::cout << "bcf_tb: cannot write " << options_.log << "\n";
    return kExitMismatch;
  }
  std::ostringstream head;
  head << "run: bring-up " << grouped(origin_) << " cycles, warm-up " << grouped(options_.warmup) << ", window "
       << grouped(options_.cycles) << ", drain " << grouped(drained > end ? drained - end : 0) << " cycles\n";
  std::string busy;
  if (!dut_empty) busy += " DUT";
  for (const bcf::Adapter& adapter : remotes_) {
    if (!adapter.idle()) busy += " " + std::to_string(adapter.settings().node);
  }
  if (!busy.empty()) head << "still holding data after the drain:" << busy << "\n";
  busy_after_drain_ = busy;
  remote_aged_ = remote_aged;
  const FabricCounters& fabric = fabric_->counters();
  head << "fabric: " << grouped(fabric.cells) << " cells carried, " << grouped(fabric.dropped) << " dropped and "
       << grouped(fabric.corrupted) << " corrupted on command, " << grouped(fabric.lost_at_cut) << " lost at a cut, "
       << grouped(fabric.unreachable) << " for an unreachable node, XOFF "
       << grouped(fabric.xoff_to_dut) << " to the DUT, " << grouped(fabric.xoff_from_dut) << " from the DUT, "
       << grouped(fabric.xoff_to_remote) << " to remote adapters\n";
  for (int side = 0; side < 2; ++side) {
    std::vector<uint32_t>& latency = side == 0 ? latency_in_ : latency_out_;
    if (latency.empty()) continue;
    std::sort(latency.begin(), latency.end());
    double sum = 0;
    for (uint32_t value : latency) sum += value;
    head << "latency " << (side == 0 ? "into" : "out of") << " the DUT: mean " << grouped(static_cast<uint64_t>(sum / latency.size()))
         << ", 99th percentile " << grouped(latency[latency.size() * 99 / 100]) << ", longest "
         << grouped(latency.back()) << " cycles over " << grouped(latency.size()) << " packets offered in the window\n";
  }
  if (!remotes_.empty())
    head << "remote adapters: " << grouped(remote_aged) << " control messages dropped unsent, "
         << grouped(remote_lost_grants) << " lost-grant and backstop write-offs\n";
  std::cout << head.str();
  log << "command: " << options_.command << "\n" << describe() << "\n" << head.str();
  for (auto& dut : duts_) dut->final_checks(&scoreboard_, std::cout);
  if (errors_) {
    // The program's own ingress drops explain no packet of the traffic
    uint64_t drops = 0;
    for (int index = kIngressDropFirst; index <= kIngressDropLast; ++index) {
      uint64_t value = 0;
      if (dut_->counter("ING:" + hex(index, 4), &value)) drops += value;
    }
    scoreboard_.drop_count(dut_node_, drops > errors_->ingress_drops() ? drops - errors_->ingress_drops() : 0);
    errors_->check(&scoreboard_, std::cout);
  }
  directed_checks();
  control_checks();
  restart_checks();
  mcast_checks();
  if (!options_.mode_changes.empty()) mode_checks();

  report_targets();
  std::ostringstream table;
  bool missed = false;
  table << "targets:\n";
  for (const TargetLine& line : targets_) {
    const char* verdict = "";
    switch (line.verdict) {
      case Verdict::met: verdict = "met"; break;
      case Verdict::missed: verdict = "NOT MET"; missed = true; break;
      case Verdict::measured: verdict = "measured"; break;
      case Verdict::none: verdict = "-"; break;
    }
    char text[512];
    std::snprintf(text, sizeof(text), "  %-24s %-48s %-9s %s\n", line.name.c_str(), line.measured.c_str(), verdict,
                  line.requirement.c_str());
    table << text;
  }
  std::cout << table.str();
  log << table.str() << "verdicts:\n";

  int mismatches = scoreboard_.report(log, std::cout);
  std::string result;
  int code = 0;
  if (mismatches > 0) {
    result = "FAIL, " + std::to_string(mismatches) + " mismatches";
    code = kExitMismatch;
  } else if (missed) {
    result = "TARGET MISSED, no mismatch";
    code = kExitTargetMissed;
  } else {
    result = "PASS, no mismatch and no target missed";
  }
  log << "result: " << result << "\n";
  std::cout << "verdicts in " << options_.log << "\nbcf_tb: " << result << "\n";
  return code;
}

}  // namespace

}  // namespace tb

int main(int argc, char** argv) {
  tb::Options options;
  std::string message;
  bool help = false;
  if (!tb::parse_options(argc, argv, tb::rtl_built(), &options, &message, &help)) {
    if (help) {
      std::cout << tb::usage();
      return 0;
    }
    std::cerr << "bcf_tb: " << message << "\n";
    return tb::kExitRefused;
  }
  try {
    tb::Run run(options, argc, argv);
    return run.execute();
  } catch (const std::exception& error) {
    std::cerr << "bcf_tb: " << error.what() << "\n";
    return 1;
  }
}
