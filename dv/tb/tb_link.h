// Link words between the fabric and the DUT, and the receive framer both sides use
#ifndef TB_LINK_H
#define TB_LINK_H

#include <array>
#include <cstdint>

#include "bcf_model.h"

namespace tb {

// One cycle of the 12 links in one direction. pcs_ok is meaningful toward the DUT only.
struct LinkBus {
  std::array<bcf::LinkWord, bcf::kLinks> word{};
  uint16_t valid = 0;
  uint16_t pcs_ok = 0;

  bool has(int link) const { return (valid >> link) & 1; }
  void put(int link, const uint8_t* bytes, bool start) {
    for (int k = 0; k < bcf::kWordBytes; ++k) word[link].bytes[k] = bytes[k];
    word[link].start = start;
    valid = static_cast<uint16_t>(valid | (1u << link));
  }
};

inline bcf::CellKind word_kind(const bcf::LinkWord& word) { return static_cast<bcf::CellKind>(word.bytes[0] & 3); }

// Framing as the receive rules of the specification describe it
class WordFramer {
 public:
  struct Result {
    bool cut_short = false;
    bool framing = false;
    bool link_word = false;
    bool cell_done = false;
  };

  Result feed(bool valid, bool pcs_ok, const bcf::LinkWord& word);
  bool in_cell() const { return got_ > 0 && got_ < expected_; }
  void abandon() { got_ = expected_ = 0; }

  const bcf::Cell& cell() const { return cell_; }
  const bcf::LinkWord& link_word() const { return link_word_; }

 private:
  bcf::Cell cell_;
  bcf::LinkWord link_word_;
  int expected_ = 0;
  int got_ = 0;
  bool skipping_ = false;
  bool framing_run_ = false;
};

}  // namespace tb

#endif
