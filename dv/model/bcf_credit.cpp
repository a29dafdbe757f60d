// Credit scheduler of the model adapter
#include <algorithm>
#include <limits>

#include "bcf_adapter.h"

namespace bcf {

namespace {

int port_of(int flow) { return (flow % kLocalVoqs) / kClasses; }
int class_of(int flow) { return flow % kClasses; }

}  // namespace

// Grant size a flow asks for now, 0 when it may not be granted. A normal flow stops once the cells granted
// since its latest report cover the backlog of that report, unless that backlog was the saturated 511, which
// stands for 511 cells or more. When a vector made the flow normal we know only that the backlog was at
// least SLOW_THRESHOLD.
int Adapter::Impl::grant_size(const Flow& flow) const {
  int credit = cfg.credit_cells();
  switch (flow.status) {
    case Status::off:
      return 0;
    case Status::normal: {
      if (flow.outstanding + credit > static_cast<int>(cfg.flow_limit)) return 0;
      if (flow.backlog_known && flow.backlog >= 511) return credit;
      int in_flight = (flow.grant_count - flow.reported_received) & 1023;
      int backlog = flow.backlog_known ? flow.backlog : static_cast<int>(cfg.slow_threshold);
      return in_flight < backlog ? credit : 0;
    }
    case Status::slow:
      if (flow.outstanding > 0 && now < flow.last_grant + cfg.reorder_timeout) return 0;
      return flow.backlog_known ? std::min(std::max(flow.backlog, 1), credit) : 1;
  }
  return 0;
}

void Adapter::Impl::unlist(int index) {
  Flow& flow = flows[index];
  if (!flow.listed) return;
  CreditPort& port = ports[port_of(index)];
  port.listed[class_of(index)]--;
  port.listed_total--;
  listed_total--;
  flow.listed = false;
  flow.generation++;
  flow.deficit = 0;
  flow.fresh = false;
}

// A flow that may be granted sits in the round-robin list of its port and class, and also in the open list
// while it has an open packet. Entries left behind by a flow that leaves are skipped by their generation.
void Adapter::Impl::refresh_flow(int index) {
  Flow& flow = flows[index];
  CreditPort& port = ports[port_of(index)];
  int tc = class_of(index);
  int cells = grant_size(flow);
  if (cells > 0 && !flow.listed) {
    flow.listed = true;
    flow.generation++;
    port.drr_list[tc].push_back({index, flow.generation});
    port.listed[tc]++;
    port.listed_total++;
    listed_total++;
  } else if (cells == 0) {
    unlist(index);
  }
  bool want_open = cells > 0 && flow.open;
  if (want_open != flow.open_listed) {
    flow.open_listed = want_open;
    flow.open_generation++;
    if (want_open) port.open_list[tc].push_back({index, flow.open_generation});
  }
  if (cells == 0 && flow.status == Status::slow && flow.outstanding > 0)
    slow_timers.push({flow.last_grant + cfg.reorder_timeout, index});
}

void Adapter::Impl::credit_timers() {
  while (!slow_timers.empty() && slow_timers.top().first <= now) {
    int index = slow_timers.top().second;
    slow_timers.pop();
    refresh_flow(index);
  }
}

// A grant-count snapshot is taken at every CONTROL_BOUND boundary, so the older copy is 1 to 2 bounds
// old when a report is compared with it
void Adapter::Impl::advance_copy(Flow& flow) {
  uint64_t epoch = now / std::max<uint32_t>(1, cfg.control_bound);
  if (epoch == flow.epoch) return;
  if (epoch == flow.epoch + 1) {
    flow.old_copy = flow.snapshot;
    flow.since_old = flow.since_snapshot;
  } else {
    flow.old_copy = flow.grant_count;
    flow.since_old = 0;
  }
  flow.snapshot = flow.grant_count;
  flow.since_snapshot = 0;
  flow.epoch = epoch;
}

// A report whose received count runs ahead of the grant count (a grant written off as lost arrived after
// all) resynchronizes the counts to it. A report more than 512 cells behind, which a flow with more than
// 512 cells outstanding can send, also looks ahead modulo 1,024, and the outstanding tells the two apart.
// Otherwise a gap behind the older copy is a loss.
void Adapter::Impl::received_report(int index, int received) {
  Flow& flow = flows[index];
  advance_copy(flow);
  flow.reported_received = received;
  int ahead = (received - flow.grant_count) & 1023;
  if (ahead >= 1 && ahead <= 511 && ahead + flow.outstanding < 1024 && flow.since_old < 512) {
    flow.grant_count = received;
    flow.old_copy = received;
    flow.snapshot = received;
    count(EGR_RESYNCS);
    return;
  }
  int lost = (flow.old_copy - received) & 1023;
  if (lost >= 1 && lost <= 511 && lost <= flow.outstanding && flow.since_old < 512) {
    write_off(index, lost, EGR_LOST_GRANTS);
    flow.grant_count = (flow.grant_count - lost) & 1023;
    flow.old_copy = (flow.old_copy - lost) & 1023;
    flow.snapshot = (flow.snapshot - lost) & 1023;
  }
}

void Adapter::Impl::write_off(int index, int cells, Counter reason) {
  Flow& flow = flows[index];
  cells = std::min(cells, flow.outstanding);
  if (cells <= 0) return;
  CreditPort& port = ports[port_of(index)];
  flow.outstanding -= cells;
  port.credit.outstanding -= cells;
  port.credit.written_off += static_cast<uint64_t>(cells);
  reserved_total -= cells;
  count(reason);
  outstanding_fell(index);
}

// When a flow's outstanding falls to 0 the room set aside for it without an open packet ends, and so does a
// reserve it won as the waiting flow, since its credit came back unused. Without this the room of a returned
// grant would stay claimed for good. A covered slow flow turns off, as if an off message had arrived.
void Adapter::Impl::outstanding_fell(int index) {
  Flow& flow = flows[index];
  if (flow.outstanding > 0) return;
  CreditPort& port = ports[port_of(index)];
  if (flow.set_aside) {
    flow.set_aside = false;
    if (!flow.open) port.claimants.erase(index);
  }
  if (!flow.open && port.owner == index) port.owner = -1;
  if (flow.covered) {
    flow.covered = false;
    flow.status = Status::off;
  }
}

// A return applies the difference between its total and the flow's returned count. A repeat (0) and a
// stale total that an older return overtook (512 or more) change nothing. After a backstop write-off the
// count is unknown, since the source's total still holds the returns that were lost, so the next return
// takes only its own cells and a repeat only sets the count.
void Adapter::Impl::credit_returned(int index, int message_cells, int total) {
  Flow& flow = flows[index];
  int cells = (total - flow.returned) & 1023;
  if (flow.returned_unknown) {
    flow.returned_unknown = false;
    flow.returned = total;
    cells = message_cells;
  }
  if (cells == 0) return;
  if (cells >= 512) {
    count(EGR_STALE_RETURNS);
    return;
  }
  flow.returned = total;
  int taken = std::min(cells, flow.outstanding);
  CreditPort& port = ports[port_of(index)];
  flow.outstanding -= taken;
  port.credit.outstanding -= taken;
  port.credit.returned += static_cast<uint64_t>(taken);
  reserved_total -= taken;
  count(EGR_EXCESS_RETURN, static_cast<uint64_t>(cells - taken));
  flow.last_activity = now;
  outstanding_fell(index);
}

// Status, vector and return messages from source src
void Adapter::Impl::credit_message(int src, const Message& msg) {
  if (!node_in_range(src)) return;
  if (msg.kind == MsgKind::vector) {
    const VectorEntry* entries[2] = {&msg.even, &msg.odd};
    for (int half = 0; half < 2; ++half) {
      int index = src * kLocalVoqs + 2 * msg.index + half;
      Flow& flow = flows[index];
      if (entries[half]->status != flow.status) {
        flow.status = entries[half]->status;
        flow.backlog_known = false;
        flow.covered = false;
      }
      received_report(index, entries[half]->received);
      refresh_flow(index);
    }
    return;
  }

  int index = src * kLocalVoqs + msg.port * kClasses + msg.tc;
  Flow& flow = flows[index];
  if (msg.kind == MsgKind::status) {
    flow.status = msg.status;
    flow.backlog_known = true;
    flow.backlog = msg.backlog;
    flow.covered = false;
    received_report(index, msg.received);
  } else if (msg.kind == MsgKind::ret) {
    credit_returned(index, msg.cells, msg.total);
  }
  refresh_flow(index);
}

// A data cell that passed the incarnation and destination checks
void Adapter::Impl::consume(int index) {
  Flow& flow = flows[index];
  CreditPort& port = ports[port_of(index)];
  if (flow.outstanding <= 0) {
    port.credit.late++;
    return;
  }
  flow.outstanding--;
  port.credit.outstanding--;
  port.credit.consumed++;
  reserved_total--;
  flow.last_activity = now;

  outstanding_fell(index);
  refresh_flow(index);
}

// Freed store cells refill the reserve of their port first
void Adapter::Impl::store_changed(int p, int delta) {
  CreditPort& port = ports[p];
  if (delta > 0) {
    port.credit.store_used += delta;
    reserved_total += delta;
    return;
  }
  port.credit.store_used--;
  if (port.credit.reserve < kPacketMaxCells) {
    port.credit.reserve++;
  } else {
    reserved_total--;
  }
}

void Adapter::Impl::packet_opened(int index, int need) {
  Flow& flow = flows[index];
  flow.open = true;
  flow.need = need;
  flow.set_aside = false;
  ports[port_of(index)].claimants.insert(index);
  refresh_flow(index);
}

void Adapter::Impl::packet_need(int index, int need) { flows[index].need = need; }

void Adapter::Impl::packet_closed(int index) {
  Flow& flow = flows[index];
  CreditPort& port = ports[port_of(index)];
  flow.open = false;
  flow.need = 0;
  if (!flow.set_aside) port.claimants.erase(index);
  if (port.owner == index) port.owner = -1;
  refresh_flow(index);
}

int Adapter::Impl::claim(int index) const {
  const Flow& flow = flows[index];
  int need = flow.open ? flow.need : (flow.set_aside ? kPacketMaxCells : 0);
  return std::max(0, need - flow.outstanding);
}

// Room that a flow without an open packet, refused at the head of its class, holds against the others
// until it is granted. A waiting flow that left its list or opened a packet gives it up.
int64_t Adapter::Impl::waiting_claim(int p, int index) {
  CreditPort& port = ports[p];
  if (port.waiting < 0 || port.waiting == index) return 0;
  const Flow& flow = flows[port.waiting];
  if (!flow.listed || flow.open || grant_size(flow) == 0) {
    port.waiting = -1;
    return 0;
  }
  if (flow.set_aside) return 0;
  return std::max(0, kPacketMaxCells - flow.outstanding);
}

// Store gate for a flow with an open packet, which can also draw on the reserve once it owns it. A grant
// that draws on the reserve is cut to the free room plus the reserve the packet may still take.
bool Adapter::Impl::gate_open(int index, int* cells, int* draw) {
  int p = port_of(index);
  CreditPort& port = ports[p];
  int64_t room = static_cast<int64_t>(cfg.port_share[p]) - port.credit.store_used - port.credit.outstanding -
                 port.credit.reserve - waiting_claim(p, index);
  int64_t global = static_cast<int64_t>(kStoreCells) - cfg.mcast_share - reserved_total;
  *draw = 0;
  if (room >= *cells && global >= *cells) return true;
  if (port.owner >= 0 && port.owner != index) return false;
  return draw_reserve(index, std::min<int64_t>(room, global), claim(index), cells, draw);
}

bool Adapter::Impl::draw_reserve(int index, int64_t free, int64_t need, int* cells, int* draw) {
  CreditPort& port = ports[port_of(index)];
  int64_t limit = std::min<int64_t>(port.credit.reserve, need);
  free = std::max<int64_t>(0, free);
  if (limit <= 0) return false;
  int size = static_cast<int>(std::min<int64_t>(*cells, free + limit));
  if (size <= 0) return false;
  *draw = static_cast<int>(std::max<int64_t>(0, size - free));
  *cells = size;
  return true;
}

// While no packet holds the reserve the waiting flow may take it, ahead of the open packets, for the packet
// it will open
bool Adapter::Impl::gate_waiting(int index, int* cells, int* draw) {
  int p = port_of(index);
  CreditPort& port = ports[p];
  *draw = 0;
  if (port.waiting != index || port.owner >= 0) return false;
  int64_t room = static_cast<int64_t>(cfg.port_share[p]) - port.credit.store_used - port.credit.outstanding -
                 port.credit.reserve;
  int64_t global = static_cast<int64_t>(kStoreCells) - cfg.mcast_share - reserved_total;
  int64_t need = std::max(0, kPacketMaxCells - flows[index].outstanding);
  return draw_reserve(index, std::min(room, global), need, cells, draw);
}

// A flow without an open packet needs room for a maximum-size packet after the claims of the others
bool Adapter::Impl::gate_other(int index, int cells) {
  int p = port_of(index);
  CreditPort& port = ports[p];
  int64_t room = static_cast<int64_t>(cfg.port_share[p]) - port.credit.store_used - port.credit.outstanding -
                 port.credit.reserve - waiting_claim(p, index);
  int64_t global = static_cast<int64_t>(kStoreCells) - cfg.mcast_share - reserved_total;
  if (room < cells || global < cells) return false;
  int64_t claims = 0;
  for (int other : port.claimants) {
    if (other != index) claims += claim(other);
  }
  int64_t own = flows[index].outstanding;
  return room + own - claims >= std::max<int64_t>(kPacketMaxCells, own + cells);
}

void Adapter::Impl::issue(int index, int cells, int draw) {
  Flow& flow = flows[index];
  int p = port_of(index);
  CreditPort& port = ports[p];
  advance_copy(flow);
  bool extra = flow.status == Status::slow && flow.outstanding > 0;
  if (flow.status == Status::slow && cells == (flow.backlog_known ? std::max(flow.backlog, 1) : 1)) flow.covered = true;
  flow.outstanding += cells;
  port.credit.outstanding += cells;
  port.credit.issued += static_cast<uint64_t>(cells);
  port.credit.reserve -= draw;
  reserved_total += cells - draw;
  if (draw > 0) port.owner = index;
  flow.grant_count = (flow.grant_count + cells) & 1023;
  flow.since_snapshot += cells;
  flow.since_old += cells;
  flow.last_grant = now;
  flow.last_activity = now;

  // The grant bucket pays 240 bytes per cell at issue
  int64_t cap = 16LL * kRateOne;
  port.bucket = std::min<int64_t>(
      cap, port.bucket + static_cast<int64_t>(cfg.port_rate[p]) * static_cast<int64_t>(now - port.bucket_time));
  port.bucket_time = now;
  port.bucket -= static_cast<int64_t>(cells) * kPayloadMax * (kRateOne / kBeatBytes);

  if (!flow.open) {
    flow.set_aside = true;
    port.claimants.insert(index);
  }
  owing.insert(index);
  message(index / kLocalVoqs, make_grant(p, class_of(index), cells));
  count(EGR_GRANTS);
  if (extra) count(EGR_EXTRA_GRANTS);
  refresh_flow(index);
}

// Within a class, flows share by deficit round robin with a quantum of the credit size. When the store gate
// refuses the flow at the head, only the flows with an open packet are served, in turn, and the head keeps
// its place and deficit.
bool Adapter::Impl::try_class(int p, int tc, int64_t budget, int* granted) {
  CreditPort& port = ports[p];
  auto& list = port.drr_list[tc];
  *granted = 0;
  size_t entries = list.size();
  for (size_t i = 0; i < 2 * entries + 1 && !list.empty(); ++i) {
    auto [index, generation] = list.front();
    Flow& flow = flows[index];
    if (generation != flow.generation || !flow.listed) {
      list.pop_front();
      continue;
    }
    int cells = grant_size(flow);
    if (!flow.fresh) {
      flow.deficit += cfg.credit_cells();
      flow.fresh = true;
    }
    if (cells == 0 || flow.deficit < cells) {
      list.pop_front();
      list.push_back({index, generation});
      flow.fresh = false;
      continue;
    }
    if (cells > budget) {
      *granted = -1;
      return false;
    }
    int draw = 0;
    bool allowed = flow.open ? gate_open(index, &cells, &draw) : gate_other(index, cells);
    if (!allowed && !flow.open) {
      waiting_claim(p, index);
      if (port.waiting < 0) port.waiting = index;
      allowed = gate_waiting(index, &cells, &draw);
    }
    if (!allowed) return try_open_alone(p, tc, budget, granted);
    if (port.waiting == index) port.waiting = -1;
    flow.deficit -= cells;
    if (flow.deficit < cells) {
      list.pop_front();
      list.push_back({index, generation});
      flow.fresh = false;
    }
    issue(index, cells, draw);
    *granted = cells;
    return true;
  }
  return false;
}

bool Adapter::Impl::try_open_alone(int p, int tc, int64_t budget, int* granted) {
  auto& open = ports[p].open_list[tc];
  size_t entries = open.size();
  for (size_t i = 0; i < entries && !open.empty(); ++i) {
    auto [index, generation] = open.front();
    open.pop_front();
    Flow& flow = flows[index];
    if (generation != flow.open_generation || !flow.open_listed) continue;
    open.push_back({index, generation});
    int cells = grant_size(flow);
    if (cells == 0) continue;
    if (cells > budget) {
      *granted = -1;
      return false;
    }
    int draw = 0;
    if (gate_open(index, &cells, &draw)) {
      flow.deficit -= cells;
      issue(index, cells, draw);
      *granted = cells;
      return true;
    }
  }
  return false;
}

// Within a port, strict classes go first from the highest and the others share by deficit round robin
bool Adapter::Impl::try_port(int p) {
  CreditPort& port = ports[p];
  int granted = 0;
  for (int tc = kClasses - 1; tc >= 0; --tc) {
    if (((cfg.class_strict >> tc) & 1) && port.listed[tc] > 0 &&
        try_class(p, tc, std::numeric_limits<int64_t>::max(), &granted))
      return true;
  }
  for (int step = 0; step < 2 * kClasses; ++step) {
    int tc = port.class_pointer;
    if (((cfg.class_strict >> tc) & 1) || port.listed[tc] == 0) {
      port.class_deficit[tc] = 0;
      port.class_pointer = (tc + 1) % kClasses;
      port.class_fresh = false;
      continue;
    }
    if (!port.class_fresh) {
      port.class_deficit[tc] += 16LL * std::max<uint32_t>(1, cfg.class_weight[tc]);
      port.class_fresh = true;
    }
    if (try_class(p, tc, port.class_deficit[tc], &granted)) {
      port.class_deficit[tc] -= granted;
      return true;
    }
    if (granted == 0) port.class_deficit[tc] = 0;
    port.class_pointer = (tc + 1) % kClasses;
    port.class_fresh = false;
  }
  return false;
}

// At most one grant per cycle, with ports in turn among those whose grant bucket is not negative
bool Adapter::Impl::pick_grant() {
  if (listed_total == 0 || !cfg.enable) return false;
  int64_t cap = 16LL * kRateOne;
  for (int step = 0; step < kPorts; ++step) {
    int p = (port_pointer + step) % kPorts;
    CreditPort& port = ports[p];
    if (port.listed_total == 0) continue;
    port.bucket = std::min<int64_t>(
        cap, port.bucket + static_cast<int64_t>(cfg.port_rate[p]) * static_cast<int64_t>(now - port.bucket_time));
    port.bucket_time = now;
    if (port.bucket < 0) continue;
    if (try_port(p)) {
      port_pointer = (p + 1) % kPorts;
      return true;
    }
  }
  return false;
}

// Backstop write-off of credit that saw no grant, consumption or return for WRITEOFF_LIMIT cycles
void Adapter::Impl::backstop_scan() {
  next_backstop_scan = now + 4096;
  for (auto it = owing.begin(); it != owing.end();) {
    Flow& flow = flows[*it];
    if (flow.outstanding <= 0) {
      it = owing.erase(it);
      continue;
    }
    if (now >= flow.last_activity + cfg.writeoff_limit) {
      int index = *it;
      write_off(index, flow.outstanding, EGR_BACKSTOP);
      flow.returned_unknown = true;
      it = owing.erase(it);
      refresh_flow(index);
      continue;
    }
    ++it;
  }
}

// At a restart of source P its outstanding is written off and its flows start over as off
void Adapter::Impl::peer_restart_credit(int node) {
  for (int local = 0; local < kLocalVoqs; ++local) {
    int index = node * kLocalVoqs + local;
    Flow& flow = flows[index];
    write_off(index, flow.outstanding, EGR_RESTART_WRITEOFFS);
    flow.grant_count = 0;
    flow.reported_received = 0;
    flow.returned = 0;
    flow.returned_unknown = false;
    flow.covered = false;
    flow.snapshot = 0;
    flow.old_copy = 0;
    flow.since_snapshot = 0;
    flow.since_old = 0;
    flow.status = Status::off;
    flow.backlog_known = false;
    flow.backlog = 0;
    if (flow.set_aside) {
      flow.set_aside = false;
      if (!flow.open) ports[port_of(index)].claimants.erase(index);
    }
    refresh_flow(index);
  }
}

}  // namespace bcf
