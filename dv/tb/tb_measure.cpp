// Reorder wait replayed from cell arrivals at the DUT
#include "tb_measure.h"

#include <algorithm>

namespace tb {

ReorderMeter::ReorderMeter(int dut, uint32_t timeout) : dut_(dut), timeout_(timeout) {}

void ReorderMeter::restart(Source& source, int inc) {
  std::fill(source.arrival.begin(), source.arrival.end(), kMissing);
  source.known = true;
  source.inc = inc;
  source.head = 0;
  source.waiting = 0;
  source.order_head = 0;
  source.order_count = 0;
}

void ReorderMeter::record(uint64_t wait, uint64_t cycle) {
  if (cycle >= from_ && cycle < to_) histogram_[std::min<uint64_t>(wait, histogram_.size() - 1)]++;
  for (Watch& watch : watches_) {
    if (cycle >= watch.cycle && cycle < watch.cycle + kWatchSpan) watch.longest = std::max(watch.longest, wait);
  }
}

// Arrival time of the oldest cell still waiting, dropping entries already released
uint64_t ReorderMeter::oldest(Source& source) {
  while (source.order_count) {
    const auto& entry = source.order[source.order_head];
    if (source.arrival[entry.first] == entry.second) return entry.second;
    source.order_head = (source.order_head + 1) % source.order.size();
    --source.order_count;
  }
  return kMissing;
}

void ReorderMeter::release(Source& source, uint64_t cycle) {
  uint64_t& arrival = source.arrival[source.head];
  if (arrival != kMissing) {
    record(cycle - arrival, cycle);
    arrival = kMissing;
    --source.waiting;
  } else {
    ++skipped_;
  }
  source.head = (source.head + 1) % bcf::kSeqModulo;
}

// Skips every missing head whose oldest waiting cell has waited the timeout, and says whether the head is
// now present
bool ReorderMeter::settle(Source& source, uint64_t cycle) {
  while (source.waiting > 0 && source.arrival[source.head] == kMissing) {
    uint64_t first = oldest(source);
    if (first == kMissing || cycle < first + timeout_) return false;
    release(source, cycle);
  }
  return source.waiting > 0;
}

void ReorderMeter::arrival(const bcf::Cell& cell, uint64_t cycle) {
  bcf::CellHeader header = bcf::read_header(cell);
  if (header.kind != bcf::CellKind::data || header.dst != dut_ || header.mcast) return;
  Source& source = sources_[header.src];
  if (!source.known || header.src_inc != source.inc) restart(source, header.src_inc);

  int distance = (header.seq - source.head) & (bcf::kSeqModulo - 1);
  if (distance >= bcf::kSeqModulo / 2) return;
  while (distance >= bcf::kWindow) {
    if (source.waiting == 0) {
      source.head = (header.seq - bcf::kWindow + 1) & (bcf::kSeqModulo - 1);
    } else {
      release(source, cycle);
    }
    distance = (header.seq - source.head) & (bcf::kSeqModulo - 1);
  }
  if (source.arrival[header.seq] != kMissing) return;

  source.arrival[header.seq] = cycle;
  ++source.waiting;
  if (source.order_count == source.order.size()) {
    std::vector<std::pair<int, uint64_t>> kept;
    kept.reserve(source.order.size());
    for (size_t i = 0; i < source.order_count; ++i) {
      const auto& entry = source.order[(source.order_head + i) % source.order.size()];
      if (source.arrival[entry.first] == entry.second) kept.push_back(entry);
    }
    std::copy(kept.begin(), kept.end(), source.order.begin());
    source.order_head = 0;
    source.order_count = kept.size();
  }
  size_t tail = (source.order_head + source.order_count) % source.order.size();
  source.order[tail] = {header.seq, cycle};
  ++source.order_count;
  waiting_mask_ |= uint64_t{1} << header.src;
}

// Timeout skips for every source, then one release per cycle, taking the sources in turn
void ReorderMeter::tick(uint64_t cycle) {
  uint64_t ready = 0;
  uint64_t mask = waiting_mask_;
  while (mask) {
    int src = __builtin_ctzll(mask);
    mask &= mask - 1;
    Source& source = sources_[src];
    if (settle(source, cycle)) {
      ready |= uint64_t{1} << src;
    } else if (source.waiting == 0) {
      waiting_mask_ &= ~(uint64_t{1} << src);
    }
  }
  if (!ready) return;

  uint64_t after = pointer_ >= bcf::kNodes ? 0 : ready & (~uint64_t{0} << pointer_);
  int src = __builtin_ctzll(after ? after : ready);
  release(sources_[src], cycle);
  pointer_ = src + 1;
}

uint64_t ReorderMeter::longest_after(uint64_t cycle) const {
  for (const Watch& watch : watches_) {
    if (watch.cycle == cycle) return watch.longest;
  }
  return 0;
}

}  // namespace tb
