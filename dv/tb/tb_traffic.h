// Traffic generators of the command-line traffic kinds
#ifndef TB_TRAFFIC_H
#define TB_TRAFFIC_H

#include <cstdint>
#include <deque>
#include <vector>

#include "bcf_model.h"
#include "tb_options.h"
#include "tb_random.h"

namespace tb {

// Measurement groups of offered packets
enum Group : int { kGroupUniform = 0, kGroupHot = 1, kGroupOther = 2, kGroupMcast = 3 };

// A Poisson stream of packets from one source, with its load in ingress beats per cycle
struct Stream {
  double load = 0;
  std::vector<int> nodes;
  std::vector<int> ports;
  std::vector<int> classes;
  int min_len = 64;
  int max_len = 9216;
  int group = kGroupUniform;
  bool mcast = false;
  std::vector<int> mcast_groups;
  double idle = 0;
  uint64_t next = 0;
};

// A packet planned ahead by a directed traffic kind
struct Planned {
  int dst = 0;
  int port = 0;
  int tc = 0;
  int len = 64;
};

class Traffic {
 public:
  // Start of the class 7 sources of strictidle traffic, after the class 0 packet's first grant
  static constexpr uint64_t kStrictDelay = 300;

  Traffic(const Options& options, uint64_t seed);

  void start(uint64_t cycle);
  void stop() { running_ = false; }
  bool running() const { return running_; }

  // A packet for source n when one of its streams is due; the caller offers it only if the ingress is free
  bool due(int n, uint64_t cycle) const { return running_ && cycle >= next_[n]; }
  bcf::Packet make(int n, uint64_t cycle, int* group);

  // Node n is quiet in this cycle: it offers no packet and no packet is made toward it
  bool quiet(int n, uint64_t cycle) const {
    return n == quiet_node_ && cycle >= origin_ + quiet_from_ && cycle < origin_ + quiet_to_;
  }

  // The ingress of source n takes the packet's beats until this cycle
  void taken(int n, uint64_t ingress_free);

  double hot_port_load() const { return hot_port_load_; }

  // Multicast groups in use and their node masks, the same in every adapter
  const std::vector<std::pair<int, uint64_t>>& groups() const { return groups_; }
  const std::vector<Stream>& streams(int n) const { return streams_[n]; }

 private:
  void refresh_next(int n);
  bcf::Packet build(int n, int dst, int port, int tc, int len, uint64_t cycle, int chosen, int kind, int* group);
  void make_groups(const Options& options);
  void plan(int n, int dst, int port, int tc, int len) { plans_[n].push_back({dst, port, tc, len}); }

  std::vector<std::vector<Stream>> streams_;
  std::vector<uint64_t> plan_next_;
  std::vector<double> plan_load_;
  bool planned_ = false;
  std::vector<uint64_t> next_;
  std::vector<int> pending_stream_;
  std::vector<int> pending_beats_;
  std::vector<std::deque<Planned>> plans_;
  std::vector<uint64_t> plan_delay_;

  // Packets of an incast, offered back to back ahead of the streams from burst_at_ on
  std::vector<std::deque<Planned>> bursts_;
  std::vector<uint64_t> burst_next_;
  uint64_t burst_at_ = 0;
  uint64_t burst_offset_ = 0;
  Rng rng_;
  uint64_t next_id_ = 1;
  static constexpr int kBurst = -2;
  bool running_ = false;
  uint64_t origin_ = 0;
  int quiet_node_ = -1;
  uint64_t quiet_from_ = 0;
  uint64_t quiet_to_ = 0;
  double hot_port_load_ = 0;
  std::vector<std::pair<int, uint64_t>> groups_;
};

}  // namespace tb

#endif
