// ============================================================================
// time_check.cpp: ingress follower time against its ideal
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>

#include "bench.h"

namespace bench {

namespace {

constexpr int OP_SUB = 1, OP_ADD = 2;
constexpr uint64_t CORE_RESET_MARGIN_FS = 16 * CORE_PERIOD_FS;  // core reset level synchronized to the port
constexpr uint64_t LOCK_MARGIN_FS = 64 * CORE_PERIOD_FS;
constexpr uint64_t STALE_CYCLES = 8;  // a follower may keep its lock that long after its clock resumes

// A frame's time is valid only if the follower stays locked through the six receive cycles after its
// sample, so frames sampled this many receive cycles before a clock stop or a core reset may go either way.
constexpr uint64_t LOSS_LEAD_CYCLES = 12;
constexpr size_t REPORTED = 8;

bool sub_or_add(int op) { return op == OP_SUB || op == OP_ADD; }

int64_t asym_of(int32_t asym) { return static_cast<int64_t>(static_cast<uint64_t>(asym) << 36) >> 36; }

// Leading bytes of a frame's correctionField in a word stream, shift words after the frame's own place.
// Returns how many bytes are there as data, and their value in the top bytes of *value. *ended tells
// that the stream ended inside the field.
int field_bytes(const std::vector<Word>& words, const agr_model::FrameInfo& frame, size_t shift, uint64_t* value,
                bool* ended = nullptr) {
  *value = 0;
  if (ended) *ended = false;
  if (frame.corr_at < 0) return 0;
  int count = 0;
  for (long k = 0; k < 8; ++k) {
    const long offset = frame.corr_at + k + (frame.lane4 ? 4 : 0);
    const size_t index = frame.start + 1 + static_cast<size_t>(offset / 8) + shift;
    const int lane = static_cast<int>(offset % 8);
    if (index >= words.size() && ended) *ended = true;
    if (index >= words.size() || ((words[index].ctrl >> lane) & 1)) break;
    *value |= ((words[index].data >> (8 * lane)) & 0xFF) << (56 - 8 * k);
    count++;
  }
  return count;
}

bool read_field(const std::vector<Word>& words, const agr_model::FrameInfo& frame, size_t shift,
                uint64_t* value) {
  return field_bytes(words, frame, shift, value) == 8;
}

double to_ns(long double units) { return static_cast<double>(units / 65536.0L); }

double to_us(uint64_t time_fs) { return static_cast<double>(time_fs) * 1e-9; }

}  // namespace

// ----------------------------------------------------------------------------
// Follower rules
// ----------------------------------------------------------------------------
uint64_t Bench::last_reset_end_fs(int port, uint64_t time_fs) const {
  uint64_t last = 0;
  for (const Span& span : rx_resets_[port]) {
    if (span.end <= time_fs) last = std::max(last, span.end);
  }
  for (const Span& span : core_resets_) {
    if (span.end <= time_fs) last = std::max(last, span.end);
  }
  return last;
}

TimeState Bench::time_state(int port, uint64_t time_fs) const {
  TimeState state;
  uint64_t end = 0;
  bool ended = false;
  for (const Span& span : rx_resets_[port]) {
    if (span.start <= time_fs && time_fs < span.end) return state;
    if (span.end <= time_fs) {
      end = std::max(end, span.end);
      ended = true;
    }
  }
  for (const Span& span : core_resets_) {
    if (span.start <= time_fs && time_fs < span.end) {
      // the follower sees the core reset a few receive cycles late
      if (time_fs < span.start + CORE_RESET_MARGIN_FS) state.window = TimeWindow::EITHER;
      return state;
    }
    if (span.end <= time_fs) end = std::max(end, span.end);
  }
  if (!ended) return state;

  // lock lost soon after the sample
  const uint64_t lead = LOSS_LEAD_CYCLES * rx_clock_[port].period_fs;
  auto ahead = [&](const std::vector<Span>& spans) {
    for (const Span& span : spans) {
      if (span.start > time_fs && span.start <= time_fs + lead) return true;
    }
    return false;
  };
  const bool loss_ahead = ahead(rx_stops_[port]) || ahead(core_resets_) || ahead(rx_resets_[port]);

  // after a clock stop the follower keeps a stale lock for a few cycles, then acquires again
  for (const Span& stop : rx_stops_[port]) {
    if (stop.start > end && stop.end <= time_fs) {
      if (time_fs < stop.end + STALE_CYCLES * rx_clock_[port].period_fs) {
        state.window = TimeWindow::EITHER;
        return state;
      }
      end = stop.end + STALE_CYCLES * rx_clock_[port].period_fs;
    }
  }

  // no lock before SETTLE and TF_LOCK_COUNT + 1 cycles in bound, and lock within 20 us
  const uint64_t earliest = static_cast<uint64_t>(SETTLE_CYCLES + lock_count + 1) * rx_clock_[port].period_fs;
  if (time_fs < end + earliest) return state;
  state.steady = true;
  for (uint64_t change : time_changes_fs_) {
    if (change > end && change <= time_fs) state.steady = false;
  }
  state.window = state.steady && time_fs > end + LOCK_TIME_FS + LOCK_MARGIN_FS ? TimeWindow::VALID
                                                                              : TimeWindow::EITHER;
  if (loss_ahead) {
    state.steady = false;
    state.window = TimeWindow::EITHER;
  }
  return state;
}

bool Bench::ideal_follower(uint64_t time_fs, uint64_t* base, long double* fraction) {
  if (lines_.size() != epochs_.size()) {
    // the counter takes the value of cycle k at the edge that ends cycle k - 1
    lines_.assign(epochs_.size(), agr_model::ResidenceLine{});
    for (size_t number = 0; number < epochs_.size(); ++number) {
      const CoreEpoch& epoch = epochs_[number];
      for (size_t k = 1; k < epoch.res.size(); ++k) lines_[number].add_edge(epoch.time_fs[k - 1], epoch.res[k]);
    }
  }
  for (const agr_model::ResidenceLine& line : lines_) {
    if (line.at(time_fs, base, fraction)) return true;
  }
  return false;
}

// ----------------------------------------------------------------------------
// Follower value of every ingress start
// ----------------------------------------------------------------------------
// A first model run puts each follower value at its ideal and takes the time as valid wherever the rules
// allow it. The field that left the path then gives the value used and, near lock, whether it was valid.
void Bench::resolve_ingress_time(PathState& state, Segment& segment) {
  segment.ingress_time.clear();
  segment.loose_from = ~size_t{0};
  std::map<size_t, IngressTime> guess;
  auto guess_sample = [&](size_t index) {
    agr_model::Sample point = sample(state, segment, index);
    const uint64_t time = segment.time_fs[std::min(index, segment.time_fs.size() - 1)];
    IngressTime entry;
    entry.has_ideal = ideal_follower(time, &entry.ideal_base, &entry.ideal_fraction);
    const TimeState rules = time_state(state.port, time);
    entry.steady = rules.steady;
    entry.valid = rules.window != TimeWindow::INVALID;
    entry.follower = entry.has_ideal ? entry.ideal_base + static_cast<uint64_t>(std::llround(entry.ideal_fraction)) : 0;
    guess[index] = entry;
    point.time_valid = entry.valid;
    point.corr = entry.follower;
    return point;
  };
  const agr_model::PathDetail first = agr_model::run_path_detail(true, segment.in, guess_sample, MAX_VLAN);
  std::vector<Word> output = segment.out;
  if (segment.has_reset_out) output.push_back(segment.reset_out);
  size_t unlocked = 0;

  for (const agr_model::FrameInfo& frame : first.frames) {
    auto found = guess.find(frame.start);
    if (found == guess.end()) continue;
    IngressTime& entry = found->second;
    const uint64_t time = segment.time_fs[frame.start];
    const TimeWindow window = time_state(state.port, time).window;
    const std::string name = [&] {
      for (const StartInfo& start : segment.starts) {
        if (start.index == frame.start) return start.name;
      }
      return std::string("?");
    }();

    // a reset can cut the output inside the field, after its input has entered
    uint64_t field_in = 0, predicted = 0, seen = 0;
    bool ended = false;
    const int shown = field_bytes(output, frame, LATENCY, &seen, &ended);
    const uint64_t hidden = shown >= 8 ? 0 : ~0ull >> (8 * shown);
    const bool readable = read_field(segment.in, frame, 0, &field_in) &&
                          read_field(first.result.out, frame, 0, &predicted) && shown > 0;
    seen |= predicted & hidden;
    entry.partial = shown < 8;

    // the value used cannot be told from part of a field, so the words of that frame that left before
    // the reset are compared on their control lanes only
    if (ended && frame.needs_time && frame.corr_written && window != TimeWindow::INVALID) {
      segment.loose_from = std::min(segment.loose_from, frame.start + LATENCY);
    }
    if (!frame.needs_time || !readable) {
      if (frame.needs_time && window == TimeWindow::EITHER) mark_fuzzy(segment.time[frame.start], segment.time[frame.start]);
      continue;
    }

    if (window == TimeWindow::INVALID) {
      if (seen != field_in && sub_or_add(frame.op)) {
        char text[300];
        std::snprintf(text, sizeof(text),
                      "%s: frame '%s' sampled at %.3f us, before its follower can have locked, left with a "
                      "new correctionField",
                      state.name.c_str(), name.c_str(), to_us(time));
        fail(text);
      }
      continue;
    }
    if (!frame.corr_written) {
      if (window == TimeWindow::EITHER) mark_fuzzy(segment.time[frame.start], segment.time[frame.start]);
      continue;
    }

    // written or not tells whether the time was valid, unless the write changes nothing
    const agr_model::Sample point = sample(state, segment, frame.start);
    const agr_model::Action& action = point.settings.actions[frame.msg_type];
    const bool decided = sub_or_add(frame.op) || (action.asym && asym_of(point.settings.asym) != 0);
    if (!decided) {
      if (window == TimeWindow::EITHER) mark_fuzzy(segment.time[frame.start], segment.time[frame.start]);
      continue;
    }
    const bool valid = (seen & ~hidden) != (field_in & ~hidden);
    if (!valid && entry.partial) continue;
    if (!valid && window == TimeWindow::VALID) {
      if (++unlocked > REPORTED) continue;
      char text[300];
      std::snprintf(text, sizeof(text),
                    "%s: frame '%s' sampled at %.3f us, %.3f us after the last reset, left without its "
                    "correction: the follower must be locked within 20 us",
                    state.name.c_str(), name.c_str(), to_us(time),
                    to_us(time) - to_us(last_reset_end_fs(state.port, time)));
      fail(text);
      continue;
    }
    entry.valid = valid;
    if (valid && sub_or_add(frame.op)) entry.follower = agr_model::recover_follower(frame.op, entry.follower, predicted, seen);
  }
  segment.ingress_time = guess;
  if (unlocked > REPORTED) {
    fail(state.name + ": " + std::to_string(unlocked) + " frames in all left without their correction while "
         "the follower must be locked");
  }
}

// ----------------------------------------------------------------------------
// Records and the accuracy target
// ----------------------------------------------------------------------------
void Bench::record_times(const PathState& state, const Segment& segment, const agr_model::PathDetail& detail) {
  for (const agr_model::FrameInfo& frame : detail.frames) {
    if (frame.corr_at < 0) continue;
    TimeRecord record;
    record.ingress = state.ingress;
    record.port = state.port;
    record.name = "?";
    for (const StartInfo& start : segment.starts) {
      if (start.index == frame.start) {
        record.name = start.name;
        record.send_id = start.send_id;
      }
    }
    record.lane4 = frame.lane4;
    record.op = frame.op;
    record.written = frame.corr_written;
    read_field(segment.in, frame, 0, &record.field_in);
    read_field(segment.out, frame, LATENCY, &record.field_out);

    const agr_model::Sample point = sample(state, segment, frame.start);
    record.valid = point.time_valid;
    record.latency = point.settings.latency & 0xFFFFFF;
    record.hint = point.hint;
    const agr_model::Action& action = point.settings.actions[frame.msg_type & 3];
    if (action.asym) record.asym = state.ingress ? asym_of(point.settings.asym) : -asym_of(point.settings.asym);
    if (state.ingress) {
      record.time_fs = segment.time_fs[frame.start];
      record.operand = point.corr - record.latency - record.hint;
      const auto found = segment.ingress_time.find(frame.start);
      if (found != segment.ingress_time.end() && found->second.has_ideal && !found->second.partial) {
        record.has_ideal = true;
        record.steady = found->second.steady;
        record.ideal_base = found->second.ideal_base;
        record.ideal_fraction = found->second.ideal_fraction;
        record.error = agr_model::residence_error(point.corr, record.ideal_base, record.ideal_fraction);
      }
    } else {
      // the edge that begins the sample cycle, at which R was taken
      record.time_fs = segment.time_fs[std::min(frame.start + LATENCY - 1, segment.time_fs.size() - 1)];
      record.operand = point.corr + record.latency + record.hint;
      record.steady = true;
    }

    // once locked, every ingress operand within 2.56 ns of its ideal
    const bool measured = record.ingress && record.valid && record.written && sub_or_add(record.op) &&
                          record.has_ideal && record.steady;
    if (measured && std::fabs(static_cast<double>(record.error)) > static_cast<double>(ACCURACY_UNITS)) {
      if (++time_failures_ <= REPORTED) {
        char text[300];
        std::snprintf(text, sizeof(text),
                      "%s: frame '%s' sampled at %.3f us: ingress operand %+.3f ns from its ideal, "
                      "beyond 2.56 ns",
                      state.name.c_str(), record.name.c_str(), to_us(record.time_fs), to_ns(record.error));
        fail(text);
      } else if (time_failures_ == REPORTED + 1) {
        fail("further ingress operands beyond 2.56 ns are not listed");
      }
    }
    time_records.push_back(record);
  }
}

}  // namespace bench
