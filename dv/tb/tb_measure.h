// Measurements taken outside the DUT
#ifndef TB_MEASURE_H
#define TB_MEASURE_H

#include <array>
#include <cstdint>
#include <vector>

#include "bcf_model.h"

namespace tb {

// Reorder wait of the data cells reaching the DUT. We replay the release rule of the specification on
// the arrival times: a present head is released, one cell per cycle over all sources, and a missing head
// is skipped once the oldest waiting cell has waited the reorder timeout.
class ReorderMeter {
 public:
  ReorderMeter(int dut, uint32_t timeout);

  void arrival(const bcf::Cell& cell, uint64_t cycle);
  void tick(uint64_t cycle);

  void set_window(uint64_t from, uint64_t to) {
    from_ = from;
    to_ = to;
  }
  void watch(uint64_t cycle) { watches_.push_back({cycle, 0}); }

  const std::vector<uint64_t>& histogram() const { return histogram_; }
  uint64_t longest_after(uint64_t cycle) const;
  uint64_t skipped() const { return skipped_; }

  // Next sequence number the replayed window of a source waits for
  int head(int src) const { return sources_[src].head; }

  static constexpr uint64_t kWatchSpan = 20000;

 private:
  static constexpr uint64_t kMissing = ~uint64_t{0};

  struct Source {
    bool known = false;
    int inc = 0;
    int head = 0;
    int waiting = 0;
    std::vector<uint64_t> arrival = std::vector<uint64_t>(bcf::kSeqModulo, kMissing);
    std::vector<std::pair<int, uint64_t>> order = std::vector<std::pair<int, uint64_t>>(bcf::kSeqModulo);
    size_t order_head = 0;
    size_t order_count = 0;
  };

  struct Watch {
    uint64_t cycle;
    uint64_t longest;
  };

  void release(Source& source, uint64_t cycle);
  bool settle(Source& source, uint64_t cycle);
  void record(uint64_t wait, uint64_t cycle);
  uint64_t oldest(Source& source);
  void restart(Source& source, int inc);

  int dut_;
  uint32_t timeout_;
  std::array<Source, bcf::kNodes> sources_;
  uint64_t waiting_mask_ = 0;
  int pointer_ = 0;
  std::vector<uint64_t> histogram_ = std::vector<uint64_t>(65536);
  uint64_t from_ = 0;
  uint64_t to_ = ~uint64_t{0};
  uint64_t skipped_ = 0;
  std::vector<Watch> watches_;
};

}  // namespace tb

#endif
