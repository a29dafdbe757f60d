// Source side of the model adapter
#include <algorithm>
#include <stdexcept>

#include "bcf_adapter.h"

namespace bcf {

namespace {

int record_length(int len) { return 4 + 4 * ((len + 3) / 4); }

int ceil_div(int64_t value, int64_t unit) { return static_cast<int>((value + unit - 1) / unit); }

// Stream offset in a packet record where buffer row k starts (row 0 carries the segment header)
int row_start(int row) { return row == 0 ? 0 : 4 + kBeatBytes * row; }

}  // namespace

Adapter::Impl::Impl(const Settings& settings) : cfg(settings) {
  if (cfg.node < 0 || cfg.node >= kNodes) throw std::invalid_argument("bcf::Adapter: node out of range");
  if (cfg.voqs != kVoqs && cfg.voqs != 512) throw std::invalid_argument("bcf::Adapter: voqs is 8192 or 512");
  for (auto& port : ports) port.credit.reserve = kPacketMaxCells;
  reserved_total = static_cast<int64_t>(kPorts) * kPacketMaxCells;
  for (int p = 0; p < kPorts; ++p) tx_bucket[p] = 16LL * kRateOne;
  next_refresh = cfg.refresh_period + cfg.refresh_phase;
}

// Ingress
bool Adapter::Impl::offer(const Packet& packet, DropReason* reason) {
  DropReason verdict = DropReason::none;
  if (reason) *reason = DropReason::none;
  if (!cfg.enable) {
    if (reason) *reason = DropReason::refused;
    return false;
  }

  int len = static_cast<int>(packet.data.size());
  int beats = std::max(1, ceil_div(len, kBeatBytes));
  uint64_t first_beat = std::max(now, ingress_free);
  ingress_free = first_beat + beats;

  // A multicast packet goes to the multicast queue of its class, 8,192 + tc
  bool mcast = packet.mcast;
  int tc_index = packet.tc >= 0 && packet.tc < kClasses ? packet.tc : 0;
  int voq_index = mcast ? kVoqs + tc_index : packet.dst * kLocalVoqs + packet.port * kClasses + packet.tc;
  if (packet.dst < 0 || packet.dst >= kNodes || !node_in_range(packet.dst) || packet.port < 0 ||
      packet.port >= kPorts) {
    verdict = DropReason::bad_destination;
  } else if (packet.tc < 0 || packet.tc >= kClasses || !class_active(packet.tc)) {
    verdict = DropReason::bad_class;
  } else if (!mcast && !((ready >> packet.dst) & 1)) {
    verdict = DropReason::unready_destination;
  } else if (len < kPacketMin) {
    verdict = DropReason::bad_length;
  } else {
    // Admission at the first beat. A class counts against its guaranteed buffers first and the shared pool
    // beyond. A packet that is too long shows only at the beat that passes the limit, after admission.
    int64_t queue_buffers = mcast ? mcast_queue_buffers[tc_index] : voqs[voq_index].buffers;
    int64_t shared = 0;
    for (int c = 0; c < kClasses; ++c) shared += std::max<int64_t>(0, class_buffers[c] - cfg.guaranteed[c]);
    bool under_cap = queue_buffers <= static_cast<int64_t>(cfg.voq_cap);
    if (mcast && static_cast<int>(mcast_queues[tc_index].size()) >= kMcastDescriptors) under_cap = false;
    bool guaranteed = class_buffers[packet.tc] < static_cast<int64_t>(cfg.guaranteed[packet.tc]);
    bool pool = shared < static_cast<int64_t>(cfg.shared_threshold[packet.tc][packet.dp & 3]);
    int limit_beat = kPacketMax / kBeatBytes;
    if (!under_cap || !(guaranteed || pool)) {
      verdict = DropReason::admission_refused;
    } else if (len > kPacketMax) {
      verdict = buffers_free < limit_beat ? DropReason::buffer_cut : DropReason::bad_length;
    } else if (buffers_free < beats) {
      verdict = DropReason::buffer_cut;
    }
  }

  if (verdict != DropReason::none) {
    drops[static_cast<int>(verdict)]++;
    if (reason) *reason = verdict;
    return false;
  }

  count(ING_PACKETS);
  count(ING_BYTES, len);
  buffers_free -= beats;
  class_buffers[packet.tc] += beats;
  if (mcast) {
    mcast_queue_buffers[tc_index] += beats;
  } else {
    voqs[voq_index].buffers += beats;
  }
  PendingPacket entry;
  entry.last_beat = first_beat + beats - 1;
  entry.voq = voq_index;
  entry.port = packet.port;
  entry.group = packet.group & (kGroups - 1);
  entry.packet.id = packet.id;
  entry.packet.len = len;
  entry.packet.dp = packet.dp & 3;
  entry.packet.data = packet.data;
  pending.push_back(std::move(entry));
  return true;
}

void Adapter::Impl::enqueue_arrivals() {
  while (!pending.empty() && pending.front().last_beat <= now) {
    PendingPacket& entry = pending.front();
    if (entry.voq >= kVoqs) {
      auto packet = std::make_shared<McastPacket>();
      packet->id = entry.packet.id;
      packet->len = entry.packet.len;
      packet->dp = entry.packet.dp;
      packet->port = entry.port;
      packet->tc = entry.voq - kVoqs;
      packet->group = entry.group;
      packet->data = std::move(entry.packet.data);
      mcast_queues[packet->tc].push_back(std::move(packet));
      pending.pop_front();
      continue;
    }
    Voq& voq = voqs[entry.voq];
    if (voq.head > 64 && voq.head * 2 > voq.packets.size()) {
      voq.packets.erase(voq.packets.begin(), voq.packets.begin() + static_cast<long>(voq.head));
      voq.head = 0;
    }
    voq.backlog += entry.packet.len + 4;
    voq.packets.push_back(std::move(entry.packet));
    int index = entry.voq;
    pending.pop_front();
    voq_changed(index);
  }
}

// VOQ status, eligibility and returns
Status Adapter::Impl::voq_status(const Voq& voq, int* uncovered) const {
  int cells = ceil_div(voq.backlog, kPayloadMax);
  int u = std::max(0, cells - voq.balance);
  if (uncovered) *uncovered = u;
  if (u == 0) return Status::off;
  return u < static_cast<int>(cfg.slow_threshold) ? Status::slow : Status::normal;
}

void Adapter::Impl::voq_changed(int index) {
  Voq& voq = voqs[index];
  int node = index / kLocalVoqs;
  int local = index % kLocalVoqs;

  if (voq.empty() && voq.balance > 0 && !voq.in_job) return_balance(index, voq.balance);

  // A normal VOQ reports again once the grants it accepted cover the backlog of its last report, so that
  // the egress, which grants only up to that backlog, does not wait for the next vector
  int uncovered = 0;
  Status status = voq_status(voq, &uncovered);
  bool covered = status == Status::normal && voq.reported == Status::normal && voq.granted_since_status > 0 &&
                 voq.granted_since_status >= voq.reported_uncovered;
  // Nothing goes to an unreachable node. The change is kept and reaches it in the vector sent when it becomes
  // reachable again.
  bool node_ready = (reachable >> node) & 1;
  bool changed = status != voq.reported || (status == Status::slow && uncovered != voq.reported_uncovered) || covered;

  // A slow VOQ that one grant of exactly its reported backlog turns off leaves out the off message, since the
  // egress turns the flow off by itself. A later grant that finds it still off sends the message after all.
  if (node_ready && changed && status == Status::off && voq.reported == Status::slow && !voq.off_omitted &&
      voq.granted_since_status == voq.reported_uncovered && voq.granted_since_status > 0) {
    voq.reported = Status::off;
    voq.off_omitted = true;
    voq.granted_since_status = 0;
    changed = false;
  } else if (node_ready && status == Status::off && voq.off_omitted && voq.granted_since_status > 0) {
    changed = true;
  }
  if (node_ready && changed) {
    voq.reported = status;
    voq.reported_uncovered = std::min(uncovered, 511);
    voq.granted_since_status = 0;
    voq.off_omitted = false;
    source_message(node, make_status(local / kClasses, local % kClasses, status, voq.received, uncovered));
    count(ING_STATUS_SENT);
  }

  bool can_send = !voq.empty() && voq.balance > 0 && !voq.in_job;
  if (can_send && !voq.listed) {
    voq.listed = true;
    eligible[node].push_back(index);
    eligible_mask |= uint64_t{1} << node;
  }
  if (voq.balance > 0 && !voq.empty()) age_timers.push({voq.last_use + cfg.age_limit, index});
}

// The cells of a return count in the VOQ's returned total even when the node is unreachable and the message
// is discarded, so the repeat with the next vector carries them
void Adapter::Impl::return_balance(int index, int cells) {
  Voq& voq = voqs[index];
  int local = index % kLocalVoqs;
  voq.balance -= cells;
  voq.return_repeat = true;
  count(ING_RETURNED, cells);
  if (!((reachable >> (index / kLocalVoqs)) & 1)) {
    voq.returned_total = (voq.returned_total + cells) & 1023;
    count(ING_RETURNS_UNREADY, static_cast<uint64_t>(cells));
    count(ING_MESSAGES_UNREADY, static_cast<uint64_t>((cells + 510) / 511));
    return;
  }
  while (cells > 0) {
    int part = std::min(cells, 511);
    voq.returned_total = (voq.returned_total + part) & 1023;
    source_message(index / kLocalVoqs, make_return(local / kClasses, local % kClasses, part, voq.returned_total));
    cells -= part;
  }
}

void Adapter::Impl::grant_received(int src, int port, int tc, int cells) {
  if (!node_in_range(src) || !class_active(tc)) {
    count(ING_GRANTS_DROPPED);
    return;
  }
  int index = src * kLocalVoqs + port * kClasses + tc;
  Voq& voq = voqs[index];
  voq.balance += cells;
  voq.received = (voq.received + cells) & 1023;
  voq.granted_since_status += cells;
  voq.last_use = now;
  count(ING_GRANT_CELLS, cells);
  voq_changed(index);
}

// A vector is queued once per node and built one message at a time as bcf_ctl takes it, so every entry
// carries the VOQ's state at the handover
void Adapter::Impl::send_vector(int node) {
  if (!((reachable >> node) & 1) || ((vector_pending >> node) & 1)) return;
  vector_pending |= uint64_t{1} << node;
  vector_out.push_back(node);
}

uint32_t Adapter::Impl::vector_message(int node, int index) {
  VectorEntry entries[2];
  for (int half = 0; half < 2; ++half) {
    int local = 2 * index + half;
    Voq& voq = voqs[node * kLocalVoqs + local];
    int uncovered = 0;
    Status status = class_active(local % kClasses) ? voq_status(voq, &uncovered) : Status::off;
    voq.reported = status;
    voq.off_omitted = false;
    if (status == Status::normal) {
      voq.reported_uncovered = static_cast<int>(cfg.slow_threshold);
      voq.granted_since_status = 0;
    }
    entries[half].status = status;
    entries[half].received = voq.received;
  }
  count(ING_VECTORS_SENT);
  return make_vector(index, entries[0], entries[1]);
}

// The latest return of every VOQ that returned credit since the last vector, again with 0 cells
void Adapter::Impl::repeat_returns(int node) {
  for (int local = 0; local < kLocalVoqs; ++local) {
    Voq& voq = voqs[node * kLocalVoqs + local];
    if (!voq.return_repeat) continue;
    voq.return_repeat = false;
    source_message(node, make_return(local / kClasses, local % kClasses, 0, voq.returned_total));
  }
}

void Adapter::Impl::age_scan() {
  while (!age_timers.empty() && age_timers.top().first <= now) {
    int index = age_timers.top().second;
    age_timers.pop();
    Voq& voq = voqs[index];
    if (voq.balance > 0 && !voq.in_job && now >= voq.last_use + cfg.age_limit) {
      return_balance(index, voq.balance);
      voq.last_use = now;
      voq_changed(index);
    }
  }
}

void Adapter::Impl::refresh_scan() {
  if (now < next_refresh) return;
  next_refresh = now + std::max<uint32_t>(1, cfg.refresh_period);
  send_vectors();
}

void Adapter::Impl::send_vectors() {
  for (int node = 0; node < kNodes; ++node) {
    if (((reachable >> node) & 1) && node_in_range(node)) send_vector(node);
  }
}

// The scheduler runs one job at a time and reads one buffer row per cycle
void Adapter::Impl::schedule() {
  if (job.active) {
    if (now >= read_free && to_spray.size() < 2) {
      bool stop = !((ready >> job.dst) & 1);
      if (job.copy) {
        if (!build_copy_cell(stop)) end_job();
      } else if (!build_cell(stop) || job.used >= job.allowance || voqs[job.voq].empty()) {
        end_job();
      }
    }
    return;
  }
  if (now < read_free || !cfg.enable) return;

  // A copy is taken between unicast picks, in turn with them while both wait
  uint64_t candidates = eligible_mask & ready;
  if (!copies.empty() && (copy_turn || !candidates)) {
    copy = std::move(copies.front());
    copies.pop_front();
    copy_turn = false;
    job = Job{};
    job.active = true;
    job.copy = true;
    job.dst = copy.dst;
    job.dst_inc = peers[copy.dst].known ? peers[copy.dst].inc : 0;
    job.seq = seq[copy.dst];
    job.restart_epoch = restart_epoch[copy.dst];
    if (!build_copy_cell(!((ready >> copy.dst) & 1))) end_job();
    return;
  }
  if (!candidates) return;
  for (int step = 0; step < kNodes; ++step) {
    int node = (dst_pointer + step) % kNodes;
    if (!((candidates >> node) & 1)) continue;
    auto& list = eligible[node];
    while (!list.empty()) {
      int index = list.front();
      list.pop_front();
      Voq& voq = voqs[index];
      voq.listed = false;
      if (voq.empty() || voq.balance <= 0 || voq.in_job) continue;
      if (list.empty()) eligible_mask &= ~(uint64_t{1} << node);
      dst_pointer = (node + 1) % kNodes;
      copy_turn = true;
      voq.in_job = true;
      job.copy = false;
      job.active = true;
      job.voq = index;
      job.dst = node;
      job.allowance = std::min(voq.balance, kJobMaxCells);
      job.used = 0;
      job.dst_inc = peers[node].known ? peers[node].inc : 0;
      job.seq = seq[node];
      job.restart_epoch = restart_epoch[node];
      if (!build_cell(false) || job.used >= job.allowance || voq.empty()) end_job();
      return;
    }
    eligible_mask &= ~(uint64_t{1} << node);
  }
}

// Packs the next cell of the running job. A cell is full unless it is the job's last, which ends at the
// last row or packet boundary that fits. With stop set the job ends at the next boundary instead.
bool Adapter::Impl::build_cell(bool stop) {
  Voq& voq = voqs[job.voq];
  if (job.used >= job.allowance || voq.empty()) return false;

  QueuedPacket* first = &voq.packets[voq.head];
  bool at_boundary = first->sent == 0 || (first->sent >= row_start(1) && (first->sent - 4) % kBeatBytes == 0);
  if (stop && at_boundary) return false;
  bool last = stop || job.used + 1 == job.allowance;

  Cell cell;
  uint8_t* payload = cell.bytes.data() + kWordBytes;
  int len = 0;
  int first_seg = kNoSegment;
  int rows = 0;
  size_t cursor = voq.head;
  while (len < kPayloadMax && cursor < voq.packets.size()) {
    QueuedPacket& packet = voq.packets[cursor];
    int record = record_length(packet.len);
    int limit = record;
    if (stop) limit = std::min(record, row_start((packet.sent - 4) / kBeatBytes + 1));
    int end = std::min(packet.sent + kPayloadMax - len, limit);
    if (last && end < record) end = std::max(packet.sent, end >= 4 ? row_start((end - 4) / kBeatBytes) : 0);
    int take = end - packet.sent;
    if (take == 0) break;
    if (packet.sent == 0 && first_seg == kNoSegment) first_seg = len;

    // Copy header, data and padding of this slice of the record
    uint32_t header = make_segment_header(packet.len, packet.dp);
    for (int k = 0; k < take; ++k) {
      int offset = packet.sent + k;
      uint8_t byte = 0;
      if (offset < 4) {
        byte = static_cast<uint8_t>(header >> (8 * offset));
      } else if (offset - 4 < packet.len) {
        byte = packet.data[offset - 4];
      }
      payload[len + k] = byte;
    }
    int row_count = ceil_div(packet.len, kBeatBytes);
    while (packet.rows_read < row_count && row_start(packet.rows_read) < end) {
      ++packet.rows_read;
      ++rows;
    }
    int unpadded_before = std::min(packet.sent, packet.len + 4);
    packet.sent = end;
    voq.backlog -= std::min(packet.sent, packet.len + 4) - unpadded_before;
    len += take;

    if (packet.sent < record) break;
    ++cursor;
    if (stop) break;
  }
  if (len == 0) return false;

  // Retire whole packets and their buffers
  int tc = job.voq % kClasses;
  while (voq.head < voq.packets.size() && voq.head < cursor) {
    QueuedPacket& done = voq.packets[voq.head];
    int buffers = ceil_div(done.len, kBeatBytes);
    buffers_free += buffers;
    class_buffers[tc] -= buffers;
    voq.buffers -= buffers;
    done.data.clear();
    done.data.shrink_to_fit();
    ++voq.head;
  }

  CellHeader header;
  header.kind = CellKind::data;
  header.src = cfg.node;
  header.dst = job.dst;
  header.src_inc = cfg.incarnation;
  header.dst_inc = job.dst_inc;
  header.seq = job.seq;
  header.port = (job.voq % kLocalVoqs) / kClasses;
  header.tc = tc;
  header.vcount = voq.vcount;
  header.first_seg = first_seg;
  header.len = len;
  write_header(cell, header);
  seal(cell);

  job.seq = (job.seq + 1) % kSeqModulo;
  voq.vcount = (voq.vcount + 1) & 0xFF;
  voq.balance = std::max(0, voq.balance - 1);
  voq.last_use = now;
  job.used++;
  count(ING_DATA_CELLS);
  count(ING_UNICAST_CELLS);

  uint64_t start = std::max(now, read_free);
  uint64_t done = start + static_cast<uint64_t>(std::max(rows, 1));
  uint64_t previous = to_spray.empty() ? 0 : to_spray.back().ready + 1;
  read_free = start + static_cast<uint64_t>(rows);
  to_spray.push_back({std::max(done, previous), cell});
  if (last) job.allowance = job.used;
  return true;
}

void Adapter::Impl::end_job() {
  if (!job.active) return;
  job.active = false;
  if (restart_epoch[job.dst] == job.restart_epoch) seq[job.dst] = job.seq;
  if (job.copy) {
    McastPacket& packet = *copy.packet;
    if (copy.sent < 4 + 4 * ((packet.len + 3) / 4)) count(ING_JOB_STOPS);
    packet.copies_reading--;
    mcast_free(packet);
    copy = CopyJob{};
    return;
  }
  Voq& voq = voqs[job.voq];
  voq.in_job = false;
  voq_changed(job.voq);
}

// The replication engine takes the classes in turn among those that hold a packet and whose bucket is not
// negative. The packet in hand takes one node of its mask per cycle: a ready node gets a copy once the copy
// queue has room, an unready one is dropped. Each copy is charged to the class bucket when it is issued.
void Adapter::Impl::mcast_engine() {
  constexpr int64_t kByte = kRateOne / kBeatBytes;
  constexpr int64_t kBucketCap = 4096 * kByte;
  constexpr size_t kCopyQueue = 4;
  int64_t elapsed = static_cast<int64_t>(now - mcast_bucket_time);
  mcast_bucket_time = now;
  for (int c = 0; c < kClasses; ++c)
    mcast_bucket[c] = std::min(kBucketCap, mcast_bucket[c] + static_cast<int64_t>(cfg.mcast_rate[c]) * elapsed);
  if (!cfg.enable) return;

  if (!hand.active) {
    for (int step = 0; step < kClasses; ++step) {
      int c = (mcast_pointer + step) % kClasses;
      if (mcast_queues[c].empty() || mcast_bucket[c] < 0) continue;
      mcast_pointer = (c + 1) % kClasses;
      hand.active = true;
      hand.packet = std::move(mcast_queues[c].front());
      mcast_queues[c].pop_front();
      hand.mask = cfg.groups[static_cast<size_t>(hand.packet->group)];
      if (cfg.voqs < kVoqs) hand.mask &= (uint64_t{1} << (cfg.voqs / kLocalVoqs)) - 1;
      if (!hand.mask) count(ING_MCAST_EMPTY);
      break;
    }
    if (!hand.active) return;
  } else if (hand.mask) {
    McastPacket& packet = *hand.packet;
    int node = __builtin_ctzll(hand.mask);
    if ((ready >> node) & 1) {
      if (copies.size() >= kCopyQueue) return;
      int record = record_length(packet.len);
      int cells = ceil_div(record, kPayloadMax);
      CopyJob job_copy;
      job_copy.packet = hand.packet;
      job_copy.dst = node;
      int& vcount = mcast_vcount[static_cast<size_t>(node * kClasses + packet.tc)];
      job_copy.vcount = vcount;
      vcount = (vcount + cells) & 0xFF;
      mcast_bucket[packet.tc] -= static_cast<int64_t>(record) * kByte;
      packet.copies_reading++;
      copies.push_back(std::move(job_copy));
    } else {
      count(ING_MCAST_UNREADY);
    }
    hand.mask &= hand.mask - 1;
  }
  if (!hand.mask) {
    hand.packet->engine_done = true;
    mcast_free(*hand.packet);
    hand = McastHand{};
  }
}

void Adapter::Impl::mcast_free(McastPacket& packet) {
  if (!packet.engine_done || packet.copies_reading > 0 || packet.data.empty()) return;
  int buffers = ceil_div(packet.len, kBeatBytes);
  buffers_free += buffers;
  class_buffers[packet.tc] -= buffers;
  mcast_queue_buffers[packet.tc] -= buffers;
  packet.data.clear();
  packet.data.shrink_to_fit();
}

// A copy starts in a new cell and carries its packet alone, one row a cycle. Once the ready bit of its node
// has fallen it ends at the next row boundary.
bool Adapter::Impl::build_copy_cell(bool stop) {
  const McastPacket& packet = *copy.packet;
  int record = record_length(packet.len);
  if (copy.sent >= record) return false;
  bool at_boundary = copy.sent == 0 || (copy.sent >= row_start(1) && (copy.sent - 4) % kBeatBytes == 0);
  if (stop && at_boundary) return false;
  int end = std::min(record, copy.sent + kPayloadMax);
  if (stop) end = std::min(end, row_start((copy.sent - 4) / kBeatBytes + 1));

  Cell cell;
  uint8_t* payload = cell.bytes.data() + kWordBytes;
  uint32_t segment = make_segment_header(packet.len, packet.dp);
  for (int offset = copy.sent; offset < end; ++offset) {
    uint8_t byte = 0;
    if (offset < 4) {
      byte = static_cast<uint8_t>(segment >> (8 * offset));
    } else if (offset - 4 < packet.len) {
      byte = packet.data[static_cast<size_t>(offset - 4)];
    }
    payload[offset - copy.sent] = byte;
  }
  int rows = 0;
  int row_count = ceil_div(packet.len, kBeatBytes);
  while (copy.rows_read < row_count && row_start(copy.rows_read) < end) {
    ++copy.rows_read;
    ++rows;
  }

  CellHeader header;
  header.kind = CellKind::data;
  header.mcast = true;
  header.src = cfg.node;
  header.dst = copy.dst;
  header.src_inc = cfg.incarnation;
  header.dst_inc = job.dst_inc;
  header.seq = job.seq;
  header.port = packet.port;
  header.tc = packet.tc;
  header.vcount = copy.vcount;
  header.first_seg = copy.sent == 0 ? 0 : kNoSegment;
  header.len = end - copy.sent;
  write_header(cell, header);
  seal(cell);

  copy.sent = end;
  copy.vcount = (copy.vcount + 1) & 0xFF;
  job.seq = (job.seq + 1) % kSeqModulo;
  count(ING_DATA_CELLS);
  count(ING_MCAST_CELLS);

  uint64_t start = std::max(now, read_free);
  uint64_t done = start + static_cast<uint64_t>(std::max(rows, 1));
  uint64_t previous = to_spray.empty() ? 0 : to_spray.back().ready + 1;
  read_free = start + static_cast<uint64_t>(rows);
  to_spray.push_back({std::max(done, previous), cell});
  return true;
}

// A restart of peer P seen at the source side
void Adapter::Impl::peer_restart_source(int node) {
  seq[node] = 0;
  restart_epoch[node]++;
  for (int local = 0; local < kLocalVoqs; ++local) {
    Voq& voq = voqs[node * kLocalVoqs + local];
    count(ING_RESTART_CLEARED, static_cast<uint64_t>(voq.balance));
    voq.balance = 0;
    voq.received = 0;
    voq.reported = Status::off;
    voq.reported_uncovered = 0;
    voq.granted_since_status = 0;
    voq.off_omitted = false;
    voq.returned_total = 0;
    voq.return_repeat = false;
  }
  send_vector(node);
  for (int local = 0; local < kLocalVoqs; ++local) voq_changed(node * kLocalVoqs + local);
}

}  // namespace bcf
