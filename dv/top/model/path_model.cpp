// ============================================================================
// path_model.cpp: frame tracking, parsing and edits of one path
// ============================================================================
#include <algorithm>

#include "agr_model.h"

namespace agr_model {

namespace {

// ============================================================================
// Constants
// ============================================================================
constexpr uint8_t CH_START = 0xFB;
constexpr uint8_t CH_TERM = 0xFD;
constexpr uint8_t CH_ERROR = 0xFE;
constexpr int LANES = 8;

constexpr uint16_t ETH_VLAN = 0x8100;
constexpr uint16_t ETH_QINQ = 0x88A8;
constexpr uint16_t ETH_IPV4 = 0x0800;
constexpr uint16_t ETH_IPV6 = 0x86DD;
constexpr uint16_t ETH_PTP = 0x88F7;
constexpr uint16_t UDP_PTP_EVENT = 319;
constexpr uint8_t IP_PROTO_UDP = 17;
constexpr uint8_t IP6_HOP_BY_HOP = 0;
constexpr uint8_t IP6_DEST_OPTS = 60;
constexpr int IP6_HEADER = 40;
constexpr int IP6_EXT_LEN_MAX = 7;

constexpr int PTP_VERSION = 2;
constexpr int PTP_FLAGS = 6;
constexpr int PTP_CORR = 8;
constexpr int PTP_ORIGIN = 34;
constexpr int PTP_CORR_BYTES = 8;
constexpr int PTP_ORIGIN_BYTES = 10;
constexpr int PTP_FLAGS_BYTES = 2;
constexpr int PTP_CANDIDATE_BYTES = 4;
constexpr int PTP_MIN_LENGTH = 44;
constexpr uint8_t TWO_STEP_MASK = 0x02;

constexpr long MIN_EDIT_FRAME = 64;
constexpr long FCS_BYTES = 4;
constexpr long FIELD_GUARD_BYTES = 4;
constexpr long LOFF_MAX = 2047;
constexpr long EDIT_LEAD_WORDS = 5;
constexpr size_t DISPLACE_WORDS = 4;

constexpr uint64_t NSEC_PER_SEC = 1000000000ull;
constexpr uint64_t SEC_MASK = (1ull << 48) - 1;
constexpr uint32_t LATENCY_MASK = (1u << 24) - 1;
constexpr int ASYM_BITS = 28;

enum Op { OP_PASS = 0, OP_SUB = 1, OP_ADD = 2, OP_INSERT = 3 };
enum Cls { CLS_NONE = 0, CLS_L2 = 1, CLS_IPV4 = 2, CLS_IPV6 = 3 };
enum Count { COUNT_NONE = 0, COUNT_EDITED = 1, COUNT_SKIPPED = 2, COUNT_ERRORED = 3 };
enum FieldKind { FIELD_CSUM, FIELD_FLAGS, FIELD_CORR, FIELD_ORIGIN, FIELD_TRAILER };

// ============================================================================
// Frame extent on the word stream
// ============================================================================
struct Extent {
  size_t start = 0;
  bool lane4 = false;
  bool terminated = false;
  long end_loff = 0;     // line offset of the terminate or of the cut
  size_t last_word = 0;  // last word that carries a lane of this frame
};

std::vector<Extent> track_frames(const std::vector<Word>& in) {
  std::vector<Extent> frames;
  bool open = false;
  Extent current;

  for (size_t i = 0; i < in.size(); ++i) {
    for (int lane = 0; lane < LANES; ++lane) {
      const bool control = (in[i].ctrl >> lane) & 1u;
      const uint8_t value = static_cast<uint8_t>(in[i].data >> (8 * lane));
      const bool start = control && value == CH_START && (lane == 0 || lane == 4);

      // Terminate or cut of the open frame
      if (open && i > current.start) {
        const long loff = static_cast<long>(i - current.start - 1) * LANES + lane;
        if (control && value == CH_TERM) {
          current.terminated = true;
          current.end_loff = loff;
          current.last_word = i;
          frames.push_back(current);
          open = false;
          continue;
        }
        if (start) {
          current.end_loff = loff;
          current.last_word = i - 1;
          frames.push_back(current);
          open = false;
        }
      }

      // New frame; the rest of the start word is preamble
      if (!open && start) {
        current = Extent{};
        current.start = i;
        current.lane4 = (lane == 4);
        open = true;
        break;
      }
    }
  }

  // Frame still open at the end of the input
  if (open) {
    current.end_loff = static_cast<long>(in.size() - current.start - 1) * LANES;
    current.last_word = in.size() - 1;
    frames.push_back(current);
  }
  return frames;
}

// ============================================================================
// Byte view of one frame
// ============================================================================
struct FrameBytes {
  const std::vector<Word>* in = nullptr;
  Extent extent;
  long length = 0;

  long loff(long b) const { return b + (extent.lane4 ? 4 : 0); }
  size_t word(long b) const { return extent.start + 1 + static_cast<size_t>(loff(b) / LANES); }
  int lane(long b) const { return static_cast<int>(loff(b) % LANES); }
  uint8_t data(long b) const { return static_cast<uint8_t>((*in)[word(b)].data >> (8 * lane(b))); }
  bool control(long b) const { return ((*in)[word(b)].ctrl >> lane(b)) & 1u; }
  bool present(long b) const { return b >= 0 && b < length; }
  bool usable(long b, long count) const {
    for (long k = 0; k < count; ++k)
      if (!present(b + k) || control(b + k)) return false;
    return true;
  }
  uint16_t u16(long b) const { return static_cast<uint16_t>((data(b) << 8) | data(b + 1)); }
};

// ============================================================================
// Parser
// ============================================================================
struct Desc {
  int cls = CLS_NONE;
  int msg_type = 0;
  long ptp = 0;           // frame byte offset of the PTP header
  long udp = -1;          // frame byte offset of the UDP header
  bool csum_zero = false;
  bool trailer = false;
  long trailer_at = 0;    // frame byte offset of the IPv6 trailer
  bool malformed = false;
};

// Classification reads only data bytes of the frame. A frame with a control character or a missing byte
// anywhere from byte 0 through messageLength is not a candidate.
Desc parse(const FrameBytes& frame, int max_vlan) {
  Desc none;
  Desc desc;

  // Ethernet and VLAN tags
  long off = 12;
  if (!frame.usable(off, 2)) return none;
  uint16_t type = frame.u16(off);
  for (int tags = 0; (type == ETH_VLAN || type == ETH_QINQ) && tags < max_vlan; ++tags) {
    off += 4;
    if (!frame.usable(off, 2)) return none;
    type = frame.u16(off);
  }
  off += 2;

  // Network and transport headers
  if (type == ETH_PTP) {
    desc.cls = CLS_L2;
    desc.ptp = off;
  } else if (type == ETH_IPV4) {
    if (!frame.usable(off, 1) || !frame.usable(off + 6, 2) || !frame.usable(off + 9, 1)) return none;
    const int version = frame.data(off) >> 4;
    const int ihl = frame.data(off) & 0x0F;
    if (version != 4 || ihl < 5) return none;
    if ((frame.u16(off + 6) & 0x3FFF) != 0) return none;
    if (frame.data(off + 9) != IP_PROTO_UDP) return none;
    desc.cls = CLS_IPV4;
    desc.udp = off + 4 * ihl;
  } else if (type == ETH_IPV6) {
    if (!frame.usable(off + 6, 1)) return none;
    int next = frame.data(off + 6);
    long ext = off + IP6_HEADER;
    if (next == IP6_HOP_BY_HOP) {
      if (!frame.usable(ext, 2) || frame.data(ext + 1) > IP6_EXT_LEN_MAX) return none;
      next = frame.data(ext);
      ext += 8 * (frame.data(ext + 1) + 1);
    }
    if (next == IP6_DEST_OPTS) {
      if (!frame.usable(ext, 2) || frame.data(ext + 1) > IP6_EXT_LEN_MAX) return none;
      next = frame.data(ext);
      ext += 8 * (frame.data(ext + 1) + 1);
    }
    if (next != IP_PROTO_UDP) return none;
    desc.cls = CLS_IPV6;
    desc.udp = ext;
  } else {
    return none;
  }

  // UDP destination port and length
  long udp_length = 0;
  if (desc.udp >= 0) {
    if (!frame.usable(desc.udp + 2, 4)) return none;
    if (frame.u16(desc.udp + 2) != UDP_PTP_EVENT) return none;
    udp_length = frame.u16(desc.udp + 4);
    desc.ptp = desc.udp + 8;
  }

  // PTP common header
  if (!frame.usable(0, desc.ptp + PTP_CANDIDATE_BYTES)) return none;
  desc.msg_type = frame.data(desc.ptp) & 0x0F;
  if ((frame.data(desc.ptp + 1) & 0x0F) != PTP_VERSION || desc.msg_type > 3) return none;
  const long message_length = frame.u16(desc.ptp + 2);

  // Length checks and checksum location
  desc.malformed = message_length < PTP_MIN_LENGTH;
  if (desc.udp >= 0 && udp_length < 8 + message_length) desc.malformed = true;
  if (desc.cls == CLS_IPV4) {
    const long csum = desc.udp + 6;
    desc.csum_zero = frame.present(csum + 1) && frame.data(csum) == 0 && frame.data(csum + 1) == 0;
  }
  if (desc.cls == CLS_IPV6 && udp_length >= message_length + 10) {
    desc.trailer_at = desc.udp + udp_length - 2;
    desc.trailer = frame.loff(desc.trailer_at) + 1 <= LOFF_MAX;
  }
  return desc;
}

// ============================================================================
// Ones' complement helpers
// ============================================================================
uint16_t swap16(uint16_t value) { return static_cast<uint16_t>((value << 8) | (value >> 8)); }

// End-around-carry sum of the terms: zero only when every term is zero
uint16_t ones_sum(const std::vector<uint16_t>& terms) {
  uint64_t sum = 0;
  for (uint16_t term : terms) sum += term;
  if (sum == 0) return 0;
  const uint64_t residue = sum % 0xFFFF;
  return static_cast<uint16_t>(residue == 0 ? 0xFFFF : residue);
}

// ============================================================================
// Time operands
// ============================================================================
int64_t asym_value(int32_t asym) {
  const uint64_t field = static_cast<uint32_t>(asym) & ((1u << ASYM_BITS) - 1);
  const int64_t sign = static_cast<int64_t>(1) << (ASYM_BITS - 1);
  return static_cast<int64_t>(field ^ sign) - sign;
}

uint64_t correction_operand(bool ingress, const Sample& sample) {
  const uint64_t offset = static_cast<uint64_t>(sample.settings.latency & LATENCY_MASK) + sample.hint;
  return ingress ? sample.corr - offset : sample.corr + offset;
}

// originTimestamp: T + L + H rounded to the nearest nanosecond, ties up
void origin_operand(const Sample& sample, uint64_t* sec, uint32_t* nsec) {
  const unsigned __int128 offset = static_cast<uint64_t>(sample.settings.latency & LATENCY_MASK) + sample.hint;
  const unsigned __int128 x = sample.tod.frac + (offset << 16) + (1ull << 31);
  uint64_t ns = sample.tod.nsec + static_cast<uint64_t>(x >> 32);
  uint64_t s = sample.tod.sec;
  if (ns >= NSEC_PER_SEC) {
    ns -= NSEC_PER_SEC;
    s += 1;
  }
  *sec = s & SEC_MASK;
  *nsec = static_cast<uint32_t>(ns);
}

// ============================================================================
// Edit of one candidate frame
// ============================================================================
struct Field {
  FieldKind kind;
  long first;
  long last;
};

struct Edit {
  std::vector<uint8_t> data;
  std::vector<uint8_t> control;
  int count = COUNT_NONE;
  bool origin_nonzero = false;
  bool error_char = false;
  int op = OP_PASS;
  bool needs_time = false;
  bool corr_written = false;
};

void put_be(std::vector<uint8_t>& bytes, long at, uint64_t value, int count) {
  for (int k = 0; k < count; ++k) bytes[at + k] = static_cast<uint8_t>(value >> (8 * (count - 1 - k)));
}

uint64_t get_be(const std::vector<uint8_t>& bytes, long at, int count) {
  uint64_t value = 0;
  for (int k = 0; k < count; ++k) value = (value << 8) | bytes[at + k];
  return value;
}

void word_terms(const std::vector<uint8_t>& bytes, long at, int count, bool invert, bool swap,
                std::vector<uint16_t>* terms) {
  for (long k = 0; k < count; k += 2) {
    uint16_t word = static_cast<uint16_t>((bytes[at + k] << 8) | bytes[at + k + 1]);
    if (invert) word = static_cast<uint16_t>(~word);
    terms->push_back(swap ? swap16(word) : word);
  }
}

void edit_candidate(bool ingress, const FrameBytes& frame, const Desc& desc, const Sample& sample,
                    Edit* edit) {
  const long n = frame.length;
  auto refuse = [&](bool error_char) {
    edit->count = COUNT_ERRORED;
    edit->error_char = ingress && error_char;
  };

  // Refusal that does not depend on the action
  if (!sample.settings_valid) {
    if (ingress) refuse(true);
    return;
  }

  // Action decode
  const Action& action = sample.settings.actions[desc.msg_type];
  if (!action.enqueue && action.op == OP_PASS && !action.asym) return;
  int op = action.op & 3;
  if (ingress && op == OP_INSERT) op = OP_PASS;
  const bool sub_add = (op == OP_SUB || op == OP_ADD);
  const bool needs_time = sub_add || action.enqueue;
  const bool corr_planned = sub_add || action.asym;
  const bool insert_planned = !ingress && op == OP_INSERT;
  edit->op = op;
  edit->needs_time = needs_time;

  // Planned fields in wire order; insert rewrites flagField whatever the old twoStepFlag
  const long p = desc.ptp;
  std::vector<Field> fields;
  if (corr_planned || insert_planned) {
    if (desc.cls == CLS_IPV4 && !desc.csum_zero) fields.push_back({FIELD_CSUM, desc.udp + 6, desc.udp + 7});
    if (insert_planned) fields.push_back({FIELD_FLAGS, p + PTP_FLAGS, p + PTP_FLAGS + PTP_FLAGS_BYTES - 1});
    if (corr_planned) fields.push_back({FIELD_CORR, p + PTP_CORR, p + PTP_CORR + PTP_CORR_BYTES - 1});
    if (insert_planned) fields.push_back({FIELD_ORIGIN, p + PTP_ORIGIN, p + PTP_ORIGIN + PTP_ORIGIN_BYTES - 1});
    if (desc.cls == CLS_IPV6 && desc.trailer) {
      fields.push_back({FIELD_TRAILER, desc.trailer_at, desc.trailer_at + 1});
    }
  }

  // Frame-level refusals, ahead of the skip reasons. Without the ingress time an action that needs it
  // writes nothing, the asymmetry included.
  const long last_needed = MIN_EDIT_FRAME - 1;
  bool long_enough = frame.present(last_needed) && !frame.control(last_needed);
  if (!fields.empty()) {
    long_enough = long_enough && frame.word(last_needed) <= frame.word(fields.front().first) + EDIT_LEAD_WORDS;
  }
  if (desc.malformed || !long_enough || (ingress && needs_time && !sample.time_valid)) {
    refuse(sub_add);
    return;
  }
  if (fields.empty() || (desc.cls == CLS_IPV6 && !desc.trailer)) {
    edit->count = COUNT_SKIPPED;
    edit->error_char = ingress && sub_add;
    return;
  }

  // New field values; bytes past the frame end read as zero and are never written
  std::vector<uint8_t>& bytes = edit->data;
  std::vector<uint8_t> old = bytes;
  old.resize(std::max<size_t>(old.size(), static_cast<size_t>(fields.back().last + 2)), 0);
  int64_t delta = 0;
  const uint64_t operand = correction_operand(ingress, sample);
  if (op == OP_ADD) delta += static_cast<int64_t>(operand);
  if (op == OP_SUB) delta -= static_cast<int64_t>(operand);
  if (action.asym) delta += ingress ? asym_value(sample.settings.asym) : -asym_value(sample.settings.asym);
  const uint64_t corr_new = get_be(old, p + PTP_CORR, PTP_CORR_BYTES) + static_cast<uint64_t>(delta);
  uint64_t origin_sec = 0;
  uint32_t origin_nsec = 0;
  if (insert_planned) origin_operand(sample, &origin_sec, &origin_nsec);

  std::vector<uint8_t> updated = old;
  if (insert_planned) updated[p + PTP_FLAGS] &= static_cast<uint8_t>(~TWO_STEP_MASK);
  if (corr_planned) put_be(updated, p + PTP_CORR, corr_new, PTP_CORR_BYTES);
  if (insert_planned) {
    put_be(updated, p + PTP_ORIGIN, origin_sec, 6);
    put_be(updated, p + PTP_ORIGIN + 6, origin_nsec, 4);
  }
  const bool origin_old_nonzero =
      insert_planned && (get_be(old, p + PTP_ORIGIN, 6) != 0 || get_be(old, p + PTP_ORIGIN + 6, 4) != 0);

  // IPv4 checksum covers every planned field, with the old originTimestamp taken as zero
  uint16_t csum_new = 0;
  if (desc.cls == CLS_IPV4 && !desc.csum_zero) {
    std::vector<uint16_t> terms;
    terms.push_back(static_cast<uint16_t>(~get_be(old, desc.udp + 6, 2)));
    if (insert_planned) {
      word_terms(old, p + PTP_FLAGS, 2, true, false, &terms);
      word_terms(updated, p + PTP_FLAGS, 2, false, false, &terms);
    }
    if (corr_planned) {
      word_terms(old, p + PTP_CORR, PTP_CORR_BYTES, true, false, &terms);
      word_terms(updated, p + PTP_CORR, PTP_CORR_BYTES, false, false, &terms);
    }
    if (insert_planned) word_terms(updated, p + PTP_ORIGIN, PTP_ORIGIN_BYTES, false, false, &terms);
    csum_new = static_cast<uint16_t>(~ones_sum(terms));
    if (csum_new == 0) csum_new = 0xFFFF;
  }

  // IPv6 trailer compensates every edited word, byte-swapped at an odd offset from the UDP header
  uint16_t trailer_new = 0;
  if (desc.cls == CLS_IPV6) {
    const bool odd = ((desc.trailer_at - desc.udp) & 1) != 0;
    std::vector<uint16_t> terms;
    terms.push_back(static_cast<uint16_t>(~get_be(old, desc.trailer_at, 2)));
    if (insert_planned) {
      word_terms(old, p + PTP_FLAGS, 2, true, odd, &terms);
      word_terms(updated, p + PTP_FLAGS, 2, false, odd, &terms);
    }
    if (corr_planned) {
      word_terms(old, p + PTP_CORR, PTP_CORR_BYTES, true, odd, &terms);
      word_terms(updated, p + PTP_CORR, PTP_CORR_BYTES, false, odd, &terms);
    }
    if (insert_planned) {
      word_terms(old, p + PTP_ORIGIN, PTP_ORIGIN_BYTES, true, odd, &terms);
      word_terms(updated, p + PTP_ORIGIN, PTP_ORIGIN_BYTES, false, odd, &terms);
    }
    trailer_new = static_cast<uint16_t>(~ones_sum(terms));
  }

  // Fields in wire order. A control character in a field or in the four bytes after it, or a frame end
  // before those four bytes, stops this field and every later one. A non-zero IPv4 checksum also reads
  // the old flagField and correctionField, whether the action writes them or not.
  bool cancelled = false;
  bool written = false;
  bool corr_written = false;
  auto blocked = [&](long first, long last) {
    if (n < last + 1 + FIELD_GUARD_BYTES) return true;
    for (long b = first; b <= last + FIELD_GUARD_BYTES; ++b)
      if (frame.control(b)) return true;
    return false;
  };
  for (const Field& field : fields) {
    bool cut = blocked(field.first, field.last);
    if (field.kind == FIELD_CSUM) cut = cut || blocked(p + PTP_FLAGS, p + PTP_CORR + PTP_CORR_BYTES - 1);
    if (cut) {
      cancelled = true;
      break;
    }
    switch (field.kind) {
      case FIELD_CSUM:
        put_be(bytes, field.first, csum_new, 2);
        break;
      case FIELD_TRAILER:
        put_be(bytes, field.first, trailer_new, 2);
        break;
      default:
        for (long b = field.first; b <= field.last; ++b) bytes[b] = updated[b];
        break;
    }
    written = true;
    if (field.kind == FIELD_CORR) corr_written = true;
    if (field.kind == FIELD_ORIGIN && desc.cls == CLS_IPV4 && origin_old_nonzero) edit->origin_nonzero = true;
  }

  // Count and error character
  if (cancelled || edit->origin_nonzero) {
    edit->count = COUNT_ERRORED;
  } else {
    edit->count = written ? COUNT_EDITED : COUNT_SKIPPED;
  }
  edit->error_char = ingress && sub_add && !corr_written;
  edit->corr_written = corr_written;
}

}  // namespace

// ============================================================================
// Path prediction
// ============================================================================
PathDetail run_path_detail(bool ingress, const std::vector<Word>& in,
                           const std::function<Sample(size_t start_index)>& sample, int max_vlan) {
  PathDetail detail;
  detail.result.out = in;
  const std::vector<Extent> extents = track_frames(in);

  for (size_t index = 0; index < extents.size(); ++index) {
    const Extent& extent = extents[index];
    FrameBytes frame;
    frame.in = &in;
    frame.extent = extent;
    frame.length = std::max<long>(0, extent.end_loff - (extent.lane4 ? 4 : 0));

    // A start within four words of this frame's start takes its descriptor
    const bool next_start = index + 1 < extents.size();
    const bool displaced = next_start && extents[index + 1].start - extent.start <= DISPLACE_WORDS;
    const bool cut_by_start = next_start && !extent.terminated;

    const Sample taken = sample(extent.start);
    const Desc desc = parse(frame, max_vlan);

    Edit edit;
    edit.data.resize(static_cast<size_t>(frame.length));
    edit.control.resize(static_cast<size_t>(frame.length));
    for (long b = 0; b < frame.length; ++b) {
      edit.data[b] = frame.data(b);
      edit.control[b] = frame.control(b);
    }
    const std::vector<uint8_t> old_data = edit.data;

    // A displaced candidate is errored whatever its action. A frame cut by a start keeps its edits, and
    // any non-zero action makes it errored.
    if (desc.cls != CLS_NONE && displaced) {
      edit.count = COUNT_ERRORED;
      edit.error_char = ingress;
    } else if (desc.cls != CLS_NONE) {
      edit_candidate(ingress, frame, desc, taken, &edit);
      const Action& action = taken.settings.actions[desc.msg_type];
      const bool active = action.enqueue || action.op != OP_PASS || action.asym;
      if (cut_by_start && active) edit.count = COUNT_ERRORED;
    }

    // FCS: old FCS xor crc(old bytes) xor crc(new bytes), control lanes left alone
    const long n = frame.length;
    if (extent.terminated && n >= FCS_BYTES && edit.data != old_data) {
      const size_t body = static_cast<size_t>(n - FCS_BYTES);
      const uint32_t change = crc32_fcs(old_data.data(), body) ^ crc32_fcs(edit.data.data(), body);
      for (long k = 0; k < FCS_BYTES; ++k) {
        const long b = n - FCS_BYTES + k;
        if (!edit.control[b]) edit.data[b] ^= static_cast<uint8_t>(change >> (8 * k));
      }
    }

    // Error character in place of the last FCS byte
    const bool error_char = edit.error_char && extent.terminated && n >= 1;
    if (error_char) {
      edit.data[n - 1] = CH_ERROR;
      edit.control[n - 1] = 1;
    }

    // Write back into the output stream
    for (long b = 0; b < n; ++b) {
      if (edit.data[b] == frame.data(b) && edit.control[b] == frame.control(b)) continue;
      Word& word = detail.result.out[frame.word(b)];
      const int shift = 8 * frame.lane(b);
      word.data = (word.data & ~(0xFFull << shift)) | (static_cast<uint64_t>(edit.data[b]) << shift);
      const uint8_t bit = static_cast<uint8_t>(1u << frame.lane(b));
      word.ctrl = edit.control[b] ? (word.ctrl | bit) : (word.ctrl & ~bit);
    }

    // Counters
    Events& events = detail.result.events;
    if (edit.count == COUNT_EDITED) ++events.edited;
    if (edit.count == COUNT_SKIPPED) ++events.skipped;
    if (edit.count == COUNT_ERRORED) ++events.errored;
    if (edit.origin_nonzero) ++events.origin_nonzero;

    FrameInfo info;
    info.start = extent.start;
    info.lane4 = extent.lane4;
    info.terminated = extent.terminated;
    info.length = static_cast<size_t>(n);
    info.cls = desc.cls;
    info.msg_type = desc.msg_type;
    info.malformed = desc.malformed;
    info.displaced = displaced;
    info.cut_by_start = cut_by_start;
    info.count = edit.count;
    info.origin_nonzero = edit.origin_nonzero;
    info.error_char = error_char;
    info.op = edit.op;
    info.needs_time = edit.needs_time;
    info.corr_at = desc.cls != CLS_NONE ? desc.ptp + PTP_CORR : -1;
    info.corr_written = edit.corr_written;
    detail.frames.push_back(info);
  }
  return detail;
}

PathResult run_path(bool ingress, const std::vector<Word>& in,
                    const std::function<Sample(size_t start_index)>& sample) {
  return run_path_detail(ingress, in, sample, 2).result;
}

}  // namespace agr_model
