// ============================================================================
// tsq_model.h: queue entries, time outputs and event capture
// ============================================================================
#pragma once
#include <cstdint>
#include <vector>

#include "agr_model.h"

namespace agr_model {

using Units = __int128;  // time in 2^-32 ns

// ----------------------------------------------------------------------------
// Queue words
// ----------------------------------------------------------------------------
struct TsqTag {
  bool step = false;
  bool kind = false;     // event entry
  int port = 0;          // port, or event input
  bool ingress = false;
  int msg_type = 0;
  int domain = 0;
  int seq_id = 0;
};

uint32_t pack_tag(const TsqTag& tag);
TsqTag unpack_tag(uint32_t word);

// time word of a time in 2^-32 ns, rounded to the nearest nanosecond, ties up
uint32_t time_word(Units units);
Units tod_units(const Tod& tod);

// signed difference a - b of two time words in nanoseconds, modulo 4 s
int64_t time_word_diff(uint32_t a, uint32_t b);

// nanoseconds of a time word minus a time in 2^-32 ns, modulo 4 s
double time_word_error(uint32_t word, Units units);

// egress entry time: the time-of-day operand T + L + H of the frame's sample
uint32_t egress_time_word(const Sample& sample);

// ingress entry time T_now - (R_now - a) before rounding, a = F - L - H, with
// T_now and R_now taken in the intake cycle
Units ingress_time(const Sample& sample, const Tod& tod_now, uint64_t res_now);

// ----------------------------------------------------------------------------
// PTP fields of a frame: domainNumber and sequenceId
// ----------------------------------------------------------------------------
struct PtpFields {
  bool found = false;
  int msg_type = 0;
  int domain = 0;
  int seq_id = 0;
};

PtpFields ptp_fields(const std::vector<uint8_t>& frame, int max_vlan);

// ----------------------------------------------------------------------------
// Core timeline of one core epoch (between core resets)
// ----------------------------------------------------------------------------
// res[n], tod[n] are the values visible during core cycle n and time[n] is the
// edge that ends cycle n, in picoseconds. At that edge the counters take the
// values of cycle n + 1.
class Timeline {
 public:
  Timeline(const std::vector<uint64_t>& res, const std::vector<Tod>& tod,
           const std::vector<uint64_t>& time)
      : res_(res), tod_(tod), time_(time) {}

  size_t cycles() const { return time_.size(); }
  bool covers(uint64_t ps) const;
  size_t cycle_at(uint64_t ps) const;   // cycle n with time[n-1] < ps <= time[n]
  double res_at(uint64_t ps) const;     // residence counter as a continuous function, 2^-16 ns
  Units tod_at(uint64_t ps) const;      // time of day as a continuous function
  const Tod& tod(size_t n) const { return tod_[n]; }
  uint64_t res(size_t n) const { return res_[n]; }
  uint64_t time(size_t n) const { return time_[n]; }

  // cycles whose time of day is nearest a whole second, from cycle first on; a
  // second passed by a load or step edge is not listed
  std::vector<size_t> second_edges(size_t first) const;

  // cycle whose time of day is nearest target, searched from cycle first on;
  // returns cycles() when the time of day never reaches it
  size_t nearest_edge(Units target, size_t first) const;

 private:
  const std::vector<uint64_t>& res_;
  const std::vector<Tod>& tod_;
  const std::vector<uint64_t>& time_;
};

}  // namespace agr_model
