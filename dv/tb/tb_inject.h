// Directed errors at the RTL top, each with the counter that must count it
#ifndef TB_INJECT_H
#define TB_INJECT_H

#include <cstdint>
#include <deque>
#include <functional>
#include <ostream>
#include <string>
#include <utility>
#include <vector>

#include "bcf_model.h"
#include "tb_dut.h"
#include "tb_fabric.h"
#include "tb_link.h"

namespace tb {

// The program runs beside single traffic from the DUT (node 0) to node 1, so nothing else reaches the
// DUT's egress. Nodes 2 to 14 are quiet sources whose cells the harness makes itself.
class ErrorProgram {
 public:
  using PeerLookup = std::function<bcf::Adapter&(int node)>;

  ErrorProgram(Fabric* fabric, Dut* dut, PeerLookup peer, int nodes, int dut_incarnation);

  // Settings and register writes of the DUT that the program needs at bring-up
  static void configure(DutSetup* setup);

  // The words toward the DUT in one cycle, watched for the first answer of each node
  void watch(const LinkBus& rx, uint64_t cycle);

  // One cycle, t cycles after traffic started. The steps are timed from the end of the counter reads that
  // give the base of the expected values. Returns true when the program took the ingress.
  bool step(uint64_t t, uint64_t cycle);

  // Ingress drops that the program caused, to keep them out of the scoreboard's budget of counted drops
  uint64_t ingress_drops() const { return ingress_drops_; }

  // Every counter against its expected value, once the end-of-run reads are done
  void check(bcf::Scoreboard* scoreboard, std::ostream& console) const;

 private:
  bcf::Cell data_cell(int src, int seq, int port, int tc, int vcount, int first_seg, int len, bool mcast) const;
  bcf::Cell control_cell(int src, const std::vector<uint32_t>& messages) const;
  void queue_packet(int dst, int port, int tc, int dp, bool mcast, int group, int len, int keep_hole);
  void fixed_errors(uint64_t cycle);
  void store_flood(uint64_t cycle);
  void window_errors(uint64_t t, uint64_t cycle);
  void reassembly_errors(uint64_t cycle);
  void fifo_flood(uint64_t cycle);
  uint64_t base(const std::string& name) const;

  struct RawPacket {
    bcf::Packet packet;
    int keep_hole = -1;
  };

  Fabric* fabric_;
  Dut* dut_;
  PeerLookup peer_;
  int dut_inc_;
  std::deque<RawPacket> ingress_;
  uint64_t ingress_drops_ = 0;
  uint64_t next_id_ = 0;
  int next_link_ = 0;

  // Cycle of the first control cell from each node that reached the DUT with answer set and the DUT's
  // incarnation as dst_inc, 0 until then
  std::vector<uint64_t> answered_at_;
  uint64_t contact_done_ = 0;

  // Counters read before the first error, as the base of the expected values
  std::vector<std::pair<std::string, int>> base_;
  bool base_requested_ = false;
  bool started_ = false;
  uint64_t start_ = 0;
};

}  // namespace tb

#endif
