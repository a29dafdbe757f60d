// Cell, link-word and message formats
#include <zlib.h>

#include <stdexcept>

#include "bcf_model.h"

namespace bcf {

const char* to_string(DropReason reason) {
  switch (reason) {
    case DropReason::none: return "none";
    case DropReason::bad_destination: return "bad destination";
    case DropReason::bad_class: return "bad class";
    case DropReason::unready_destination: return "unready destination";
    case DropReason::closed: return "closed";
    case DropReason::bad_keep: return "bad keep";
    case DropReason::bad_length: return "bad length";
    case DropReason::admission_refused: return "admission refused";
    case DropReason::buffer_cut: return "buffer cut";
    case DropReason::refused: return "not taken";
  }
  return "?";
}

uint64_t get_bits(const uint8_t* bytes, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    int position = lsb + bit;
    if ((bytes[position / 8] >> (position % 8)) & 1) value |= uint64_t{1} << bit;
  }
  return value;
}

void set_bits(uint8_t* bytes, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    int position = lsb + bit;
    uint8_t mask = static_cast<uint8_t>(1u << (position % 8));
    if ((value >> bit) & 1) {
      bytes[position / 8] |= mask;
    } else {
      bytes[position / 8] &= static_cast<uint8_t>(~mask);
    }
  }
}

// Cell header
CellHeader read_header(const Cell& cell) {
  const uint8_t* b = cell.bytes.data();
  CellHeader h;
  h.kind = static_cast<CellKind>(get_bits(b, 0, 2));
  h.mcast = get_bits(b, 2, 1);
  h.src = static_cast<int>(get_bits(b, 4, 6));
  h.dst = static_cast<int>(get_bits(b, 10, 6));
  h.src_inc = static_cast<int>(get_bits(b, 16, 2));
  h.dst_inc = static_cast<int>(get_bits(b, 18, 2));
  h.seq = static_cast<int>(get_bits(b, 20, 12));
  h.port = static_cast<int>(get_bits(b, 32, 4));
  h.tc = static_cast<int>(get_bits(b, 36, 3));
  h.vcount = static_cast<int>(get_bits(b, 40, 8));
  h.first_seg = static_cast<int>(get_bits(b, 48, 8));
  h.len = static_cast<int>(get_bits(b, 56, 8));
  h.announce = get_bits(b, 64, 1);
  h.answer = get_bits(b, 65, 1);
  h.crc = static_cast<uint32_t>(get_bits(b, 96, 32));
  return h;
}

void write_header(Cell& cell, const CellHeader& h) {
  uint8_t* b = cell.bytes.data();
  for (int i = 0; i < kWordBytes; ++i) b[i] = 0;
  set_bits(b, 0, 2, static_cast<uint64_t>(h.kind));
  set_bits(b, 2, 1, h.mcast);
  set_bits(b, 4, 6, h.src);
  set_bits(b, 10, 6, h.dst);
  set_bits(b, 16, 2, h.src_inc);
  set_bits(b, 18, 2, h.dst_inc);
  set_bits(b, 20, 12, h.seq);
  set_bits(b, 32, 4, h.port);
  set_bits(b, 36, 3, h.tc);
  set_bits(b, 40, 8, h.vcount);
  set_bits(b, 48, 8, h.first_seg);
  set_bits(b, 56, 8, h.len);
  set_bits(b, 64, 1, h.announce);
  set_bits(b, 65, 1, h.answer);
  set_bits(b, 96, 32, h.crc);
}

int cell_words(int len) { return 1 + (len + kWordBytes - 1) / kWordBytes; }

uint32_t cell_crc(const Cell& cell) {
  std::array<uint8_t, kCellWords * kWordBytes> copy = cell.bytes;
  for (int i = 12; i < 16; ++i) copy[i] = 0;
  uLong crc = crc32(0L, Z_NULL, 0);
  crc = crc32(crc, copy.data(), static_cast<uInt>(cell.words * kWordBytes));
  return static_cast<uint32_t>(crc);
}

// Zeroes the bytes past len and the unused words, then sets words and the CRC
void seal(Cell& cell) {
  int len = static_cast<int>(get_bits(cell.bytes.data(), 56, 8));
  cell.words = cell_words(len);
  for (int i = kWordBytes + len; i < static_cast<int>(cell.bytes.size()); ++i) cell.bytes[i] = 0;
  set_bits(cell.bytes.data(), 66, 30, 0);
  set_bits(cell.bytes.data(), 96, 32, cell_crc(cell));
}

bool crc_ok(const Cell& cell) {
  if (cell.words < 1 || cell.words > kCellWords) return false;
  return static_cast<uint32_t>(get_bits(cell.bytes.data(), 96, 32)) == cell_crc(cell);
}

// Link words
std::vector<LinkWord> to_words(const Cell& cell) {
  std::vector<LinkWord> words(cell.words);
  for (int w = 0; w < cell.words; ++w) {
    for (int k = 0; k < kWordBytes; ++k) words[w].bytes[k] = cell.bytes[w * kWordBytes + k];
    words[w].start = (w == 0);
  }
  return words;
}

bool from_words(const std::vector<LinkWord>& words, Cell* cell) {
  if (words.empty() || !words[0].start || words.size() > kCellWords) return false;
  *cell = Cell{};
  for (size_t w = 0; w < words.size(); ++w) {
    if (w > 0 && words[w].start) return false;
    for (int k = 0; k < kWordBytes; ++k) cell->bytes[w * kWordBytes + k] = words[w].bytes[k];
  }
  cell->words = static_cast<int>(words.size());
  return cell->words == cell_words(static_cast<int>(get_bits(cell->bytes.data(), 56, 8)));
}

LinkWord make_link_word(const LinkControl& control) {
  LinkWord word;
  uint8_t* b = word.bytes.data();
  set_bits(b, 0, 2, static_cast<uint64_t>(CellKind::link));
  set_bits(b, 2, 1, control.fabric);
  set_bits(b, 4, 6, control.node);
  set_bits(b, 10, 1, control.xoff_data);
  set_bits(b, 11, 1, control.xoff_ctl);
  set_bits(b, 12, 1, control.reach_valid);
  set_bits(b, 16, 8, control.keepalive);
  set_bits(b, 24, 64, control.reach);
  uLong crc = crc32(0L, Z_NULL, 0);
  crc = crc32(crc, b, 12);
  set_bits(b, 96, 32, crc);
  word.start = true;
  return word;
}

bool parse_link_word(const LinkWord& word, LinkControl* control) {
  const uint8_t* b = word.bytes.data();
  if (!word.start || get_bits(b, 0, 2) != static_cast<uint64_t>(CellKind::link)) return false;
  uLong crc = crc32(0L, Z_NULL, 0);
  crc = crc32(crc, b, 12);
  if (static_cast<uint32_t>(crc) != static_cast<uint32_t>(get_bits(b, 96, 32))) return false;
  control->fabric = get_bits(b, 2, 1);
  control->node = static_cast<int>(get_bits(b, 4, 6));
  control->xoff_data = get_bits(b, 10, 1);
  control->xoff_ctl = get_bits(b, 11, 1);
  control->reach_valid = get_bits(b, 12, 1);
  control->keepalive = static_cast<int>(get_bits(b, 16, 8));
  control->reach = get_bits(b, 24, 64);
  return true;
}

// Segment headers and messages
uint32_t make_segment_header(int len, int dp) {
  return static_cast<uint32_t>(len & 0x3FFF) | (static_cast<uint32_t>(dp & 3) << 14) |
         (uint32_t{kSegmentMark} << 24);
}

uint32_t make_grant(int port, int tc, int cells) {
  if (cells < 1 || cells > kJobMaxCells) throw std::invalid_argument("bcf: grant of 1 to 16 cells");
  return (1u << 28) | (static_cast<uint32_t>(port & 15) << 24) | (static_cast<uint32_t>(tc & 7) << 21) |
         (static_cast<uint32_t>(cells - 1) << 17);
}

uint32_t make_return(int port, int tc, int cells, int total) {
  if (cells < 0 || cells > 511) throw std::invalid_argument("bcf: return of 0 to 511 cells");
  return (2u << 28) | (static_cast<uint32_t>(port & 15) << 24) | (static_cast<uint32_t>(tc & 7) << 21) |
         (static_cast<uint32_t>(cells) << 12) | (static_cast<uint32_t>(total & 1023) << 2);
}

uint32_t make_status(int port, int tc, Status status, int received, int backlog) {
  if (backlog > 511) backlog = 511;
  return (3u << 28) | (static_cast<uint32_t>(port & 15) << 24) | (static_cast<uint32_t>(tc & 7) << 21) |
         (static_cast<uint32_t>(status) << 19) | (static_cast<uint32_t>(received & 1023) << 9) |
         static_cast<uint32_t>(backlog);
}

uint32_t make_vector(int index, VectorEntry even, VectorEntry odd) {
  return (1u << 31) | (static_cast<uint32_t>(index & 63) << 25) | (static_cast<uint32_t>(odd.status) << 23) |
         (static_cast<uint32_t>(odd.received & 1023) << 13) | (static_cast<uint32_t>(even.status) << 11) |
         (static_cast<uint32_t>(even.received & 1023) << 1);
}

Message parse_message(uint32_t word) {
  Message m;
  if (word >> 31) {
    m.kind = MsgKind::vector;
    m.index = (word >> 25) & 63;
    int odd_status = (word >> 23) & 3;
    int even_status = (word >> 11) & 3;
    if (odd_status == 3 || even_status == 3) {
      m.kind = MsgKind::malformed;
      return m;
    }
    m.odd.status = static_cast<Status>(odd_status);
    m.odd.received = (word >> 13) & 1023;
    m.even.status = static_cast<Status>(even_status);
    m.even.received = (word >> 1) & 1023;
    return m;
  }
  int kind = (word >> 28) & 7;
  m.port = (word >> 24) & 15;
  m.tc = (word >> 21) & 7;
  switch (kind) {
    case 0:
      m.kind = word == 0 ? MsgKind::none : MsgKind::malformed;
      break;
    case 1:
      m.kind = MsgKind::grant;
      m.cells = static_cast<int>((word >> 17) & 15) + 1;
      break;
    case 2:
      m.kind = MsgKind::ret;
      m.cells = (word >> 12) & 511;
      m.total = (word >> 2) & 1023;
      break;
    case 3: {
      int status = (word >> 19) & 3;
      m.kind = status == 3 ? MsgKind::malformed : MsgKind::status;
      m.status = static_cast<Status>(status & 3);
      m.received = (word >> 9) & 1023;
      m.backlog = word & 511;
      break;
    }
    default:
      m.kind = MsgKind::malformed;
      break;
  }
  return m;
}

// Settings
Settings::Settings() {
  guaranteed.fill(256);
  for (auto& row : shared_threshold) row = {24576, 20480, 16384, 12288};
  port_rate.fill(0xFFFF);
  port_share.fill(2048);
  class_weight.fill(1);
  mcast_rate.fill(4096);
}

int Settings::credit_cells() const {
  switch (credit & 3) {
    case 0: return 4;
    case 2: return 16;
    default: return 8;
  }
}

bool conserved(const PortCredit& c) {
  return c.outstanding >= 0 &&
         c.issued == c.consumed + c.returned + c.written_off + static_cast<uint64_t>(c.outstanding);
}

uint64_t Counters::get(const std::string& name) const {
  auto it = named.find(name);
  return it == named.end() ? 0 : it->second;
}

}  // namespace bcf
