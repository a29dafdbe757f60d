// Model stand-in for the DUT: a bcf::Adapter behind the word-level link layer of the specification
#include <algorithm>
#include <array>
#include <cstdio>
#include <iomanip>
#include <memory>
#include <vector>

#include "tb_dut.h"
#include "tb_random.h"

namespace tb {

namespace {

class ModelDut : public Dut {
 public:
  explicit ModelDut(const DutSetup& setup)
      : setup_(setup), adapter_(std::make_unique<bcf::Adapter>(setup.settings)), rng_(setup.seed * 31 + 7) {}

  const char* name() const override { return "model"; }

  void step(uint64_t cycle, const LinkBus& rx, LinkBus* tx) override {
    tx->valid = 0;

    // In reset nothing moves, and the restart brings a new adapter with the new incarnation
    if (in_reset_) {
      if (cycle < restart_at_) return;
      in_reset_ = false;
      retired_.push_back(std::move(adapter_));
      bcf::Settings settings = setup_.settings;
      settings.incarnation = incarnation_;
      adapter_ = std::make_unique<bcf::Adapter>(settings);
      links_ = {};
    }
    adapter_->tick(cycle);
    for (int l = 0; l < bcf::kLinks; ++l) {
      receive(l, cycle, rx.has(l), (rx.pcs_ok >> l) & 1, rx.word[l]);
      transmit(l, cycle, tx);
    }
    if (!held_valid_ && !rng_.chance(setup_.backpressure) && adapter_->egress(held_)) held_valid_ = true;
  }

  bool reset(uint64_t cycle, int incarnation) override {
    in_reset_ = true;
    restart_at_ = cycle + kResetCycles + kInitCycles;
    incarnation_ = incarnation & 3;
    held_valid_ = false;
    return true;
  }

  bool counter(const std::string& name, uint64_t* value) const override {
    unsigned link = 0;
    unsigned k = 0;
    if (std::sscanf(name.c_str(), "LINK:%2x%2x", &link, &k) == 2 && link < bcf::kLinks && k == 0x08) {
      *value = cut_short_[link];
      return true;
    }
    *value = adapter_->counters().get(name);
    return true;
  }

  bool ready_for_traffic() const override {
    uint16_t up = 0;
    for (int l = 0; l < bcf::kLinks; ++l) up = static_cast<uint16_t>(up | (links_[l].up << l));
    return !in_reset_ && up == setup_.expected_links && (adapter_->ready_vec() & setup_.all_nodes) == setup_.all_nodes;
  }

  bool can_offer(uint64_t cycle) const override { return !in_reset_ && adapter_->ingress_free() <= cycle; }

  uint64_t offer(const bcf::Packet& packet, uint64_t, bcf::DropReason* reason) override {
    adapter_->offer(packet, reason);
    return adapter_->ingress_free();
  }

  // The model takes one beat every cycle by construction
  uint64_t ingress_stalls() const override { return 0; }

  bool egress(bcf::Packet* packet) override {
    if (!held_valid_) return false;
    *packet = std::move(held_);
    held_valid_ = false;
    return true;
  }

  void sample(uint64_t cycle) override {
    if (cycle % 997 == 0) {
      std::string why;
      if (!in_reset_ && !adapter_->check(&why) && problems_.size() < 8) problems_.push_back("at cycle " + std::to_string(cycle) + ": " + why);
    }
    if (cycle % 1000 == 0) {
      int64_t reserved = 0;
      for (int p = 0; p < bcf::kPorts; ++p) {
        const bcf::PortCredit& port = adapter_->port_credit(p);
        reserved += port.store_used + port.outstanding + port.reserve;
      }
      peak_ = std::max<uint64_t>(peak_, static_cast<uint64_t>(std::max<int64_t>(reserved, 0)));
    }
  }

  bool drained(uint64_t) override { return !in_reset_ && adapter_->idle() && !held_valid_; }

  void begin_final(uint64_t) override {}
  bool final_done() const override { return true; }

  void final_checks(bcf::Scoreboard* scoreboard, std::ostream& console) override {
    for (const std::string& problem : problems_) scoreboard->error("DUT model invariant " + problem);
    std::string why;
    if (!adapter_->check(&why)) scoreboard->error("DUT model invariant at the end: " + why);
    const bcf::Counters& counters = adapter_->counters();
    uint64_t cell_drops = counters.get("LINK:0C00") + counters.get("LINK:0C0C");
    for (const auto& retired : retired_) {
      const bcf::Counters& before = retired->counters();
      cell_drops += before.get("LINK:0C00") + before.get("LINK:0C0C");
    }
    scoreboard->cell_drop_count(setup_.settings.node, cell_drops);
    for (int p = 0; p < bcf::kPorts; ++p) {
      if (!bcf::conserved(counters.port[p])) scoreboard->error("DUT credit not conserved on port " + std::to_string(p));
    }
    if (counters.buffers_free + counters.buffers_used != bcf::kBuffers)
      scoreboard->error("DUT buffers free plus used is not the total");
    if (counters.store_free + counters.store_used != bcf::kStoreCells)
      scoreboard->error("DUT store cells free plus used is not the total");
    bcf::PortCredit total;
    for (const bcf::PortCredit& port : counters.port) {
      total.issued += port.issued;
      total.consumed += port.consumed;
      total.returned += port.returned;
      total.written_off += port.written_off;
    }
    double issued = std::max<double>(1.0, static_cast<double>(total.issued));
    console << "  DUT credit: " << total.issued << " cells granted, " << std::fixed << std::setprecision(1)
            << 100.0 * static_cast<double>(total.consumed) / issued << "% consumed, "
            << 100.0 * static_cast<double>(total.returned) / issued << "% returned, "
            << 100.0 * static_cast<double>(total.written_off) / issued << "% written off\n"
            << std::defaultfloat;
    uint64_t cut_short = 0;
    for (uint64_t count : cut_short_) cut_short += count;
    console << "  DUT link layer: " << cut_short << " cut-short cells, " << framing_ << " framing errors, "
            << bad_link_words_ << " bad link-control words received\n";
    uint64_t drops = 0;
    for (uint64_t count : counters.drops) drops += count;
    console << "  DUT counters: " << drops << " ingress drops, " << counters.get("LINK:0C00") << "+"
            << counters.get("LINK:0C01") << " cells without a spray candidate, " << counters.get("EGR:0007") << "+"
            << counters.get("EGR:0008") << " reorder skips, " << counters.get("EGR:0004") << " stale and "
            << counters.get("EGR:0005") << " duplicate cells, " << counters.get("EGR:0103") << "/"
            << counters.get("EGR:0104") << "/" << counters.get("EGR:0105") << " discards (gap/header/idle), "
            << counters.get("EGR:0201") << " lost grants, " << counters.get("EGR:0202") << " backstop write-offs, "
            << counters.get("EGR:0203") << " extra grants, " << counters.get("EGR:0204") << " excess returned cells, "
            << counters.get("CTL:000C") << "+" << counters.get("CTL:0010") << " control messages dropped (full/unsent), "
            << counters.get("CTL:0007") << " stale control cells, " << counters.get("EGR:0206")
            << " resynchronized grant counts\n";
  }

  bool stopped(std::string*) const override { return false; }

  // Only the reorder timeout, which takes effect at once without the sequencer
  bool mode_change(const ModeChange& change, uint64_t cycle) override {
    if (change.kind != ModeChange::Kind::reorder) return false;
    bcf::Settings settings = adapter_->settings();
    settings.reorder_timeout = change.value;
    adapter_->update(settings);
    ModeResult result;
    result.change = change;
    result.requested = result.done = cycle;
    result.finished = true;
    results_.push_back(result);
    return true;
  }

  const std::vector<ModeResult>& mode_results() const override { return results_; }

  bool outstanding(int64_t* cells) const override {
    *cells = 0;
    for (int p = 0; p < bcf::kPorts; ++p) *cells += adapter_->port_credit(p).outstanding;
    return true;
  }

  bool peak_reservation(uint64_t* cells) const override {
    *cells = peak_;
    return true;
  }

  const bcf::Adapter* adapter() const override { return adapter_.get(); }

 private:
  struct LinkState {
    WordFramer framer;
    bool up = false;
    bool xoff_data = false;
    bool xoff_ctl = false;
    uint64_t reach = 0;
    uint32_t good_words = 0;
    uint64_t last_good_link_word = 0;
    uint64_t interval_start = 0;

    bcf::Cell out;
    int out_word = 0;
    uint64_t last_link_word = 0;
    bool link_word_sent = false;
    int keepalive = 0;
  };

  void apply(int l) {
    LinkState& link = links_[l];
    adapter_->set_link_state(l, link.up, link.xoff_data, link.xoff_ctl, link.up ? link.reach : 0);
  }

  void error_seen(LinkState& link) { link.good_words = 0; }

  void receive(int l, uint64_t cycle, bool valid, bool pcs_ok, const bcf::LinkWord& word) {
    LinkState& link = links_[l];
    const bcf::Settings& cfg = adapter_->settings();
    WordFramer::Result result = link.framer.feed(valid, pcs_ok, word);
    if (result.cut_short) {
      ++cut_short_[l];
      error_seen(link);
    }
    if (result.framing) {
      ++framing_;
      error_seen(link);
    }
    if (result.link_word) {
      bcf::LinkControl control;
      if (!bcf::parse_link_word(link.framer.link_word(), &control)) {
        ++bad_link_words_;
        error_seen(link);
      } else {
        ++link.good_words;
        link.last_good_link_word = cycle;
        link.interval_start = cycle;
        bool changed = control.xoff_data != link.xoff_data || control.xoff_ctl != link.xoff_ctl;
        link.xoff_data = control.xoff_data;
        link.xoff_ctl = control.xoff_ctl;
        // Reachability: the reach field of a fabric element, or in mesh mode the node of the peer adapter
        bool mesh = cfg.mode == bcf::Mode::mesh;
        uint64_t reach = link.reach;
        if (mesh && !control.fabric) reach = uint64_t{1} << control.node;
        if (!mesh && control.reach_valid) reach = control.reach;
        if (reach != link.reach) {
          link.reach = reach;
          changed = true;
        }
        if (!link.up && link.good_words >= cfg.link_up_words) {
          link.up = true;
          changed = true;
        }
        if (changed) apply(l);
      }
    }
    if (result.cell_done) {
      const bcf::Cell& cell = link.framer.cell();
      if (bcf::crc_ok(cell)) {
        link.good_words += static_cast<uint32_t>(cell.words);
      } else {
        error_seen(link);
      }
      adapter_->rx_cell(l, cell);
    }

    // Keepalive: an interval without a good word restarts the count, three take the link down
    uint64_t interval = cfg.keepalive_interval;
    if (cycle >= link.interval_start + interval) {
      link.good_words = 0;
      link.interval_start = cycle;
    }
    if (link.up && cycle >= link.last_good_link_word + 3 * interval) {
      link.up = false;
      link.reach = 0;
      apply(l);
    }
  }

  void transmit(int l, uint64_t cycle, LinkBus* tx) {
    LinkState& link = links_[l];
    const bcf::Settings& cfg = adapter_->settings();
    if (link.out_word > 0 && link.out_word < link.out.words) {
      tx->put(l, link.out.bytes.data() + link.out_word * bcf::kWordBytes, false);
      ++link.out_word;
      return;
    }
    link.out_word = 0;
    if (!link.link_word_sent || cycle >= link.last_link_word + cfg.keepalive_interval - 32) {
      bcf::LinkControl control;
      control.node = cfg.node;
      control.keepalive = link.keepalive++ & 0xFF;
      bcf::LinkWord word = bcf::make_link_word(control);
      tx->put(l, word.bytes.data(), true);
      link.last_link_word = cycle;
      link.link_word_sent = true;
      return;
    }
    if (!adapter_->tx_cell(l, link.out)) return;
    tx->put(l, link.out.bytes.data(), true);
    link.out_word = 1;
  }

  // A core reset as the RTL harness drives it, then the table clearing before INIT_DONE (one entry of
  // 8,192 per cycle) and the NODE_CFG write
  static constexpr uint64_t kResetCycles = 24;
  static constexpr uint64_t kInitCycles = 8192 + 64;

  DutSetup setup_;
  std::unique_ptr<bcf::Adapter> adapter_;
  std::vector<std::unique_ptr<bcf::Adapter>> retired_;
  bool in_reset_ = false;
  uint64_t restart_at_ = 0;
  int incarnation_ = 0;
  Rng rng_;
  std::array<LinkState, bcf::kLinks> links_;
  bcf::Packet held_;
  bool held_valid_ = false;
  uint64_t peak_ = 0;
  std::array<uint64_t, bcf::kLinks> cut_short_{};
  uint64_t framing_ = 0;
  uint64_t bad_link_words_ = 0;
  std::vector<std::string> problems_;
  std::vector<ModeResult> results_;
};

}  // namespace

std::unique_ptr<Dut> make_model_dut(const DutSetup& setup) { return std::make_unique<ModelDut>(setup); }

}  // namespace tb
