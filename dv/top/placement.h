// ============================================================================
// placement.h: frames aimed at one receive cycle
// ============================================================================
#pragma once
#include <cstddef>
#include <cstdint>

#include "bench.h"

namespace bench {

// One frame aimed at receive cycle `cycle` after an event of its port. Cycle 0 ends at the first receive
// edge after event_fs.
struct StaleTrial {
  int port = 0;
  int cycle = 0;
  bool stop = false;
  size_t send_id = 0;
  uint64_t event_fs = 0;  // last receive edge before the stop, or the core edge that samples the reset
};

// queues a frame on an idle ingress path so that its start word is driven in receive cycle word
inline size_t place_frame(Bench& b, int port, const Frame& frame, uint64_t word, bool lane4) {
  PathState& path = b.path(true, port);
  Send send;
  send.frame = frame;
  send.lane4 = lane4 ? 1 : 0;
  const int64_t target = static_cast<int64_t>(8 * word) + (lane4 ? 4 : 0);
  send.extra_gap = static_cast<int>(target - path.last_term - 8);
  b.send(true, port, send);
  return path.sends.size() + path.queue.size() - 1;
}

// receive cycle of a trial's start counted from its event, from the recorded edges
inline int stale_cycle(const StaleTrial& trial, const Segment& segment, size_t index) {
  const uint64_t capture = segment.time_fs[index];
  int edges = 0;
  for (size_t k = 0; k <= index; ++k) {
    if (segment.time_fs[k] > trial.event_fs && segment.time_fs[k] <= capture) edges++;
  }
  return edges - 1;
}

}  // namespace bench
