// Receive framer for 128-bit link words
#include "tb_link.h"

#include <algorithm>

namespace tb {

WordFramer::Result WordFramer::feed(bool valid, bool pcs_ok, const bcf::LinkWord& word) {
  Result result;
  if (!valid || !pcs_ok) {
    if (in_cell()) {
      result.cut_short = true;
      abandon();
    }
    return result;
  }

  if (word.start) {
    if (in_cell()) {
      result.cut_short = true;
      abandon();
    }
    framing_run_ = false;
    skipping_ = false;
    bcf::CellKind kind = word_kind(word);
    if (kind == bcf::CellKind::link) {
      link_word_ = word;
      result.link_word = true;
      return result;
    }
    int len = word.bytes[7];
    if (kind == bcf::CellKind::invalid || len == 0 || len > bcf::kPayloadMax) {
      result.framing = true;
      skipping_ = true;
      return result;
    }
    std::fill(cell_.bytes.begin(), cell_.bytes.end(), 0);
    std::copy(word.bytes.begin(), word.bytes.end(), cell_.bytes.begin());
    expected_ = bcf::cell_words(len);
    got_ = 1;
    cell_.words = expected_;
    return result;
  }

  if (in_cell()) {
    std::copy(word.bytes.begin(), word.bytes.end(), cell_.bytes.begin() + got_ * bcf::kWordBytes);
    if (++got_ == expected_) {
      result.cell_done = true;
      got_ = expected_ = 0;
    }
    return result;
  }

  // A run of words outside a cell counts once
  if (!skipping_ && !framing_run_) {
    result.framing = true;
    framing_run_ = true;
  }
  return result;
}

}  // namespace tb
