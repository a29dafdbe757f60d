// Fabric element planes between the DUT and the remote model adapters
#ifndef TB_FABRIC_H
#define TB_FABRIC_H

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
  uint64_t delay_min = 200;
  uint64_t delay_max = 1200;
  uint32_t keepalive_interval = 64;
  int xoff_words = 0;
  uint64_t seed = 1;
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
};

// Twelve planes, plane l switching link l of every node. The DUT's port on each plane moves 128-bit
// words; the other ports hand whole cells to bcf::Adapter objects.
class Fabric {
 public:
  Fabric(const FabricConfig& config, std::vector<bcf::Adapter*> adapters, bcf::Scoreboard* scoreboard,
         ReorderMeter* meter);

  // Link of the DUT: cut both ways from a cycle on, or corrupt and drop cells at a rate per cell
  void cut(int link, uint64_t cycle);
  void set_error_rates(int link, double corrupt, double drop);
  void set_bring_up(bool fast) { fast_link_words_ = fast; }

  // Called for every cell lost to a cut, in either direction, including the DUT's cells sent on a cut link
  void on_cut_loss(std::function<void(const bcf::Cell&, int link, uint64_t cycle)> callback) {
    cut_loss_ = std::move(callback);
  }

  // One cycle, in this order, after every remote adapter ticked
  void release(uint64_t cycle);
  void to_dut(uint64_t cycle, LinkBus* bus);
  void from_dut(uint64_t cycle, const LinkBus& bus);
  void collect(uint64_t cycle);
  void serve(uint64_t cycle);
  void end_cycle(uint64_t cycle);

  bool dut_up(int link) const { return planes_[link].ports[config_.dut].up; }
  uint64_t reach(int link) const { return planes_[link].reach; }
  bool idle() const;
  const FabricCounters& counters() const { return counters_; }

 private:
  struct Flight {
    bcf::Cell cell;
    int src = 0;
    int dst = 0;
    int plane = 0;
    bool control = false;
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
  void accept(int plane, int src, const bcf::Cell& cell, uint64_t cycle);
  void lose(const bcf::Cell& cell, int node, int link, uint64_t cycle, bcf::FaultKind kind);
  void lose_at_cut(const bcf::Cell& cell, int node, int link, uint64_t cycle);
  bool start_dut_cell(int link, uint64_t cycle);
  void update_reach(Plane& plane);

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
  std::array<bool, bcf::kLinks> cut_armed_{};
  std::array<bool, bcf::kLinks> cut_{};
  std::array<double, bcf::kLinks> corrupt_rate_{};
  std::array<double, bcf::kLinks> drop_rate_{};
  bool fast_link_words_ = true;
  std::function<void(const bcf::Cell&, int, uint64_t)> cut_loss_;
  int64_t xoff_on_ = 0;
  int64_t xoff_off_ = 0;
  int64_t xoff_ctl_on_ = 0;
  FabricCounters counters_;
};

}  // namespace tb

#endif
