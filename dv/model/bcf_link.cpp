// Spray, links and control cells of the model adapter
#include <algorithm>
#include <limits>

#include "bcf_adapter.h"

namespace bcf {

// Gather buffers, one per destination node
void Adapter::Impl::message(int node, uint32_t word) {
  GatherBuffer& buffer = gather[node];
  if (buffer.messages.size() >= kMessagesPerCell && !((reachable >> node) & 1)) {
    count(CTL_GATHER_FULL);
    return;
  }
  buffer.messages.push_back({now, word});
  gather_mask |= uint64_t{1} << node;
}

// When our announcing toward a peer ends with nothing for it in the gather buffer, a filler message goes in,
// so that a cell without announce ends the peer's answering even when we have nothing else to send
void Adapter::Impl::announce_scan() {
  for (uint64_t mask = announce_ending; mask; mask &= mask - 1) {
    int node = __builtin_ctzll(mask);
    Peer& peer = peers[node];
    if (now < peer.announce_until) continue;
    announce_ending &= ~(uint64_t{1} << node);
    peer.announcing = false;
    if (gather[node].messages.empty()) message(node, 0);
  }
}

// At most one control cell per cycle, for a node whose buffer is full or whose oldest message is due. A
// node whose oldest message has waited 512 cycles unsent loses all of its waiting messages, so that no
// message is sent late.
void Adapter::Impl::gather_scan() {
  if (!gather_mask) return;
  for (uint64_t mask = gather_mask; mask; mask &= mask - 1) {
    int node = __builtin_ctzll(mask);
    GatherBuffer& buffer = gather[node];

    // Messages beyond the 60 a node holds wait at the input for at most kGatherInputAge cycles
    for (size_t m = kMessagesPerCell; m < buffer.messages.size();) {
      if (now < buffer.messages[m].first + kGatherInputAge) {
        ++m;
        continue;
      }
      buffer.messages.erase(buffer.messages.begin() + static_cast<long>(m));
      count(CTL_GATHER_FULL);
    }
    if (now < buffer.messages.front().first + kMessageAge) continue;
    count(CTL_AGED, buffer.messages.size());
    buffer.messages.clear();
    gather_mask &= ~(uint64_t{1} << node);
  }
  if (!gather_mask || !cfg.enable) return;
  for (int step = 0; step < kNodes; ++step) {
    int node = (gather_pointer + step) % kNodes;
    if (!((gather_mask >> node) & 1)) continue;
    GatherBuffer& buffer = gather[node];
    bool due = buffer.messages.size() >= kMessagesPerCell || now >= buffer.messages.front().first + cfg.gather_wait;
    if (!due || !((reachable >> node) & 1)) continue;

    Cell cell;
    int messages = std::min<int>(kMessagesPerCell, static_cast<int>(buffer.messages.size()));
    for (int m = 0; m < messages; ++m) {
      uint32_t word = buffer.messages.front().second;
      buffer.messages.pop_front();
      for (int k = 0; k < 4; ++k) cell.bytes[kWordBytes + 4 * m + k] = static_cast<uint8_t>(word >> (8 * k));
    }
    CellHeader header;
    header.kind = CellKind::control;
    header.src = cfg.node;
    header.dst = node;
    header.src_inc = cfg.incarnation;
    header.dst_inc = peers[node].known ? peers[node].inc : 0;
    header.announce = announcing_to(node);
    header.answer = peers[node].answering;
    header.first_seg = 0;
    header.len = 4 * messages;
    write_header(cell, header);
    seal(cell);
    count(CTL_CELLS_SENT);
    count(CTL_MSGS_SENT, static_cast<uint64_t>(messages));
    if (buffer.messages.empty()) gather_mask &= ~(uint64_t{1} << node);
    gather_pointer = (node + 1) % kNodes;

    // Control cells take their candidates in turn, preferring links without XOFF
    int chosen = -1;
    for (int pass = 0; pass < 2 && chosen < 0; ++pass) {
      for (int step_link = 0; step_link < kLinks; ++step_link) {
        int l = (ctl_pointer + step_link) % kLinks;
        Link& link = links[l];
        if (!((cfg.link_mask >> l) & 1) || !link.up || !((link.reach >> node) & 1) ||
            static_cast<int>(link.ctl_queue.size()) >= cfg.tx_ctl_cells)
          continue;
        if (pass == 0 && link.xoff_ctl) continue;
        chosen = l;
        break;
      }
    }
    if (chosen < 0) {
      count(SPRAY_CTL_NO_CANDIDATE);
    } else {
      ctl_pointer = (chosen + 1) % kLinks;
      level_deficits();
      links[chosen].deficit += static_cast<int64_t>(kWordBytes) * cell.words;
      links[chosen].ctl_queue.push_back(cell);
      links[chosen].ctl_since.push_back(now);
    }
    return;
  }
}

// Node d is ready when a usable link to it, not XOFF for data, holds at most two data cells, and reachable
// when any usable link reaches it. Control messages follow reachability, since a ready bit that follows the
// data queues would hold them back whenever the data links are busy.
void Adapter::Impl::update_ready() {
  uint64_t vector = 0;
  uint64_t reach = 0;
  for (int l = 0; l < kLinks; ++l) {
    const Link& link = links[l];
    if (!((cfg.link_mask >> l) & 1) || !link.up) continue;
    reach |= link.reach;
    if (!link.xoff_data && static_cast<int>(link.data_queue.size()) <= cfg.ready_cells) vector |= link.reach;
  }
  if (cfg.voqs < kVoqs) {
    uint64_t built = (uint64_t{1} << (cfg.voqs / kLocalVoqs)) - 1;
    vector &= built;
    reach &= built;
  }
  ready = vector;
  uint64_t risen = reach & ~reachable;
  reachable = reach;

  // A known peer that becomes reachable gets a status vector, which carries the changes kept meanwhile. A
  // node not known yet gets its vector at first contact, since a cell without its incarnation is dropped.
  for (; risen; risen &= risen - 1) {
    int node = __builtin_ctzll(risen);
    if (node_in_range(node) && peers[node].known) send_vector(node);
  }
}

// While a link is down or out of the mask its deficit follows the smallest deficit of the usable links, so
// it rejoins level with the least loaded one
void Adapter::Impl::level_deficits() {
  int64_t smallest = std::numeric_limits<int64_t>::max();
  for (const Link& link : links) {
    if (link.up && ((cfg.link_mask >> (&link - links.data())) & 1)) smallest = std::min(smallest, link.deficit);
  }
  if (smallest == std::numeric_limits<int64_t>::max()) return;
  for (Link& link : links) {
    if (!link.up || !((cfg.link_mask >> (&link - links.data())) & 1)) link.deficit = smallest;
  }
}

// Data cells go to the candidate with the smallest byte deficit, from the first group that has one: links
// without XOFF below the fill line, links without XOFF, links under XOFF. A cell without a candidate is
// dropped.
SprayResult Adapter::Impl::spray_data(Cell& cell) {
  int dst = static_cast<int>(get_bits(cell.bytes.data(), 10, 6));
  level_deficits();
  int chosen = -1;
  int chosen_group = 3;
  for (int l = 0; l < kLinks; ++l) {
    Link& link = links[l];
    int queued = static_cast<int>(link.data_queue.size());
    if (!((cfg.link_mask >> l) & 1) || !link.up || !((link.reach >> dst) & 1) || queued >= cfg.tx_data_cells) continue;
    int group = link.xoff_data ? 2 : queued < cfg.fill_line ? 0 : 1;
    if (chosen < 0 || group < chosen_group || (group == chosen_group && link.deficit < links[chosen].deficit)) {
      chosen = l;
      chosen_group = group;
    }
  }
  if (chosen < 0) {
    count(SPRAY_DATA_NO_CANDIDATE);
    return SprayResult::dropped;
  }
  links[chosen].deficit += static_cast<int64_t>(kWordBytes) * cell.words;
  links[chosen].data_queue.push_back(cell);
  return SprayResult::queued;
}

void Adapter::Impl::spray() {
  if (to_spray.empty() || to_spray.front().ready > now) return;
  spray_data(to_spray.front().cell);
  to_spray.pop_front();
}

// At a cell boundary a due link-control word goes first, then control cells, then data cells
void Adapter::Impl::link_tick() {
  for (int l = 0; l < kLinks; ++l) {
    Link& link = links[l];
    if (now < link.busy_until) continue;
    uint64_t spacing = cfg.keepalive_interval > 32 ? cfg.keepalive_interval - 32 : cfg.keepalive_interval;
    if (now >= link.last_link_word + spacing || link.last_link_word == 0) {
      link.last_link_word = std::max<uint64_t>(now, 1);
      link.busy_until = now + 1;
      continue;
    }
    // A control cell that has waited kSprayControlAge cycles, under XOFF from the peer, is dropped
    while (!link.ctl_queue.empty() && now >= link.ctl_since.front() + kSprayControlAge) {
      link.ctl_queue.pop_front();
      link.ctl_since.pop_front();
      count(SPRAY_CTL_AGED);
    }
    if (!cfg.enable || !link.up || !((cfg.link_mask >> l) & 1) || link.has_out) continue;
    std::deque<Cell>* queue = nullptr;
    if (!link.ctl_queue.empty() && !link.xoff_ctl) {
      queue = &link.ctl_queue;
      link.ctl_since.pop_front();
      link_ctr[l][LINK_CTL_SENT]++;
    } else if (!link.data_queue.empty() && !link.xoff_data) {
      queue = &link.data_queue;
      link_ctr[l][LINK_DATA_SENT]++;
    }
    if (!queue) continue;
    link.out = queue->front();
    queue->pop_front();
    link.has_out = true;
    link.busy_until = now + static_cast<uint64_t>(link.out.words);
  }
}

void Adapter::Impl::set_link_state(int l, bool up, bool xoff_data, bool xoff_ctl, uint64_t reach) {
  Link& link = links[l];
  bool was_up = link.up;
  link.up = up;
  link.xoff_data = xoff_data;
  link.xoff_ctl = xoff_ctl;
  link.reach = up ? reach : 0;
  if (was_up && !up) {
    link_ctr[l][LINK_DOWN_EVENTS]++;
    count(SPRAY_DATA_LINK_DOWN, link.data_queue.size());
    count(SPRAY_CTL_LINK_DOWN, link.ctl_queue.size());
    link.data_queue.clear();
    link.ctl_queue.clear();
    link.ctl_since.clear();
    update_ready();
    for (int node = 0; node < kNodes; ++node) {
      if (((reachable >> node) & 1) && node_in_range(node)) send_vector(node);
    }
  } else if (!was_up && up) {
    link_ctr[l][LINK_UP_EVENTS]++;
  }
  update_ready();
}

// Received cells pass the link checks, then data cells go to the reorder and control cells are parsed
void Adapter::Impl::rx_cell(int l, const Cell& cell) {
  CellHeader header = read_header(cell);
  if (header.kind == CellKind::link) return;
  if (header.kind == CellKind::invalid || header.len == 0 || header.len > kPayloadMax ||
      cell.words != cell_words(header.len)) {
    link_ctr[l][LINK_FRAMING]++;
    return;
  }
  if (!crc_ok(cell)) {
    link_ctr[l][LINK_CRC_ERRORS]++;
    return;
  }
  if (header.kind == CellKind::data) {
    link_ctr[l][LINK_DATA_RECEIVED]++;
    rx_data(header, cell);
  } else {
    link_ctr[l][LINK_CTL_RECEIVED]++;
    rx_control(l, header, cell);
  }
}

void Adapter::Impl::rx_control(int link, const CellHeader& header, const Cell& cell) {
  count(CTL_CELLS_RECEIVED);
  if (!cfg.enable) {
    count(CTL_DISABLED);
    return;
  }
  if (header.dst != cfg.node) {
    count(CTL_OTHER_NODE);
    return;
  }
  if (header.len % 4 != 0) {
    count(CTL_BAD_LENGTH);
    return;
  }

  // Incarnation of the sender. Two bits cannot tell a restart by value, so a restarted peer also announces
  // until the hold after its take of our first answer ends, and a hold after each change keeps its delayed
  // old cells from looking new.
  Peer& peer = peers[header.src];
  bool held = now < peer.hold_until;
  bool late = false;
  if (!peer.known) {
    peer.known = true;
    peer.inc = header.src_inc;
    peer.hold_until = now + cfg.control_bound;
    if (node_in_range(header.src)) send_vector(header.src);
  } else if (header.src_inc == peer.inc && !header.announce) {
    if (peer.answering) peer.hold_until = now + cfg.control_bound;
  } else if (header.src_inc == peer.inc && peer.answering) {
  } else if (header.src_inc == peer.inc && held) {
    // An announcing cell of the incarnation we hold, overtaken by the peer's first cell without announce
    late = true;
  } else if (!held) {
    peer.inc = header.src_inc;
    peer.hold_until = now + cfg.control_bound;
    ++peer.epoch;
    peer_restart(header.src);
  } else {
    count(CTL_STALE);
    return;
  }
  if (!late) peer.answering = header.announce;

  // First answer. A cell without answer that was built before it can still overtake it, so we announce on
  // through the hold it starts.
  bool announcing = announcing_to(header.src);
  if (announcing && !peer.answered && header.answer && header.dst_inc == cfg.incarnation) {
    peer.answered = true;
    peer.announce_until = now + cfg.control_bound;
    peer.hold_until = now + cfg.control_bound;
    announce_ending |= uint64_t{1} << header.src;
    announcing = announcing_to(header.src);
  }

  // After four restarts the dst_inc of a cell built for our earlier incarnation matches again. Only a cell
  // with answer was built after the peer took our restart, so while we announce we drop the others' messages.
  if (header.dst_inc != cfg.incarnation || (announcing && !header.answer)) {
    count(CTL_WRONG_DST_INC);
    return;
  }

  ReceivedCell received;
  received.since = now;
  received.link = link;
  received.node = header.src;
  received.epoch = peer.epoch;
  for (int m = 0; m < header.len / 4; ++m) {
    uint32_t word = 0;
    for (int k = 0; k < 4; ++k) word |= static_cast<uint32_t>(cell.bytes[kWordBytes + 4 * m + k]) << (8 * k);
    received.words.push_back(word);
  }
  rx_cells.push_back(std::move(received));
}

// bcf_ctl takes one received control cell at a time, once its lanes have nearly drained, and sorts its
// messages into the lanes. A cell not taken within kControlFifoAge cycles is dropped from the link's
// control RX FIFO and counted.
void Adapter::Impl::take_control_cell() {
  while (!rx_cells.empty() && now >= rx_cells.front().since + kControlFifoAge) {
    link_ctr[rx_cells.front().link][LINK_CTL_AGED]++;
    rx_cells.pop_front();
  }
  if (rx_cells.empty() || rx_grants.size() > 2 || rx_others.size() > 2) return;
  ReceivedCell cell = std::move(rx_cells.front());
  rx_cells.pop_front();
  for (uint32_t word : cell.words) {
    Message msg = parse_message(word);
    switch (msg.kind) {
      case MsgKind::none:
        break;
      case MsgKind::malformed:
        count(CTL_MALFORMED);
        break;
      case MsgKind::grant:
        count(CTL_GRANTS);
        rx_grants.push_back({now, cell.node, cell.epoch, word});
        break;
      case MsgKind::ret:
        count(CTL_RETURNS);
        rx_others.push_back({now, cell.node, cell.epoch, word});
        break;
      case MsgKind::status:
        count(CTL_STATUS);
        rx_others.push_back({now, cell.node, cell.epoch, word});
        break;
      case MsgKind::vector:
        count(CTL_VECTORS);
        rx_others.push_back({now, cell.node, cell.epoch, word});
        break;
    }
  }
}

// Messages of bcf_voq_ctl pass to the gather buffers two a cycle, vectors after the others. Received grants go to the source side and
// the other messages to the credit scheduler, two a cycle each. A received message that has waited
// kReceiveLaneAge cycles is dropped and counted, so that none is applied late, and so is one from a sender
// that restarted meanwhile.
void Adapter::Impl::source_message(int node, uint32_t word) { voq_out.push_back({now, node, 0, word}); }

void Adapter::Impl::control_lanes() {
  // Statuses and returns go ahead of vector messages
  for (int lane = 0; lane < 2; ++lane) {
    if (!voq_out.empty()) {
      QueuedMessage entry = voq_out.front();
      voq_out.pop_front();
      if ((reachable >> entry.node) & 1) {
        message(entry.node, entry.word);
      } else {
        count(ING_MESSAGES_UNREADY);
      }
      continue;
    }
    if (vector_out.empty()) break;
    int node = vector_out.front();
    if ((reachable >> node) & 1) message(node, vector_message(node, vector_index));
    if ((reachable >> node) & 1 && ++vector_index < kLocalVoqs / 2) continue;
    vector_out.pop_front();
    vector_pending &= ~(uint64_t{1} << node);
    vector_index = 0;
    if ((reachable >> node) & 1) repeat_returns(node);
  }
  take_control_cell();
  for (auto* queue : {&rx_grants, &rx_others}) {
    int taken = 0;
    while (!queue->empty() && taken < 2) {
      QueuedMessage entry = queue->front();
      queue->pop_front();
      if (now >= entry.since + kReceiveLaneAge || peers[entry.node].epoch != entry.epoch) {
        count(CTL_RX_AGED);
        continue;
      }
      ++taken;
      apply_message(entry.node, entry.word);
    }
  }
}

void Adapter::Impl::apply_message(int node, uint32_t word) {
  Message msg = parse_message(word);
  if (msg.kind == MsgKind::grant) {
    grant_received(node, msg.port, msg.tc, msg.cells);
  } else {
    credit_message(node, msg);
  }
}

// At a restart of peer P every side of this node forgets what it held for P
void Adapter::Impl::peer_restart(int node) {
  count(CTL_RESTARTS);
  GatherBuffer& buffer = gather[node];
  count(CTL_RESTART_DISCARDS, buffer.messages.size());
  buffer.messages.clear();
  gather_mask &= ~(uint64_t{1} << node);
  if (node_in_range(node)) {
    peer_restart_source(node);
    peer_restart_sink(node);
    peer_restart_credit(node);
  }
}

}  // namespace bcf
