// ============================================================================
// frame_bytes.h: frame field access, checksum and FCS helpers
// ============================================================================
#pragma once

#include <zlib.h>

#include <cstdint>
#include <vector>

#include "bench.h"

namespace frame_bytes {

using bench::FrameLayout;

inline uint16_t read16(const std::vector<uint8_t>& bytes, size_t at) {
  return static_cast<uint16_t>((bytes[at] << 8) | bytes[at + 1]);
}

inline void write16(std::vector<uint8_t>& bytes, size_t at, uint16_t value) {
  bytes[at] = static_cast<uint8_t>(value >> 8);
  bytes[at + 1] = static_cast<uint8_t>(value);
}

inline void write64(std::vector<uint8_t>& bytes, size_t at, uint64_t value) {
  for (int k = 0; k < 8; ++k) bytes[at + k] = static_cast<uint8_t>(value >> (56 - 8 * k));
}

inline bool is_udp(const FrameLayout& layout) { return layout.udp != 0; }
inline bool is_udp6(const FrameLayout& layout) { return layout.name.rfind("udp6", 0) == 0; }

inline uint64_t sum_words(const std::vector<uint8_t>& bytes, size_t at, size_t count) {
  uint64_t sum = 0;
  for (size_t k = 0; k < count; k += 2) {
    const uint16_t low = k + 1 < count ? bytes[at + k + 1] : 0;
    sum += static_cast<uint16_t>((bytes[at + k] << 8) | low);
  }
  return sum;
}

inline uint16_t fold(uint64_t sum) {
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  return static_cast<uint16_t>(sum);
}

// ones' complement sum over the pseudo header and the datagram, checksum field included
inline uint16_t udp_sum(const std::vector<uint8_t>& bytes, const FrameLayout& layout) {
  const size_t ip = 14 + 4 * static_cast<size_t>(layout.tags);
  const size_t length = read16(bytes, layout.udp + 4);
  uint64_t sum = 17 + length + sum_words(bytes, layout.udp, length);
  sum += is_udp6(layout) ? sum_words(bytes, ip + 8, 32) : sum_words(bytes, ip + 12, 8);
  return fold(sum);
}

// UDP checksum status: 0 absent (no UDP, or IPv4 zero), 1 good, 2 bad
inline int udp_status(const std::vector<uint8_t>& bytes) {
  const FrameLayout layout = bench::frame_layout(bytes);
  if (!is_udp(layout) || layout.name.empty()) return 0;
  if (!is_udp6(layout) && read16(bytes, layout.udp + 6) == 0) return 0;
  return udp_sum(bytes, layout) == 0xFFFF ? 1 : 2;
}

inline bool fcs_good(const std::vector<uint8_t>& bytes) {
  const size_t body = bytes.size() - 4;
  const uint32_t crc = static_cast<uint32_t>(crc32(0L, bytes.data(), static_cast<uInt>(body)));
  uint32_t fcs = 0;
  for (int k = 0; k < 4; ++k) fcs |= static_cast<uint32_t>(bytes[body + k]) << (8 * k);
  return crc == fcs;
}

// new UDP checksum (a received zero on IPv4 stays zero) and FCS
inline void refresh(std::vector<uint8_t>& bytes) {
  const FrameLayout layout = bench::frame_layout(bytes);
  const size_t checksum = layout.udp + 6;
  if (is_udp(layout) && (is_udp6(layout) || read16(bytes, checksum) != 0)) {
    write16(bytes, checksum, 0);
    uint16_t value = static_cast<uint16_t>(~udp_sum(bytes, layout));
    if (value == 0) value = 0xFFFF;
    write16(bytes, checksum, value);
  }
  const size_t body = bytes.size() - 4;
  const uint32_t crc = static_cast<uint32_t>(crc32(0L, bytes.data(), static_cast<uInt>(body)));
  for (int k = 0; k < 4; ++k) bytes[body + k] = static_cast<uint8_t>(crc >> (8 * k));
}

// residence counter at a core cycle with the increment left at its reset value
inline uint64_t nominal_residence(uint64_t cycle) {
  return static_cast<uint64_t>((static_cast<unsigned __int128>(cycle) * bench::INCREMENT) >> 16);
}

// ----------------------------------------------------------------------------
// Frame passage
// ----------------------------------------------------------------------------
struct Passage {
  bool found = false;       // whole at the output
  bool error_char = false;  // error character in place of the last FCS byte
  bool changed = false;     // any other byte differs from the input
  size_t length = 0;        // frame bytes up to the terminate
};

// The first frame of the input words against the first frame of the output words. With from_start, a
// frame that does not begin in the first word of either is not found.
inline Passage compare_first(const std::vector<bench::Word>& in, const std::vector<bench::Word>& out,
                             bool from_start) {
  Passage passage;
  const auto frames_in = bench::split_frames(in);
  const auto frames_out = bench::split_frames(out);
  if (frames_in.empty() || frames_out.empty() || !frames_in[0].terminated || !frames_out[0].terminated ||
      (from_start && (frames_in[0].start_index != 0 || frames_out[0].start_index != 0)) ||
      frames_in[0].bytes.size() != frames_out[0].bytes.size() || frames_in[0].bytes.empty()) {
    return passage;
  }
  const bench::FrameView& before = frames_in[0];
  const bench::FrameView& after = frames_out[0];
  passage.found = true;
  passage.length = before.bytes.size();
  const size_t last = after.bytes.size() - 1;
  passage.error_char = after.control[last] && after.bytes[last] == 0xFE && !before.control[last];
  for (size_t k = 0; k < after.bytes.size(); ++k) {
    if (k == last && passage.error_char) continue;
    if (after.bytes[k] != before.bytes[k] || after.control[k] != before.control[k]) passage.changed = true;
  }
  return passage;
}

}  // namespace frame_bytes
