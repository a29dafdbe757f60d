// Fabric element planes between the DUT and the remote model adapters
#ifndef TB_FABRIC_H
#define TB_FABRIC_H

#include <algorithm>
#include <array>
#include <cstdint>
#include <functional>
#include <vector>

#include "bcf_model.h"
#include "tb_link.h"
#include "tb_random.h"

namespace tb {

class ReorderMeter;

struct FabricConfig {
  int nodes = bcf::kNodes;
  int dut = 0;
  uint64_t word_ports = 1;
  uint64_t delay_min = 200;
  uint64_t delay_max = 1200;
  uint32_t keepalive_interval = 64;
  int xoff_words = 0;
  uint64_t seed = 1;

  // Mesh mode: link l of node n is wired to link far_link[n][l] of node far_node[n][l] (-1 for none), and
  // link-control words toward a DUT come from that adapter
  bool mesh = false;
  std::vector<std::array<int, bcf::kLinks>> far_node;
  std::vector<std::array<int, bcf::kLinks>> far_link;
};

struct FabricCounters {
  uint64_t cells = 0;
  uint64_t dropped = 0;
  uint64_t unreachable = 0;
  uint64_t corrupted = 0;
  uint64_t lost_at_cut = 0;
  uint64_t xoff_to_dut = 0;
  uint64_t xoff_from_dut = 0;
  uint64_t xoff_to_remote = 0;
  uint64_t link_words_to_dut = 0;
  uint64_t link_words_from_dut = 0;
  uint64_t broken_cells = 0;
  uint64_t control_dropped = 0;
  uint64_t grants_dropped = 0;
  uint64_t statuses_dropped = 0;
  uint64_t returns_dropped = 0;
  uint64_t sequence_dropped = 0;

  // Announcing control cells held toward a DUT, those of them that a later cell of the same sender without
  // announce overtook, and those of these that carried grants or returns
  uint64_t announcing_held = 0;
  uint64_t announcing_overtaken = 0;
  uint64_t announcing_overtaken_credit = 0;
  std::array<uint64_t, bcf::kLinks> cut_short_expected{};
};

// A directed fault on a link toward the DUT, or on its control cells both ways, taken at the first chance
// from its cycle on
struct LinkFault {
  enum class Kind { cut_cell, gap, early_start, pcs_low, control_drop, return_drop, seq_drop };
  Kind kind = Kind::gap;
  int link = 0;
  uint64_t cycle = 0;
  int source = 0;
  int seq = 0;
  bool done_to = false;
  bool done_from = false;
};

// Twelve planes, plane l switching link l of every node. The ports of the DUTs on each plane move 128-bit
// words; the other ports hand whole cells to bcf::Adapter objects. Faults apply to the links of the first
// DUT (config.dut).
class Fabric {
  static std::array<uint64_t, bcf::kNodes> filled(uint64_t value) {
    std::array<uint64_t, bcf::kNodes> values;
    values.fill(value);
    return values;
  }

 public:
  Fabric(const FabricConfig& config, std::vector<bcf::Adapter*> adapters, bcf::Scoreboard* scoreboard,
         ReorderMeter* meter);

  // Link of the DUT: cut both ways from a cycle on, or corrupt and drop cells at a rate per cell
  void cut(int link, uint64_t cycle);
  void set_error_rates(int link, double corrupt, double drop);
  void set_bring_up(bool fast) { fast_link_words_ = fast; }
  void add_fault(const LinkFault& fault) { link_faults_.push_back(fault); }

  // XOFF for data toward the DUT on a link, held from one cycle until another
  void hold_xoff(int link, uint64_t from, uint64_t until) {
    xoff_from_[link] = from;
    xoff_until_[link] = until;
  }

  // Every link of a remote node goes down from a cycle on, and the cells toward it are lost
  void isolate(int node, uint64_t cycle) {
    isolate_node_ = node;
    isolate_at_ = cycle;
  }

  // From a cycle on, the control cells of a node (or of every node for -1) toward a DUT take the longest
  // delay while they carry announce and the shortest once they do not
  void hold_announcing(int node, uint64_t cycle) {
    for (int n = 0; n < bcf::kNodes; ++n) {
      if (node < 0 || n == node) announce_from_[n] = std::min(announce_from_[n], cycle);
    }
    announce_watch_ = true;
  }

  // A DUT in core reset cuts its cells in progress short, which is then expected
  void node_reset(int node, uint64_t cycle) { reset_until_[node] = cycle + 1000; }
  bool fault_done(const LinkFault& fault) const {
    for (const LinkFault& held : link_faults_) {
      if (held.kind == fault.kind && held.link == fault.link && held.cycle == fault.cycle && held.seq == fault.seq)
        return held.kind == LinkFault::Kind::control_drop || held.kind == LinkFault::Kind::return_drop
                   ? held.done_to && held.done_from
                   : held.done_to;
    }
    return false;
  }
  void on_sent(std::function<void(const bcf::Cell&)> callback) { sent_ = std::move(callback); }

  // A cell made by the harness, taken as if node src had sent it on a link in this cycle. A cell given a node
  // to goes there whatever its header says.
  void inject(int link, int src, const bcf::Cell& cell, uint64_t cycle, int to = -1) { accept(link, src, cell, cycle, to); }

  // The next link-control word toward the first DUT on a link goes out with a bad CRC
  void corrupt_link_word(int link) { corrupt_word_[link] = true; }

  // Data cells toward the first DUT on a link start whatever XOFF it sends
  void ignore_xoff(int link, bool ignore) { ignore_xoff_[link] = ignore; }

  // Control cells from the first DUT to a node are lost until a cycle
  void drop_control_to(int node, uint64_t until) {
    drop_control_node_ = node;
    drop_control_until_ = until;
  }

  // Called for every cell lost to a cut, in either direction, including the DUT's cells sent on a cut link
  void on_cut_loss(std::function<void(const bcf::Cell&, int link, uint64_t cycle)> callback) {
    cut_loss_ = std::move(callback);
  }

  // One cycle, in this order, after every remote adapter ticked
  void release(uint64_t cycle);
  void to_dut(int node, uint64_t cycle, LinkBus* bus);
  void from_dut(int node, uint64_t cycle, const LinkBus& bus);
  void collect(uint64_t cycle);
  void serve(uint64_t cycle);
  void end_cycle(uint64_t cycle);

  bool dut_up(int node, int link) const { return planes_[link].ports[node].up; }
  bool word_port(int node) const { return (config_.word_ports >> node) & 1; }
  uint64_t reach(int link) const { return planes_[link].reach; }
  bool idle() const;
  const FabricCounters& counters() const { return counters_; }

 private:
  struct Flight {
    bcf::Cell cell;
    int src = 0;
    int src_plane = 0;
    int dst = 0;
    int plane = 0;
    bool control = false;
    uint64_t accepted = 0;
  };

  // Growable ring of flight indices
  class Ring {
   public:
    bool empty() const { return count_ == 0; }
    int front() const { return items_[head_]; }
    void pop() {
      head_ = (head_ + 1) & (items_.size() - 1);
      --count_;
    }
    void push(int item);

   private:
    std::vector<int> items_ = std::vector<int>(64);
    size_t head_ = 0;
    size_t count_ = 0;
  };

  struct Port {
    // Toward the node
    Ring data;
    Ring control;
    uint64_t busy_until = 0;
    bcf::Cell out;
    int out_word = 0;
    bool out_data = false;
    bool out_clean = false;
    uint64_t last_link_word = 0;
    bool link_word_due = true;
    int keepalive = 0;

    // From the node
    int64_t held_words = 0;
    bool xoff_data = false;
    bool xoff_ctl = false;
    uint64_t xoff_data_sent = 0;
    bool xoff_data_told = false;
    bool peer_xoff_data = false;
    bool peer_xoff_ctl = false;
    bool up = true;
    uint64_t last_good_link_word = 0;
    WordFramer framer;
    bool state_dirty = true;
  };

  struct Plane {
    std::vector<Port> ports;
    uint64_t reach = 0;
    uint64_t queued = 0;
    bool reach_dirty = true;
  };

  int allocate();
  void free_flight(int index);
  void accept(int plane, int src, const bcf::Cell& cell, uint64_t cycle, int to = -1);
  void lose(const bcf::Cell& cell, int node, int link, uint64_t cycle, bcf::FaultKind kind);
  void lose_at_cut(const bcf::Cell& cell, int node, int link, uint64_t cycle);
  bool start_dut_cell(int node, int link, uint64_t cycle);
  void cut_now(int link, uint64_t cycle);
  bool break_cell(int link, uint64_t cycle, LinkBus* bus);
  bool control_fault(int link, uint64_t cycle, const bcf::Cell& cell, bool toward);
  void link_word(int node, int link, uint64_t cycle, LinkBus* bus);
  void update_reach(Plane& plane);
  void isolate_now(uint64_t cycle);
  void watch_announcing(const Flight& flight);
  void mesh_ports_changed();
  uint64_t mesh_reach(int node, int link) const {
    int far = config_.far_node[node][link];
    return far >= 0 && planes_[link].ports[node].up ? uint64_t{1} << far : 0;
  }

  FabricConfig config_;
  std::vector<bcf::Adapter*> adapters_;
  bcf::Scoreboard* scoreboard_;
  ReorderMeter* meter_;
  Rng rng_;
  std::array<Plane, bcf::kLinks> planes_;
  std::vector<Flight> pool_;
  std::vector<int> free_;
  std::vector<std::vector<int>> wheel_;
  size_t wheel_mask_ = 0;
  int64_t in_flight_ = 0;

  std::array<uint64_t, bcf::kLinks> cut_at_{};
  std::array<uint64_t, bcf::kLinks> xoff_from_{};
  std::array<uint64_t, bcf::kLinks> xoff_until_{};
  std::array<bool, bcf::kLinks> cut_armed_{};
  std::array<bool, bcf::kLinks> cut_{};
  std::array<double, bcf::kLinks> corrupt_rate_{};
  std::array<double, bcf::kLinks> drop_rate_{};
  std::array<bool, bcf::kLinks> corrupt_word_{};
  std::array<bool, bcf::kLinks> ignore_xoff_{};
  int drop_control_node_ = -1;
  uint64_t drop_control_until_ = 0;
  std::vector<LinkFault> link_faults_;
  std::array<uint64_t, bcf::kNodes> reset_until_{};
  std::array<uint64_t, bcf::kNodes> announce_from_ = filled(~uint64_t{0});
  std::vector<uint64_t> latest_plain_ = std::vector<uint64_t>(bcf::kNodes * bcf::kNodes, 0);
  bool announce_watch_ = false;
  int isolate_node_ = -1;
  uint64_t isolate_at_ = 0;
  bool fast_link_words_ = true;
  std::function<void(const bcf::Cell&, int, uint64_t)> cut_loss_;
  std::function<void(const bcf::Cell&)> sent_;
  int64_t xoff_on_ = 0;
  int64_t xoff_off_ = 0;
  int64_t xoff_ctl_on_ = 0;
  FabricCounters counters_;
};

}  // namespace tb

#endif
