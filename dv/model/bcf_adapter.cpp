// Model adapter cycle loop and public entry points
#include <cstdio>
#include <sstream>
#include <stdexcept>

#include "bcf_adapter.h"

namespace bcf {

namespace {

struct CounterName {
  Counter counter;
  const char* name;
};

constexpr CounterName kCounterNames[] = {
    {ING_PACKETS, "ING:0000"},
    {ING_BYTES, "ING:0001"},
    {ING_GRANT_CELLS, "ING:0200"},
    {ING_GRANTS_DROPPED, "ING:0201"},
    {ING_RETURNED, "ING:0202"},
    {ING_RESTART_CLEARED, "ING:0203"},
    {ING_STATUS_SENT, "ING:0204"},
    {ING_VECTORS_SENT, "ING:0205"},
    {ING_MESSAGES_UNREADY, "ING:020D"},
    {ING_RETURNS_UNREADY, "ING:020E"},
    {ING_DATA_CELLS, "ING:0030"},
    {ING_JOB_STOPS, "ING:0033"},
    {ING_UNICAST_CELLS, "ING:0300"},
    {ING_MCAST_CELLS, "ING:0301"},
    {ING_MCAST_UNREADY, "ING:0302"},
    {ING_MCAST_EMPTY, "ING:0303"},
    {SPRAY_DATA_NO_CANDIDATE, "LINK:0C00"},
    {SPRAY_CTL_NO_CANDIDATE, "LINK:0C01"},
    {SPRAY_DATA_LINK_DOWN, "LINK:0C0C"},
    {SPRAY_CTL_LINK_DOWN, "LINK:0C0D"},
    {CTL_CELLS_SENT, "CTL:0000"},
    {CTL_MSGS_SENT, "CTL:0001"},
    {CTL_CELLS_RECEIVED, "CTL:0002"},
    {CTL_GRANTS, "CTL:0003"},
    {CTL_RETURNS, "CTL:0004"},
    {CTL_STATUS, "CTL:0005"},
    {CTL_VECTORS, "CTL:0006"},
    {CTL_STALE, "CTL:0007"},
    {CTL_WRONG_DST_INC, "CTL:0008"},
    {CTL_OTHER_NODE, "CTL:0009"},
    {CTL_BAD_LENGTH, "CTL:000A"},
    {CTL_MALFORMED, "CTL:000B"},
    {CTL_GATHER_FULL, "CTL:000C"},
    {CTL_RESTARTS, "CTL:000D"},
    {CTL_RESTART_DISCARDS, "CTL:000E"},
    {CTL_DISABLED, "CTL:000F"},
    {CTL_AGED, "CTL:0010"},
    {EGR_CELLS, "EGR:0000"},
    {EGR_WRONG_INC, "EGR:0001"},
    {EGR_OTHER_NODE, "EGR:0002"},
    {EGR_OUT_OF_RANGE, "EGR:0003"},
    {EGR_STALE, "EGR:0004"},
    {EGR_DUPLICATE, "EGR:0005"},
    {EGR_DISABLED, "EGR:0006"},
    {EGR_SKIP_TIMEOUT, "EGR:0007"},
    {EGR_SKIP_BEYOND, "EGR:0008"},
    {EGR_MCAST_FULL, "EGR:0009"},
    {EGR_STORE_FULL, "EGR:000A"},
    {EGR_RESTART_FREED, "EGR:000B"},
    {EGR_PACKETS, "EGR:0100"},
    {EGR_BYTES, "EGR:0101"},
    {EGR_MCAST_PACKETS, "EGR:0102"},
    {EGR_DISCARD_GAP, "EGR:0103"},
    {EGR_DISCARD_SEGMENT, "EGR:0104"},
    {EGR_DISCARD_IDLE, "EGR:0105"},
    {EGR_DISCARD_RESTART, "EGR:0106"},
    {EGR_GRANTS, "EGR:0200"},
    {EGR_LOST_GRANTS, "EGR:0201"},
    {EGR_BACKSTOP, "EGR:0202"},
    {EGR_EXTRA_GRANTS, "EGR:0203"},
    {EGR_EXCESS_RETURN, "EGR:0204"},
    {EGR_RESTART_WRITEOFFS, "EGR:0205"},
    {EGR_RESYNCS, "EGR:0206"},
    {EGR_STALE_RETURNS, "EGR:0207"},
    {CTL_RX_AGED, "CTL:0012"},
    {SPRAY_CTL_AGED, "LINK:0C0F"},
};

}  // namespace

void Adapter::Impl::tick(uint64_t cycle) {
  if (started && cycle < now) throw std::invalid_argument("bcf::Adapter: time runs backwards");
  started = true;
  now = cycle;

  process_frees();
  enqueue_arrivals();
  credit_timers();
  if (now >= next_backstop_scan) backstop_scan();
  if (now >= next_idle_scan) idle_scan();
  age_scan();
  update_ready();
  refresh_scan();
  release_scan();
  control_lanes();
  pick_grant();
  mcast_engine();
  schedule();
  spray();
  if (announce_ending) announce_scan();
  gather_scan();
  link_tick();
  update_ready();
}

void Adapter::Impl::export_counters() const {
  Counters& out = exported;
  out.named.clear();
  for (const auto& entry : kCounterNames) out.named[entry.name] = ctr[entry.counter];
  for (int reason = 1; reason <= 8; ++reason) {
    char name[16];
    std::snprintf(name, sizeof(name), "ING:%04X", reason + 1);
    out.named[name] = drops[reason];
  }
  for (int l = 0; l < kLinks; ++l) {
    for (int k = 0; k < LINK_COUNTER_COUNT; ++k) {
      if (!link_ctr[l][k]) continue;
      char name[16];
      std::snprintf(name, sizeof(name), "LINK:%02X%02X", l, k);
      out.named[name] = link_ctr[l][k];
    }
  }
  out.drops = drops;
  for (int p = 0; p < kPorts; ++p) out.port[p] = ports[p].credit;
  out.buffers_free = buffers_free;
  out.buffers_used = kBuffers - buffers_free;
  out.store_used = store_used;
  out.store_free = kStoreCells - store_used;
  out.reorder_wait = wait_histogram;
}

bool Adapter::Impl::check(std::string* why) const {
  std::ostringstream problem;
  int64_t total = 0;
  for (int p = 0; p < kPorts; ++p) {
    const PortCredit& credit = ports[p].credit;
    if (!conserved(credit)) {
      problem << "port " << p << " credit not conserved: issued " << credit.issued << " consumed " << credit.consumed
              << " returned " << credit.returned << " written off " << credit.written_off << " outstanding "
              << credit.outstanding << "; ";
    }
    if (credit.reserve < 0 || credit.reserve > kPacketMaxCells)
      problem << "port " << p << " reserve " << credit.reserve << "; ";
    total += credit.store_used + credit.outstanding + credit.reserve;
  }
  if (total != reserved_total) problem << "store reservation " << reserved_total << " against " << total << "; ";

  std::array<int64_t, kPorts> owed{};
  for (int index = 0; index < kVoqs; ++index) owed[(index % kLocalVoqs) / kClasses] += flows[index].outstanding;
  std::array<int64_t, kPorts> used{};
  int64_t in_use = 0;
  for (const StoredCell& stored : store) {
    if (!stored.in_use) continue;
    ++in_use;
    if (!stored.mcast) used[stored.port]++;
  }
  for (int p = 0; p < kPorts; ++p) {
    if (owed[p] != ports[p].credit.outstanding) problem << "port " << p << " flow outstanding sum " << owed[p] << "; ";
    if (used[p] != ports[p].credit.store_used) problem << "port " << p << " store cells " << used[p] << "; ";
  }
  if (in_use != store_used) problem << "store used " << store_used << " against " << in_use << "; ";

  int64_t held = 0;
  for (int64_t buffers : class_buffers) held += buffers;
  if (buffers_free + held != kBuffers || buffers_free < 0) {
    problem << "buffers free " << buffers_free << " plus used " << held << "; ";
  }
  if (why) *why = problem.str();
  return problem.str().empty();
}

// Public wrapper
Adapter::Adapter(const Settings& settings) : impl_(std::make_unique<Impl>(settings)) {}
Adapter::~Adapter() = default;
Adapter::Adapter(Adapter&&) noexcept = default;
Adapter& Adapter::operator=(Adapter&&) noexcept = default;

void Adapter::tick(uint64_t cycle) { impl_->tick(cycle); }
bool Adapter::offer(const Packet& packet, DropReason* reason) { return impl_->offer(packet, reason); }
uint64_t Adapter::ingress_free() const { return impl_->ingress_free; }

bool Adapter::tx_cell(int link, Cell& cell) {
  Link& state = impl_->links.at(static_cast<size_t>(link));
  if (!state.has_out) return false;
  cell = state.out;
  state.has_out = false;
  return true;
}

void Adapter::rx_cell(int link, const Cell& cell) {
  if (link < 0 || link >= kLinks) throw std::out_of_range("bcf::Adapter: link");
  impl_->rx_cell(link, cell);
}

void Adapter::set_link_state(int link, bool up, bool xoff_data, bool xoff_ctl, uint64_t reach) {
  if (link < 0 || link >= kLinks) throw std::out_of_range("bcf::Adapter: link");
  impl_->set_link_state(link, up, xoff_data, xoff_ctl, reach);
}

bool Adapter::egress(Packet& packet) { return impl_->egress(packet); }

void Adapter::update(const Settings& settings) {
  const Settings& old = impl_->cfg;
  if (settings.node != old.node || settings.incarnation != old.incarnation || settings.mode != old.mode ||
      settings.classes8 != old.classes8 || settings.credit != old.credit || settings.link_mask != old.link_mask ||
      settings.voqs != old.voqs)
    throw std::invalid_argument("bcf::Adapter: mode changes and NODE_CFG rewrites are not modelled yet");
  impl_->cfg = settings;
}

const Settings& Adapter::settings() const { return impl_->cfg; }

void Adapter::refresh() { impl_->send_vectors(); }

const Counters& Adapter::counters() const {
  impl_->export_counters();
  return impl_->exported;
}

uint64_t Adapter::ready_vec() const { return impl_->ready; }

bool Adapter::idle() const {
  const Impl& m = *impl_;
  if (!m.pending.empty() || m.job.active || !m.to_spray.empty() || m.eligible_mask || m.waiting_mask ||
      !m.open_contexts.empty() || m.store_used != 0 || m.hand.active || !m.copies.empty())
    return false;
  for (const auto& queue : m.mcast_queues) {
    if (!queue.empty()) return false;
  }
  for (const auto& link : m.links) {
    if (!link.data_queue.empty() || link.has_out) return false;
  }
  for (const Voq& voq : m.voqs) {
    if (!voq.empty()) return false;
  }
  return true;
}

bool Adapter::check(std::string* why) const { return impl_->check(why); }

int Adapter::flow_outstanding(int src, int port, int tc) const {
  return impl_->flows.at(static_cast<size_t>(src * kLocalVoqs + port * kClasses + tc)).outstanding;
}

const PortCredit& Adapter::port_credit(int port) const { return impl_->ports.at(static_cast<size_t>(port)).credit; }

int Adapter::reorder_head(int src) const {
  const auto& window = impl_->windows.at(static_cast<size_t>(src));
  return window ? window->head : 0;
}

bool Adapter::announcing(int node) const {
  const Peer& peer = impl_->peers.at(static_cast<size_t>(node));
  return peer.announcing && !(peer.answered && impl_->now >= peer.announce_until);
}

bool Adapter::answering(int node) const { return impl_->peers.at(static_cast<size_t>(node)).answering; }

}  // namespace bcf
