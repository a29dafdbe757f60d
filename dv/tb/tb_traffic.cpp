// Traffic generators: uniform, hotspot and single-VOQ streams
#include "tb_traffic.h"

#include <algorithm>

namespace tb {

namespace {

// PORT_RATE for 100 Gb/s, in 1/65,536 of a beat per cycle
constexpr double kHotPortRate = 14222.0 / 65536.0;

// Groups of random multicast traffic
constexpr int kRandomGroups = 32;

std::vector<int> count_up(int count) {
  std::vector<int> values(static_cast<size_t>(count));
  for (int i = 0; i < count; ++i) values[i] = i;
  return values;
}

}  // namespace

Traffic::Traffic(const Options& options, uint64_t seed)
    : streams_(static_cast<size_t>(options.nodes)),
      plan_load_(static_cast<size_t>(options.nodes), 1.0),
      next_(static_cast<size_t>(options.nodes), ~uint64_t{0}),
      pending_stream_(static_cast<size_t>(options.nodes), -1),
      pending_beats_(static_cast<size_t>(options.nodes), 0),
      plans_(static_cast<size_t>(options.nodes)),
      plan_delay_(static_cast<size_t>(options.nodes), 0),
      bursts_(static_cast<size_t>(options.nodes)),
      burst_next_(static_cast<size_t>(options.nodes), 0),
      rng_(seed) {
  const TrafficSpec& spec = options.traffic;
  quiet_node_ = spec.quiet_node;
  quiet_from_ = spec.quiet_from;
  quiet_to_ = spec.quiet_to;
  const int nodes = options.nodes;
  const int dut = options.dut_node;
  std::vector<int> all_nodes = count_up(nodes);
  std::vector<int> remotes;
  for (int n = 0; n < nodes; ++n) {
    if (n != dut) remotes.push_back(n);
  }

  Stream base;
  base.ports = count_up(bcf::kPorts);
  base.classes = count_up(options.classes);
  base.min_len = spec.min_len;
  base.max_len = spec.max_len;

  make_groups(options);
  Stream multicast = base;
  multicast.mcast = true;
  multicast.classes = {spec.mcast_tc};
  multicast.min_len = spec.mcast_min_len;
  multicast.max_len = spec.mcast_max_len;
  multicast.nodes = {0};
  for (const auto& entry : groups_) multicast.mcast_groups.push_back(entry.first);

  switch (spec.kind) {
    case TrafficKind::mcast: {
      multicast.load = spec.mcast_load;
      streams_[dut].push_back(multicast);
      break;
    }
    case TrafficKind::uniform: {
      // Without background traffic a remote adapter offers only its share toward the DUT, so the DUT's
      // egress sees the same load as in a fully loaded system.
      // In mesh mode a node cannot reach itself
      Stream from_dut = base;
      from_dut.load = spec.load;
      from_dut.nodes = options.mesh ? remotes : all_nodes;
      streams_[dut].push_back(from_dut);
      for (int n : remotes) {
        Stream stream = base;
        stream.load = spec.background ? spec.load : spec.load / nodes;
        stream.nodes = spec.background ? all_nodes : std::vector<int>{dut};
        streams_[n].push_back(stream);
      }
      burst_offset_ = spec.incast_at;
      auto length = [&] {
        return static_cast<int>(rng_.range(static_cast<uint64_t>(spec.min_len), static_cast<uint64_t>(spec.max_len)));
      };
      if (spec.incast == TrafficSpec::Incast::remote) {
        for (int n : remotes) {
          for (int p = 0; p < bcf::kPorts; ++p) {
            for (int c = 0; c < options.classes; ++c) bursts_[n].push_back({dut, p, c, length()});
          }
        }
      } else if (spec.incast == TrafficSpec::Incast::dut) {
        for (int d : from_dut.nodes) {
          for (int p = 0; p < bcf::kPorts; ++p) {
            for (int c = 0; c < options.classes; ++c) bursts_[dut].push_back({d, p, c, length()});
          }
        }
      }
      if (spec.mcast_load > 0) {
        multicast.load = spec.mcast_load;
        streams_[dut].push_back(multicast);
        for (int n : remotes) {
          multicast.load = spec.background ? spec.mcast_load : spec.mcast_load / nodes;
          streams_[n].push_back(multicast);
        }
      }
      break;
    }
    case TrafficKind::hotspot: {
      hot_port_load_ = kHotPortRate;
      Stream from_dut = base;
      from_dut.load = spec.load;
      from_dut.nodes = remotes;
      streams_[dut].push_back(from_dut);

      std::vector<int> other_ports;
      for (int p = 0; p < bcf::kPorts; ++p) {
        if (p != spec.port) other_ports.push_back(p);
      }
      for (size_t i = 0; i < remotes.size(); ++i) {
        int n = remotes[i];
        if (static_cast<int>(i) < spec.sources) {
          Stream hot = base;
          hot.load = spec.oversubscription * kHotPortRate / spec.sources;
          hot.nodes = {dut};
          hot.ports = {spec.port};
          hot.classes = {spec.tc};
          hot.group = kGroupHot;
          streams_[n].push_back(hot);
        }
        Stream other = base;
        other.load = spec.load * (1.0 - kHotPortRate) / static_cast<double>(remotes.size());
        other.nodes = {dut};
        other.ports = other_ports;
        other.group = kGroupOther;
        streams_[n].push_back(other);
      }
      break;
    }
    case TrafficKind::single: {
      Stream stream = base;
      stream.load = spec.load;
      stream.nodes = {spec.into_dut ? dut : spec.node};
      stream.ports = {spec.port};
      stream.classes = {spec.tc};
      streams_[spec.into_dut ? spec.node : dut].push_back(stream);
      break;
    }

    // Every VOQ of the DUT and every flow into it gets one packet at once, back to back at the ingress
    case TrafficKind::all_voqs: {
      planned_ = true;
      for (int d = 0; d < nodes; ++d) {
        for (int p = 0; p < bcf::kPorts; ++p) {
          for (int c = 0; c < options.classes; ++c) {
            plan(dut, d, p, c, static_cast<int>(rng_.range(spec.min_len, spec.max_len)));
            if (d != dut) plan(d, dut, p, c, static_cast<int>(rng_.range(spec.min_len, spec.max_len)));
          }
        }
      }
      break;
    }

    // One 9,216-byte packet of class 0 from node 1, then, once its first grant is out, eight sources of
    // class 7 on the same port, which is strict, so the class 0 packet waits open without credit
    case TrafficKind::strict_idle: {
      planned_ = true;
      int first = dut == 1 ? 0 : 1;
      plan(first, dut, spec.port, 0, bcf::kPacketMax);
      for (int n = 0, sources = 0; n < nodes && sources < 8; ++n) {
        if (n == dut || n == first) continue;
        ++sources;
        plan_delay_[n] = kStrictDelay;
        for (int k = 0; k < spec.repeats; ++k) plan(n, dut, spec.port, 7, bcf::kPacketMax);
      }
      break;
    }

    // One VOQ each way between the DUT and node 1. A 236-byte packet fills a cell exactly, a 9,216-byte
    // packet that starts a cell spans 39 cells and leaves 140 bytes, which a 136-byte packet fills.
    case TrafficKind::boundary: {
      planned_ = true;
      plan_load_.assign(plan_load_.size(), spec.load);
      int peer = dut == 1 ? 0 : 1;
      for (int side = 0; side < 2; ++side) {
        int from = side == 0 ? dut : peer;
        int to = side == 0 ? peer : dut;
        plan(from, to, spec.port, spec.tc, 236);
        for (int k = 0; k < spec.repeats; ++k) {
          plan(from, to, spec.port, spec.tc, bcf::kPacketMax);
          plan(from, to, spec.port, spec.tc, 136);
        }
      }
      break;
    }

    // Packets into the DUT from its first peer, and from the DUT to itself and to that peer, each source's
    // packets spread evenly over the vectors' span
    case TrafficKind::vectors: {
      planned_ = true;
      int peer = dut == 0 ? 1 : 0;
      double span = static_cast<double>(spec.vector_period) * spec.vector_count;
      std::vector<uint64_t> beats(static_cast<size_t>(nodes), 0);
      auto spread = [&](int from, int to, int count, int min_len, int max_len) {
        for (int k = 0; k < count; ++k) {
          int len = static_cast<int>(rng_.range(static_cast<uint64_t>(min_len), static_cast<uint64_t>(max_len)));
          int port = static_cast<int>(rng_.next() % bcf::kPorts);
          int tc = static_cast<int>(rng_.next() % static_cast<uint64_t>(options.classes));
          plan(from, to, port, tc, len);
          beats[from] += static_cast<uint64_t>((len + bcf::kBeatBytes - 1) / bcf::kBeatBytes);
        }
        if (beats[from]) plan_load_[from] = std::min(1.0, static_cast<double>(beats[from]) / span);
      };
      spread(peer, dut, spec.remote_packets, 200, 1500);
      spread(dut, dut, spec.self_packets, 64, 600);
      spread(dut, peer, spec.out_packets, 200, 1500);
      break;
    }

    // No packets: the harness injects the peer's control cell itself
    case TrafficKind::late_class: {
      planned_ = true;
      break;
    }
  }
  if (options.system > 1) {
    // Every adapter of a system is a DUT and offers the full load to every node
    for (int n = 0; n < nodes; ++n) {
      streams_[n].clear();
      Stream stream = base;
      stream.load = spec.load;
      stream.nodes = all_nodes;
      streams_[n].push_back(stream);
    }
  }
}

// Random groups take fanout distinct nodes each, the sending node possibly among them. The directed groups
// are one remote node, every node, or the DUT with three others.
void Traffic::make_groups(const Options& options) {
  const TrafficSpec& spec = options.traffic;
  bool wanted = spec.kind == TrafficKind::mcast || (spec.kind == TrafficKind::uniform && spec.mcast_load > 0);
  if (!wanted) return;
  int nodes = options.nodes;
  int dut = options.dut_node;
  auto pick_id = [&]() {
    while (true) {
      int id = static_cast<int>(rng_.range(0, bcf::kGroups - 1));
      bool used = false;
      for (const auto& entry : groups_) used = used || entry.first == id;
      if (!used) return id;
    }
  };
  auto pick_nodes = [&](uint64_t mask, int count) {
    int wanted_nodes = std::min(count, nodes);
    while (__builtin_popcountll(mask) < wanted_nodes) mask |= uint64_t{1} << rng_.range(0, static_cast<uint64_t>(nodes - 1));
    return mask;
  };
  uint64_t everyone = nodes == 64 ? ~uint64_t{0} : (uint64_t{1} << nodes) - 1;
  if (spec.kind == TrafficKind::uniform || spec.groups == GroupKind::random) {
    for (int g = 0; g < kRandomGroups; ++g) groups_.push_back({pick_id(), pick_nodes(0, spec.fanout)});
    return;
  }
  uint64_t mask = 0;
  switch (spec.groups) {
    case GroupKind::one: {
      int node = static_cast<int>(rng_.range(0, static_cast<uint64_t>(nodes - 2)));
      mask = uint64_t{1} << (node >= dut ? node + 1 : node);
      break;
    }
    case GroupKind::all: mask = everyone; break;
    case GroupKind::self: mask = pick_nodes(uint64_t{1} << dut, 4); break;
    case GroupKind::random: break;
  }
  // An isolated node takes the place of the random node of a one-node group and joins the others
  for (const FaultSpec& fault : options.faults) {
    if (fault.type != FaultType::isolate) continue;
    mask = spec.groups == GroupKind::one ? uint64_t{1} << fault.source : mask | uint64_t{1} << fault.source;
  }
  groups_.push_back({pick_id(), mask});
}

void Traffic::refresh_next(int n) {
  uint64_t next = ~uint64_t{0};
  if (planned_) {
    if (!plans_[n].empty()) next = plan_next_[n];
    next_[n] = next;
    return;
  }
  for (const Stream& stream : streams_[n]) next = std::min(next, stream.next);
  if (!bursts_[n].empty()) next = std::min(next, std::max(burst_at_, burst_next_[n]));
  next_[n] = next;
}

void Traffic::start(uint64_t cycle) {
  running_ = true;
  origin_ = cycle;
  burst_at_ = cycle + burst_offset_;
  plan_next_.assign(streams_.size(), cycle);
  for (size_t n = 0; n < streams_.size(); ++n) plan_next_[n] += plan_delay_[n];
  for (size_t n = 0; n < streams_.size(); ++n) {
    for (Stream& stream : streams_[n]) {
      // Spread the first packets so the sources do not start in step
      double period = static_cast<double>(stream.min_len + stream.max_len) / 256.0 / stream.load;
      stream.next = cycle + static_cast<uint64_t>(rng_.unit() * period);
    }
    refresh_next(static_cast<int>(n));
  }
}

bcf::Packet Traffic::make(int n, uint64_t cycle, int* group) {
  if (planned_) {
    Planned next = plans_[n].front();
    plans_[n].pop_front();
    return build(n, next.dst, next.port, next.tc, next.len, cycle, -1, kGroupUniform, group);
  }
  if (!bursts_[n].empty() && cycle >= burst_at_ && cycle >= burst_next_[n]) {
    Planned next = bursts_[n].front();
    bursts_[n].pop_front();
    return build(n, next.dst, next.port, next.tc, next.len, cycle, kBurst, kGroupUniform, group);
  }
  std::vector<Stream>& list = streams_[n];
  int chosen = 0;
  for (size_t s = 1; s < list.size(); ++s) {
    if (list[s].next < list[chosen].next) chosen = static_cast<int>(s);
  }
  const Stream& stream = list[chosen];
  int dst = stream.nodes[rng_.next() % stream.nodes.size()];
  if (quiet(dst, cycle) && stream.nodes.size() > 1) {
    while (dst == quiet_node_) dst = stream.nodes[rng_.next() % stream.nodes.size()];
  }
  int port = stream.ports[rng_.next() % stream.ports.size()];
  int tc = stream.classes[rng_.next() % stream.classes.size()];
  int len = static_cast<int>(rng_.range(static_cast<uint64_t>(stream.min_len), static_cast<uint64_t>(stream.max_len)));
  if (!stream.mcast) return build(n, dst, port, tc, len, cycle, chosen, stream.group, group);
  int id = stream.mcast_groups[rng_.next() % stream.mcast_groups.size()];
  bcf::Packet packet = build(n, dst, port, tc, len, cycle, chosen, kGroupMcast, group);
  packet.mcast = true;
  packet.group = id;
  return packet;
}

bcf::Packet Traffic::build(int n, int dst, int port, int tc, int len, uint64_t cycle, int chosen, int kind, int* group) {
  bcf::Packet packet;
  packet.id = next_id_++;
  packet.src = n;
  packet.dst = dst;
  packet.port = port;
  packet.tc = tc;
  packet.dp = static_cast<int>(rng_.next() & 3);
  packet.offered_cycle = cycle;
  packet.data.resize(static_cast<size_t>(len));
  for (int k = 0; k < len; k += 8) {
    uint64_t word = k == 0 ? packet.id : rng_.next();
    for (int b = 0; b < 8 && k + b < len; ++b) packet.data[k + b] = static_cast<uint8_t>(word >> (8 * b));
  }

  pending_stream_[n] = chosen;
  pending_beats_[n] = (len + bcf::kBeatBytes - 1) / bcf::kBeatBytes;
  *group = kind;
  return packet;
}

void Traffic::taken(int n, uint64_t ingress_free) {
  if (planned_) {
    double idle = pending_beats_[n] * (1.0 / plan_load_[n] - 1.0);
    plan_next_[n] = ingress_free + static_cast<uint64_t>(idle);
    refresh_next(n);
    return;
  }
  int chosen = pending_stream_[n];
  if (chosen == kBurst) {
    burst_next_[n] = ingress_free;
    pending_stream_[n] = -1;
    refresh_next(n);
    return;
  }
  if (chosen < 0) return;
  Stream& stream = streams_[n][chosen];
  stream.idle += pending_beats_[n] * (1.0 / stream.load - 1.0) * rng_.exponential();
  uint64_t whole = static_cast<uint64_t>(stream.idle);
  stream.idle -= static_cast<double>(whole);
  stream.next = ingress_free + whole;
  pending_stream_[n] = -1;
  refresh_next(n);
}

}  // namespace tb
