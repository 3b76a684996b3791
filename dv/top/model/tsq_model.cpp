// ============================================================================
// tsq_model.cpp: queue entries, time outputs and event capture
// ============================================================================
#include "tsq_model.h"

#include <algorithm>

namespace agr_model {

namespace {

constexpr int64_t NS_PER_SEC = 1000000000;
constexpr Units UNITS_PER_NS = static_cast<Units>(1) << 32;
constexpr Units UNITS_PER_SEC = UNITS_PER_NS * NS_PER_SEC;
constexpr uint32_t LATENCY_MASK = (1u << 24) - 1;

uint16_t be16(const std::vector<uint8_t>& bytes, size_t at) {
  return static_cast<uint16_t>((bytes[at] << 8) | bytes[at + 1]);
}

Units floor_mod(Units value, Units span) {
  Units rest = value % span;
  return rest < 0 ? rest + span : rest;
}

}  // namespace

// ----------------------------------------------------------------------------
// Queue words
// ----------------------------------------------------------------------------
uint32_t pack_tag(const TsqTag& tag) {
  return (tag.step ? 1u << 31 : 0u) | (tag.kind ? 1u << 30 : 0u) |
         (static_cast<uint32_t>(tag.port & 7) << 27) | (tag.ingress ? 1u << 26 : 0u) |
         (static_cast<uint32_t>(tag.msg_type & 3) << 24) |
         (static_cast<uint32_t>(tag.domain & 0xFF) << 16) | static_cast<uint32_t>(tag.seq_id & 0xFFFF);
}

TsqTag unpack_tag(uint32_t word) {
  TsqTag tag;
  tag.step = (word >> 31) & 1;
  tag.kind = (word >> 30) & 1;
  tag.port = static_cast<int>((word >> 27) & 7);
  tag.ingress = (word >> 26) & 1;
  tag.msg_type = static_cast<int>((word >> 24) & 3);
  tag.domain = static_cast<int>((word >> 16) & 0xFF);
  tag.seq_id = static_cast<int>(word & 0xFFFF);
  return tag;
}

Units tod_units(const Tod& tod) {
  return static_cast<Units>(tod.sec) * UNITS_PER_SEC + static_cast<Units>(tod.nsec) * UNITS_PER_NS +
         tod.frac;
}

uint32_t time_word(Units units) {
  const Units rounded = floor_mod(units + UNITS_PER_NS / 2, UNITS_PER_SEC * 4) / UNITS_PER_NS;
  const int64_t ns = static_cast<int64_t>(rounded);
  return static_cast<uint32_t>(((ns / NS_PER_SEC) << 30) | (ns % NS_PER_SEC));
}

double time_word_error(uint32_t word, Units units) {
  const Units span = UNITS_PER_SEC * 4;
  const Units got = (static_cast<Units>(word >> 30) * NS_PER_SEC + (word & 0x3FFFFFFF)) * UNITS_PER_NS;
  Units diff = floor_mod(got - units, span);
  if (diff >= span / 2) diff -= span;
  return static_cast<double>(diff) / static_cast<double>(UNITS_PER_NS);
}

uint32_t egress_time_word(const Sample& sample) {
  const Units offset = static_cast<Units>((sample.settings.latency & LATENCY_MASK) + uint64_t{sample.hint});
  return time_word(tod_units(sample.tod) + offset * 65536);
}

Units ingress_time(const Sample& sample, const Tod& tod_now, uint64_t res_now) {
  const uint64_t operand = sample.corr - (sample.settings.latency & LATENCY_MASK) - sample.hint;
  const int64_t behind = static_cast<int64_t>(res_now - operand);
  return tod_units(tod_now) - static_cast<Units>(behind) * 65536;
}

// ----------------------------------------------------------------------------
// PTP fields
// ----------------------------------------------------------------------------
PtpFields ptp_fields(const std::vector<uint8_t>& frame, int max_vlan) {
  PtpFields fields;
  size_t at = 12;
  if (frame.size() < at + 2) return fields;
  uint16_t type = be16(frame, at);
  for (int tags = 0; (type == 0x8100 || type == 0x88A8) && tags < max_vlan; ++tags) {
    at += 4;
    if (frame.size() < at + 2) return fields;
    type = be16(frame, at);
  }
  at += 2;

  size_t header = 0;
  if (type == 0x88F7) {
    header = at;
  } else if (type == 0x0800 && frame.size() > at) {
    header = at + 4 * (frame[at] & 0xF) + 8;
  } else if (type == 0x86DD && frame.size() > at + 40) {
    uint8_t next = frame[at + 6];
    size_t ext = at + 40;
    for (uint8_t kind : {uint8_t{0}, uint8_t{60}}) {
      if (next == kind && frame.size() > ext + 1) {
        next = frame[ext];
        ext += 8 * (frame[ext + 1] + 1);
      }
    }
    header = ext + 8;
  } else {
    return fields;
  }
  if (frame.size() < header + 32) return fields;
  fields.found = true;
  fields.msg_type = frame[header] & 0xF;
  fields.domain = frame[header + 4];
  fields.seq_id = be16(frame, header + 30);
  return fields;
}

// ----------------------------------------------------------------------------
// Timeline
// ----------------------------------------------------------------------------
bool Timeline::covers(uint64_t ps) const {
  return time_.size() >= 2 && ps > time_.front() && ps <= time_.back();
}

size_t Timeline::cycle_at(uint64_t ps) const {
  const auto found = std::lower_bound(time_.begin(), time_.end(), ps);
  return static_cast<size_t>(found - time_.begin());
}

Units Timeline::tod_at(uint64_t ps) const {
  const size_t n = std::min(cycle_at(ps), time_.size() - 1);
  if (n == 0 || n + 1 >= tod_.size()) return tod_units(tod_[n]);
  const Units low = tod_units(tod_[n]);
  const Units high = tod_units(tod_[n + 1]);
  const Units part = static_cast<Units>(ps - time_[n - 1]);
  return low + (high - low) * part / static_cast<Units>(time_[n] - time_[n - 1]);
}

Units Timeline::t8(const Tod& tod) { return tod_units(tod) >> 24; }

Units Timeline::incr8(size_t n) const {
  const size_t at = std::min(n, res_.size() - 2);
  return static_cast<Units>((res_[at + 1] - res_[at]) >> 8);
}

size_t Timeline::reached(Units target8, size_t first) const {
  for (size_t n = first; n < tod_.size(); ++n) {
    if (t8(n) + lead8(n) >= target8) return n;
  }
  return tod_.size();
}

std::vector<size_t> Timeline::pps_cycles(size_t first, const std::vector<uint8_t>& epochs) const {
  std::vector<size_t> cycles;
  const Units second8 = static_cast<Units>(NS_PER_SEC) << 8;
  auto holds = [&](size_t n) { return floor_mod(t8(n), second8) + lead8(n) >= second8; };
  for (size_t n = std::max<size_t>(first, 1); n < tod_.size() && n < epochs.size(); ++n) {
    if (holds(n) && !holds(n - 1) && epochs[n] == epochs[n - 1]) cycles.push_back(n + 2);
  }
  return cycles;
}

uint32_t Timeline::capture_word(size_t a) const {
  const Units twice = 2 * t8(a + 1) - 3 * incr8(a + 1);
  return time_word(twice << 23);
}

}  // namespace agr_model
