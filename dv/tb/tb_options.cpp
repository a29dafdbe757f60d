// Command-line parsing and refusal of features that are not built yet
#include "tb_options.h"

#include <cerrno>
#include <cmath>
#include <cstdlib>
#include <sstream>

namespace tb {

namespace {

std::vector<std::string> split(const std::string& text, char separator) {
  std::vector<std::string> parts;
  std::string part;
  std::istringstream stream(text);
  while (std::getline(stream, part, separator)) parts.push_back(part);
  return parts;
}

bool to_unsigned(const std::string& text, uint64_t* value) {
  if (text.empty() || text[0] == '-') return false;
  errno = 0;
  char* end = nullptr;
  unsigned long long parsed = std::strtoull(text.c_str(), &end, 0);
  if (errno || *end) return false;
  *value = parsed;
  return true;
}

bool to_int(const std::string& text, int low, int high, int* value) {
  uint64_t parsed = 0;
  if (!to_unsigned(text, &parsed) || parsed < static_cast<uint64_t>(low) || parsed > static_cast<uint64_t>(high))
    return false;
  *value = static_cast<int>(parsed);
  return true;
}

bool to_double(const std::string& text, double* value) {
  if (text.empty()) return false;
  errno = 0;
  char* end = nullptr;
  double parsed = std::strtod(text.c_str(), &end);
  if (errno || *end || !std::isfinite(parsed)) return false;
  *value = parsed;
  return true;
}

// MIN-MAX or a single value
bool to_range(const std::string& text, uint64_t* low, uint64_t* high) {
  size_t dash = text.find('-');
  if (dash == std::string::npos) {
    if (!to_unsigned(text, low)) return false;
    *high = *low;
    return true;
  }
  return to_unsigned(text.substr(0, dash), low) && to_unsigned(text.substr(dash + 1), high) && *low <= *high;
}

struct Parser {
  Options* out;
  std::string* message;
  bool rtl_built;
  bool delay_given = false;

  bool fail(const std::string& text) {
    *message = text;
    return false;
  }

  bool refuse(const std::string& feature, const std::string& note = "") {
    return fail("refused: " + feature + " is not built yet" + (note.empty() ? "" : " (" + note + ")"));
  }

  bool traffic(const std::string& value) {
    TrafficSpec& t = out->traffic;
    t = TrafficSpec();
    t.text = value;
    std::vector<std::string> parts = split(value, ',');
    if (parts.empty()) return fail("--traffic needs a kind");

    const std::string& kind = parts[0];
    if (kind == "uniform") {
      t.kind = TrafficKind::uniform;
    } else if (kind == "hotspot") {
      t.kind = TrafficKind::hotspot;
    } else if (kind == "single") {
      t.kind = TrafficKind::single;
    } else if (kind == "allvoqs") {
      t.kind = TrafficKind::all_voqs;
      t.min_len = 64;
      t.max_len = 256;
    } else if (kind == "boundary") {
      t.kind = TrafficKind::boundary;
      t.load = 0.5;
      t.repeats = 40;
    } else if (kind == "strictidle") {
      t.kind = TrafficKind::strict_idle;
      t.port = 4;
      t.repeats = 4;
    } else if (kind.compare(0, 4, "mix:") == 0) {
      uint64_t low = 0;
      uint64_t high = 0;
      if (!to_range(kind.substr(4), &low, &high) || low < 64 || high > 9216)
        return fail("--traffic=mix:MIN-MAX needs packet lengths within 64 to 9216 bytes");
      t.kind = TrafficKind::uniform;
      t.min_len = static_cast<int>(low);
      t.max_len = static_cast<int>(high);
    } else if (kind == "mcast") {
      t.kind = TrafficKind::mcast;
      t.load = 0;
      t.mcast_load = 0.1;
      t.mcast_rate = 0xFFFF;
      t.groups = GroupKind::one;
    } else if (kind == "vectors") {
      t.kind = TrafficKind::vectors;
      t.load = 0;
    } else if (kind == "lateclass") {
      t.kind = TrafficKind::late_class;
      t.load = 0;
      t.port = 3;
    } else {
      return fail("unknown traffic kind '" + kind +
                  "' (uniform, hotspot, mix:MIN-MAX, single, allvoqs, boundary, strictidle, mcast, vectors or "
                  "lateclass)");
    }

    for (size_t i = 1; i < parts.size(); ++i) {
      const std::string& item = parts[i];
      size_t equal = item.find('=');
      if (equal == std::string::npos) return fail("traffic option '" + item + "' needs a value");
      std::string key = item.substr(0, equal);
      std::string text = item.substr(equal + 1);
      bool hot = t.kind == TrafficKind::hotspot;
      bool single = t.kind == TrafficKind::single;
      bool multicast = t.kind == TrafficKind::uniform || t.kind == TrafficKind::mcast;
      if (key == "load" && t.kind == TrafficKind::mcast) {
        if (!to_double(text, &t.mcast_load) || t.mcast_load <= 0 || t.mcast_load > 1)
          return fail("load= takes a fraction above 0, up to 1");
      } else if (key == "load") {
        if (!to_double(text, &t.load) || t.load <= 0 || t.load > 1) return fail("load= takes a fraction above 0, up to 1");
      } else if (key == "len") {
        uint64_t low = 0;
        uint64_t high = 0;
        if (!to_range(text, &low, &high) || low < 64 || high > 9216)
          return fail("len= takes a length or MIN-MAX within 64 to 9216 bytes");
        t.min_len = static_cast<int>(low);
        t.max_len = static_cast<int>(high);
      } else if (key == "port" && (hot || single || t.kind == TrafficKind::late_class)) {
        if (!to_int(text, 0, 15, &t.port)) return fail("port= takes an egress port from 0 to 15");
      } else if (key == "srcs" && hot) {
        if (!to_int(text, 1, 63, &t.sources)) return fail("srcs= takes 1 to 63 sources");
      } else if (key == "over" && hot) {
        if (!to_double(text, &t.oversubscription) || t.oversubscription <= 0 || t.oversubscription > 16)
          return fail("over= takes an oversubscription factor above 0, up to 16");
      } else if (key == "node" && single) {
        if (!to_int(text, 0, 63, &t.node)) return fail("node= takes a destination node from 0 to 63");
      } else if (key == "tc" && (hot || single)) {
        if (!to_int(text, 0, 7, &t.tc)) return fail("tc= takes a class from 0 to 7");
      } else if (key == "into" && single) {
        int flag = 0;
        if (!to_int(text, 0, 1, &flag)) return fail("into= takes 0 or 1");
        t.into_dut = flag == 1;
      } else if (key == "repeats" && (t.kind == TrafficKind::boundary || t.kind == TrafficKind::strict_idle)) {
        if (!to_int(text, 1, 10000, &t.repeats)) return fail("repeats= takes 1 to 10000");
      } else if (key == "background" && t.kind == TrafficKind::uniform) {
        int flag = 0;
        if (!to_int(text, 0, 1, &flag)) return fail("background= takes 0 or 1");
        t.background = flag == 1;
      } else if (key == "incast" && t.kind == TrafficKind::uniform) {
        if (text == "remote") {
          t.incast = TrafficSpec::Incast::remote;
        } else if (text == "dut") {
          t.incast = TrafficSpec::Incast::dut;
        } else {
          return fail("incast= takes remote or dut");
        }
      } else if (key == "quiet" && t.kind == TrafficKind::uniform) {
        size_t colon = text.find(':');
        if (colon == std::string::npos || !to_int(text.substr(0, colon), 0, 63, &t.quiet_node) ||
            !to_range(text.substr(colon + 1), &t.quiet_from, &t.quiet_to) || t.quiet_from >= t.quiet_to)
          return fail("quiet= takes NODE:FROM-TO, traffic cycles with FROM below TO");
      } else if (key == "at" && t.kind == TrafficKind::uniform) {
        if (!to_unsigned(text, &t.incast_at)) return fail("at= takes the traffic cycle of the incast");
      } else if (key == "mcast" && t.kind == TrafficKind::uniform) {
        if (!to_double(text, &t.mcast_load) || t.mcast_load < 0 || t.mcast_load >= 1)
          return fail("mcast= takes the multicast load of each source, from 0 to below 1");
      } else if (key == "fanout" && multicast) {
        if (!to_int(text, 1, 64, &t.fanout)) return fail("fanout= takes 1 to 64 nodes per group");
      } else if (key == "mtc" && multicast) {
        if (!to_int(text, 0, 7, &t.mcast_tc)) return fail("mtc= takes a class from 0 to 7");
      } else if (key == "mrate" && multicast) {
        uint64_t rate = 0;
        if (!to_unsigned(text, &rate) || rate > 0xFFFF) return fail("mrate= takes MCAST_RATE, 0 to 65535");
        t.mcast_rate = static_cast<uint32_t>(rate);
      } else if (key == "mlen" && multicast) {
        uint64_t low = 0;
        uint64_t high = 0;
        if (!to_range(text, &low, &high) || low < 64 || high > 9216)
          return fail("mlen= takes a length or MIN-MAX within 64 to 9216 bytes");
        t.mcast_min_len = static_cast<int>(low);
        t.mcast_max_len = static_cast<int>(high);
      } else if (key == "count" && t.kind == TrafficKind::vectors) {
        if (!to_int(text, 1, 1000, &t.vector_count)) return fail("count= takes 1 to 1000 vectors");
      } else if (key == "period" && t.kind == TrafficKind::vectors) {
        if (!to_unsigned(text, &t.vector_period) || t.vector_period < 100)
          return fail("period= takes at least 100 cycles between vectors");
      } else if (key == "remote" && t.kind == TrafficKind::vectors) {
        if (!to_int(text, 0, 100000, &t.remote_packets)) return fail("remote= takes 0 to 100000 packets");
      } else if (key == "self" && t.kind == TrafficKind::vectors) {
        if (!to_int(text, 0, 100000, &t.self_packets)) return fail("self= takes 0 to 100000 packets");
      } else if (key == "out" && t.kind == TrafficKind::vectors) {
        if (!to_int(text, 0, 100000, &t.out_packets)) return fail("out= takes 0 to 100000 packets");
      } else if (key == "group" && t.kind == TrafficKind::mcast) {
        if (text == "one") {
          t.groups = GroupKind::one;
        } else if (text == "all") {
          t.groups = GroupKind::all;
        } else if (text == "self") {
          t.groups = GroupKind::self;
        } else {
          return fail("group= takes one, all or self");
        }
      } else {
        return fail("traffic option '" + key + "' does not apply to " + kind + " traffic");
      }
    }
    return true;
  }

  bool mode_changes(const std::string& value) {
    for (const std::string& item : split(value, ',')) {
      size_t colon = item.find(':');
      size_t at = item.find('@');
      if (colon == std::string::npos || at == std::string::npos || at < colon)
        return fail("mode change '" + item + "' is not KIND:VALUE@CYCLE");
      std::string kind = item.substr(0, colon);
      std::string text = item.substr(colon + 1, at - colon - 1);
      ModeChange change;
      uint64_t number = 0;
      if (!to_unsigned(item.substr(at + 1), &change.cycle) || change.cycle == 0)
        return fail("mode change '" + item + "' needs a traffic cycle above 0 after @");
      if (kind == "links") {
        change.kind = ModeChange::Kind::links;
        if (!to_unsigned(text, &number) || number == 0 || number > 0xFFF) return fail("links: takes a mask from 0x1 to 0xfff");
      } else if (kind == "tcs") {
        change.kind = ModeChange::Kind::classes;
        if (text != "4" && text != "8") return fail("tcs: takes 4 or 8");
        number = std::atoi(text.c_str());
      } else if (kind == "credit") {
        change.kind = ModeChange::Kind::credit;
        if (text != "1024" && text != "2048" && text != "4096") return fail("credit: takes 1024, 2048 or 4096");
        number = std::atoi(text.c_str());
      } else if (kind == "reorder") {
        change.kind = ModeChange::Kind::reorder;
        if (!to_unsigned(text, &number) || number == 0 || number > 0xFFFF) return fail("reorder: takes 1 to 65535 cycles");
      } else if (kind == "mode") {
        change.kind = ModeChange::Kind::mode;
        if (text != "fabric" && text != "mesh") return fail("mode: takes fabric or mesh");
        number = text == "mesh" ? 1 : 0;
      } else {
        return fail("unknown mode change '" + kind + "' (links, tcs, credit, reorder or mode)");
      }
      change.value = static_cast<uint32_t>(number);
      out->mode_changes.push_back(change);
    }
    return true;
  }

  bool faults(const std::string& value) {
    for (const std::string& item : split(value, ',')) {
      size_t colon = item.find(':');
      size_t at = item.find('@');
      if (colon == std::string::npos || at == std::string::npos || at < colon)
        return fail("fault '" + item + "' is not KIND:LINK@VALUE");
      std::string kind = item.substr(0, colon);
      FaultSpec fault;
      if (kind == "linkdown") {
        fault.type = FaultType::link_down;
      } else if (kind == "crc") {
        fault.type = FaultType::crc;
      } else if (kind == "drop") {
        fault.type = FaultType::drop;
      } else if (kind == "cutcell") {
        fault.type = FaultType::cut_cell;
      } else if (kind == "gap") {
        fault.type = FaultType::gap;
      } else if (kind == "early") {
        fault.type = FaultType::early_start;
      } else if (kind == "pcs") {
        fault.type = FaultType::pcs_low;
      } else if (kind == "ctldrop") {
        fault.type = FaultType::control_drop;
      } else if (kind == "xoff") {
        fault.type = FaultType::xoff;
      } else if (kind == "retdrop") {
        fault.type = FaultType::return_drop;
      } else if (kind == "seqdrop") {
        fault.type = FaultType::seq_drop;
      } else if (kind == "isolate") {
        fault.type = FaultType::isolate;
      } else if (kind == "announce") {
        fault.type = FaultType::late_announce;
      } else {
        return fail("unknown fault kind '" + kind +
                    "' (linkdown, crc, drop, cutcell, gap, early, pcs, ctldrop, retdrop, xoff, seqdrop, isolate or "
                    "announce)");
      }
      std::string text = item.substr(at + 1);
      if (fault.type == FaultType::isolate) {
        if (!to_int(item.substr(colon + 1, at - colon - 1), 0, 63, &fault.source) || !to_unsigned(text, &fault.cycle) ||
            fault.cycle == 0)
          return fail("fault '" + item + "' is isolate:NODE@CYCLE, a cycle above 0");
        out->faults.push_back(fault);
        continue;
      }
      if (fault.type == FaultType::late_announce) {
        std::string node = item.substr(colon + 1, at - colon - 1);
        fault.source = -1;
        if ((node != "all" && !to_int(node, 0, 63, &fault.source)) || !to_unsigned(text, &fault.cycle))
          return fail("fault '" + item + "' is announce:NODE@CYCLE or announce:all@CYCLE");
        out->faults.push_back(fault);
        continue;
      }
      if (fault.type == FaultType::seq_drop) {
        if (!to_int(item.substr(colon + 1, at - colon - 1), 0, 63, &fault.source) || !to_int(text, 0, 4095, &fault.seq))
          return fail("fault '" + item + "' is seqdrop:SOURCE@SEQUENCE");
        out->faults.push_back(fault);
        continue;
      }
      if (!to_int(item.substr(colon + 1, at - colon - 1), 0, 11, &fault.link))
        return fail("fault '" + item + "' needs a link from 0 to 11");
      if (fault.type != FaultType::crc && fault.type != FaultType::drop) {
        if (!to_unsigned(text, &fault.cycle)) return fail("fault '" + item + "' needs a cycle after @");
      } else if (!to_double(text, &fault.rate) || fault.rate < 0 || fault.rate > 1) {
        return fail("fault '" + item + "' needs a rate from 0 to 1 after @");
      }
      out->faults.push_back(fault);
    }
    return true;
  }

  bool option(const std::string& name, const std::string& value, bool has_value) {
    if (!has_value) return fail("option --" + name + " needs a value (--" + name + "=...)");
    uint64_t number = 0;
    if (name == "mode") {
      if (value != "fabric" && value != "mesh") return fail("--mode takes fabric or mesh");
      out->mesh = value == "mesh";
    } else if (name == "links") {
      if (!to_unsigned(value, &number) || number == 0 || number > 0xFFF) return fail("--links takes a mask from 0x1 to 0xfff");
      out->link_mask = static_cast<uint32_t>(number);
    } else if (name == "dut-links") {
      if (!to_unsigned(value, &number) || number == 0 || number > 0xFFF) return fail("--dut-links takes a mask from 0x1 to 0xfff");
      out->dut_link_mask = static_cast<uint32_t>(number);
    } else if (name == "tcs") {
      if (value != "4" && value != "8") return fail("--tcs takes 4 or 8");
      out->classes = value == "4" ? 4 : 8;
    } else if (name == "credit") {
      if (value != "1024" && value != "2048" && value != "4096") return fail("--credit takes 1024, 2048 or 4096");
      out->credit_bytes = std::atoi(value.c_str());
    } else if (name == "traffic") {
      return traffic(value);
    } else if (name == "peers") {
      if (!to_int(value, 1, 2, &out->peers)) return fail("--peers takes 1 or 2 peer adapters");
    } else if (name == "fault") {
      return faults(value);
    } else if (name == "drain-timeout") {
      uint64_t number = 0;
      if (!to_unsigned(value, &number) || number == 0 || number > 0xFFFFFFFFu) return fail("--drain-timeout takes a number of cycles");
      out->drain_timeout = static_cast<uint32_t>(number);
    } else if (name == "inject") {
      if (value != "errors") return fail("--inject takes errors");
      out->inject_errors = true;
    } else if (name == "mode-change") {
      return mode_changes(value);
    } else if (name == "seed") {
      if (!to_unsigned(value, &out->seed)) return fail("--seed takes a number");
    } else if (name == "system") {
      if (value != "1" && value != "4") return fail("--system takes 1 or 4 adapters");
      out->system = value == "4" ? 4 : 1;
    } else if (name == "resets") {
      if (!to_int(value, 1, 4, &out->resets)) return fail("--resets takes 1 to 4 resets");
    } else if (name == "reset-at") {
      if (!to_unsigned(value, &out->reset_at) || out->reset_at == 0) return fail("--reset-at takes a cycle above 0");
    } else if (name == "cycles") {
      if (!to_unsigned(value, &out->cycles) || out->cycles < 1000) return fail("--cycles takes at least 1000");
    } else if (name == "warmup") {
      if (!to_unsigned(value, &out->warmup)) return fail("--warmup takes a number of cycles");
    } else if (name == "drain") {
      if (!to_unsigned(value, &out->drain)) return fail("--drain takes a number of cycles");
    } else if (name == "log") {
      if (value.empty()) return fail("--log needs a file name");
      out->log = value;
    } else if (name == "dut") {
      if (value == "model") {
        out->dut = DutKind::model;
      } else if (value == "rtl") {
        if (!rtl_built)
          return fail("refused: --dut=rtl, this obj/bcf_tb was built without the Verilated bcf_top "
                      "(rtl/top/bcf_top.sv was missing or TB_RTL=0)");
        out->dut = DutKind::rtl;
      } else {
        return fail("--dut takes rtl or model");
      }
    } else if (name == "sync-refresh") {
      if (value != "0" && value != "1") return fail("--sync-refresh takes 0 or 1");
      out->sync_refresh = value == "1";
    } else if (name == "nodes") {
      if (!to_int(value, 2, 64, &out->nodes)) return fail("--nodes takes 2 to 64");
    } else if (name == "node") {
      if (!to_int(value, 0, 63, &out->dut_node)) return fail("--node takes 0 to 63");
    } else if (name == "delay") {
      delay_given = true;
      if (!to_range(value, &out->delay_min, &out->delay_max) || out->delay_max > 60000)
        return fail("--delay takes MIN-MAX cycles, at most 60000");
    } else if (name == "backpressure") {
      if (!to_double(value, &out->backpressure) || out->backpressure < 0 || out->backpressure >= 1)
        return fail("--backpressure takes a probability from 0 to below 1");
    } else if (name == "fe-xoff") {
      if (!to_int(value, 64, 1 << 20, &out->fe_xoff_words)) return fail("--fe-xoff takes 64 or more words");
    } else {
      return fail("unknown option --" + name + " (try --help)");
    }
    return true;
  }
};

}  // namespace

const char* usage() {
  return "usage: obj/bcf_tb [options]\n"
         "  --dut=rtl|model            device under test (rtl when built with the RTL top)\n"
         "  --mode=fabric|mesh         fabric mode, or mesh mode with the DUT and --peers=1|2 model adapters\n"
         "  --links=MASK               active link mask of every adapter (0xfff)\n"
         "  --tcs=4|8                  traffic classes (8)\n"
         "  --credit=1024|2048|4096    credit size in bytes (2048)\n"
         "  --traffic=KIND[,KEY=VALUE]...\n"
         "      uniform | mix:MIN-MAX | hotspot | single | allvoqs | boundary | strictidle | mcast | vectors |\n"
         "      lateclass\n"
         "      load=F len=MIN-MAX (every kind), background=0|1 (uniform)\n"
         "      incast=remote|dut at=N (uniform: every remote adapter's 128 VOQs toward the DUT, or every VOQ of\n"
         "      the DUT, turn on at once at traffic cycle N, 5000 unless given)\n"
         "      mcast=F fanout=K mtc=C mrate=R mlen=MIN-MAX (uniform: multicast beside it, groups from the seed)\n"
         "      group=one|all|self load=F mtc=C mrate=R mlen=MIN-MAX (mcast: the DUT sends multicast only)\n"
         "      port=P srcs=N over=F tc=C (hotspot), node=N port=P tc=C into=0|1 (single), repeats=N (boundary, strictidle)\n"
         "      count=N period=CYCLES remote=N self=N out=N (vectors: a remote adapter's status vectors, 10 every\n"
         "      400 cycles unless given, beside N packets into the DUT, from the DUT to itself and to that adapter)\n"
         "      port=P (lateclass: after a change to 4 classes, a peer sends a class 5 status for port P and a\n"
         "      class 6 grant for a disabled VOQ)\n"
         "      quiet=NODE:FROM-TO (uniform with --system=4: the node sends and receives no packets between the\n"
         "      traffic cycles)\n"
         "  --fault=KIND:L@X,...       faults on the links of the DUT: linkdown:L@CYCLE, crc:L@RATE, drop:L@RATE,\n"
         "                             cutcell, gap, early, pcs, ctldrop:L@CYCLE, retdrop:L@CYCLE (a control cell\n"
         "                             with a return), xoff:L@CYCLE (XOFF for 30,000 cycles), seqdrop:SOURCE@SEQUENCE,\n"
         "                             isolate:NODE@CYCLE (every link of a remote node down), announce:NODE@CYCLE\n"
         "                             (the node's control cells toward a DUT take the longest fabric delay while\n"
         "                             they carry announce and the shortest otherwise; NODE all for every node,\n"
         "                             @0 from bring-up)\n"
         "  --seed=N --cycles=N (200000) --warmup=N (20000) --drain=N (200000)\n"
         "  --nodes=N (64) --node=N (0) --delay=MIN-MAX (200-1200) --backpressure=P --fe-xoff=WORDS\n"
         "  --log=FILE                 packet verdicts (build/tb/SEED.log)\n"
         "  --sync-refresh=0|1         remote adapters refresh in step (0: spread over the period by node)\n"
         "  --system=1|4 --reset-at=N  four adapters of the DUT kind, node 1 reset at traffic cycle N\n"
         "  --resets=K                 node 1 reset K times 300 cycles apart, each time with the next incarnation (1)\n"
         "  --dut-links=MASK           the DUT's own link mask, when it differs from --links\n"
         "  --inject=errors            malformed cells and packets, errors on the DUT's links and the reorder and\n"
         "                             reassembly drops, each counter checked (RTL top, 16 to 20 nodes, traffic\n"
         "                             single from the DUT)\n"
         "  --drain-timeout=CYCLES     DRAIN_TIMEOUT of the DUT, for mode changes that flush\n"
         "  --mode-change=KIND:VALUE@N,...\n"
         "      a mode change of the DUT through its registers at traffic cycle N (RTL top; the model DUT takes\n"
         "      reorder: only): links:MASK tcs:4|8 credit:1024|2048|4096 reorder:CYCLES mode:fabric|mesh\n";
}

bool parse_options(int argc, char** argv, bool rtl_built, Options* options, std::string* message, bool* help) {
  Options& out = *options;
  out = Options();
  out.dut = rtl_built ? DutKind::rtl : DutKind::model;
  *help = false;
  Parser parser{options, message, rtl_built};

  for (int i = 0; i < argc; ++i) {
    if (i) out.command += " ";
    out.command += argv[i];
  }
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "--help" || arg == "-h") {
      *help = true;
      return false;
    }
    if (!arg.empty() && arg[0] == '+') continue;
    if (arg.compare(0, 2, "--") != 0) return parser.fail("unexpected argument '" + arg + "' (try --help)");
    size_t equal = arg.find('=');
    std::string name = arg.substr(2, equal == std::string::npos ? std::string::npos : equal - 2);
    std::string value = equal == std::string::npos ? "" : arg.substr(equal + 1);
    if (!parser.option(name, value, equal != std::string::npos)) return false;
  }

  // Mesh mode: the DUT and its peer adapters wired link to link, the links split evenly among each adapter's
  // peers, with a short wire instead of the fabric's delay
  if (out.mesh) {
    if (out.system > 1) return parser.fail("--mode=mesh takes no --system");
    if (out.traffic.kind != TrafficKind::uniform || out.traffic.mcast_load > 0)
      return parser.fail("--mode=mesh takes uniform or mix: unicast traffic");
    out.nodes = out.peers + 1;
    out.dut_node = 0;
    if (!parser.delay_given) out.delay_min = out.delay_max = 4;
    for (const FaultSpec& fault : out.faults) {
      if (fault.type == FaultType::isolate) return parser.fail("isolate: needs fabric mode");
    }
  }
  if (out.system > 1) {
    if (out.traffic.kind != TrafficKind::uniform) return parser.fail("--system=4 takes uniform traffic");
    out.nodes = out.system;
    out.dut_node = 0;
  }
  if (out.resets > 1 && !out.reset_at) return parser.fail("--resets needs --reset-at");
  if (out.inject_errors && (out.dut != DutKind::rtl || out.mesh || out.system > 1 || out.nodes < 16 || out.nodes > 20 ||
                            out.traffic.kind != TrafficKind::single || out.traffic.into_dut || out.dut_node != 0 ||
                            out.classes != 4))
    return parser.fail("--inject=errors takes the RTL top in fabric mode at node 0, 16 to 20 nodes, 4 classes and "
                       "single traffic from the DUT");
  if (out.reset_at && out.system == 1)
    return parser.fail("--reset-at needs --system=4, so that a node resets among adapters of the same kind");
  if (out.dut_node >= out.nodes) return parser.fail("--node must be below --nodes");
  if (out.traffic.kind == TrafficKind::hotspot && out.traffic.sources > out.nodes - 1)
    return parser.fail("hotspot srcs= needs that many nodes besides the DUT");
  if (out.traffic.kind == TrafficKind::single) {
    if (out.traffic.node < 0) out.traffic.node = out.dut_node == 0 ? 1 : 0;
    if (out.traffic.node >= out.nodes) return parser.fail("single node= must be below --nodes");
  }
  if (out.traffic.tc >= out.classes) return parser.fail("traffic tc= must be below --tcs");
  if ((out.traffic.mcast_load > 0 || out.traffic.kind == TrafficKind::mcast) && out.traffic.mcast_tc >= out.classes)
    return parser.fail("traffic mtc= must be below --tcs");
  if (out.traffic.quiet_node >= 0 && (out.system == 1 || out.traffic.quiet_node >= out.nodes))
    return parser.fail("quiet= needs --system=4 and a node below 4");
  for (const FaultSpec& fault : out.faults) {
    if (fault.type == FaultType::late_announce && fault.source >= out.nodes)
      return parser.fail("announce: takes a node below --nodes, or all");
    if (fault.type == FaultType::isolate && (fault.source == out.dut_node || fault.source >= out.nodes || out.system > 1))
      return parser.fail("isolate: takes a remote node below --nodes, other than the DUT, and no --system");
  }
  if (out.traffic.kind == TrafficKind::late_class) {
    bool change = false;
    for (const ModeChange& mode : out.mode_changes) change = change || (mode.kind == ModeChange::Kind::classes && mode.value == 4);
    if (out.classes != 8 || !change) return parser.fail("lateclass traffic needs 8 classes and a --mode-change=tcs:4@N");
  }
  if (out.traffic.kind == TrafficKind::strict_idle && (out.classes != 8 || out.nodes < 10))
    return parser.fail("strictidle traffic needs 8 classes and at least 10 nodes");
  for (const ModeChange& change : out.mode_changes) {
    if (out.system > 1) return parser.fail("--mode-change takes one DUT, without --system");
    if (out.dut == DutKind::model && change.kind != ModeChange::Kind::reorder)
      return parser.fail("refused: mode changes of the model DUT are not built yet (reorder: only)");
  }
  if (out.delay_min < 1) out.delay_min = 1;
  if (out.log.empty()) out.log = "build/tb/" + std::to_string(out.seed) + ".log";
  return true;
}

}  // namespace tb
