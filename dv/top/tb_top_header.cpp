// Register header values, compared by the testbench with the register map
#include <cstdint>
#include <string>
#include <vector>

#include "bcf_regs.h"

namespace {

struct HeaderRegister {
  std::string name;
  uint32_t addr;
  uint32_t reset;
  uint32_t mask;
};

std::string indexed(const char* name, unsigned index) {
  return std::string(name) + "[" + std::to_string(index) + "]";
}

// Writable registers with their reset values and writable bits, then the read-only values
std::vector<HeaderRegister> header_registers() {
  std::vector<HeaderRegister> list = {
      {"NODE_CFG", BCF_REG_NODE_CFG, BCF_NODE_CFG_RESET,
       BCF_NODE_CFG_NODE_MASK | BCF_NODE_CFG_INCARNATION_MASK},
      {"CTRL", BCF_REG_CTRL, BCF_CTRL_RESET, BCF_CTRL_ENABLE},
      {"MODE_SHADOW", BCF_REG_MODE_SHADOW, BCF_MODE_RESET,
       BCF_MODE_MODE_MASK | BCF_MODE_CLASSES8_MASK | BCF_MODE_CREDIT_MASK},
      {"LINK_MASK_SHADOW", BCF_REG_LINK_MASK_SHADOW, BCF_LINK_MASK_RESET, BCF_LINK_MASK_MASK},
      {"DRAIN_TIMEOUT", BCF_REG_DRAIN_TIMEOUT, BCF_DRAIN_TIMEOUT_RESET, 0xFFFFFFFFu},
      {"REORDER_TIMEOUT", BCF_REG_REORDER_TIMEOUT, BCF_REORDER_TIMEOUT_RESET,
       BCF_REORDER_TIMEOUT_MASK},
      {"KEEPALIVE_INTERVAL", BCF_REG_KEEPALIVE_INTERVAL, BCF_KEEPALIVE_INTERVAL_RESET,
       BCF_KEEPALIVE_INTERVAL_MASK},
      {"LINK_UP_WORDS", BCF_REG_LINK_UP_WORDS, BCF_LINK_UP_WORDS_RESET, BCF_LINK_UP_WORDS_MASK},
      {"GATHER_WAIT", BCF_REG_GATHER_WAIT, BCF_GATHER_WAIT_RESET, BCF_GATHER_WAIT_MASK},
      {"REFRESH_PERIOD", BCF_REG_REFRESH_PERIOD, BCF_REFRESH_PERIOD_RESET,
       BCF_REFRESH_PERIOD_MASK},
      {"SLOW_THRESHOLD", BCF_REG_SLOW_THRESHOLD, BCF_SLOW_THRESHOLD_RESET,
       BCF_SLOW_THRESHOLD_MASK},
      {"AGE_LIMIT", BCF_REG_AGE_LIMIT, BCF_AGE_LIMIT_RESET, BCF_AGE_LIMIT_MASK},
      {"WRITEOFF_LIMIT", BCF_REG_WRITEOFF_LIMIT, BCF_WRITEOFF_LIMIT_RESET,
       BCF_WRITEOFF_LIMIT_MASK},
      {"CONTROL_BOUND", BCF_REG_CONTROL_BOUND, BCF_CONTROL_BOUND_RESET, BCF_CONTROL_BOUND_MASK},
      {"FLOW_LIMIT", BCF_REG_FLOW_LIMIT, BCF_FLOW_LIMIT_RESET, BCF_FLOW_LIMIT_MASK},
      {"IDLE_LIMIT", BCF_REG_IDLE_LIMIT, BCF_IDLE_LIMIT_RESET, BCF_IDLE_LIMIT_MASK},
      {"VOQ_CAP", BCF_REG_VOQ_CAP, BCF_VOQ_CAP_RESET, BCF_BUFFERS_MASK},
  };
  for (unsigned c = 0; c < 8; c++) {
    list.push_back({indexed("GUARANTEED", c), BCF_REG_GUARANTEED(c), BCF_GUARANTEED_RESET,
                    BCF_BUFFERS_MASK});
  }
  for (unsigned c = 0; c < 8; c++) {
    for (unsigned dp = 0; dp < 4; dp++) {
      list.push_back({indexed("SHARED_THRESHOLD", c) + "[" + std::to_string(dp) + "]",
                      BCF_REG_SHARED_THRESHOLD(c, dp), BCF_SHARED_THRESHOLD_RESET(dp),
                      BCF_BUFFERS_MASK});
    }
  }
  for (unsigned p = 0; p < 16; p++) {
    list.push_back(
        {indexed("PORT_RATE", p), BCF_REG_PORT_RATE(p), BCF_PORT_RATE_RESET, BCF_RATE_MASK});
  }
  for (unsigned p = 0; p < 16; p++) {
    list.push_back({indexed("PORT_SHARE", p), BCF_REG_PORT_SHARE(p), BCF_PORT_SHARE_RESET,
                    BCF_STORE_CELLS_MASK});
  }
  for (unsigned c = 0; c < 8; c++) {
    list.push_back({indexed("CLASS_WEIGHT", c), BCF_REG_CLASS_WEIGHT(c), BCF_CLASS_WEIGHT_RESET,
                    BCF_CLASS_WEIGHT_MASK});
  }
  list.push_back({"CLASS_STRICT", BCF_REG_CLASS_STRICT, BCF_CLASS_STRICT_RESET, BCF_CLASS_MASK});
  list.push_back({"MCAST_SHARE", BCF_REG_MCAST_SHARE, BCF_MCAST_SHARE_RESET, BCF_STORE_CELLS_MASK});
  for (unsigned c = 0; c < 8; c++) {
    list.push_back(
        {indexed("MCAST_RATE", c), BCF_REG_MCAST_RATE(c), BCF_MCAST_RATE_RESET, BCF_RATE_MASK});
  }
  list.push_back({"IRQ_ENABLE", BCF_REG_IRQ_ENABLE, 0u, BCF_IRQ_ALL});
  list.push_back({"TBL_ID", BCF_REG_TBL_ID, 0u, 0xFFu});
  list.push_back({"TBL_INDEX", BCF_REG_TBL_INDEX, 0u, 0xFFFFu});

  // Read-only and mixed registers carry no mask here
  list.push_back({"ID", BCF_REG_ID, BCF_ID_VALUE, 0u});
  list.push_back({"BRIDGE", BCF_REG_BRIDGE, BCF_BRIDGE_CORE_READY, 0u});
  list.push_back({"STATUS", BCF_REG_STATUS, BCF_STATUS_INIT_DONE, 0u});
  list.push_back({"MODE", BCF_REG_MODE, BCF_MODE_RESET, 0u});
  list.push_back({"LINK_MASK", BCF_REG_LINK_MASK, BCF_LINK_MASK_RESET, 0u});
  list.push_back({"MODE_CTRL", BCF_REG_MODE_CTRL, 0u, 0u});
  list.push_back({"IRQ_CAUSE", BCF_REG_IRQ_CAUSE, 0u, 0u});
  list.push_back({"IRQ_STATUS", BCF_REG_IRQ_STATUS, 0u, 0u});
  list.push_back({"LINK_UP", BCF_REG_LINK_UP, 0u, 0u});
  list.push_back({"LINK_XOFF", BCF_REG_LINK_XOFF, 0u, 0u});
  list.push_back({"READY_LO", BCF_REG_READY_LO, 0u, 0u});
  list.push_back({"READY_HI", BCF_REG_READY_HI, 0u, 0u});
  list.push_back({"TBL_DATA_LO", BCF_REG_TBL_DATA_LO, 0u, 0u});
  list.push_back({"TBL_DATA_HI", BCF_REG_TBL_DATA_HI, 0u, 0u});
  list.push_back({"TBL_CMD", BCF_REG_TBL_CMD, 0u, 0u});
  return list;
}

const std::vector<HeaderRegister>& registers() {
  static const std::vector<HeaderRegister> list = header_registers();
  return list;
}

// Field bits and table ids, in the order the testbench lists them
const uint32_t kFields[] = {
    BCF_BRIDGE_CORE_READY,   BCF_STATUS_INIT_DONE,   BCF_STATUS_CONFIGURED,
    BCF_CTRL_ENABLE,         BCF_MODE_CTRL_REQUEST,  BCF_MODE_CTRL_BUSY,
    BCF_MODE_CTRL_FLUSHED,   BCF_TBL_CMD_GO,         BCF_TBL_CMD_WRITE,
    BCF_TBL_CMD_BUSY,        BCF_TBL_CMD_ERROR,      BCF_IRQ_ALL,
    BCF_TABLE_ING_COUNTERS,  BCF_TABLE_VOQ_STATE,    BCF_TABLE_GROUPS,
    BCF_TABLE_LINK_COUNTERS, BCF_TABLE_CTL_COUNTERS, BCF_TABLE_EGR_COUNTERS,
    BCF_TABLE_PORT_CREDIT,   BCF_TABLE_FLOW_STATE,
};

}  // namespace

extern "C" int tb_top_header_register(int index, const char** name, int* addr, int* reset,
                                      int* mask) {
  *name = "";
  *addr = 0;
  *reset = 0;
  *mask = 0;
  if (index < 0 || index >= static_cast<int>(registers().size())) return 0;
  const HeaderRegister& entry = registers()[static_cast<size_t>(index)];
  *name = entry.name.c_str();
  *addr = static_cast<int>(entry.addr);
  *reset = static_cast<int>(entry.reset);
  *mask = static_cast<int>(entry.mask);
  return 1;
}

extern "C" int tb_top_header_field(int index, int* value) {
  *value = 0;
  if (index < 0 || index >= static_cast<int>(sizeof kFields / sizeof kFields[0])) return 0;
  *value = static_cast<int>(kFields[index]);
  return 1;
}
