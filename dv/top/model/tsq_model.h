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
  Units tod_at(uint64_t ps) const;      // time of day as a continuous function
  const Tod& tod(size_t n) const { return tod_[n]; }
  uint64_t res(size_t n) const { return res_[n]; }
  uint64_t time(size_t n) const { return time_[n]; }

  // The event unit's view: the time of day and the increment of cycle n truncated to 2^-8 ns, and
  // its edge lead 2 * I + floor(I / 2)
  static Units t8(const Tod& tod);
  Units t8(size_t n) const { return t8(tod_[n]); }
  Units incr8(size_t n) const;
  Units lead8(size_t n) const { return 2 * incr8(n) + incr8(n) / 2; }

  // first cycle from first on in which target (2^-8 ns) is reached, or cycles()
  size_t reached(Units target8, size_t first) const;

  // cycles in which o_pps is first visible high: A_n holds, A_{n-1} does not, and E_n is no load or
  // step edge (epochs[n] differs from epochs[n-1] after one)
  std::vector<size_t> pps_cycles(size_t first, const std::vector<uint8_t>& epochs) const;

  // time word of an event capture whose change the first synchronizer stage took at edge E_a
  uint32_t capture_word(size_t a) const;

 private:
  const std::vector<uint64_t>& res_;
  const std::vector<Tod>& tod_;
  const std::vector<uint64_t>& time_;
};

}  // namespace agr_model
