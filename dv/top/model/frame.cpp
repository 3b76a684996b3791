// ============================================================================
// frame.cpp: FCS value and frame-to-word packing
// ============================================================================
#include <array>

#include "agr_model.h"

namespace agr_model {

namespace {

constexpr uint8_t CH_IDLE = 0x07;
constexpr uint8_t CH_START = 0xFB;
constexpr uint8_t CH_TERM = 0xFD;
constexpr uint8_t PREAMBLE = 0x55;
constexpr uint8_t SFD = 0xD5;
constexpr int LANES = 8;

// Reflected CRC-32, polynomial 0xEDB88320
std::array<uint32_t, 256> make_crc_table() {
  std::array<uint32_t, 256> table{};
  for (uint32_t i = 0; i < 256; ++i) {
    uint32_t c = i;
    for (int k = 0; k < 8; ++k) c = (c & 1u) ? (0xEDB88320u ^ (c >> 1)) : (c >> 1);
    table[i] = c;
  }
  return table;
}

const std::array<uint32_t, 256> CRC_TABLE = make_crc_table();

// Word assembly
struct WordBuilder {
  std::vector<Word> words;
  Word current{0, 0};
  int lane = 0;

  void put(uint8_t value, bool control) {
    current.data |= static_cast<uint64_t>(value) << (8 * lane);
    if (control) current.ctrl |= static_cast<uint8_t>(1u << lane);
    if (++lane == LANES) flush();
  }

  void flush() {
    words.push_back(current);
    current = Word{0, 0};
    lane = 0;
  }
};

}  // namespace

uint32_t crc32_fcs(const uint8_t* bytes, size_t len) {
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < len; ++i) crc = CRC_TABLE[(crc ^ bytes[i]) & 0xFFu] ^ (crc >> 8);
  return crc ^ 0xFFFFFFFFu;
}

std::vector<Word> frame_to_words(const std::vector<uint8_t>& frame_with_fcs, bool lane4) {
  WordBuilder builder;

  // Start and preamble
  if (lane4) {
    for (int i = 0; i < 4; ++i) builder.put(CH_IDLE, true);
  }
  builder.put(CH_START, true);
  for (int i = 0; i < 6; ++i) builder.put(PREAMBLE, false);
  builder.put(SFD, false);

  // Frame bytes
  for (uint8_t value : frame_with_fcs) builder.put(value, false);

  // Terminate and idle fill
  builder.put(CH_TERM, true);
  while (builder.lane != 0) builder.put(CH_IDLE, true);
  return builder.words;
}

}  // namespace agr_model
