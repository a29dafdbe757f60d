// Fabric element planes: random delay, output serialization, link flow control and reachability
#include "tb_fabric.h"

#include <algorithm>
#include <string>

#include "tb_measure.h"

namespace tb {

namespace {

std::string where(int link, uint64_t cycle) {
  return "link " + std::to_string(link) + " at cycle " + std::to_string(cycle);
}

// Grants and returns of credit among a control cell's messages
int credit_messages(const bcf::Cell& cell, int len) {
  int count = 0;
  for (int m = 0; m < len / 4; ++m) {
    uint32_t word = 0;
    for (int k = 0; k < 4; ++k) word |= static_cast<uint32_t>(cell.bytes[bcf::kWordBytes + 4 * m + k]) << (8 * k);
    bcf::Message message = bcf::parse_message(word);
    if (message.kind == bcf::MsgKind::grant || (message.kind == bcf::MsgKind::ret && message.cells > 0)) ++count;
  }
  return count;
}

}  // namespace

void Fabric::Ring::push(int item) {
  if (count_ == items_.size()) {
    std::vector<int> bigger(items_.size() * 2);
    for (size_t i = 0; i < count_; ++i) bigger[i] = items_[(head_ + i) & (items_.size() - 1)];
    items_.swap(bigger);
    head_ = 0;
  }
  items_[(head_ + count_) & (items_.size() - 1)] = item;
  ++count_;
}

Fabric::Fabric(const FabricConfig& config, std::vector<bcf::Adapter*> adapters, bcf::Scoreboard* scoreboard,
               ReorderMeter* meter)
    : config_(config), adapters_(std::move(adapters)), scoreboard_(scoreboard), meter_(meter), rng_(config.seed) {
  size_t wheel_size = 1;
  while (wheel_size < config_.delay_max + 2) wheel_size <<= 1;
  wheel_.resize(wheel_size);
  for (auto& slot : wheel_) slot.reserve(64);
  wheel_mask_ = wheel_size - 1;
  pool_.reserve(16384);
  free_.reserve(16384);

  // A source is held off a plane only once its cells back up behind a slow output, because at one word
  // per cycle the cells within their random delay never exceed delay_max words.
  xoff_on_ = config_.xoff_words ? config_.xoff_words : static_cast<int64_t>(config_.delay_max) + 512;
  xoff_off_ = std::max<int64_t>(xoff_on_ - 256, xoff_on_ / 2);
  xoff_ctl_on_ = xoff_on_ + 1024;

  for (int l = 0; l < bcf::kLinks; ++l) {
    Plane& plane = planes_[l];
    plane.ports.resize(static_cast<size_t>(config_.nodes));
    for (int n = 0; n < config_.nodes; ++n) {
      if (word_port(n) || (config_.mesh && config_.far_node[n][l] < 0)) plane.ports[n].up = false;
    }
    update_reach(plane);
  }
  if (config_.mesh) mesh_ports_changed();
}

// In mesh mode the adapter end of a wire to a DUT is up while the DUT's end is, and every port's state is
// told again when a DUT's end changes
void Fabric::mesh_ports_changed() {
  for (int l = 0; l < bcf::kLinks; ++l) {
    for (int n = 0; n < config_.nodes; ++n) {
      Port& port = planes_[l].ports[n];
      int far = config_.far_node[n][l];
      if (!word_port(n) && far >= 0 && word_port(far)) port.up = planes_[config_.far_link[n][l]].ports[far].up;
      port.state_dirty = true;
    }
  }
}

void Fabric::cut(int link, uint64_t cycle) {
  cut_at_[link] = cycle;
  cut_armed_[link] = true;
}

void Fabric::set_error_rates(int link, double corrupt, double drop) {
  corrupt_rate_[link] = corrupt;
  drop_rate_[link] = drop;
}

int Fabric::allocate() {
  if (free_.empty()) {
    pool_.emplace_back();
    return static_cast<int>(pool_.size() - 1);
  }
  int index = free_.back();
  free_.pop_back();
  return index;
}

void Fabric::free_flight(int index) {
  free_.push_back(index);
  --in_flight_;
}

void Fabric::lose(const bcf::Cell& cell, int node, int link, uint64_t cycle, bcf::FaultKind kind) {
  bcf::Fault fault;
  fault.kind = kind;
  fault.cycle = cycle;
  fault.node = node;
  fault.link = link;
  fault.cell = cell;
  scoreboard_->fault(fault);
}

void Fabric::lose_at_cut(const bcf::Cell& cell, int node, int link, uint64_t cycle) {
  lose(cell, node, link, cycle, bcf::FaultKind::cell_dropped);
  ++counters_.lost_at_cut;
  if (cut_loss_) cut_loss_(cell, link, cycle);
}

void Fabric::update_reach(Plane& plane) {
  uint64_t reach = 0;
  for (int n = 0; n < config_.nodes; ++n) {
    if (plane.ports[n].up) reach |= uint64_t{1} << n;
  }
  if (reach != plane.reach) {
    plane.reach = reach;
    plane.reach_dirty = true;
  }
}

// A cell enters plane l from node src and waits its random delay
void Fabric::accept(int l, int src, const bcf::Cell& cell, uint64_t cycle, int to) {
  bcf::CellHeader header = bcf::read_header(cell);
  int index = allocate();
  Flight& flight = pool_[index];
  flight.cell = cell;
  flight.src = src;
  flight.src_plane = l;
  flight.dst = to >= 0 ? to : header.dst;
  flight.plane = l;
  if (config_.mesh) {
    flight.dst = config_.far_node[src][l];
    flight.plane = config_.far_link[src][l];
  }
  flight.control = header.kind == bcf::CellKind::control;
  flight.accepted = cycle;
  ++in_flight_;
  ++counters_.cells;
  planes_[l].ports[src].held_words += cell.words;
  uint64_t delay = rng_.range(config_.delay_min, config_.delay_max);
  if (flight.control && flight.dst < config_.nodes && word_port(flight.dst) && cycle >= announce_from_[src]) {
    delay = header.announce ? config_.delay_max : config_.delay_min;
    if (header.announce) ++counters_.announcing_held;
  }
  uint64_t when = cycle + delay;
  wheel_[when & wheel_mask_].push_back(index);
}

void Fabric::cut_now(int l, uint64_t cycle) {
  cut_armed_[l] = false;
  cut_[l] = true;
  bcf::Fault fault;
  fault.kind = bcf::FaultKind::link_cut;
  fault.cycle = cycle;
  fault.node = config_.dut;
  fault.link = l;
  scoreboard_->fault(fault);

  // Cells caught on the wire in either direction are gone
  Port& port = planes_[l].ports[config_.dut];
  if (port.out_word > 0 && port.out_word < port.out.words) {
    lose_at_cut(port.out, config_.dut, l, cycle);
    ++counters_.cut_short_expected[l];
  }
  port.out_word = 0;
  port.busy_until = 0;
  if (port.framer.in_cell()) {
    lose_at_cut(port.framer.cell(), config_.dut, l, cycle);
    port.framer.abandon();
  }
}

void Fabric::isolate_now(uint64_t cycle) {
  int node = isolate_node_;
  isolate_node_ = -1;
  for (int l = 0; l < bcf::kLinks; ++l) {
    Plane& plane = planes_[l];
    Port& port = plane.ports[node];
    bcf::Fault fault;
    fault.kind = bcf::FaultKind::link_cut;
    fault.cycle = cycle;
    fault.node = node;
    fault.link = l;
    scoreboard_->fault(fault);
    port.up = false;
    port.state_dirty = true;
    for (Ring* queue : {&port.control, &port.data}) {
      while (!queue->empty()) {
        int index = queue->front();
        queue->pop();
        Flight& flight = pool_[index];
        planes_[flight.src_plane].ports[flight.src].held_words -= flight.cell.words;
        lose(flight.cell, node, l, cycle, bcf::FaultKind::cell_dropped);
        ++counters_.unreachable;
        free_flight(index);
      }
    }
    plane.queued &= ~(uint64_t{1} << node);
    update_reach(plane);
  }
}

void Fabric::release(uint64_t cycle) {
  for (int l = 0; l < bcf::kLinks; ++l) {
    if (cut_armed_[l] && cycle >= cut_at_[l]) cut_now(l, cycle);
  }
  if (isolate_node_ >= 0 && cycle >= isolate_at_) isolate_now(cycle);

  std::vector<int>& slot = wheel_[cycle & wheel_mask_];
  for (int index : slot) {
    Flight& flight = pool_[index];
    Plane& plane = planes_[flight.plane];
    if (flight.dst >= config_.nodes || !plane.ports[flight.dst].up) {
      lose(flight.cell, flight.dst < config_.nodes ? flight.dst : config_.dut, flight.plane, cycle,
           bcf::FaultKind::cell_dropped);
      ++counters_.unreachable;
      if (cut_[flight.plane] && flight.dst == config_.dut && cut_loss_) cut_loss_(flight.cell, flight.plane, cycle);
      planes_[flight.src_plane].ports[flight.src].held_words -= flight.cell.words;
      free_flight(index);
      continue;
    }
    Port& port = plane.ports[flight.dst];
    if (announce_watch_ && flight.control && word_port(flight.dst)) watch_announcing(flight);
    (flight.control ? port.control : port.data).push(index);
    if (!word_port(flight.dst)) plane.queued |= uint64_t{1} << flight.dst;
  }
  slot.clear();
}

// An announcing control cell that reaches a DUT's port after a later plain one of the same sender
void Fabric::watch_announcing(const Flight& flight) {
  bcf::CellHeader header = bcf::read_header(flight.cell);
  uint64_t& latest = latest_plain_[static_cast<size_t>(flight.src * bcf::kNodes + flight.dst)];
  if (!header.announce) {
    latest = std::max(latest, flight.accepted + 1);
    return;
  }
  if (flight.accepted + 1 >= latest) return;
  ++counters_.announcing_overtaken;
  if (credit_messages(flight.cell, header.len) > 0) ++counters_.announcing_overtaken_credit;
}

// Starts the next cell toward a DUT on link l, or returns false when nothing may start
bool Fabric::start_dut_cell(int node, int l, uint64_t cycle) {
  Plane& plane = planes_[l];
  Port& port = plane.ports[node];
  bool faulted = node == config_.dut;
  while (true) {
    Ring* queue = nullptr;
    if (!port.control.empty() && !port.peer_xoff_ctl) {
      queue = &port.control;
    } else if (!port.data.empty() && (!port.peer_xoff_data || (faulted && ignore_xoff_[l]))) {
      queue = &port.data;
    }
    if (!queue) return false;
    int index = queue->front();
    queue->pop();
    Flight& flight = pool_[index];
    planes_[flight.src_plane].ports[flight.src].held_words -= flight.cell.words;
    port.out = flight.cell;
    port.out_data = !flight.control;
    free_flight(index);

    if (!faulted) {
      port.out_clean = true;
      port.out_word = 0;
      return true;
    }
    if (cut_[l]) {
      lose_at_cut(port.out, config_.dut, l, cycle);
      continue;
    }
    if (rng_.chance(drop_rate_[l]) || control_fault(l, cycle, port.out, true)) {
      lose(port.out, config_.dut, l, cycle, bcf::FaultKind::cell_dropped);
      ++counters_.dropped;
      continue;
    }
    port.out_clean = true;
    if (rng_.chance(corrupt_rate_[l])) {
      lose(port.out, config_.dut, l, cycle, bcf::FaultKind::cell_corrupted);
      ++counters_.corrupted;
      int bit = static_cast<int>(rng_.range(0, static_cast<uint64_t>(port.out.words) * 128 - 1));
      port.out.bytes[bit / 8] ^= static_cast<uint8_t>(1u << (bit % 8));
      port.out_clean = false;
    }
    port.out_word = 0;
    return true;
  }
}

void Fabric::link_word(int node, int l, uint64_t cycle, LinkBus* bus) {
  Plane& plane = planes_[l];
  Port& port = plane.ports[node];
  bcf::LinkControl control;
  control.fabric = !config_.mesh;
  control.node = config_.mesh ? config_.far_node[node][l] : 0;
  control.xoff_data = port.xoff_data;
  control.xoff_ctl = port.xoff_ctl;
  control.reach_valid = !config_.mesh;
  control.keepalive = port.keepalive++ & 0xFF;
  control.reach = config_.mesh ? 0 : plane.reach;
  bcf::LinkWord word = bcf::make_link_word(control);
  if (node == config_.dut && rng_.chance(corrupt_rate_[l]))
    word.bytes[rng_.range(0, 15)] ^= static_cast<uint8_t>(1u << rng_.range(0, 7));
  if (node == config_.dut && corrupt_word_[l]) {
    word.bytes[5] ^= 0x10;
    corrupt_word_[l] = false;
  }
  bus->put(l, word.bytes.data(), true);
  port.link_word_due = false;
  port.last_link_word = cycle;
  if (port.xoff_data && !port.xoff_data_told) port.xoff_data_sent = cycle;
  port.xoff_data_told = port.xoff_data;
  ++counters_.link_words_to_dut;
}

// Directed faults that break the cell in progress toward the DUT on link l. Returns true when the fault
// took this cycle's word.
bool Fabric::break_cell(int l, uint64_t cycle, LinkBus* bus) {
  Port& port = planes_[l].ports[config_.dut];
  for (LinkFault& fault : link_faults_) {
    if (fault.done_to || fault.link != l || cycle < fault.cycle || fault.kind == LinkFault::Kind::control_drop ||
        fault.kind == LinkFault::Kind::return_drop ||
        fault.kind == LinkFault::Kind::seq_drop)
      continue;
    fault.done_to = true;
    if (fault.kind == LinkFault::Kind::cut_cell) {
      cut_now(l, cycle);
      return true;
    }
    lose(port.out, config_.dut, l, cycle, bcf::FaultKind::cell_dropped);
    ++counters_.broken_cells;
    ++counters_.cut_short_expected[l];
    port.out_word = 0;
    switch (fault.kind) {
      case LinkFault::Kind::gap:
        break;
      case LinkFault::Kind::early_start:
        link_word(config_.dut, l, cycle, bus);
        break;
      default:
        bus->put(l, port.out.bytes.data() + bcf::kWordBytes, false);
        bus->pcs_ok = static_cast<uint16_t>(bus->pcs_ok & ~(1u << l));
        break;
    }
    return true;
  }
  return false;
}

// Control cells lost on purpose, one each way per fault, and the data cell of one sequence number
bool Fabric::control_fault(int l, uint64_t cycle, const bcf::Cell& cell, bool toward) {
  bcf::CellHeader header = bcf::read_header(cell);
  for (LinkFault& fault : link_faults_) {
    if (cycle < fault.cycle) continue;
    if (fault.kind == LinkFault::Kind::seq_drop) {
      if (fault.done_to || !toward || header.kind != bcf::CellKind::data || header.src != fault.source ||
          header.seq != fault.seq)
        continue;
      fault.done_to = true;
      ++counters_.sequence_dropped;
      return true;
    }
    bool returns_only = fault.kind == LinkFault::Kind::return_drop;
    if ((fault.kind != LinkFault::Kind::control_drop && !returns_only) || fault.link != l ||
        header.kind != bcf::CellKind::control)
      continue;
    bool& done = toward ? fault.done_to : fault.done_from;
    if (done) continue;
    std::array<uint64_t, 3> kinds{};
    for (int m = 0; m < header.len / 4; ++m) {
      uint32_t word = 0;
      for (int k = 0; k < 4; ++k) word |= static_cast<uint32_t>(cell.bytes[bcf::kWordBytes + 4 * m + k]) << (8 * k);
      bcf::Message message = bcf::parse_message(word);
      if (message.kind == bcf::MsgKind::grant) ++kinds[0];
      if (message.kind == bcf::MsgKind::status || message.kind == bcf::MsgKind::vector) ++kinds[1];
      if (message.kind == bcf::MsgKind::ret && message.cells > 0) ++kinds[2];
    }
    if (returns_only && kinds[2] == 0) continue;
    done = true;
    ++counters_.control_dropped;
    counters_.grants_dropped += kinds[0];
    counters_.statuses_dropped += kinds[1];
    counters_.returns_dropped += kinds[2];
    return true;
  }
  return false;
}

void Fabric::to_dut(int node, uint64_t cycle, LinkBus* bus) {
  bus->valid = 0;
  bus->pcs_ok = 0;
  bool faulted = node == config_.dut;
  uint64_t interval = fast_link_words_ ? 16 : config_.keepalive_interval - 32;
  for (int l = 0; l < bcf::kLinks; ++l) {
    Plane& plane = planes_[l];
    Port& port = plane.ports[node];

    // Whatever reaches the output of a cut link is lost there
    if (faulted && cut_[l]) {
      port.peer_xoff_data = false;
      port.peer_xoff_ctl = false;
      start_dut_cell(node, l, cycle);
      continue;
    }
    bus->pcs_ok = static_cast<uint16_t>(bus->pcs_ok | (1u << l));

    // Words of the cell in progress
    if (port.out_word > 0 && port.out_word < port.out.words) {
      if (faulted && port.out_word > 1 && break_cell(l, cycle, bus)) continue;
      bus->put(l, port.out.bytes.data() + port.out_word * bcf::kWordBytes, false);
      if (++port.out_word == port.out.words && port.out_data && port.out_clean && faulted && meter_)
        meter_->arrival(port.out, cycle);
      continue;
    }
    port.out_word = 0;

    // At a cell boundary: a due link-control word, then control cells, then data cells
    if (port.link_word_due || cycle >= port.last_link_word + interval) {
      link_word(node, l, cycle, bus);
      continue;
    }
    if (!start_dut_cell(node, l, cycle)) continue;
    bus->put(l, port.out.bytes.data(), true);
    port.out_word = 1;
  }
}

void Fabric::from_dut(int node, uint64_t cycle, const LinkBus& bus) {
  bool faulted = node == config_.dut;
  for (int l = 0; l < bcf::kLinks; ++l) {
    Plane& plane = planes_[l];
    Port& port = plane.ports[node];

    // What the DUT still sends on a cut link is gone, but the recovery measure needs its data cells
    if (faulted && cut_[l]) {
      WordFramer::Result result = port.framer.feed(bus.has(l), true, bus.word[l]);
      if (result.cell_done && cut_loss_) cut_loss_(port.framer.cell(), l, cycle);
      continue;
    }
    bool valid = bus.has(l);
    const bcf::LinkWord& word = bus.word[l];

    // The DUT may start no data cell later than 32 cycles after our XOFF went out
    if (valid && word.start && word_kind(word) == bcf::CellKind::data && port.xoff_data_told &&
        cycle > port.xoff_data_sent + 32 + 1) {
      scoreboard_->error("DUT started a data cell under XOFF on " + where(l, cycle));
    }

    WordFramer::Result result = port.framer.feed(valid, true, word);
    if (result.cut_short && cycle < reset_until_[node]) {
      lose(port.framer.cell(), node, l, cycle, bcf::FaultKind::cell_dropped);
    } else if (result.cut_short) {
      scoreboard_->error("DUT cut a cell short on " + where(l, cycle));
    }
    if (result.framing) scoreboard_->error("DUT sent a framing error on " + where(l, cycle));
    if (result.link_word) {
      bcf::LinkControl control;
      ++counters_.link_words_from_dut;
      if (!bcf::parse_link_word(port.framer.link_word(), &control)) {
        scoreboard_->error("DUT sent a link-control word with a bad CRC on " + where(l, cycle));
      } else {
        if (control.fabric || control.node != node)
          scoreboard_->error("DUT link-control word names node " + std::to_string(control.node) + " on " + where(l, cycle));
        if (control.xoff_data && !port.peer_xoff_data) ++counters_.xoff_from_dut;
        port.peer_xoff_data = control.xoff_data;
        port.peer_xoff_ctl = control.xoff_ctl;
        port.last_good_link_word = cycle;
        if (!port.up) {
          port.up = true;
          port.link_word_due = true;
          update_reach(plane);
          if (config_.mesh) mesh_ports_changed();
        }
      }
    }
    if (!result.cell_done) continue;

    const bcf::Cell& cell = port.framer.cell();
    if (!bcf::crc_ok(cell)) {
      scoreboard_->error("DUT sent a cell with a bad CRC on " + where(l, cycle));
      continue;
    }
    bcf::CellHeader header = bcf::read_header(cell);
    if (header.src != node || header.dst >= config_.nodes || (config_.mesh && header.dst != config_.far_node[node][l])) {
      scoreboard_->error("DUT sent a cell from " + std::to_string(header.src) + " to " + std::to_string(header.dst) +
                         " on " + where(l, cycle));
      continue;
    }
    if (header.kind == bcf::CellKind::data) scoreboard_->sent(cell, l, cycle);
    if (sent_) sent_(cell);
    bool aimed = header.kind == bcf::CellKind::control && header.dst == drop_control_node_ && cycle < drop_control_until_;
    if (faulted && (aimed || rng_.chance(drop_rate_[l]) || control_fault(l, cycle, cell, false))) {
      lose(cell, node, l, cycle, bcf::FaultKind::cell_dropped);
      ++counters_.dropped;
      continue;
    }
    if (faulted && rng_.chance(corrupt_rate_[l])) {
      lose(cell, node, l, cycle, bcf::FaultKind::cell_corrupted);
      ++counters_.corrupted;
      continue;
    }
    accept(l, node, cell, cycle);
  }
}

void Fabric::collect(uint64_t cycle) {
  bcf::Cell cell;
  for (int n = 0; n < config_.nodes; ++n) {
    bcf::Adapter* adapter = adapters_[n];
    if (!adapter) continue;
    for (int l = 0; l < bcf::kLinks; ++l) {
      if (!adapter->tx_cell(l, cell)) continue;
      bcf::CellHeader header = bcf::read_header(cell);
      if (header.kind == bcf::CellKind::data) scoreboard_->sent(cell, l, cycle);
      if (sent_) sent_(cell);
      accept(l, n, cell, cycle);
    }
  }
}

// Output ports toward the remote adapters hand over a cell as it starts
void Fabric::serve(uint64_t cycle) {
  for (int l = 0; l < bcf::kLinks; ++l) {
    Plane& plane = planes_[l];
    uint64_t queued = plane.queued;
    while (queued) {
      int n = __builtin_ctzll(queued);
      queued &= queued - 1;
      Port& port = plane.ports[n];
      if (cycle < port.busy_until) continue;
      Ring* queue = nullptr;
      if (!port.control.empty() && !port.peer_xoff_ctl) {
        queue = &port.control;
      } else if (!port.data.empty() && !port.peer_xoff_data) {
        queue = &port.data;
      }
      if (queue) {
        int index = queue->front();
        queue->pop();
        Flight& flight = pool_[index];
        planes_[flight.src_plane].ports[flight.src].held_words -= flight.cell.words;
        adapters_[n]->rx_cell(l, flight.cell);
        port.busy_until = cycle + static_cast<uint64_t>(flight.cell.words);
        free_flight(index);
      }
      if (port.control.empty() && port.data.empty()) plane.queued &= ~(uint64_t{1} << n);
    }
  }
}

void Fabric::end_cycle(uint64_t cycle) {
  uint64_t timeout = 3ULL * config_.keepalive_interval + 16;
  for (int l = 0; l < bcf::kLinks; ++l) {
    Plane& plane = planes_[l];

    // A DUT's end of the link goes down after three keepalive intervals without a good word, and the
    // cells queued toward it are lost
    for (int n = 0; n < config_.nodes; ++n) {
      if (!word_port(n)) continue;
      Port& dut = plane.ports[n];
      if (!dut.up || cycle <= dut.last_good_link_word + timeout) continue;
      dut.up = false;
      dut.peer_xoff_data = false;
      dut.peer_xoff_ctl = false;
      update_reach(plane);
      if (config_.mesh) mesh_ports_changed();
      for (Ring* queue : {&dut.control, &dut.data}) {
        while (!queue->empty()) {
          int index = queue->front();
          queue->pop();
          Flight& flight = pool_[index];
          planes_[flight.src_plane].ports[flight.src].held_words -= flight.cell.words;
          lose(flight.cell, n, l, cycle, bcf::FaultKind::cell_dropped);
          ++counters_.unreachable;
          free_flight(index);
        }
      }
    }

    // Flow control toward every source
    for (int n = 0; n < config_.nodes; ++n) {
      Port& port = plane.ports[n];
      bool data = port.xoff_data ? port.held_words > xoff_off_ : port.held_words > xoff_on_;
      if (n == config_.dut && cycle >= xoff_from_[l] && cycle < xoff_until_[l]) data = true;
      bool control = port.xoff_ctl ? port.held_words > xoff_on_ : port.held_words > xoff_ctl_on_;
      if (data == port.xoff_data && control == port.xoff_ctl) continue;
      if (data && !port.xoff_data) ++(word_port(n) ? counters_.xoff_to_dut : counters_.xoff_to_remote);
      port.xoff_data = data;
      port.xoff_ctl = control;
      port.state_dirty = true;
      if (word_port(n)) port.link_word_due = true;
    }

    // Reachability and XOFF reach the remote adapters at once, and the DUTs with the next word
    if (plane.reach_dirty) {
      for (int n = 0; n < config_.nodes; ++n) {
        plane.ports[n].state_dirty = true;
        if (word_port(n)) plane.ports[n].link_word_due = true;
      }
      plane.reach_dirty = false;
    }
    for (int n = 0; n < config_.nodes; ++n) {
      Port& port = plane.ports[n];
      if (!port.state_dirty || !adapters_[n]) continue;
      port.state_dirty = false;
      adapters_[n]->set_link_state(l, port.up, port.xoff_data, port.xoff_ctl, config_.mesh ? mesh_reach(n, l) : plane.reach);
    }
  }
}

bool Fabric::idle() const { return in_flight_ == 0; }

}  // namespace tb
