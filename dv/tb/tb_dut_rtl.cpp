// Verilated bcf_top behind the harness: clocks, resets, APB, streams and link words
#include "tb_dut.h"

#ifdef BCF_TB_RTL

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <string>
#include <vector>

#include "Vbcf_top.h"
#include "bcf_regs.h"
#include "tb_random.h"
#include "verilated.h"
#ifdef BCF_TB_COVERAGE
#include "verilated_cov.h"
#endif

namespace tb {

namespace {

// Core clock 450 MHz, APB clock 100 MHz, in picoseconds
constexpr uint64_t kClkPeriod = 2222;
constexpr uint64_t kClkHalf = 1111;
constexpr uint64_t kPclkHalf = 5000;
constexpr uint64_t kPclkOffset = 700;
constexpr uint64_t kResetCycles = 24;
constexpr int kMaxErrors = 20;

template <size_t Words>
void put_bytes(VlWide<Words>& wide, size_t first_word, const uint8_t* bytes, size_t count) {
  for (size_t w = 0; w < count / 4; ++w) {
    const uint8_t* b = bytes + 4 * w;
    wide[first_word + w] = static_cast<EData>(b[0]) | static_cast<EData>(b[1]) << 8 | static_cast<EData>(b[2]) << 16 |
                           static_cast<EData>(b[3]) << 24;
  }
}

template <size_t Words>
void get_bytes(const VlWide<Words>& wide, size_t first_word, uint8_t* bytes, size_t count) {
  for (size_t w = 0; w < count / 4; ++w) {
    EData word = wide[first_word + w];
    for (int k = 0; k < 4; ++k) bytes[4 * w + k] = static_cast<uint8_t>(word >> (8 * k));
  }
}

struct ApbOp {
  enum class Kind { write, read, poll };
  Kind kind = Kind::write;
  uint16_t addr = 0;
  uint32_t data = 0;
  uint32_t mask = 0;
  uint32_t value = 0;
  bool check = false;
  bool errors_ok = false;
  int slot = -1;
  uint64_t tries = 0;
  uint64_t limit = 1;
  std::string what;

  // Steps of a mode change, checked as they finish
  enum class Step { none, request, busy_clear, flushed, irq_set, irq_clear, mode, mask, reorder };
  int change = -1;
  Step step = Step::none;
  uint32_t expect = 0;
};

class RtlDut : public Dut {
 public:
  explicit RtlDut(const DutSetup& setup) : setup_(setup), rng_(setup.seed * 131 + 5) {
    context_.randReset(2);
    context_.randSeed(static_cast<int>(setup.seed % 0x7FFFFFFE) + 1);
        context_.fatalOnError(false);
    // Assertions start once the resets have been applied: the first evaluation can see a clock edge
    // on flops that hold random values and have not been reset yet
    context_.assertOn(false);
    if (setup.argc) context_.commandArgs(setup.argc, setup.argv);
    top_ = std::make_unique<Vbcf_top>(&context_, "bcf_top");
    top_->clk = 0;
    top_->pclk = 0;
    top_->rst_n = 1;
    top_->presetn = 1;
    top_->psel = 0;
    top_->penable = 0;
    top_->pwrite = 0;
    top_->pstrb = 0xF;
    top_->pprot = 0;
    top_->s_axis_tvalid = 0;
    top_->m_axis_tready = 1;
    top_->rx_valid = 0;
    top_->rx_start = 0;
    top_->rx_pcs_ok = 0;
    top_->eval();

        // Clock both synchronizers out of their random initial state before the resets fall. A
    // synchronizer that starts low gives the flops behind it no falling edge, and they would keep
    // random values until the first clock edge, although the outputs must be low at once.
    for (int edge = 0; edge < 3; ++edge) {
      top_->clk = 1;
      top_->pclk = 1;
      top_->eval();
      top_->clk = 0;
      top_->pclk = 0;
      top_->eval();
    }

    // Both resets fall after time zero so that the asynchronous resets see an edge
    top_->rst_n = 0;
    top_->presetn = 0;
    top_->eval();
    next_pclk_ = kPclkOffset;
    program_bring_up();
  }

  ~RtlDut() override {
    top_->final();
    write_coverage();
  }

  const char* name() const override { return "rtl"; }

  void step(uint64_t cycle, const LinkBus& rx, LinkBus* tx) override {
        Vbcf_top& top = *top_;
    now_ = cycle;
    if (cycle == 2) context_.assertOn(true);
    if (cycle == kResetCycles) {
      top.rst_n = 1;
      top.presetn = 1;
    }

    // A core reset in the middle of the run, and the restart by software once it is released
    if (reset_from_ && cycle == reset_from_) start_core_reset();
    if (reset_from_ && cycle == reset_from_ + kResetCycles) {
      top.rst_n = 1;
      program_bring_up();
    }
    bool in_reset = cycle < kResetCycles || (reset_from_ && cycle >= reset_from_ && cycle < reset_from_ + kResetCycles);

    // Inputs of this cycle
    uint16_t start = 0;
    for (int l = 0; l < bcf::kLinks; ++l) {
      if (rx.has(l) && rx.word[l].start) start = static_cast<uint16_t>(start | (1u << l));
      put_bytes(top.rx_data, static_cast<size_t>(4 * l), rx.word[l].bytes.data(), bcf::kWordBytes);
    }
    top.rx_valid = rx.valid;
    top.rx_start = start;
    top.rx_pcs_ok = rx.pcs_ok;
    drive_ingress();
    top.m_axis_tready = rng_.chance(setup_.backpressure) ? 0 : 1;
    top.eval();

    // Outputs of this cycle and the handshakes that complete at the edge
    tx->valid = 0;
    uint16_t valid = static_cast<uint16_t>(top.tx_valid);
    uint16_t starts = static_cast<uint16_t>(top.tx_start);
    for (int l = 0; l < bcf::kLinks; ++l) {
      uint8_t bytes[bcf::kWordBytes];
      get_bytes(top.tx_data, static_cast<size_t>(4 * l), bytes, bcf::kWordBytes);
      if ((valid >> l) & 1) {
        tx->put(l, bytes, (starts >> l) & 1);
      } else if (std::any_of(bytes, bytes + bcf::kWordBytes, [](uint8_t b) { return b != 0; })) {
        complain("tx_data of link " + std::to_string(l) + " is not zero while tx_valid is low at cycle " +
                 std::to_string(cycle));
      }
    }
    if (in_reset && (top.s_axis_tready || top.m_axis_tvalid || valid || top.irq))
      complain("an output is high during core reset at cycle " + std::to_string(cycle));
    sample_ingress(cycle);
    sample_egress(cycle);

    // Rising and falling edge of clk, with the pclk edges that fall in between
    uint64_t rise = cycle * kClkPeriod;
    top.clk = 1;
    top.eval();
    pclk_until(rise + kClkHalf);
    top.clk = 0;
    top.eval();
    pclk_until(rise + kClkPeriod);
    context_.timeInc(1);
  }

  bool ready_for_traffic() const override { return bring_up_done_ && ops_.empty() && !in_transfer_; }

  std::string waiting_for() const override {
    std::string text = ops_.empty() ? std::string("nothing") : ops_.front().what;
    for (const std::string& problem : problems_) text += "; " + problem;
    return text;
  }

  bool can_offer(uint64_t) const override { return !ingress_busy_; }

  uint64_t offer(const bcf::Packet& packet, uint64_t cycle, bcf::DropReason* reason) override {
    if (reason) *reason = bcf::DropReason::none;
    ingress_ = packet;
    ingress_busy_ = true;
    ingress_beat_ = 0;
    ingress_beats_ = static_cast<int>((packet.data.size() + bcf::kBeatBytes - 1) / bcf::kBeatBytes);
    return cycle + 1 + static_cast<uint64_t>(ingress_beats_);
  }

  uint64_t ingress_stalls() const override { return stalls_; }

  bool egress(bcf::Packet* packet) override {
    if (done_.empty()) return false;
    *packet = std::move(done_.front());
    done_.pop_front();
    return true;
  }

  // Every 50,000 cycles a PORT_CREDIT snapshot and the buffer and store gauges are read and checked
  void sample(uint64_t cycle) override {
    if (final_started_ || !bring_up_done_) return;
    if (periodic_pending_ && ops_.empty() && !in_transfer_) {
      periodic_pending_ = false;
      check_credit(periodic_credit_, "at cycle " + std::to_string(periodic_cycle_));
      uint64_t buffers = entry(periodic_buffers_);
      uint64_t store = entry(periodic_store_);
      if (BCF_GAUGE_FREE(buffers) + BCF_GAUGE_USED(buffers) != bcf::kBuffers ||
          BCF_GAUGE_FREE(store) + BCF_GAUGE_USED(store) != bcf::kStoreCells)
        complain("buffer or store gauges do not add up to the total at cycle " + std::to_string(periodic_cycle_));
      next_periodic_ = cycle + kPeriodicCycles;
      return;
    }
    if (periodic_pending_ || !ops_.empty() || in_transfer_ || cycle < next_periodic_) return;
    if (next_periodic_ == 0) {
      next_periodic_ = cycle + kPeriodicCycles;
      return;
    }
    periodic_pending_ = true;
    periodic_cycle_ = cycle;
    read_credit(periodic_credit_);
    periodic_buffers_ = table_read(BCF_TABLE_ING_COUNTERS, BCF_ING_BUFFER_GAUGE);
    periodic_store_ = table_read(BCF_TABLE_EGR_COUNTERS, BCF_EGR_STORE_GAUGE);
  }

  // The buffer and store gauges, read every few thousand cycles, both show nothing used
  bool drained(uint64_t cycle) override {
    if (gauge_pending_ && ops_.empty() && !in_transfer_) {
      gauge_pending_ = false;
      uint64_t buffers = entry(gauge_buffers_);
      uint64_t store = entry(gauge_store_);
      empty_ = BCF_GAUGE_USED(buffers) == 0 && BCF_GAUGE_USED(store) == 0;
      next_gauge_ = cycle + 4000;
    }
    if (!gauge_pending_ && ops_.empty() && cycle >= next_gauge_) {
      gauge_buffers_ = table_read(BCF_TABLE_ING_COUNTERS, BCF_ING_BUFFER_GAUGE);
      gauge_store_ = table_read(BCF_TABLE_EGR_COUNTERS, BCF_EGR_STORE_GAUGE);
      gauge_pending_ = true;
    }
    return empty_;
  }

  // Counters, gauges and a credit snapshot through the table port
  using CreditSlots = int[bcf::kPorts][BCF_PORT_CREDIT_OUTSTANDING + 1];

  void read_credit(CreditSlots& slots) {
    write(BCF_REG_TBL_ID, BCF_TABLE_PORT_CREDIT, "TBL_ID");
    write(BCF_REG_TBL_INDEX, BCF_PORT_CREDIT_TAKE_SNAPSHOT, "TBL_INDEX");
    write(BCF_REG_TBL_DATA_LO, 0, "TBL_DATA_LO");
    write(BCF_REG_TBL_CMD, BCF_TBL_CMD_GO | BCF_TBL_CMD_WRITE, "TBL_CMD");
    poll(BCF_REG_TBL_CMD, BCF_TBL_CMD_BUSY, 0, 2000, false, "PORT_CREDIT snapshot");
    for (int p = 0; p < bcf::kPorts; ++p) {
      for (uint32_t k = 0; k <= BCF_PORT_CREDIT_OUTSTANDING; ++k)
        slots[p][k] = table_read(BCF_TABLE_PORT_CREDIT, BCF_PORT_CREDIT_SNAPSHOT | BCF_PORT_CREDIT_INDEX(p, k));
    }
  }

  void check_credit(const CreditSlots& slots, const std::string& when) {
    for (int p = 0; p < bcf::kPorts; ++p) {
      uint32_t issued = low(slots[p][BCF_PORT_CREDIT_ISSUED]);
      uint32_t sum = low(slots[p][BCF_PORT_CREDIT_CONSUMED]) + low(slots[p][BCF_PORT_CREDIT_RETURNED]) +
                     low(slots[p][BCF_PORT_CREDIT_WRITTEN_OFF]) + low(slots[p][BCF_PORT_CREDIT_OUTSTANDING]);
      if (issued != sum)
        complain("credit not conserved on port " + std::to_string(p) + " " + when + ": issued " + std::to_string(issued) +
                 ", consumed plus returned plus written off plus outstanding " + std::to_string(sum));
    }
  }

  void begin_final(uint64_t) override {
    final_started_ = true;
    read_credit(credit_slot_);
    for (uint32_t k = 0; k < 8; ++k) drop_slot_[k] = table_read(BCF_TABLE_ING_COUNTERS, BCF_ING_DROP_BAD_DESTINATION + k);
    buffer_slot_ = table_read(BCF_TABLE_ING_COUNTERS, BCF_ING_BUFFER_GAUGE);
    store_slot_ = table_read(BCF_TABLE_EGR_COUNTERS, BCF_EGR_STORE_GAUGE);
    skip_slot_ = table_read(BCF_TABLE_EGR_COUNTERS, BCF_EGR_SKIP_TIMEOUT);
    packets_slot_ = table_read(BCF_TABLE_EGR_COUNTERS, BCF_EGR_PACKETS_SENT);
    for (int l = 0; l < bcf::kLinks; ++l) {
      for (int k = 0; k < kLinkErrorCounters; ++k)
        link_slot_[l][k] = table_read(BCF_TABLE_LINK_COUNTERS, BCF_LINK_INDEX(l, BCF_LINK_CELL_CRC_ERRORS + k));
    }
    for (uint32_t k = 0; k < kCtlCounters; ++k) ctl_slot_[k] = table_read(BCF_TABLE_CTL_COUNTERS, k);
    for (uint32_t k = 0; k < kEgrCounters; ++k) egr_slot_[k] = table_read(BCF_TABLE_EGR_COUNTERS, kEgrIndex[k]);
    for (uint32_t k = 0; k < kIngCounters; ++k) ing_slot_[k] = table_read(BCF_TABLE_ING_COUNTERS, kIngIndex[k]);
    for (uint32_t k = 0; k < kSprayCounters; ++k)
      spray_slot_[k] = table_read(BCF_TABLE_LINK_COUNTERS, BCF_LINK_INDEX(BCF_LINK_SPRAY, kSprayIndex[k]));
    ready_slot_ = read(BCF_REG_READY_LO, "READY_LO");
    irq_slot_ = read(BCF_REG_IRQ_CAUSE, "IRQ_CAUSE");
    for (size_t k = 0; k < kCoverCounters.size(); ++k)
      cover_slot_[k] = table_read(kCoverCounters[k].table, kCoverCounters[k].index);
    for (int p = 0; p < bcf::kPorts; ++p)
      late_slot_[p] = table_read(BCF_TABLE_PORT_CREDIT, BCF_PORT_CREDIT_INDEX(p, BCF_PORT_CREDIT_LATE));
  }

  // The error counters of the specification's Errors table go into the coverage data as cover points,
  // each counting what the DUT counted. BCF_COVERAGE_FILE names the file, and the later instances of a
  // system run add their number to it.
  void write_coverage() {
    const char* file = std::getenv("BCF_COVERAGE_FILE");
    if (file == nullptr) return;
#ifdef BCF_TB_COVERAGE
    if (final_started_ && final_done()) {
      cover_counts_.assign(kCoverCounters.size() + kLinkErrorCounters + 2, 0);
      for (size_t k = 0; k < kCoverCounters.size(); ++k) cover_counts_[k] = low(cover_slot_[k]);
      for (int k = 0; k < kLinkErrorCounters; ++k) {
        for (int l = 0; l < bcf::kLinks; ++l) cover_counts_[kCoverCounters.size() + k] += low(link_slot_[l][k]);
      }
      for (int p = 0; p < bcf::kPorts; ++p) {
        cover_counts_[kCoverCounters.size() + kLinkErrorCounters] += low(credit_slot_[p][BCF_PORT_CREDIT_WRITTEN_OFF]);
        cover_counts_[kCoverCounters.size() + kLinkErrorCounters + 1] += low(late_slot_[p]);
      }
      cover_names_.clear();
      for (const CoverCounter& counter : kCoverCounters) cover_names_.push_back(counter.name);
      for (int k = 0; k < kLinkErrorCounters; ++k) {
        char name[16];
        std::snprintf(name, sizeof name, "LINK:l%02X", BCF_LINK_CELL_CRC_ERRORS + k);
        cover_names_.push_back(name);
      }
      cover_names_.push_back("PORT_CREDIT:written_off");
      cover_names_.push_back("PORT_CREDIT:late");
      // Inserting a point sets its count to 0, so the counts are put in after every point is inserted
      std::vector<uint32_t> counts = cover_counts_;
      for (size_t k = 0; k < cover_names_.size(); ++k) {
        std::string name = "counter " + cover_names_[k];
        VL_COVER_INSERT(context_.coveragep(), "harness", &cover_counts_[k], "type", "user", "page", "v_user/harness",
                        "comment", name.c_str());
      }
      cover_counts_ = counts;
    }
    static int instances = 0;
    std::string name = file;
    if (instances++ > 0) name += "." + std::to_string(instances);
    context_.coveragep()->write(name);
#endif
  }

  bool final_done() const override { return ops_.empty() && !in_transfer_; }

  void final_checks(bcf::Scoreboard* scoreboard, std::ostream& console) override {
    // A DUT that stopped early never made its end-of-run reads, so there are no slots to check
    if (!final_started_ || !final_done()) {
      for (const std::string& problem : problems_) scoreboard->error("DUT " + problem);
      scoreboard->error("DUT end-of-run register reads were not made");
      return;
    }
    check_credit(credit_slot_, "at the end");
    for (const std::string& problem : problems_) scoreboard->error("DUT " + problem);

    uint64_t buffers = entry(buffer_slot_);
    uint64_t store = entry(store_slot_);
    if (BCF_GAUGE_FREE(buffers) + BCF_GAUGE_USED(buffers) != bcf::kBuffers)
      scoreboard->error("DUT buffers free " + std::to_string(BCF_GAUGE_FREE(buffers)) + " plus used " +
                        std::to_string(BCF_GAUGE_USED(buffers)) + " is not 32768");
    if (BCF_GAUGE_FREE(store) + BCF_GAUGE_USED(store) != bcf::kStoreCells)
      scoreboard->error("DUT store cells free " + std::to_string(BCF_GAUGE_FREE(store)) + " plus used " +
                        std::to_string(BCF_GAUGE_USED(store)) + " is not 8192");

    uint64_t drops = 0;
    for (int slot : drop_slot_) drops += low(slot);
    scoreboard->drop_count(setup_.settings.node, drops);

    // Data cells the DUT counted as dropped before a link (no spray candidate, link down, TX queue flushed),
    // and the packets a mode change flushed
    uint64_t cell_drops = 0;
    for (uint32_t k = 0; k < kSprayCounters; ++k) {
      uint32_t index = kSprayIndex[k];
      if (index != BCF_SPRAY_CTL_NO_LINK && index != BCF_SPRAY_CTL_DROPPED_DOWN && index != BCF_SPRAY_CTL_AGED)
        cell_drops += low(spray_slot_[k]);
    }
    scoreboard->cell_drop_count(setup_.settings.node, cell_drops);
    for (uint32_t i = 0; i < kIngCounters; ++i) {
      if (kIngIndex[i] == BCF_ING_FLUSHED_PACKETS) scoreboard->node_count(setup_.settings.node, "ING:0100", low(ing_slot_[i]));
    }
    console << "  DUT counters: " << drops << " ingress drops, " << low(skip_slot_) << " reorder skips, "
            << low(packets_slot_) << " packets sent, " << BCF_GAUGE_USED(buffers) << " buffers and "
            << BCF_GAUGE_USED(store) << " store cells still used\n";

    // Receive errors and control drops, for the log only: the fabric checks what it can see itself
    static const char* const link_names[kLinkErrorCounters] = {"cell CRC errors", "LCW CRC errors", "cut short",
                                                               "framing errors",  "RX FIFO full",   "down",
                                                               "up",              "keepalive misses"};
    for (int k = 0; k < kLinkErrorCounters; ++k) {
      console << "  DUT links, " << link_names[k] << ":";
      for (int l = 0; l < bcf::kLinks; ++l) console << " " << low(link_slot_[l][k]);
      console << "\n";
    }
    console << "  DUT control counters:";
    for (uint32_t k = 0; k < kCtlCounters; ++k) console << " " << low(ctl_slot_[k]);
    console << "\n  DUT egress counters:";
    for (uint32_t k = 0; k < kEgrCounters; ++k) console << " " << std::hex << kEgrIndex[k] << std::dec << "=" << low(egr_slot_[k]);
    console << "\n  DUT ingress counters:";
    for (uint32_t k = 0; k < kIngCounters; ++k) console << " " << std::hex << kIngIndex[k] << std::dec << "=" << low(ing_slot_[k]);
    console << "\n  DUT READY_LO: 0x" << std::hex << low(ready_slot_) << std::dec << "\n";
  }

  bool stopped(std::string* why) const override {
    if (!context_.gotError() && !context_.gotFinish()) return false;
    *why = context_.gotError() ? "the DUT stopped on an error or a failed assertion" : "the DUT executed $finish";
    return true;
  }

  // A core reset alone, from the next cycle on; the APB side keeps running
  bool reset(uint64_t cycle, int incarnation) override {
    reset_from_ = cycle + 1;
    setup_.settings.incarnation = incarnation & 3;
    return true;
  }

  bool counter(const std::string& name, uint64_t* value) const override {
    if (!final_started_ || !final_done()) return false;
    if (name == "IRQ_CAUSE") {
      *value = low(irq_slot_);
      return true;
    }
    unsigned link = 0;
    unsigned k = 0;
    unsigned index = 0;
    if (std::sscanf(name.c_str(), "LINK:%2x%2x", &link, &k) == 2 && link < bcf::kLinks &&
        k >= BCF_LINK_CELL_CRC_ERRORS && k <= BCF_LINK_KEEPALIVE_MISSES) {
      *value = low(link_slot_[link][k - BCF_LINK_CELL_CRC_ERRORS]);
      return true;
    }
    if (std::sscanf(name.c_str(), "LINK:%2x%2x", &link, &k) == 2 && link == BCF_LINK_SPRAY) {
      for (uint32_t i = 0; i < kSprayCounters; ++i) {
        if (kSprayIndex[i] == k) {
          *value = low(spray_slot_[i]);
          return true;
        }
      }
    }
    if (std::sscanf(name.c_str(), "EGR:%4x", &index) == 1) {
      for (uint32_t i = 0; i < kEgrCounters; ++i) {
        if (kEgrIndex[i] == index) {
          *value = low(egr_slot_[i]);
          return true;
        }
      }
    }
    if (std::sscanf(name.c_str(), "ING:%4x", &index) == 1 && index >= BCF_ING_DROP_BAD_DESTINATION &&
        index <= BCF_ING_DROP_BUFFER_CUT) {
      *value = low(drop_slot_[index - BCF_ING_DROP_BAD_DESTINATION]);
      return true;
    }
    if (std::sscanf(name.c_str(), "ING:%4x", &index) == 1) {
      for (uint32_t i = 0; i < kIngCounters; ++i) {
        if (kIngIndex[i] == index) {
          *value = low(ing_slot_[i]);
          return true;
        }
      }
    }
    if (name == "PORT_CREDIT:written_off") {
      *value = 0;
      for (int p = 0; p < bcf::kPorts; ++p) *value += low(credit_slot_[p][BCF_PORT_CREDIT_WRITTEN_OFF]);
      return true;
    }
    if (name == "PORT_CREDIT:late") {
      *value = 0;
      for (int p = 0; p < bcf::kPorts; ++p) *value += low(late_slot_[p]);
      return true;
    }
    if (std::sscanf(name.c_str(), "CTL:%4x", &index) == 1 && index < kCtlCounters) {
      *value = low(ctl_slot_[index]);
      return true;
    }
    return false;
  }

  // The shadow registers and the request, BUSY polled clear, then FLUSHED, IRQ_MODE_DONE set once and cleared,
  // and the active values. The reorder timeout is a plain register write.
  bool mode_change(const ModeChange& change, uint64_t) override {
    bcf::Settings& s = setup_.settings;
    int index = static_cast<int>(mode_results_.size());
    ModeResult result;
    result.change = change;
    mode_results_.push_back(result);
    if (change.kind == ModeChange::Kind::reorder) {
      s.reorder_timeout = change.value;
      mode_write(BCF_REG_REORDER_TIMEOUT, change.value, "REORDER_TIMEOUT", index, ApbOp::Step::request);
      mode_read(BCF_REG_REORDER_TIMEOUT, BCF_REORDER_TIMEOUT_MASK, change.value, "REORDER_TIMEOUT", index,
                ApbOp::Step::reorder);
      return true;
    }
    switch (change.kind) {
      case ModeChange::Kind::links: s.link_mask = change.value; break;
      case ModeChange::Kind::classes: s.classes8 = change.value == 8; break;
      case ModeChange::Kind::credit: s.credit = change.value == 1024 ? 0 : change.value == 4096 ? 2 : 1; break;
      case ModeChange::Kind::mode: s.mode = change.value ? bcf::Mode::mesh : bcf::Mode::fabric; break;
      default: break;
    }
    uint32_t mode = (s.mode == bcf::Mode::mesh ? 1u : 0u) << BCF_MODE_MODE_SHIFT |
                    (s.classes8 ? 1u : 0u) << BCF_MODE_CLASSES8_SHIFT | static_cast<uint32_t>(s.credit) << BCF_MODE_CREDIT_SHIFT;
    mode_write(BCF_REG_IRQ_CAUSE, BCF_IRQ_MODE_DONE, "IRQ_CAUSE", index, ApbOp::Step::none);
    mode_write(BCF_REG_MODE_SHADOW, mode, "MODE_SHADOW", index, ApbOp::Step::none);
    mode_write(BCF_REG_LINK_MASK_SHADOW, s.link_mask, "LINK_MASK_SHADOW", index, ApbOp::Step::none);
    mode_write(BCF_REG_MODE_CTRL, BCF_MODE_CTRL_REQUEST, "MODE_CTRL", index, ApbOp::Step::request);
    poll(BCF_REG_MODE_CTRL, BCF_MODE_CTRL_BUSY, 0, 400000, false, "MODE_CTRL.BUSY to clear");
    ops_.back().change = index;
    ops_.back().step = ApbOp::Step::busy_clear;
    mode_read(BCF_REG_MODE_CTRL, 0, 0, "MODE_CTRL", index, ApbOp::Step::flushed);
    mode_read(BCF_REG_IRQ_CAUSE, BCF_IRQ_MODE_DONE, BCF_IRQ_MODE_DONE, "IRQ_CAUSE", index, ApbOp::Step::irq_set);
    mode_write(BCF_REG_IRQ_CAUSE, BCF_IRQ_MODE_DONE, "IRQ_CAUSE", index, ApbOp::Step::none);
    mode_read(BCF_REG_IRQ_CAUSE, BCF_IRQ_MODE_DONE, 0, "IRQ_CAUSE", index, ApbOp::Step::irq_clear);
    mode_read(BCF_REG_MODE, 0xF, mode, "MODE", index, ApbOp::Step::mode);
    mode_read(BCF_REG_LINK_MASK, BCF_LINK_MASK_MASK, s.link_mask, "LINK_MASK", index, ApbOp::Step::mask);
    return true;
  }

  const std::vector<ModeResult>& mode_results() const override { return mode_results_; }

  bool write_register(uint16_t addr, uint32_t data) override {
    write(addr, data, "register 0x" + std::to_string(addr));
    return true;
  }

  int request_counter(const std::string& name) override {
    static const std::pair<const char*, uint32_t> kTables[] = {{"ING:%4x", BCF_TABLE_ING_COUNTERS},
                                                               {"CTL:%4x", BCF_TABLE_CTL_COUNTERS},
                                                               {"EGR:%4x", BCF_TABLE_EGR_COUNTERS},
                                                               {"LINK:%4x", BCF_TABLE_LINK_COUNTERS}};
    unsigned index = 0;
    for (const auto& [format, table] : kTables) {
      if (std::sscanf(name.c_str(), format, &index) == 1) return table_read(table, index);
    }
    return -1;
  }

  bool registers_idle() const override { return ops_.empty() && !in_transfer_; }

  bool counter_result(int slot, uint64_t* value) const override {
    if (slot < 0 || !final_started_ || !final_done()) return false;
    *value = low(slot);
    return true;
  }

  bool break_keep(int byte) override {
    keep_hole_ = byte;
    return true;
  }

  bool outstanding(int64_t* cells) const override {
    if (!final_started_ || !final_done()) return false;
    *cells = 0;
    for (int p = 0; p < bcf::kPorts; ++p) *cells += static_cast<int32_t>(low(credit_slot_[p][BCF_PORT_CREDIT_OUTSTANDING]));
    return true;
  }

  bool peak_reservation(uint64_t*) const override { return false; }
  const bcf::Adapter* adapter() const override { return nullptr; }

 private:
  void complain(const std::string& what) {
    if (problems_.size() < kMaxErrors) problems_.push_back(what);
  }

  // APB programs
  int slot() {
    results_.push_back(0);
    return static_cast<int>(results_.size() - 1);
  }

  void write(uint16_t addr, uint32_t data, const std::string& what) {
    ApbOp op;
    op.kind = ApbOp::Kind::write;
    op.addr = addr;
    op.data = data;
    op.what = what;
    ops_.push_back(op);
  }

  void mode_write(uint16_t addr, uint32_t data, const std::string& what, int change, ApbOp::Step step) {
    write(addr, data, what);
    ops_.back().change = change;
    ops_.back().step = step;
  }

  void mode_read(uint16_t addr, uint32_t mask, uint32_t value, const std::string& what, int change, ApbOp::Step step) {
    ApbOp op;
    op.kind = ApbOp::Kind::read;
    op.addr = addr;
    op.mask = mask;
    op.expect = value;
    op.what = what;
    op.change = change;
    op.step = step;
    ops_.push_back(op);
  }

  void mode_step(const ApbOp& op, uint32_t data) {
    ModeResult& result = mode_results_[static_cast<size_t>(op.change)];
    auto expect = [&](const std::string& what) {
      if ((data & op.mask) != op.expect)
        result.problems.push_back(what + " read 0x" + std::to_string(data) + " after the change");
    };
    switch (op.step) {
      case ApbOp::Step::request:
        result.requested = now_;
        if (result.change.kind == ModeChange::Kind::reorder) result.done = now_;
        break;
      case ApbOp::Step::busy_clear:
        result.done = now_;
        result.finished = (data & BCF_MODE_CTRL_BUSY) == 0;
        if (!result.finished) result.problems.push_back("MODE_CTRL.BUSY never cleared");
        break;
      case ApbOp::Step::flushed: result.flushed = (data & BCF_MODE_CTRL_FLUSHED) != 0; break;
      case ApbOp::Step::irq_set: expect("IRQ_MODE_DONE not raised: IRQ_CAUSE"); break;
      case ApbOp::Step::irq_clear: expect("IRQ_MODE_DONE raised again or not cleared: IRQ_CAUSE"); break;
      case ApbOp::Step::mode: expect("MODE"); break;
      case ApbOp::Step::mask: expect("LINK_MASK"); break;
      case ApbOp::Step::reorder:
        expect("REORDER_TIMEOUT");
        result.finished = true;
        break;
      case ApbOp::Step::none: break;
    }
  }

  void read_check(uint16_t addr, uint32_t mask, uint32_t value, const std::string& what) {
    ApbOp op;
    op.kind = ApbOp::Kind::read;
    op.addr = addr;
    op.mask = mask;
    op.value = value;
    op.check = true;
    op.what = what;
    ops_.push_back(op);
  }

  int read(uint16_t addr, const std::string& what) {
    ApbOp op;
    op.kind = ApbOp::Kind::read;
    op.addr = addr;
    op.slot = slot();
    op.what = what;
    ops_.push_back(op);
    return op.slot;
  }

  void poll(uint16_t addr, uint32_t mask, uint32_t value, uint64_t limit, bool errors_ok, const std::string& what) {
    ApbOp op;
    op.kind = ApbOp::Kind::poll;
    op.addr = addr;
    op.mask = mask;
    op.value = value;
    op.limit = limit;
    op.errors_ok = errors_ok;
    op.what = what;
    ops_.push_back(op);
  }

  // Returns the slot of the low word; the high word is the next slot
  int table_read(uint32_t id, uint32_t index) {
    write(BCF_REG_TBL_ID, id, "TBL_ID");
    write(BCF_REG_TBL_INDEX, index, "TBL_INDEX");
    write(BCF_REG_TBL_CMD, BCF_TBL_CMD_GO, "TBL_CMD");
    poll(BCF_REG_TBL_CMD, BCF_TBL_CMD_BUSY, 0, 2000, false, "table read");
    read_check(BCF_REG_TBL_CMD, BCF_TBL_CMD_ERROR, 0, "TBL_CMD.ERROR after a read of table " + std::to_string(id) +
                                                          " index " + std::to_string(index));
    int lo = read(BCF_REG_TBL_DATA_LO, "TBL_DATA_LO");
    read(BCF_REG_TBL_DATA_HI, "TBL_DATA_HI");
    return lo;
  }

  uint32_t low(int slot) const { return slot < 0 ? 0 : results_[slot]; }
  uint64_t entry(int slot) const {
    return slot < 0 ? 0 : static_cast<uint64_t>(results_[slot]) | static_cast<uint64_t>(results_[slot + 1]) << 32;
  }

  // The packet on the ingress is lost, the one on the egress stops without TLAST, and the register program
  // starts again once the core is back. A transfer in flight ends with PSLVERR.
  void start_core_reset() {
    top_->rst_n = 0;
    top_->eval();
    ingress_busy_ = false;
    egress_open_ = false;
    ops_.erase(in_transfer_ ? ops_.begin() + 1 : ops_.begin(), ops_.end());
    if (in_transfer_) ops_.front().errors_ok = true;
    bring_up_done_ = false;
    bring_up_queued_ = false;
    periodic_pending_ = false;
    gauge_pending_ = false;
    next_periodic_ = 0;
  }

  void program_bring_up() {
    const bcf::Settings& s = setup_.settings;
    poll(BCF_REG_BRIDGE, BCF_BRIDGE_CORE_READY, BCF_BRIDGE_CORE_READY, 100000, true, "BRIDGE.CORE_READY");
    read_check(BCF_REG_ID, 0xFFFFFFFFu, BCF_ID_VALUE, "ID");
    poll(BCF_REG_STATUS, BCF_STATUS_INIT_DONE, BCF_STATUS_INIT_DONE, 100000, true, "STATUS.INIT_DONE");

    for (int p = 0; p < bcf::kPorts; ++p) {
      if (s.port_rate[p] != BCF_PORT_RATE_RESET) write(BCF_REG_PORT_RATE(p), s.port_rate[p], "PORT_RATE");
    }
    if (s.reorder_timeout != BCF_REORDER_TIMEOUT_RESET) write(BCF_REG_REORDER_TIMEOUT, s.reorder_timeout, "REORDER_TIMEOUT");
    if (s.idle_limit != BCF_IDLE_LIMIT_RESET) write(BCF_REG_IDLE_LIMIT, s.idle_limit, "IDLE_LIMIT");
    if (s.class_strict != 0) write(BCF_REG_CLASS_STRICT, s.class_strict, "CLASS_STRICT");
    for (int c = 0; c < bcf::kClasses; ++c) {
      if (s.mcast_rate[c] != BCF_MCAST_RATE_RESET) write(BCF_REG_MCAST_RATE(c), s.mcast_rate[c], "MCAST_RATE");
    }
    for (int g = 0; g < bcf::kGroups; ++g) {
      uint64_t mask = s.groups[static_cast<size_t>(g)];
      if (!mask) continue;
      write(BCF_REG_TBL_ID, BCF_TABLE_GROUPS, "TBL_ID");
      write(BCF_REG_TBL_INDEX, static_cast<uint32_t>(g), "TBL_INDEX");
      write(BCF_REG_TBL_DATA_LO, static_cast<uint32_t>(mask), "TBL_DATA_LO");
      write(BCF_REG_TBL_DATA_HI, static_cast<uint32_t>(mask >> 32), "TBL_DATA_HI");
      write(BCF_REG_TBL_CMD, BCF_TBL_CMD_GO | BCF_TBL_CMD_WRITE, "TBL_CMD");
      poll(BCF_REG_TBL_CMD, BCF_TBL_CMD_BUSY, 0, 2000, false, "GROUPS write");
      read_check(BCF_REG_TBL_CMD, BCF_TBL_CMD_ERROR, 0, "TBL_CMD.ERROR after a GROUPS write");
    }
    write(BCF_REG_IRQ_ENABLE, BCF_IRQ_ALL, "IRQ_ENABLE");

    uint32_t mode = (s.mode == bcf::Mode::mesh ? 1u : 0u) << BCF_MODE_MODE_SHIFT |
                    (s.classes8 ? 1u : 0u) << BCF_MODE_CLASSES8_SHIFT |
                    static_cast<uint32_t>(s.credit) << BCF_MODE_CREDIT_SHIFT;
    if (mode != BCF_MODE_RESET || s.link_mask != BCF_LINK_MASK_RESET) {
      write(BCF_REG_MODE_SHADOW, mode, "MODE_SHADOW");
      write(BCF_REG_LINK_MASK_SHADOW, s.link_mask, "LINK_MASK_SHADOW");
      write(BCF_REG_MODE_CTRL, BCF_MODE_CTRL_REQUEST, "MODE_CTRL");
      poll(BCF_REG_MODE_CTRL, BCF_MODE_CTRL_BUSY, 0, 100000, false, "MODE_CTRL.BUSY to clear");
      read_check(BCF_REG_MODE, 0xF, mode, "MODE after the mode change");
      read_check(BCF_REG_LINK_MASK, BCF_LINK_MASK_MASK, s.link_mask, "LINK_MASK after the mode change");
    }

    for (const auto& [addr, data] : setup_.writes) write(addr, data, "register 0x" + std::to_string(addr));

    uint32_t node_cfg = static_cast<uint32_t>(s.node) << BCF_NODE_CFG_NODE_SHIFT |
                        static_cast<uint32_t>(s.incarnation) << BCF_NODE_CFG_INCARNATION_SHIFT;
    write(BCF_REG_NODE_CFG, node_cfg, "NODE_CFG");
    poll(BCF_REG_STATUS, BCF_STATUS_CONFIGURED, BCF_STATUS_CONFIGURED, 1000, false, "STATUS.CONFIGURED");

    // Links up and every node ready before traffic starts
    poll(BCF_REG_LINK_UP, 0xFFF, setup_.expected_links, 50000, false, "LINK_UP");
    uint32_t ready_lo = static_cast<uint32_t>(setup_.all_nodes);
    uint32_t ready_hi = static_cast<uint32_t>(setup_.all_nodes >> 32);
    poll(BCF_REG_READY_LO, ready_lo, ready_lo, 50000, false, "READY_LO");
    poll(BCF_REG_READY_HI, ready_hi, ready_hi, 50000, false, "READY_HI");
    bring_up_queued_ = true;
  }

  // One pclk rising edge of the APB master
  void apb_edge() {
    Vbcf_top& top = *top_;
    if (in_transfer_ && top.penable && top.pready) {
      ApbOp& op = ops_.front();
      uint32_t data = top.prdata;
      bool error = top.pslverr;
      apb_next_.psel = 0;
      apb_next_.penable = 0;
      in_transfer_ = false;
      finish(op, data, error);
    } else if (in_transfer_ && !top.penable) {
      apb_next_.penable = 1;
      return;
    }
    if (in_transfer_ || ops_.empty()) return;
    const ApbOp& op = ops_.front();
    apb_next_.psel = 1;
    apb_next_.penable = 0;
    apb_next_.paddr = op.addr;
    apb_next_.pwrite = op.kind == ApbOp::Kind::write;
    apb_next_.pwdata = op.data;
    apb_next_.pstrb = 0xF;
    in_transfer_ = true;
  }

  void finish(ApbOp& op, uint32_t data, bool error) {
    bool done = true;
    switch (op.kind) {
      case ApbOp::Kind::write:
        if (error && !op.errors_ok) complain("APB write of " + op.what + " answered PSLVERR");
        break;
      case ApbOp::Kind::read:
        if (error && !op.errors_ok) complain("APB read of " + op.what + " answered PSLVERR");
        if (op.slot >= 0) results_[op.slot] = data;
        if (op.check && (data & op.mask) != op.value)
          complain("APB read of " + op.what + " returned " + std::to_string(data));
        break;
      case ApbOp::Kind::poll:
        if (error && !op.errors_ok) {
          complain("APB poll of " + op.what + " answered PSLVERR");
        } else if (error || (data & op.mask) != op.value) {
          done = ++op.tries >= op.limit;
          if (done) complain("timed out waiting for " + op.what);
        }
        break;
    }
    if (done && op.change >= 0) mode_step(op, data);
    if (done) ops_.pop_front();
    if (ops_.empty() && bring_up_queued_) {
      bring_up_queued_ = false;
      bring_up_done_ = true;
    }
  }

  // The master decides from the outputs before the rising edge and drives its new values after it, so
  // the DUT never sees them change at the edge itself
  struct ApbDrive {
    uint8_t psel, penable, pwrite, pstrb;
    uint16_t paddr;
    uint32_t pwdata;
  };
  ApbDrive apb_next_{};

  void pclk_until(uint64_t time) {
    Vbcf_top& top = *top_;
    while (next_pclk_ < time) {
      bool rising = !top.pclk;
      bool drive = rising && top.presetn;
      if (drive) {
        apb_next_ = {top.psel, top.penable, top.pwrite, top.pstrb, top.paddr, top.pwdata};
        apb_edge();
      }
      top.pclk = rising;
      top.eval();
      if (drive) {
        top.psel = apb_next_.psel;
        top.penable = apb_next_.penable;
        top.pwrite = apb_next_.pwrite;
        top.pstrb = apb_next_.pstrb;
        top.paddr = apb_next_.paddr;
        top.pwdata = apb_next_.pwdata;
        top.eval();
      }
      next_pclk_ += kPclkHalf;
    }
  }

  // Ingress stream
  void drive_ingress() {
    Vbcf_top& top = *top_;
    if (!ingress_busy_) {
      top.s_axis_tvalid = 0;
      top.s_axis_tlast = 0;
      return;
    }
    const bcf::Packet& p = ingress_;
    size_t offset = static_cast<size_t>(ingress_beat_) * bcf::kBeatBytes;
    size_t count = std::min<size_t>(bcf::kBeatBytes, p.data.size() - offset);
    uint8_t beat[bcf::kBeatBytes] = {};
    std::copy(p.data.begin() + static_cast<long>(offset), p.data.begin() + static_cast<long>(offset + count), beat);
    put_bytes(top.s_axis_tdata, 0, beat, bcf::kBeatBytes);
    for (int w = 0; w < 4; ++w) {
      int bits = std::max(0, std::min(32, static_cast<int>(count) - 32 * w));
      top.s_axis_tkeep[w] = bits == 32 ? 0xFFFFFFFFu : (1u << bits) - 1;
    }
    if (ingress_beat_ == 0 && keep_hole_ >= 0) top.s_axis_tkeep[keep_hole_ / 32] &= ~(1u << (keep_hole_ % 32));
    top.s_axis_tuser = static_cast<uint32_t>(p.dst) | static_cast<uint32_t>(p.port) << 6 |
                       static_cast<uint32_t>(p.tc) << 10 | static_cast<uint32_t>(p.dp & 3) << 13 |
                       static_cast<uint32_t>(p.mcast) << 15 | static_cast<uint32_t>(p.group & 0xFFF) << 16;
    top.s_axis_tlast = ingress_beat_ == ingress_beats_ - 1;
    top.s_axis_tvalid = 1;
  }

  void sample_ingress(uint64_t) {
    Vbcf_top& top = *top_;
    if (!top.s_axis_tvalid) return;
    if (!top.s_axis_tready) {
      ++stalls_;
      return;
    }
    if (ingress_beat_ == 0) keep_hole_ = -1;
    if (++ingress_beat_ == ingress_beats_) ingress_busy_ = false;
  }

  // Egress stream, with the rules of the specification on TKEEP, TDEST and TUSER
  void sample_egress(uint64_t cycle) {
    Vbcf_top& top = *top_;
    if (!top.m_axis_tvalid || !top.m_axis_tready) return;
    uint8_t beat[bcf::kBeatBytes];
    get_bytes(top.m_axis_tdata, 0, beat, bcf::kBeatBytes);
    int count = 0;
    bool contiguous = true;
    for (int k = 0; k < bcf::kBeatBytes; ++k) {
      bool keep = (top.m_axis_tkeep[k / 32] >> (k % 32)) & 1;
      if (keep && count != k) contiguous = false;
      if (keep) ++count;
    }
    bool last = top.m_axis_tlast;
    uint32_t user = top.m_axis_tuser;
    uint32_t dest = top.m_axis_tdest;
    if (!contiguous || count == 0 || (!last && count != bcf::kBeatBytes))
      complain("egress TKEEP breaks the rules at cycle " + std::to_string(cycle));
    if (egress_open_ && (user != egress_user_ || dest != egress_dest_))
      complain("egress TDEST or TUSER changed inside a packet at cycle " + std::to_string(cycle));
    if (!egress_open_) {
      egress_open_ = true;
      egress_user_ = user;
      egress_dest_ = dest;
      assembling_ = bcf::Packet();
      assembling_.data.reserve(bcf::kPacketMax);
    }
    assembling_.data.insert(assembling_.data.end(), beat, beat + count);
    if (!last) return;

    egress_open_ = false;
    assembling_.dst = setup_.settings.node;
    assembling_.port = static_cast<int>(dest & 0xF);
    assembling_.tc = static_cast<int>(user & 7);
    assembling_.src = static_cast<int>((user >> 3) & 0x3F);
    assembling_.mcast = (user >> 9) & 1;
    done_.push_back(std::move(assembling_));
  }

  DutSetup setup_;
  Rng rng_;
  VerilatedContext context_;
  std::unique_ptr<Vbcf_top> top_;
  uint64_t next_pclk_ = 0;

  std::deque<ApbOp> ops_;
  bool in_transfer_ = false;
  bool bring_up_queued_ = false;
  uint64_t reset_from_ = 0;
  bool bring_up_done_ = false;
  std::vector<uint32_t> results_;
  int credit_slot_[bcf::kPorts][BCF_PORT_CREDIT_OUTSTANDING + 1] = {};
  static constexpr uint64_t kPeriodicCycles = 50000;
  int periodic_credit_[bcf::kPorts][BCF_PORT_CREDIT_OUTSTANDING + 1] = {};
  int periodic_buffers_ = -1;
  int periodic_store_ = -1;
  bool periodic_pending_ = false;
  bool final_started_ = false;
  uint64_t periodic_cycle_ = 0;
  uint64_t next_periodic_ = 0;
  int drop_slot_[8] = {};
  int buffer_slot_ = -1;
  int store_slot_ = -1;
  int skip_slot_ = -1;
  int packets_slot_ = -1;
  static constexpr int kLinkErrorCounters = BCF_LINK_KEEPALIVE_MISSES - BCF_LINK_CELL_CRC_ERRORS + 1;
  static constexpr uint32_t kCtlCounters = BCF_CTL_DROP_RX_AGED + 1;
  int link_slot_[bcf::kLinks][kLinkErrorCounters] = {};
  int ctl_slot_[kCtlCounters] = {};
  static constexpr uint32_t kEgrIndex[] = {0x0000, 0x0001, 0x0002, 0x0003, 0x0004, 0x0005, 0x0006, 0x0007, 0x0008,
                                           0x0009, 0x000A, 0x000B, 0x0100, 0x0102, 0x0103, 0x0104, 0x0105, 0x0106,
                                           0x0200, 0x0201, 0x0202, 0x0203, 0x0204, 0x0205};
  static constexpr uint32_t kEgrCounters = sizeof(kEgrIndex) / sizeof(kEgrIndex[0]);
  int egr_slot_[kEgrCounters] = {};
  static constexpr uint32_t kIngIndex[] = {BCF_ING_PACKETS,         BCF_ING_FLUSHED_PACKETS,
                                           BCF_ING_SCHED_JOB_STOPS, BCF_ING_SCHED_PICK_CANCELS,
                                           BCF_ING_UNICAST_CELLS,   BCF_ING_MCAST_CELLS,
                                           BCF_ING_MCAST_COPIES_DROPPED, BCF_ING_MCAST_EMPTY_GROUP,
                                           BCF_ING_GRANTS_DROPPED};
  static constexpr uint32_t kIngCounters = sizeof(kIngIndex) / sizeof(kIngIndex[0]);
  int ing_slot_[kIngCounters] = {};
  static constexpr uint32_t kSprayIndex[] = {BCF_SPRAY_DATA_NO_LINK, BCF_SPRAY_CTL_NO_LINK, BCF_SPRAY_DATA_DROPPED_DOWN,
                                             BCF_SPRAY_CTL_DROPPED_DOWN, BCF_SPRAY_FLUSHED, BCF_SPRAY_CTL_AGED};
  static constexpr uint32_t kSprayCounters = sizeof(kSprayIndex) / sizeof(kSprayIndex[0]);
  int spray_slot_[kSprayCounters] = {};
  int ready_slot_ = -1;
  int irq_slot_ = -1;
  struct CoverCounter {
    uint32_t table;
    uint32_t index;
    const char* name;
  };
  static constexpr std::array<CoverCounter, 47> kCoverCounters = {{
      {BCF_TABLE_ING_COUNTERS, 0x0002, "ING:0002"}, {BCF_TABLE_ING_COUNTERS, 0x0003, "ING:0003"},
      {BCF_TABLE_ING_COUNTERS, 0x0004, "ING:0004"}, {BCF_TABLE_ING_COUNTERS, 0x0005, "ING:0005"},
      {BCF_TABLE_ING_COUNTERS, 0x0006, "ING:0006"}, {BCF_TABLE_ING_COUNTERS, 0x0007, "ING:0007"},
      {BCF_TABLE_ING_COUNTERS, 0x0008, "ING:0008"}, {BCF_TABLE_ING_COUNTERS, 0x0009, "ING:0009"},
      {BCF_TABLE_ING_COUNTERS, 0x0100, "ING:0100"}, {BCF_TABLE_ING_COUNTERS, 0x0201, "ING:0201"},
      {BCF_TABLE_ING_COUNTERS, 0x0203, "ING:0203"}, {BCF_TABLE_ING_COUNTERS, 0x0302, "ING:0302"},
      {BCF_TABLE_ING_COUNTERS, 0x0303, "ING:0303"}, {BCF_TABLE_LINK_COUNTERS, 0x0C00, "LINK:0C00"},
      {BCF_TABLE_LINK_COUNTERS, 0x0C01, "LINK:0C01"}, {BCF_TABLE_LINK_COUNTERS, 0x0C0C, "LINK:0C0C"},
      {BCF_TABLE_LINK_COUNTERS, 0x0C0D, "LINK:0C0D"}, {BCF_TABLE_LINK_COUNTERS, 0x0C0E, "LINK:0C0E"},
      {BCF_TABLE_CTL_COUNTERS, 0x0007, "CTL:0007"}, {BCF_TABLE_CTL_COUNTERS, 0x0008, "CTL:0008"},
      {BCF_TABLE_CTL_COUNTERS, 0x0009, "CTL:0009"}, {BCF_TABLE_CTL_COUNTERS, 0x000A, "CTL:000A"},
      {BCF_TABLE_CTL_COUNTERS, 0x000B, "CTL:000B"}, {BCF_TABLE_CTL_COUNTERS, 0x000C, "CTL:000C"},
      {BCF_TABLE_CTL_COUNTERS, 0x000D, "CTL:000D"}, {BCF_TABLE_CTL_COUNTERS, 0x000E, "CTL:000E"},
      {BCF_TABLE_CTL_COUNTERS, 0x000F, "CTL:000F"}, {BCF_TABLE_CTL_COUNTERS, 0x0010, "CTL:0010"},
      {BCF_TABLE_EGR_COUNTERS, 0x0001, "EGR:0001"}, {BCF_TABLE_EGR_COUNTERS, 0x0002, "EGR:0002"},
      {BCF_TABLE_EGR_COUNTERS, 0x0003, "EGR:0003"}, {BCF_TABLE_EGR_COUNTERS, 0x0004, "EGR:0004"},
      {BCF_TABLE_EGR_COUNTERS, 0x0005, "EGR:0005"}, {BCF_TABLE_EGR_COUNTERS, 0x0006, "EGR:0006"},
      {BCF_TABLE_EGR_COUNTERS, 0x0007, "EGR:0007"}, {BCF_TABLE_EGR_COUNTERS, 0x0008, "EGR:0008"},
      {BCF_TABLE_EGR_COUNTERS, 0x0009, "EGR:0009"}, {BCF_TABLE_EGR_COUNTERS, 0x000A, "EGR:000A"},
      {BCF_TABLE_EGR_COUNTERS, 0x000B, "EGR:000B"}, {BCF_TABLE_EGR_COUNTERS, 0x0103, "EGR:0103"},
      {BCF_TABLE_EGR_COUNTERS, 0x0104, "EGR:0104"}, {BCF_TABLE_EGR_COUNTERS, 0x0105, "EGR:0105"},
      {BCF_TABLE_EGR_COUNTERS, 0x0106, "EGR:0106"}, {BCF_TABLE_EGR_COUNTERS, 0x0201, "EGR:0201"},
      {BCF_TABLE_EGR_COUNTERS, 0x0202, "EGR:0202"}, {BCF_TABLE_EGR_COUNTERS, 0x0204, "EGR:0204"},
      {BCF_TABLE_EGR_COUNTERS, 0x0205, "EGR:0205"},
  }};
  int cover_slot_[kCoverCounters.size()] = {};
  int late_slot_[bcf::kPorts] = {};
  int keep_hole_ = -1;
  std::vector<uint32_t> cover_counts_;
  std::vector<std::string> cover_names_;
  bool gauge_pending_ = false;
  bool empty_ = false;
  int gauge_buffers_ = -1;
  int gauge_store_ = -1;
  uint64_t next_gauge_ = 0;

  bcf::Packet ingress_;
  bool ingress_busy_ = false;
  int ingress_beat_ = 0;
  int ingress_beats_ = 0;
  uint64_t stalls_ = 0;

  bool egress_open_ = false;
  uint32_t egress_user_ = 0;
  uint32_t egress_dest_ = 0;
  bcf::Packet assembling_;
  std::deque<bcf::Packet> done_;

  std::vector<std::string> problems_;
  std::vector<ModeResult> mode_results_;
  uint64_t now_ = 0;
};

}  // namespace

bool rtl_built() { return true; }

std::unique_ptr<Dut> make_rtl_dut(const DutSetup& setup) { return std::make_unique<RtlDut>(setup); }

}  // namespace tb

#else

namespace tb {

bool rtl_built() { return false; }

std::unique_ptr<Dut> make_rtl_dut(const DutSetup&) { return nullptr; }

}  // namespace tb

#endif
