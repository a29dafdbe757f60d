// Command line of obj/bcf_tb
#ifndef TB_OPTIONS_H
#define TB_OPTIONS_H

#include <cstdint>
#include <string>
#include <vector>

namespace tb {

enum class DutKind { model, rtl };
enum class TrafficKind { uniform, hotspot, single, all_voqs, boundary, strict_idle, mcast, vectors, late_class };

// Directed multicast groups: one node, all 64 nodes, or the DUT itself among others
enum class GroupKind { random, one, all, self };

// link_down cuts a link for good. cut_cell does the same while a cell toward the DUT is in its middle. gap,
// early_start and pcs_low break one such cell with a missing word, an early rx_start or rx_pcs_ok low.
// control_drop loses the next control cell each way, and seq_drop the data cell of one sequence number.
// isolate takes every link of a remote node down.
// return_drop loses the next control cell each way that carries a return. xoff holds XOFF for data toward
// the DUT on a link for kXoffHold cycles. late_announce gives a node's control cells toward a DUT the
// fabric's longest delay while they carry announce and its shortest once they do not.
enum class FaultType {
  link_down,
  crc,
  drop,
  cut_cell,
  gap,
  early_start,
  pcs_low,
  control_drop,
  return_drop,
  xoff,
  seq_drop,
  isolate,
  late_announce
};

constexpr uint64_t kXoffHold = 30000;

struct FaultSpec {
  FaultType type = FaultType::link_down;
  int link = 0;
  int source = 0;
  int seq = 0;
  uint64_t cycle = 0;
  double rate = 0;
};

// A mode change in mid-traffic at a traffic cycle: a new link mask, class count (4 or 8), credit size in bytes,
// reorder timeout in cycles, or mode (0 fabric, 1 mesh)
struct ModeChange {
  enum class Kind { links, classes, credit, reorder, mode };
  Kind kind = Kind::links;
  uint32_t value = 0;
  uint64_t cycle = 0;
};

struct TrafficSpec {
  TrafficKind kind = TrafficKind::uniform;
  std::string text = "uniform";
  double load = 0.95;
  int min_len = 64;
  int max_len = 9216;
  int port = 0;
  int sources = 8;
  double oversubscription = 4.0;
  int node = -1;
  int tc = 0;
  bool background = false;
  bool into_dut = false;
  int repeats = 0;

  // Multicast: ingress load of each source in beats per cycle, nodes per group, class, MCAST_RATE of that
  // class and packet lengths
  double mcast_load = 0;
  int fanout = 4;
  int mcast_tc = 6;
  uint32_t mcast_rate = 4096;
  int mcast_min_len = 64;
  int mcast_max_len = 1500;
  GroupKind groups = GroupKind::random;

  // Uniform traffic with a status incast at traffic cycle incast_at: every remote adapter turns its 128 VOQs
  // toward the DUT on at once (remote), or the DUT turns on all of its VOQs at once (dut)
  enum class Incast { none, remote, dut };
  Incast incast = Incast::none;
  uint64_t incast_at = 5000;

  // Vectors: one remote adapter sends a status vector to the DUT every vector_period cycles, vector_count
  // times, beside remote_packets packets of 200 to 1,500 bytes into the DUT, self_packets packets of 64 to
  // 600 bytes from the DUT to itself and out_packets packets of 200 to 1,500 bytes from the DUT to the remote
  // adapter, spread over the same time
  int vector_count = 10;
  uint64_t vector_period = 400;
  int remote_packets = 0;
  int self_packets = 0;
  int out_packets = 0;

  // Uniform traffic: quiet_node neither sends nor receives packets from traffic cycle quiet_from until
  // quiet_to
  int quiet_node = -1;
  uint64_t quiet_from = 0;
  uint64_t quiet_to = 0;
};

struct Options {
  DutKind dut = DutKind::model;
  bool mesh = false;
  int peers = 2;
  uint32_t link_mask = 0xFFF;
  uint32_t dut_link_mask = 0;
  int classes = 8;
  int credit_bytes = 2048;
  TrafficSpec traffic;
  std::vector<FaultSpec> faults;
  std::vector<ModeChange> mode_changes;
  uint64_t seed = 1;
  uint64_t warmup = 20000;
  uint64_t cycles = 200000;
  uint64_t drain = 200000;
  std::string log;
  int nodes = 64;
  int dut_node = 0;
  uint64_t delay_min = 200;
  uint64_t delay_max = 1200;
  double backpressure = 0;
  int fe_xoff_words = 0;
  int system = 1;
  bool sync_refresh = false;
  uint64_t reset_at = 0;
  int resets = 1;

  // --inject=errors: the directed error program of tb_inject.cpp on the RTL top
  bool inject_errors = false;

  // DRAIN_TIMEOUT of the DUT (0 keeps the reset value)
  uint32_t drain_timeout = 0;
  std::string command;
};

// Exit code for a bad or refused command line
constexpr int kExitRefused = 2;

// Returns true when the run can go ahead. Otherwise *message holds one line for the console, and
// *help is set when the user asked for the usage text.
bool parse_options(int argc, char** argv, bool rtl_built, Options* options, std::string* message, bool* help);
const char* usage();

}  // namespace tb

#endif
