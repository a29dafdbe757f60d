// The device under test as the harness sees it: a model adapter or the Verilated bcf_top
#ifndef TB_DUT_H
#define TB_DUT_H

#include <cstdint>
#include <memory>
#include <ostream>
#include <string>
#include <utility>
#include <vector>

#include "bcf_model.h"
#include "tb_link.h"
#include "tb_options.h"

namespace tb {

struct DutSetup {
  bcf::Settings settings;
  uint16_t expected_links = 0xFFF;
  uint64_t all_nodes = ~uint64_t{0};
  double backpressure = 0;
  uint64_t seed = 1;
  int argc = 0;
  char** argv = nullptr;

  // Register writes (address, data) made at bring-up before NODE_CFG, beyond those the settings call for
  std::vector<std::pair<uint16_t, uint32_t>> writes;
};

// What the harness saw of one mode change: the cycles of the request and of BUSY seen clear, FLUSHED, and
// the problems found (IRQ_MODE_DONE not raised exactly once, new values not applied)
struct ModeResult {
  ModeChange change;
  uint64_t requested = 0;
  uint64_t done = 0;
  bool finished = false;
  bool flushed = false;
  std::vector<std::string> problems;
};

class Dut {
 public:
  virtual ~Dut() = default;
  virtual const char* name() const = 0;

  // One core clock cycle: words toward the DUT in, words from the DUT out
  virtual void step(uint64_t cycle, const LinkBus& rx, LinkBus* tx) = 0;

  // Configured, with every expected link up and every node ready
  virtual bool ready_for_traffic() const = 0;

  // Ingress. offer returns the cycle at which the ingress is free again, and sets *reason when the DUT
  // reports a drop itself (the model does, the RTL only counts).
  virtual bool can_offer(uint64_t cycle) const = 0;
  virtual uint64_t offer(const bcf::Packet& packet, uint64_t cycle, bcf::DropReason* reason) = 0;
  virtual uint64_t ingress_stalls() const = 0;

  // Egress, one completed packet per call
  virtual bool egress(bcf::Packet* packet) = 0;

  // Sampling during the run, the test for an empty DUT while draining, and the checks at the end
  virtual void sample(uint64_t cycle) = 0;
  virtual bool drained(uint64_t cycle) = 0;
  virtual void begin_final(uint64_t cycle) = 0;
  virtual bool final_done() const = 0;
  virtual void final_checks(bcf::Scoreboard* scoreboard, std::ostream& console) = 0;

  // A fatal DUT event (a failed assertion, $finish) stops the run
  virtual bool stopped(std::string* why) const = 0;

  // What the DUT still waits for while it is brought up, for the message when it never gets ready
  virtual std::string waiting_for() const { return ""; }

  // A core reset from this cycle on, and the restart by a NODE_CFG write with the given incarnation.
  // Returns false when the DUT cannot do it.
  virtual bool reset(uint64_t cycle, int incarnation) = 0;

  // A counter of the specification read at the end of the run (for example "LINK:0308", "EGR:0007")
  virtual bool counter(const std::string& name, uint64_t* value) const = 0;

  // A mode change through the registers from this cycle on. Returns false when the DUT cannot do it.
  virtual bool mode_change(const ModeChange& change, uint64_t cycle) = 0;
  virtual const std::vector<ModeResult>& mode_results() const = 0;

  // Credit outstanding on every port together, from the end-of-run PORT_CREDIT snapshot
  virtual bool outstanding(int64_t* cells) const = 0;

  // Directed errors: a register write queued behind the DUT's own accesses, and a hole in TKEEP at a byte of
  // the first beat of the next packet offered. Both return false when the DUT cannot do them.
  virtual bool write_register(uint16_t, uint32_t) { return false; }
  virtual bool break_keep(int) { return false; }

  // A counter read now, by its name as in counter(), whose value can be taken once the end-of-run reads are
  // done. request_counter returns -1 when the DUT cannot read it. registers_idle is true once every register
  // access asked for so far has been made.
  virtual int request_counter(const std::string&) { return -1; }
  virtual bool counter_result(int, uint64_t*) const { return false; }
  virtual bool registers_idle() const { return true; }

  // What only the model stand-in reports
  virtual bool peak_reservation(uint64_t* cells) const = 0;
  virtual const bcf::Adapter* adapter() const = 0;
};

std::unique_ptr<Dut> make_model_dut(const DutSetup& setup);

// Defined by tb_dut_rtl.cpp; rtl_built() is false when the harness was built without the RTL top
bool rtl_built();
std::unique_ptr<Dut> make_rtl_dut(const DutSetup& setup);

}  // namespace tb

#endif
