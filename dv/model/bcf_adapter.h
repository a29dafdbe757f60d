// Internal state of one model adapter
#ifndef BCF_ADAPTER_H
#define BCF_ADAPTER_H

#include <deque>
#include <memory>
#include <queue>
#include <set>
#include <utility>
#include <vector>

#include "bcf_model.h"

namespace bcf {

enum Counter : int {
  ING_PACKETS,
  ING_BYTES,
  ING_GRANT_CELLS,
  ING_GRANTS_DROPPED,
  ING_RETURNED,
  ING_RESTART_CLEARED,
  ING_STATUS_SENT,
  ING_VECTORS_SENT,
  ING_MESSAGES_UNREADY,
  ING_RETURNS_UNREADY,
  ING_DATA_CELLS,
  SPRAY_DATA_NO_CANDIDATE,
  SPRAY_CTL_NO_CANDIDATE,
  SPRAY_DATA_LINK_DOWN,
  SPRAY_CTL_LINK_DOWN,
  CTL_CELLS_SENT,
  CTL_MSGS_SENT,
  CTL_CELLS_RECEIVED,
  CTL_GRANTS,
  CTL_RETURNS,
  CTL_STATUS,
  CTL_VECTORS,
  CTL_STALE,
  CTL_WRONG_DST_INC,
  CTL_OTHER_NODE,
  CTL_BAD_LENGTH,
  CTL_MALFORMED,
  CTL_GATHER_FULL,
  CTL_RESTARTS,
  CTL_RESTART_DISCARDS,
  CTL_DISABLED,
  CTL_AGED,
  EGR_CELLS,
  EGR_WRONG_INC,
  EGR_OTHER_NODE,
  EGR_OUT_OF_RANGE,
  EGR_STALE,
  EGR_DUPLICATE,
  EGR_DISABLED,
  EGR_SKIP_TIMEOUT,
  EGR_SKIP_BEYOND,
  EGR_MCAST_FULL,
  EGR_STORE_FULL,
  EGR_RESTART_FREED,
  EGR_PACKETS,
  EGR_BYTES,
  EGR_MCAST_PACKETS,
  EGR_DISCARD_GAP,
  EGR_DISCARD_SEGMENT,
  EGR_DISCARD_IDLE,
  EGR_DISCARD_RESTART,
  EGR_GRANTS,
  EGR_LOST_GRANTS,
  EGR_BACKSTOP,
  EGR_EXTRA_GRANTS,
  EGR_EXCESS_RETURN,
  EGR_RESTART_WRITEOFFS,
  EGR_STALE_RETURNS,
  EGR_RESYNCS,
  CTL_RX_AGED,
  SPRAY_CTL_AGED,
  ING_JOB_STOPS,
  ING_UNICAST_CELLS,
  ING_MCAST_CELLS,
  ING_MCAST_UNREADY,
  ING_MCAST_EMPTY,
  COUNTER_COUNT
};

enum LinkCounter : int {
  LINK_DATA_SENT = 0x00,
  LINK_CTL_SENT = 0x01,
  LINK_DATA_RECEIVED = 0x03,
  LINK_CTL_RECEIVED = 0x04,
  LINK_CRC_ERRORS = 0x06,
  LINK_FRAMING = 0x09,
  LINK_DOWN_EVENTS = 0x0B,
  LINK_UP_EVENTS = 0x0C,
  LINK_CTL_AGED = 0x0E,
  LINK_COUNTER_COUNT = 0x10
};

enum class SprayResult { queued, dropped };

// Source side
struct QueuedPacket {
  uint64_t id = 0;
  int len = 0;
  int dp = 0;
  std::vector<uint8_t> data;
  int sent = 0;
  int rows_read = 0;
};

struct Voq {
  std::vector<QueuedPacket> packets;
  size_t head = 0;
  int64_t backlog = 0;
  int balance = 0;
  int received = 0;
  int vcount = 0;
  Status reported = Status::off;
  int reported_uncovered = 0;
  int granted_since_status = 0;
  bool off_omitted = false;
  int returned_total = 0;
  bool return_repeat = false;
  uint64_t last_use = 0;
  int buffers = 0;
  bool listed = false;
  bool in_job = false;
  bool empty() const { return head >= packets.size(); }
};

struct PendingPacket {
  uint64_t last_beat = 0;
  int voq = 0;
  int port = 0;
  int group = 0;
  QueuedPacket packet;
};

// A multicast packet, stored once. Its buffers are freed when the engine has taken every node of its mask
// and no copy of it is still being read.
struct McastPacket {
  uint64_t id = 0;
  int len = 0;
  int dp = 0;
  int port = 0;
  int tc = 0;
  int group = 0;
  std::vector<uint8_t> data;
  int copies_reading = 0;
  bool engine_done = false;
};

// The packet in the replication engine's hand, one node of its mask per cycle
struct McastHand {
  bool active = false;
  std::shared_ptr<McastPacket> packet;
  uint64_t mask = 0;
};

// A copy handed to the dequeue engine and the packer
struct CopyJob {
  std::shared_ptr<McastPacket> packet;
  int dst = 0;
  int vcount = 0;
  int sent = 0;
  int rows_read = 0;
};

struct Job {
  bool active = false;
  bool copy = false;
  int voq = 0;
  int dst = 0;
  int allowance = 0;
  int used = 0;
  int dst_inc = 0;
  int seq = 0;
  uint64_t restart_epoch = 0;
};

struct TimedCell {
  uint64_t ready = 0;
  Cell cell;
};

struct GatherBuffer {
  std::deque<std::pair<uint64_t, uint32_t>> messages;
};

// A message between two control-path stages, with the cycle it entered the queue
struct QueuedMessage {
  uint64_t since = 0;
  int node = 0;
  uint64_t epoch = 0;
  uint32_t word = 0;
};

// Links
struct Link {
  bool up = false;
  bool xoff_data = false;
  bool xoff_ctl = false;
  uint64_t reach = 0;
  int64_t deficit = 0;
  std::deque<Cell> data_queue;
  std::deque<Cell> ctl_queue;
  std::deque<uint64_t> ctl_since;
  uint64_t busy_until = 0;
  uint64_t last_link_word = 0;
  bool has_out = false;
  Cell out;
};

// What we hold for a peer. A core reset sets announcing toward every peer. It ends CONTROL_BOUND cycles after
// we take the peer's first answer, at announce_until. epoch counts the restarts we took, so that messages of
// an earlier incarnation are told apart even when the value comes back.
struct Peer {
  bool known = false;
  int inc = 0;
  bool announcing = true;
  bool answered = false;
  uint64_t announce_until = 0;
  bool answering = false;
  uint64_t hold_until = 0;
  uint64_t epoch = 0;
};

// Egress side
enum class EntryState : uint8_t { missing, cell, empty };

struct Entry {
  EntryState state = EntryState::missing;
  int slot = -1;
  uint64_t arrival = 0;
};

struct Window {
  int head = 0;
  std::vector<Entry> entries = std::vector<Entry>(kWindow);
  std::multiset<uint64_t> arrivals;
};

struct StoredCell {
  Cell cell;
  int refs = 0;
  int port = 0;
  bool mcast = false;
  bool in_use = false;
};

struct Context {
  bool synced = false;
  int port = 0;
  int expect_vcount = 0;
  bool open = false;
  int len = 0;
  int dp = 0;
  int got = 0;
  int record_left = 0;
  std::vector<uint8_t> data;
  std::vector<int> slots;
  uint64_t idle = 0;
  uint64_t idle_mark = 0;
};

struct EgressPacket {
  int src = 0;
  int port = 0;
  int tc = 0;
  int dp = 0;
  bool mcast = false;
  std::vector<uint8_t> data;
  std::vector<int> slots;
};

struct Flow {
  Status status = Status::off;
  bool backlog_known = false;
  int backlog = 0;
  bool covered = false;
  int reported_received = 0;
  int returned = 0;
  bool returned_unknown = false;
  int outstanding = 0;
  int grant_count = 0;
  uint64_t epoch = 0;
  int snapshot = 0;
  int old_copy = 0;
  int since_snapshot = 0;
  int since_old = 0;
  uint64_t last_grant = 0;
  uint64_t last_activity = 0;
  bool open = false;
  int need = 0;
  bool set_aside = false;
  int deficit = 0;
  bool fresh = false;
  bool listed = false;
  uint32_t generation = 0;
  bool open_listed = false;
  uint32_t open_generation = 0;
};

struct CreditPort {
  PortCredit credit;
  int owner = -1;
  int waiting = -1;
  int64_t bucket = 16LL * kRateOne;
  uint64_t bucket_time = 0;
  std::array<std::deque<std::pair<int, uint32_t>>, kClasses> drr_list;
  std::array<std::deque<std::pair<int, uint32_t>>, kClasses> open_list;
  std::array<int, kClasses> listed{};
  int listed_total = 0;
  std::array<int64_t, kClasses> class_deficit{};
  int class_pointer = 0;
  bool class_fresh = false;
  std::set<int> claimants;
};

struct Adapter::Impl {
  Settings cfg;
  uint64_t now = 0;
  bool started = false;
  std::array<uint64_t, COUNTER_COUNT> ctr{};
  std::array<std::array<uint64_t, LINK_COUNTER_COUNT>, kLinks> link_ctr{};
  std::array<uint64_t, kDropReasons> drops{};
  std::vector<uint64_t> wait_histogram = std::vector<uint64_t>(65536);
  mutable Counters exported;

  // Ingress and VOQs
  uint64_t ingress_free = 0;
  std::deque<PendingPacket> pending;
  std::vector<Voq> voqs = std::vector<Voq>(kVoqs);
  int64_t buffers_free = kBuffers;
  std::array<int64_t, kClasses> class_buffers{};
  std::priority_queue<std::pair<uint64_t, int>, std::vector<std::pair<uint64_t, int>>,
                      std::greater<std::pair<uint64_t, int>>>
      age_timers;
  uint64_t next_refresh = 0;

  // Scheduler
  std::array<std::deque<int>, kNodes> eligible;
  uint64_t eligible_mask = 0;
  int dst_pointer = 0;
  Job job;
  uint64_t read_free = 0;
  std::deque<TimedCell> to_spray;
  std::array<int, kNodes> seq{};
  std::array<uint64_t, kNodes> restart_epoch{};

  // Multicast queues, replication engine and copies waiting for the dequeue engine
  std::array<std::deque<std::shared_ptr<McastPacket>>, kClasses> mcast_queues;
  std::array<int64_t, kClasses> mcast_queue_buffers{};
  std::array<int64_t, kClasses> mcast_bucket{};
  uint64_t mcast_bucket_time = 0;
  int mcast_pointer = 0;
  McastHand hand;
  std::deque<CopyJob> copies;
  CopyJob copy;
  bool copy_turn = false;
  std::array<int, kNodes * kClasses> mcast_vcount{};

  // Control: messages of bcf_voq_ctl on their way to the gather buffers, two a cycle, and received
  // messages on their way to bcf_voq_ctl (grants) and bcf_egr_credit (the others), two a cycle each
  std::deque<QueuedMessage> voq_out;
  std::deque<int> vector_out;
  uint64_t vector_pending = 0;
  int vector_index = 0;
  struct ReceivedCell {
    uint64_t since = 0;
    int link = 0;
    int node = 0;
    uint64_t epoch = 0;
    std::vector<uint32_t> words;
  };
  std::deque<ReceivedCell> rx_cells;
  std::deque<QueuedMessage> rx_grants;
  std::deque<QueuedMessage> rx_others;
  std::array<GatherBuffer, kNodes> gather;
  uint64_t gather_mask = 0;
  int gather_pointer = 0;

  // Peers whose announcing ends once the hold after their first answer is over
  uint64_t announce_ending = 0;
  std::array<Peer, kNodes> peers;

  // Spray and links
  std::array<Link, kLinks> links;
  int ctl_pointer = 0;
  uint64_t ready = 0;
  uint64_t reachable = 0;

  // Reorder, store and reassembly
  std::array<std::unique_ptr<Window>, kNodes> windows;
  uint64_t waiting_mask = 0;
  int release_pointer = 0;
  std::vector<StoredCell> store;
  std::vector<int> free_slots;
  int64_t store_used = 0;
  std::vector<Context> contexts = std::vector<Context>(kVoqs + kNodes * kClasses);
  int64_t mcast_store_used = 0;
  std::set<int> open_contexts;
  uint64_t next_idle_scan = 0;

  // Transmit
  std::array<std::array<std::deque<EgressPacket>, kClasses>, kPorts> tx_queues;
  std::array<int64_t, kPorts> tx_bucket{};
  std::array<uint64_t, kPorts> tx_bucket_time{};
  int tx_pointer = 0;
  uint64_t stream_free = 0;
  std::deque<std::pair<uint64_t, std::vector<int>>> frees;

  // Credit scheduler
  std::vector<Flow> flows = std::vector<Flow>(kVoqs);
  std::array<CreditPort, kPorts> ports;
  int64_t reserved_total = 0;
  int port_pointer = 0;
  int listed_total = 0;
  std::priority_queue<std::pair<uint64_t, int>, std::vector<std::pair<uint64_t, int>>,
                      std::greater<std::pair<uint64_t, int>>>
      slow_timers;
  std::set<int> owing;
  uint64_t next_backstop_scan = 0;

  explicit Impl(const Settings& settings);

  // Common
  void count(Counter counter, uint64_t amount = 1) { ctr[counter] += amount; }
  bool class_active(int tc) const { return cfg.classes8 || tc < 4; }
  bool node_in_range(int node) const { return node * kLocalVoqs < cfg.voqs; }
  bool announcing_to(int node) {
    Peer& peer = peers[node];
    if (peer.announcing && peer.answered && now >= peer.announce_until) peer.announcing = false;
    return peer.announcing;
  }
  void tick(uint64_t cycle);
  void export_counters() const;
  bool check(std::string* why) const;

  // Source side (bcf_source.cpp)
  bool offer(const Packet& packet, DropReason* reason);
  void enqueue_arrivals();
  Status voq_status(const Voq& voq, int* uncovered) const;
  void voq_changed(int index);
  void return_balance(int index, int cells);
  void grant_received(int src, int port, int tc, int cells);
  void send_vector(int node);
  uint32_t vector_message(int node, int index);
  void repeat_returns(int node);
  void age_scan();
  void refresh_scan();
  void send_vectors();
  void schedule();
  bool build_cell(bool stop_early);
  void end_job();
  void peer_restart_source(int node);
  void mcast_engine();
  void mcast_free(McastPacket& packet);
  bool build_copy_cell(bool stop);

  // Control and links (bcf_link.cpp)
  void message(int node, uint32_t word);
  void source_message(int node, uint32_t word);
  void control_lanes();
  void announce_scan();
  void take_control_cell();
  void apply_message(int node, uint32_t word);
  void gather_scan();
  void spray();
  void link_tick();
  void update_ready();
  void level_deficits();
  SprayResult spray_data(Cell& cell);
  void set_link_state(int link, bool up, bool xoff_data, bool xoff_ctl, uint64_t reach);
  void rx_cell(int link, const Cell& cell);
  void rx_control(int link, const CellHeader& header, const Cell& cell);
  void peer_restart(int node);

  // Reorder, reassembly and transmit (bcf_sink.cpp)
  void rx_data(const CellHeader& header, const Cell& cell);
  int store_alloc(const Cell& cell, int port, bool mcast);
  void store_release(int slot);
  void release_scan();
  void release_entry(int src, Entry& entry, uint64_t arrival);
  void reassemble(int slot);
  void discard(int flow, Counter reason);
  void finish_packet(int flow);
  void idle_scan();
  bool egress(Packet& packet);
  void process_frees();
  void peer_restart_sink(int node);

  // Credit scheduler (bcf_credit.cpp)
  int grant_size(const Flow& flow) const;
  void refresh_flow(int flow_index);
  void unlist(int flow_index);
  void credit_message(int src, const Message& message);
  void received_report(int flow_index, int received);
  void credit_returned(int flow_index, int cells, int total);
  void outstanding_fell(int flow_index);
  void write_off(int flow_index, int cells, Counter reason);
  void consume(int flow_index);
  void store_changed(int port, int delta);
  void packet_opened(int flow_index, int need);
  void packet_need(int flow_index, int need);
  void packet_closed(int flow_index);
  int claim(int flow_index) const;
  bool pick_grant();
  bool try_port(int port);
  bool try_class(int port, int tc, int64_t budget, int* granted);
  bool try_open_alone(int port, int tc, int64_t budget, int* granted);
  bool gate_open(int flow_index, int* cells, int* draw);
  bool gate_waiting(int flow_index, int* cells, int* draw);
  bool draw_reserve(int flow_index, int64_t free, int64_t need, int* cells, int* draw);
  bool gate_other(int flow_index, int cells);
  int64_t waiting_claim(int port, int flow_index);
  void issue(int flow_index, int cells, int draw);
  void credit_timers();
  void backstop_scan();
  void peer_restart_credit(int node);
  void advance_copy(Flow& flow);
};

}  // namespace bcf

#endif
