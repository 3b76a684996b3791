// ============================================================================
// agr_model.h: transaction-level reference model interface
// ============================================================================
#pragma once
#include <cstdint>
#include <functional>
#include <memory>
#include <vector>
namespace agr_model {

struct Word { uint64_t data = 0x0707070707070707ull; uint8_t ctrl = 0xff; };  // one 25GMII word

struct Action { bool enqueue = false; int op = 0; bool asym = false; };      // op 0 pass 1 sub 2 add 3 insert
struct Settings { uint32_t latency = 0; int32_t asym = 0; Action actions[4]; };

struct Tod { uint64_t sec = 0; uint32_t nsec = 0; uint32_t frac = 0; };

// Everything that the specification makes a frame's edit depend on, at that frame's sample point.
struct Sample {
  uint64_t corr = 0;          // residence counter R (egress) or follower counter F (ingress), 2^-16 ns
  Tod tod;                    // egress: time of day at the sample point
  uint32_t hint = 0;          // the PCS hint of this start
  bool time_valid = false;    // egress: true; ingress: follower locked
  Settings settings;          // active settings of the port and direction at the sample point
  bool settings_valid = false;
};

struct Events { uint64_t edited = 0, skipped = 0, errored = 0, origin_nonzero = 0; };

// Predicts one path's output stream. in[i] is the word entering in cycle i; the result out[i] is the word
// expected to leave in cycle i + 6. sample(i) is called for every start word index i (the start's entry
// cycle); the caller maps it to the sample point (egress: cycle i + 6, hint of cycle i + 7; ingress: cycle i).
struct PathResult { std::vector<Word> out; Events events; };
PathResult run_path(bool ingress, const std::vector<Word>& in,
                    const std::function<Sample(size_t start_index)>& sample);

// Per-frame outcome, one entry per start in stream order
struct FrameInfo {
  size_t start = 0;            // start word index
  bool lane4 = false;
  bool terminated = false;     // false: cut by the next start or by the end of the input
  size_t length = 0;           // frame bytes before the terminate, FCS included
  int cls = 0;                 // 0 none, 1 L2, 2 UDP/IPv4, 3 UDP/IPv6
  int msg_type = 0;
  bool malformed = false;
  bool displaced = false;      // a start entered within four words of this frame's start
  bool cut_by_start = false;   // ended by a new start instead of a terminate
  int count = 0;               // 0 none, 1 edited, 2 skipped, 3 errored
  bool origin_nonzero = false;
  bool error_char = false;     // last FCS byte replaced by an error character
  int op = 0;                  // operation after decode (ingress insert reads as pass)
  bool needs_time = false;     // the action needs the time (subtract, add or QUEUE)
  long corr_at = -1;           // frame byte of correctionField, -1 for a frame that is not a candidate
  bool corr_written = false;   // correctionField was written
};

struct PathDetail { PathResult result; std::vector<FrameInfo> frames; };

// Same prediction for a build with max_vlan (0..2) VLAN tags, with the per-frame outcomes
PathDetail run_path_detail(bool ingress, const std::vector<Word>& in,
                           const std::function<Sample(size_t start_index)>& sample, int max_vlan = 2);

// Time-of-day clock. Cycle n means the value visible during core cycle n, where cycle 1 is the cycle after
// the first rising edge at which the core reset is sampled high (values in cycle 0 are the reset values).
// APB writes are applied with the cycle index of their access phase; the model follows the edge rules of the
// specification (increment from the next edge, load/step at max(E+2, previous + 64), etc.).
class Phc {
 public:
  Phc();
  void reset();
  // register write in the access-phase cycle n (the completing edge is the end of cycle n); returns false
  // when the specification refuses the write (PSLVERR expected)
  bool write(uint64_t n, uint32_t offset, uint32_t value);
  // value a read in access-phase cycle n returns; sets *err when PSLVERR is expected
  uint32_t read(uint64_t n, uint32_t offset, bool* err);
  uint64_t res(uint64_t n);   // residence counter in 2^-16 ns visible during cycle n
  Tod tod(uint64_t n);        // time of day visible during cycle n

  ~Phc();
  Phc(Phc&&) noexcept;
  Phc& operator=(Phc&&) noexcept;

 private:
  struct State;
  std::unique_ptr<State> state_;
};

// Frame helpers
uint32_t crc32_fcs(const uint8_t* bytes, size_t len);       // Ethernet FCS value (zlib crc32)
std::vector<Word> frame_to_words(const std::vector<uint8_t>& frame_with_fcs, bool lane4);  // start..terminate
}  // namespace agr_model
