// Egress side of the model adapter
#include <algorithm>
#include <stdexcept>

#include "bcf_adapter.h"

namespace bcf {

namespace {

int record_length(int len) { return 4 + 4 * ((len + 3) / 4); }

}  // namespace

// Data cell checks, credit consumption and the reorder window
void Adapter::Impl::rx_data(const CellHeader& header, const Cell& cell) {
  count(EGR_CELLS);
  if (!cfg.enable) {
    count(EGR_DISABLED);
    return;
  }
  if (header.dst != cfg.node) {
    count(EGR_OTHER_NODE);
    return;
  }
  if (!node_in_range(header.src)) {
    count(EGR_OUT_OF_RANGE);
    return;
  }
  // The peer's data cells are dropped only until we take its first answer, because grants can follow it at once
  const Peer& peer = peers[header.src];
  bool unanswered = peer.announcing && !peer.answered;
  if (!peer.known || unanswered || header.src_inc != peer.inc || header.dst_inc != cfg.incarnation) {
    count(EGR_WRONG_INC);
    return;
  }

  // Multicast cells take no credit
  int flow = header.src * kLocalVoqs + header.port * kClasses + header.tc;
  if (!header.mcast) consume(flow);

  if (!windows[header.src]) windows[header.src] = std::make_unique<Window>();
  Window& window = *windows[header.src];
  int distance = (header.seq - window.head + kSeqModulo) % kSeqModulo;
  if (distance >= 2 * kWindow) {
    count(EGR_STALE);
    return;
  }

  // A cell beyond the window releases what is there and skips the rest until it fits
  while (distance >= kWindow) {
    Entry& head = window.entries[window.head % kWindow];
    if (head.state == EntryState::missing) {
      count(EGR_SKIP_BEYOND);
      window.head = (window.head + 1) % kSeqModulo;
    } else {
      release_entry(header.src, head, head.arrival);
    }
    --distance;
  }

  Entry& entry = window.entries[header.seq % kWindow];
  if (entry.state != EntryState::missing) {
    count(EGR_DUPLICATE);
    return;
  }
  if (header.mcast && mcast_store_used >= static_cast<int64_t>(cfg.mcast_share)) {
    entry.slot = -1;
    entry.state = EntryState::empty;
    count(EGR_MCAST_FULL);
  } else if ((entry.slot = store_alloc(cell, header.port, header.mcast)) < 0) {
    entry.state = EntryState::empty;
    count(EGR_STORE_FULL);
  } else {
    entry.state = EntryState::cell;
  }
  entry.arrival = now;
  window.arrivals.insert(now);
  waiting_mask |= uint64_t{1} << header.src;
}

int Adapter::Impl::store_alloc(const Cell& cell, int port, bool mcast) {
  if (store_used >= kStoreCells) return -1;
  int slot;
  if (!free_slots.empty()) {
    slot = free_slots.back();
    free_slots.pop_back();
  } else {
    slot = static_cast<int>(store.size());
    store.emplace_back();
  }
  StoredCell& stored = store[slot];
  stored.cell = cell;
  stored.refs = 0;
  stored.port = port;
  stored.mcast = mcast;
  stored.in_use = true;
  ++store_used;
  if (mcast) {
    ++mcast_store_used;
  } else {
    store_changed(port, 1);
  }
  return slot;
}

void Adapter::Impl::store_release(int slot) {
  StoredCell& stored = store[slot];
  if (--stored.refs > 0) return;
  stored.in_use = false;
  free_slots.push_back(slot);
  --store_used;
  if (stored.mcast) {
    --mcast_store_used;
  } else {
    store_changed(stored.port, -1);
  }
}

// Releases the head entry of a window and moves the head on
void Adapter::Impl::release_entry(int src, Entry& entry, uint64_t arrival) {
  Window& window = *windows[src];
  uint64_t wait = now - arrival;
  wait_histogram[std::min<uint64_t>(wait, wait_histogram.size() - 1)]++;
  auto it = window.arrivals.find(arrival);
  if (it != window.arrivals.end()) window.arrivals.erase(it);
  EntryState state = entry.state;
  int slot = entry.slot;
  entry.state = EntryState::missing;
  entry.slot = -1;
  window.head = (window.head + 1) % kSeqModulo;
  if (state == EntryState::cell) reassemble(slot);
}

// Timeout skips for every source, then at most one release per cycle
void Adapter::Impl::release_scan() {
  if (!waiting_mask) return;
  for (int src = 0; src < kNodes; ++src) {
    if (!((waiting_mask >> src) & 1)) continue;
    Window& window = *windows[src];
    while (!window.arrivals.empty() && window.entries[window.head % kWindow].state == EntryState::missing &&
           now >= *window.arrivals.begin() + cfg.reorder_timeout) {
      count(EGR_SKIP_TIMEOUT);
      window.head = (window.head + 1) % kSeqModulo;
    }
  }
  for (int step = 0; step < kNodes; ++step) {
    int src = (release_pointer + step) % kNodes;
    if (!((waiting_mask >> src) & 1)) continue;
    Window& window = *windows[src];
    Entry& head = window.entries[window.head % kWindow];
    if (head.state == EntryState::missing) continue;
    release_entry(src, head, head.arrival);
    release_pointer = (src + 1) % kNodes;
    break;
  }
  for (int src = 0; src < kNodes; ++src) {
    if (((waiting_mask >> src) & 1) && windows[src]->arrivals.empty()) waiting_mask &= ~(uint64_t{1} << src);
  }
}

// Reassembly of one released cell into its flow context
void Adapter::Impl::reassemble(int slot) {
  StoredCell& stored = store[slot];
  stored.refs++;
  CellHeader header = read_header(stored.cell);
  bool mcast = header.mcast;
  int flow = mcast ? kVoqs + header.src * kClasses + header.tc : header.src * kLocalVoqs + header.port * kClasses + header.tc;
  Context& context = contexts[flow];
  const uint8_t* payload = stored.cell.bytes.data() + kWordBytes;
  int len = header.len;
  int first_seg = header.first_seg;
  bool first_seg_ok = first_seg == kNoSegment || (first_seg % 4 == 0 && first_seg < len);

  if (len % 4 != 0) {
    if (context.open) discard(flow, EGR_DISCARD_SEGMENT);
    context.synced = false;
    store_release(slot);
    return;
  }
  if (context.synced && header.vcount != context.expect_vcount) {
    if (context.open) discard(flow, EGR_DISCARD_GAP);
    context.synced = false;
  }
  if (!first_seg_ok) {
    if (context.open) discard(flow, EGR_DISCARD_SEGMENT);
    context.synced = false;
    store_release(slot);
    return;
  }

  int position = 0;
  if (context.synced && context.open) {
    int expected = context.record_left < len ? context.record_left : kNoSegment;
    if (first_seg != expected) {
      discard(flow, EGR_DISCARD_SEGMENT);
      context.synced = false;
    }
  } else if (context.synced && first_seg != 0) {
    context.synced = false;
  }
  if (!context.synced) {
    if (first_seg == kNoSegment) {
      store_release(slot);
      return;
    }
    context.synced = true;
    position = first_seg;
  }
  context.expect_vcount = (header.vcount + 1) & 0xFF;

  // Continuation of the open packet
  if (context.open && position == 0) {
    int take = std::min(context.record_left, len);
    int record_done = record_length(context.len) - 4 - context.record_left;
    for (int k = 0; k < take; ++k) {
      if (record_done + k < context.len) context.data.push_back(payload[k]);
    }
    context.got = static_cast<int>(context.data.size());
    context.record_left -= take;
    context.slots.push_back(slot);
    stored.refs++;
    context.idle = 0;
    context.idle_mark = now;
    position = take;
    if (context.record_left == 0) {
      finish_packet(flow);
    } else if (!mcast) {
      packet_need(flow, std::max(0, flows[flow].need - 1));
    }
  }

  // Segment headers from here to the end of the cell
  while (position < len) {
    uint32_t word = 0;
    for (int k = 0; k < 4; ++k) word |= static_cast<uint32_t>(payload[position + k]) << (8 * k);
    int packet_len = static_cast<int>(word & 0x3FFF);
    if ((word >> 24) != kSegmentMark || packet_len < kPacketMin || packet_len > kPacketMax) {
      count(EGR_DISCARD_SEGMENT);
      context.synced = false;
      break;
    }
    context.open = true;
    context.port = header.port;
    context.len = packet_len;
    context.dp = static_cast<int>((word >> 14) & 3);
    context.data.clear();
    context.data.reserve(static_cast<size_t>(packet_len));
    context.slots.clear();
    context.idle = 0;
    context.idle_mark = now;
    context.record_left = record_length(packet_len) - 4;
    open_contexts.insert(flow);
    position += 4;

    int take = std::min(context.record_left, len - position);
    for (int k = 0; k < take; ++k) {
      if (k < packet_len) context.data.push_back(payload[position + k]);
    }
    context.got = static_cast<int>(context.data.size());
    context.record_left -= take;
    context.slots.push_back(slot);
    stored.refs++;
    position += take;
    if (!mcast) packet_opened(flow, kPacketMaxCells - 1);
    if (context.record_left == 0) finish_packet(flow);
  }
  store_release(slot);
}

void Adapter::Impl::finish_packet(int flow) {
  Context& context = contexts[flow];
  bool mcast = flow >= kVoqs;
  EgressPacket packet;
  packet.src = mcast ? (flow - kVoqs) / kClasses : flow / kLocalVoqs;
  packet.port = context.port;
  packet.tc = flow % kClasses;
  packet.mcast = mcast;
  packet.dp = context.dp;
  packet.data = std::move(context.data);
  packet.slots = std::move(context.slots);
  context.data.clear();
  context.slots.clear();
  context.open = false;
  open_contexts.erase(flow);
  tx_queues[packet.port][packet.tc].push_back(std::move(packet));
  if (!mcast) packet_closed(flow);
}

void Adapter::Impl::discard(int flow, Counter reason) {
  Context& context = contexts[flow];
  if (!context.open) return;
  count(reason);
  for (int slot : context.slots) store_release(slot);
  context.slots.clear();
  context.data.clear();
  context.open = false;
  open_contexts.erase(flow);
  if (flow < kVoqs) packet_closed(flow);
}

// Background scan of open packets. Idle time counts while the flow owes credit or reports off.
void Adapter::Impl::idle_scan() {
  next_idle_scan = now + 1024;
  std::vector<int> expired;
  for (int flow : open_contexts) {
    Context& context = contexts[flow];
    if (flow >= kVoqs || flows[flow].outstanding > 0 || flows[flow].status == Status::off)
      context.idle += now - context.idle_mark;
    context.idle_mark = now;
    if (context.idle >= cfg.idle_limit) expired.push_back(flow);
  }
  for (int flow : expired) {
    discard(flow, EGR_DISCARD_IDLE);
    contexts[flow].synced = false;
  }
}

// Egress stream with ports in turn and classes by strict priority, one beat per cycle
bool Adapter::Impl::egress(Packet& out) {
  if (now < stream_free || !cfg.enable) return false;
  for (int step = 0; step < kPorts; ++step) {
    int port = (tx_pointer + step) % kPorts;
    int tc = kClasses - 1;
    while (tc >= 0 && tx_queues[port][tc].empty()) --tc;
    if (tc < 0) continue;
    int64_t cap = 16LL * kRateOne;
    int64_t elapsed = static_cast<int64_t>(now - tx_bucket_time[port]);
    tx_bucket[port] = std::min<int64_t>(cap, tx_bucket[port] + static_cast<int64_t>(cfg.port_rate[port]) * elapsed);
    tx_bucket_time[port] = now;
    if (tx_bucket[port] < 0) continue;

    EgressPacket packet = std::move(tx_queues[port][tc].front());
    tx_queues[port][tc].pop_front();
    int len = static_cast<int>(packet.data.size());
    int beats = (len + kBeatBytes - 1) / kBeatBytes;
    tx_bucket[port] -= static_cast<int64_t>(beats) * kRateOne;
    stream_free = now + static_cast<uint64_t>(beats);
    frees.push_back({stream_free, std::move(packet.slots)});
    tx_pointer = (port + 1) % kPorts;
    count(EGR_PACKETS);
    count(EGR_BYTES, static_cast<uint64_t>(len));
    if (packet.mcast) count(EGR_MCAST_PACKETS);

    out = Packet{};
    out.src = packet.src;
    out.dst = cfg.node;
    out.port = port;
    out.tc = tc;
    out.dp = packet.dp;
    out.mcast = packet.mcast;
    out.data = std::move(packet.data);
    return true;
  }
  return false;
}

void Adapter::Impl::process_frees() {
  while (!frees.empty() && frees.front().first <= now) {
    for (int slot : frees.front().second) store_release(slot);
    frees.pop_front();
  }
}

// At a restart of peer P its window returns to 0 and its partial packets are discarded
void Adapter::Impl::peer_restart_sink(int node) {
  if (windows[node]) {
    Window& window = *windows[node];
    for (Entry& entry : window.entries) {
      if (entry.state == EntryState::cell) {
        store[entry.slot].refs = 1;
        store_release(entry.slot);
        count(EGR_RESTART_FREED);
      }
      entry = Entry{};
    }
    window.head = 0;
    window.arrivals.clear();
    waiting_mask &= ~(uint64_t{1} << node);
  }
  for (int local = 0; local < kLocalVoqs; ++local) {
    int flow = node * kLocalVoqs + local;
    discard(flow, EGR_DISCARD_RESTART);
    contexts[flow].synced = false;
  }
  for (int tc = 0; tc < kClasses; ++tc) {
    int context = kVoqs + node * kClasses + tc;
    discard(context, EGR_DISCARD_RESTART);
    contexts[context].synced = false;
  }
}

}  // namespace bcf
