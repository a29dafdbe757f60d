// Target measurements over offered and delivered packets
#include <algorithm>
#include <cmath>
#include <map>
#include <set>
#include <tuple>

#include "bcf_model.h"

namespace bcf {

void Stats::offered(const Packet& p, uint64_t cycle) {
  offered_.push_back({p.id, p.src, p.dst, p.port, p.tc, p.data.size(), cycle, 0});
}

void Stats::delivered(const Packet& p, uint64_t cycle) {
  delivered_.push_back({p.id, p.src, p.dst, p.port, p.tc, p.data.size(), p.offered_cycle, cycle});
}

void Stats::reorder_waits(const std::vector<uint64_t>& histogram) {
  if (waits_.size() < histogram.size()) waits_.resize(histogram.size());
  for (size_t i = 0; i < histogram.size(); ++i) waits_[i] += histogram[i];
}

// Delivered bytes over offered bytes, both counted inside [from, to)
double Stats::throughput(uint64_t from, uint64_t to) const {
  double offered = 0;
  double delivered = 0;
  for (const Record& r : offered_) {
    if (r.offered >= from && r.offered < to) offered += static_cast<double>(r.bytes);
  }
  for (const Record& r : delivered_) {
    if (r.delivered >= from && r.delivered < to) delivered += static_cast<double>(r.bytes);
  }
  return offered > 0 ? delivered / offered : 0.0;
}

uint64_t Stats::reorder_wait_percentile(double fraction) const {
  uint64_t total = 0;
  for (uint64_t count : waits_) total += count;
  if (total == 0) return 0;
  uint64_t target = static_cast<uint64_t>(std::ceil(fraction * static_cast<double>(total)));
  uint64_t seen = 0;
  for (size_t wait = 0; wait < waits_.size(); ++wait) {
    seen += waits_[wait];
    if (seen >= target) return wait;
  }
  return waits_.size() - 1;
}

uint64_t Stats::flows_served() const {
  std::set<std::tuple<int, int, int, int>> flows;
  for (const Record& r : delivered_) flows.insert({r.src, r.dst, r.port, r.tc});
  return flows.size();
}

// Share of each source in the bytes delivered to one port, per window
std::vector<std::map<int, double>> Stats::shares(int dst, int port, uint64_t from, uint64_t to,
                                                 uint64_t window) const {
  std::vector<std::map<int, double>> result;
  if (window == 0 || to <= from) return result;
  size_t windows = static_cast<size_t>((to - from) / window);
  std::vector<std::map<int, double>> bytes(windows);
  for (const Record& r : delivered_) {
    if (r.dst != dst || r.port != port || r.delivered < from) continue;
    size_t index = static_cast<size_t>((r.delivered - from) / window);
    if (index < windows) bytes[index][r.src] += static_cast<double>(r.bytes);
  }
  for (auto& counts : bytes) {
    double total = 0;
    for (const auto& entry : counts) total += entry.second;
    std::map<int, double> share;
    for (const auto& entry : counts) share[entry.first] = total > 0 ? entry.second / total : 0.0;
    result.push_back(share);
  }
  return result;
}

// Largest relative distance of a source's share from 1/sources over every window
double Stats::share_error(int dst, int port, int sources, uint64_t from, uint64_t to, uint64_t window) const {
  double worst = 0;
  for (const auto& shares_in_window : shares(dst, port, from, to, window)) {
    if (static_cast<int>(shares_in_window.size()) < sources) worst = std::max(worst, 1.0);
    for (const auto& entry : shares_in_window)
      worst = std::max(worst, std::fabs(entry.second * sources - 1.0));
  }
  return worst;
}

// Longest delivery gap of a source and destination pair in the 20,000 cycles after a fault, over the
// pairs that delivered in the 1,000 cycles before it. A lost cell stops the whole window of its source,
// so the gap shows the stall, while the sparse deliveries of a single VOQ would mostly show latency.
uint64_t Stats::resume_time(uint64_t fault_cycle) const {
  std::map<std::pair<int, int>, std::vector<uint64_t>> times;
  for (const Record& r : delivered_) {
    if (r.delivered + 1000 >= fault_cycle && r.delivered < fault_cycle + 20000)
      times[{r.src, r.dst}].push_back(r.delivered);
  }
  uint64_t worst = 0;
  for (auto& entry : times) {
    std::vector<uint64_t>& cycles = entry.second;
    std::sort(cycles.begin(), cycles.end());
    if (cycles.front() >= fault_cycle) continue;
    for (size_t i = 1; i < cycles.size(); ++i) {
      if (cycles[i] >= fault_cycle) worst = std::max(worst, cycles[i] - std::max(cycles[i - 1], fault_cycle));
    }
  }
  return worst;
}

}  // namespace bcf
