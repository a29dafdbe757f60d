// Bebhionn-CF transaction-level reference model
#ifndef BCF_MODEL_H
#define BCF_MODEL_H

#include <array>
#include <cstdint>
#include <map>
#include <memory>
#include <ostream>
#include <string>
#include <vector>

namespace bcf {

constexpr int kNodes = 64;
constexpr int kPorts = 16;
constexpr int kClasses = 8;
constexpr int kDropPrecedences = 4;
constexpr int kLinks = 12;
constexpr int kWordBytes = 16;
constexpr int kCellWords = 16;
constexpr int kPayloadMax = 240;
constexpr int kMessagesPerCell = kPayloadMax / 4;
constexpr int kBeatBytes = 128;
constexpr int kPacketMin = 64;
constexpr int kPacketMax = 9216;
constexpr int kPacketMaxCells = 73;
constexpr int kJobMaxCells = 16;
constexpr int kSeqModulo = 4096;
constexpr int kWindow = 1024;
constexpr int kStoreCells = 8192;
constexpr int kBuffers = 32768;
constexpr int kLocalVoqs = kPorts * kClasses;
constexpr int kVoqs = kNodes * kLocalVoqs;
constexpr int kRateOne = 65536;
constexpr uint64_t kMessageAge = 512;
constexpr uint64_t kGatherInputAge = 64;
constexpr uint64_t kSprayControlAge = 96;
constexpr uint64_t kReceiveLaneAge = 32;
constexpr uint64_t kControlFifoAge = 64;
constexpr uint8_t kNoSegment = 0xFF;
constexpr uint8_t kSegmentMark = 0xB5;
constexpr int kGroups = 4096;
constexpr int kMcastDescriptors = 496;

enum class Mode { fabric = 0, mesh = 1 };
enum class CellKind { data = 0, control = 1, link = 2, invalid = 3 };
enum class Status { off = 0, slow = 1, normal = 2 };
enum class MsgKind { none = 0, grant = 1, ret = 2, status = 3, vector = 8, malformed = 9 };

// Ingress outcome. refused means TREADY was low and the packet was not taken at all.
enum class DropReason {
  none,
  bad_destination,
  bad_class,
  unready_destination,
  closed,
  bad_keep,
  bad_length,
  admission_refused,
  buffer_cut,
  refused,
};
constexpr int kDropReasons = 10;
const char* to_string(DropReason reason);

// Packets at the streams. At the ingress, dst, port, tc, dp, mcast and group are the TUSER fields and
// src is the node that takes the packet. At the egress, dst is the node that sends it and src, port,
// tc and mcast come from TUSER and TDEST.
struct Packet {
  uint64_t id = 0;
  int src = 0;
  int dst = 0;
  int port = 0;
  int tc = 0;
  int dp = 0;
  bool mcast = false;
  int group = 0;
  std::vector<uint8_t> data;
  uint64_t offered_cycle = 0;
};

// Cells, words and formats
struct Cell {
  std::array<uint8_t, kCellWords * kWordBytes> bytes{};
  int words = 0;
};

struct CellHeader {
  CellKind kind = CellKind::data;
  bool mcast = false;
  int src = 0;
  int dst = 0;
  int src_inc = 0;
  int dst_inc = 0;
  int seq = 0;
  int port = 0;
  int tc = 0;
  int vcount = 0;
  int first_seg = kNoSegment;
  int len = 0;
  bool announce = false;
  bool answer = false;
  uint32_t crc = 0;
};

uint64_t get_bits(const uint8_t* bytes, int lsb, int width);
void set_bits(uint8_t* bytes, int lsb, int width, uint64_t value);

CellHeader read_header(const Cell& cell);
void write_header(Cell& cell, const CellHeader& header);
int cell_words(int len);
uint32_t cell_crc(const Cell& cell);
void seal(Cell& cell);
bool crc_ok(const Cell& cell);

struct LinkWord {
  std::array<uint8_t, kWordBytes> bytes{};
  bool start = false;
};

std::vector<LinkWord> to_words(const Cell& cell);
bool from_words(const std::vector<LinkWord>& words, Cell* cell);

struct LinkControl {
  bool fabric = false;
  int node = 0;
  bool xoff_data = false;
  bool xoff_ctl = false;
  bool reach_valid = false;
  int keepalive = 0;
  uint64_t reach = 0;
};

LinkWord make_link_word(const LinkControl& control);
bool parse_link_word(const LinkWord& word, LinkControl* control);

// Segment headers and 32-bit messages
uint32_t make_segment_header(int len, int dp);

struct VectorEntry {
  Status status = Status::off;
  int received = 0;
};

struct Message {
  MsgKind kind = MsgKind::none;
  int port = 0;
  int tc = 0;
  int cells = 0;
  Status status = Status::off;
  int received = 0;
  int backlog = 0;
  int total = 0;
  int index = 0;
  VectorEntry even;
  VectorEntry odd;
};

uint32_t make_grant(int port, int tc, int cells);
// A return carries the VOQ's cumulative returned count modulo 1,024. cells 0 is the repeat sent with a vector.
uint32_t make_return(int port, int tc, int cells, int total);
uint32_t make_status(int port, int tc, Status status, int received, int backlog);
uint32_t make_vector(int index, VectorEntry even, VectorEntry odd);
Message parse_message(uint32_t word);

// Run-time settings, the register reset values unless stated
struct Settings {
  int node = 0;
  int incarnation = 0;
  bool enable = true;
  Mode mode = Mode::fabric;
  bool classes8 = true;
  int credit = 1;  // bcf_credit_e: 0 is 1 KB, 1 is 2 KB, 2 is 4 KB, 3 acts as 2 KB
  uint32_t link_mask = 0xFFF;
  uint32_t reorder_timeout = 2048;
  uint32_t keepalive_interval = 64;
  uint32_t link_up_words = 3;
  uint32_t gather_wait = 64;
  uint32_t refresh_period = 16384;
  uint32_t slow_threshold = 16;
  uint32_t age_limit = 65536;
  uint32_t writeoff_limit = 524288;
  uint32_t control_bound = 5120;
  uint32_t flow_limit = 1023;
  uint32_t idle_limit = 131072;
  uint32_t voq_cap = 8192;
  std::array<uint32_t, kClasses> guaranteed;
  std::array<std::array<uint32_t, kDropPrecedences>, kClasses> shared_threshold;
  std::array<uint32_t, kPorts> port_rate;
  std::array<uint32_t, kPorts> port_share;
  std::array<uint32_t, kClasses> class_weight;
  uint32_t class_strict = 0;
  uint32_t mcast_share = 1024;
  std::array<uint32_t, kClasses> mcast_rate;

  // Table GROUPS, bit n of an entry for node n
  std::vector<uint64_t> groups = std::vector<uint64_t>(kGroups);

  // Cycles added before the first refresh, so that adapters started together can refresh out of step.
  // This is the model's own; the specification leaves the phase open.
  uint64_t refresh_phase = 0;

  // Build size: 8,192 for the full build, 512 for the layout build
  int voqs = kVoqs;

  // Link queue sizes, the fill line of the data queues and the most data cells a link toward a ready node
  // holds
  int tx_data_cells = 31;
  int tx_ctl_cells = 4;
  int fill_line = 11;
  int ready_cells = 2;

  Settings();
  int credit_cells() const;
};

// Per-port credit, as in table PORT_CREDIT
struct PortCredit {
  uint64_t issued = 0;
  uint64_t consumed = 0;
  uint64_t returned = 0;
  uint64_t written_off = 0;
  int64_t outstanding = 0;
  uint64_t late = 0;
  int64_t store_used = 0;
  int64_t reserve = 0;
};

bool conserved(const PortCredit& credit);

// Counters named as in the specification (for example "ING:0004", "EGR:0007"). reorder_wait is a histogram
// of the cycles from a cell's arrival to its release.
struct Counters {
  std::map<std::string, uint64_t> named;
  std::array<uint64_t, kDropReasons> drops{};
  std::array<PortCredit, kPorts> port{};
  int64_t buffers_free = 0;
  int64_t buffers_used = 0;
  int64_t store_free = 0;
  int64_t store_used = 0;
  std::vector<uint64_t> reorder_wait;

  uint64_t get(const std::string& name) const;
};

class Adapter {
 public:
  explicit Adapter(const Settings& settings);
  ~Adapter();
  Adapter(Adapter&&) noexcept;
  Adapter& operator=(Adapter&&) noexcept;

  // Each cycle starts with tick(cycle). The inputs and outputs of that cycle follow in any order.
  void tick(uint64_t cycle);

  // The first beat goes in at ingress_free() or now, whichever is later, and the packet takes one beat per
  // cycle. The verdict is known at once: true when admitted, else the reason.
  bool offer(const Packet& packet, DropReason* reason);
  uint64_t ingress_free() const;

  // A cell starting on the link this cycle. The link then stays busy for the cell's words.
  bool tx_cell(int link, Cell& cell);
  void rx_cell(int link, const Cell& cell);
  void set_link_state(int link, bool up, bool xoff_data, bool xoff_ctl, uint64_t reach);

  // A packet starting on the egress stream this cycle. The stream then stays busy for its beats.
  bool egress(Packet& packet);

  void update(const Settings& settings);
  const Settings& settings() const;
  const Counters& counters() const;
  uint64_t ready_vec() const;
  bool idle() const;
  bool check(std::string* why) const;

  // A status vector to every reachable node now, as at the end of a refresh period, for directed tests
  void refresh();

  // Credit state of one egress flow, for directed tests
  int flow_outstanding(int src, int port, int tc) const;

  // Cheap reads for sampling during a run: the credit values of one port, the next sequence number the
  // reorder window of a source waits for, and whether our control cells toward a node carry announce and
  // answer
  const PortCredit& port_credit(int port) const;
  int reorder_head(int src) const;
  bool announcing(int node) const;
  bool answering(int node) const;

 private:
  struct Impl;
  std::unique_ptr<Impl> impl_;
};

enum class FaultKind { link_cut, cell_dropped, cell_corrupted, reset, flush, cell_held };

// A fault the testbench injected. For a link cut, node and link name the adapter end of the link. For a
// cell fault, cell is the cell as it was sent. For a reset, node restarts with incarnation. For the flush of a
// mode change, requested at cycle and done at until, node flushed its queues of the classes in the mask, and
// the packets it counted in ING:0100 (given by node_count) are tied to it. A held cell left after a later
// cell of its stream, because it waited under a fabric XOFF longer than the reorder timeout; only its
// header word is needed.
struct Fault {
  FaultKind kind = FaultKind::cell_dropped;
  uint64_t cycle = 0;
  int node = 0;
  int link = 0;
  int incarnation = 0;
  uint64_t until = 0;
  uint32_t classes = 0;
  Cell cell;
};

// Call sent() for every cell any adapter puts on a link and fault() for every cell the fabric loses, so a
// lost packet can be tied to the cell that carried it. drop() gives an ingress verdict per packet, and
// drop_count() the ingress drop counters of a node when only those are known. cell_drop_count() gives the
// data cells a node counted as dropped before they reached a link (LINK:0C00 and LINK:0C0C), which explain
// the packets lost in the gaps they leave in a VOQ's stream.
class Scoreboard {
 public:
  Scoreboard();
  ~Scoreboard();

  void expect(const Packet& packet);
  void drop(uint64_t id, DropReason reason);
  void drop_count(int node, uint64_t count);
  void cell_drop_count(int node, uint64_t cells);

  // Multicast: the node mask of a group, set before any packet of it is offered, and the counters of a node
  // that explain lost copies: ING:0302 (given as ING:0302 plus ING:0033, copies dropped or stopped toward an
  // unready node),
  // EGR:0001 (cells from a source whose incarnation the node does not know yet, which copies can reach before
  // any control cell has, own copies included) and EGR:0009 (given as
  // EGR:0009 plus EGR:000A, multicast cells recorded as empty entries)
  void group(int group, uint64_t mask);
  void node_count(int node, const std::string& name, uint64_t value);
  void sent(const Cell& cell, int link, uint64_t cycle);
  void fault(const Fault& fault);
  void observe(const Packet& packet, uint64_t cycle);
  void error(const std::string& what);
  int report(std::ostream& log, std::ostream& console);

  uint64_t mismatches() const;
  uint64_t pending() const;

  // Packets not delivered and not dropped at the ingress, with source and destination in the masks
  uint64_t undelivered(uint64_t sources, uint64_t destinations) const;

 private:
  struct Impl;
  std::unique_ptr<Impl> impl_;
};

// Measurements for the targets
class Stats {
 public:
  void offered(const Packet& packet, uint64_t cycle);
  void delivered(const Packet& packet, uint64_t cycle);
  void reorder_waits(const std::vector<uint64_t>& histogram);

  double throughput(uint64_t from, uint64_t to) const;
  uint64_t reorder_wait_percentile(double fraction) const;
  std::vector<std::map<int, double>> shares(int dst, int port, uint64_t from, uint64_t to,
                                            uint64_t window) const;
  double share_error(int dst, int port, int sources, uint64_t from, uint64_t to, uint64_t window) const;

  // Flows {source, destination, port, class} with at least one delivered packet
  uint64_t flows_served() const;

  // Longest delivery gap of a source and destination pair after the fault
  uint64_t resume_time(uint64_t fault_cycle) const;

 private:
  struct Record {
    uint64_t id;
    int src;
    int dst;
    int port;
    int tc;
    uint64_t bytes;
    uint64_t offered;
    uint64_t delivered;
  };
  std::vector<Record> offered_;
  std::vector<Record> delivered_;
  std::vector<uint64_t> waits_;
};

}  // namespace bcf

#endif
