// ============================================================================
// bench.h: top-level testbench around the Verilated agr_top
// ============================================================================
#pragma once
#include <cstdint>
#include <deque>
#include <functional>
#include <initializer_list>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "agr_model.h"
#include "cover.h"
#include "follower_model.h"

#ifndef AGR_NUM_PORTS
#define AGR_NUM_PORTS 4
#endif
#ifndef AGR_MAX_VLAN
#define AGR_MAX_VLAN 2
#endif
#ifndef AGR_TSQ_DEPTH
#define AGR_TSQ_DEPTH 32
#endif

class Vagr_top;
class VerilatedContext;

namespace bench {

using agr_model::Settings;
using agr_model::Tod;
using agr_model::Word;

constexpr int NUM_PORTS = AGR_NUM_PORTS;
constexpr int NUM_PATHS = 2 * NUM_PORTS;
constexpr int MAX_VLAN = AGR_MAX_VLAN;
constexpr int TSQ_DEPTH = AGR_TSQ_DEPTH;
constexpr int LATENCY = 6;
constexpr uint64_t CORE_PERIOD_FS = 2560000;
constexpr uint64_t US_FS = 1000000000ull;

// OP codes of the action table
constexpr int PASS = 0, SUB = 1, ADD = 2, INSERT = 3;

// follower rules of the specification
constexpr long double ACCURACY_UNITS = 167772.16L;   // 2.56 ns in 2^-16 ns
constexpr uint64_t LOCK_TIME_FS = 20000000000ull;   // 20 us
constexpr uint32_t LOCK_COUNT_RESET = 4096;         // TF_LOCK_COUNT reset value, receive cycles
constexpr uint32_t SETTLE_CYCLES = 512;             // before lock detection starts

// field values and setting limits of the arithmetic tests
constexpr uint64_t ONES = ~0ull;
constexpr uint64_t BIT63 = 1ull << 63;
constexpr int32_t ASYM_MAX = (1 << 27) - 1;
constexpr int32_t ASYM_MIN = -(1 << 27);
constexpr uint32_t LATENCY_MAX = 0xFFFFFF;
constexpr uint32_t HINT_MAX = 0xFFFFFFFF;
constexpr uint64_t INCREMENT = 0x28F5C28F6ull;  // 2.56 ns in 2^-32 ns, the increment after reset

// ----------------------------------------------------------------------------
// Register map
// ----------------------------------------------------------------------------
enum Reg : uint32_t {
  REG_ID = 0x000,
  REG_CONFIG = 0x004,
  REG_IRQ_STATUS = 0x008,
  REG_IRQ_ENABLE = 0x00C,
  REG_PORT_STATUS = 0x010,
  REG_RX_DROPPED = 0x014,
  REG_SET_PORT = 0x020,
  REG_SET_TX_LATENCY = 0x024,
  REG_SET_RX_LATENCY = 0x028,
  REG_SET_ASYMMETRY = 0x02C,
  REG_SET_TX_ACTIONS = 0x030,
  REG_SET_RX_ACTIONS = 0x034,
  REG_SET_COMMIT = 0x038,
  REG_PHC_CMD = 0x100,
  REG_PHC_STATUS = 0x104,
  REG_PHC_INCR_FRAC = 0x108,
  REG_PHC_INCR_NS = 0x10C,
  REG_PHC_SEC_HI = 0x110,
  REG_PHC_SEC_LO = 0x114,
  REG_PHC_NSEC = 0x118,
  REG_PHC_RES_HI = 0x11C,
  REG_PHC_RES_LO = 0x120,
  REG_PHC_SLEW_TOTAL = 0x124,
  REG_PHC_SLEW_RATE = 0x128,
  REG_TF_GAIN = 0x140,
  REG_TF_LOCK_BOUND = 0x144,
  REG_TF_LOCK_COUNT = 0x148,
  REG_CNT_BASE = 0x400,
};

constexpr uint32_t ID_VALUE = 0x41475231;
constexpr uint32_t PHC_CAPTURE = 1, PHC_LOAD = 2, PHC_STEP = 4, PHC_SLEW = 8;
constexpr uint32_t IRQ_COMMIT_DROP = 1u << 0, IRQ_ORIGIN_NONZERO = 1u << 1,
                   IRQ_STEP_DONE = 1u << 2;

// queue and event registers, interrupt causes of the queue and the event unit
constexpr uint32_t REG_TSQ_STATUS = 0x180, REG_TSQ_TAG = 0x184, REG_TSQ_TIME = 0x188,
                   REG_TSQ_DROPS = 0x18C;
constexpr uint32_t REG_PPS_WIDTH = 0x1C0, REG_STROBE_SEC = 0x1C4, REG_STROBE_NSEC = 0x1C8,
                   REG_STROBE_PERIOD = 0x1CC, REG_STROBE_CTRL = 0x1D0, REG_EVENT_CTRL = 0x1D4;
constexpr uint32_t IRQ_TSQ_PUSH = 1u << 3, IRQ_TSQ_DROP = 1u << 4, IRQ_STROBE_DISARM = 1u << 5,
                   IRQ_LOCK_LOST = 1u << 6, IRQ_PPS = 1u << 7, IRQ_EVENT = 1u << 8;

inline uint32_t counter_reg(int port, int kind) { return REG_CNT_BASE + 16 * port + 4 * kind; }

// ----------------------------------------------------------------------------
// Frames and traffic
// ----------------------------------------------------------------------------
struct Frame {
  std::string name;
  std::vector<uint8_t> bytes;  // FCS included
};

std::vector<Frame> load_frames(const std::string& set);

enum class Lane { ZERO, FOUR, ALTERNATE, RANDOM };

// one frame queued on a MAC or PCS model
struct Send {
  Frame frame;
  int lane4 = -1;             // -1: from the lane policy
  int inject_offset = -1;     // frame byte replaced by a control character
  uint8_t inject_char = 0xFE;  // 0xFE error, 0xFD terminate (ends the frame there)
  int extra_gap = 0;          // idle bytes added before this frame's start
  bool close = false;         // start at 8 bytes after the previous terminate (breaks the 10-word rule)
  std::function<void(Send&, uint64_t)> patch;  // called with the start's path cycle before sending
};

struct TrafficPlan {
  Lane lane = Lane::ALTERNATE;
  int random_gap = 0;             // 0: minimum gap; else up to this many extra idle bytes
  double ordered_set_rate = 0.0;  // chance of an ordered set in an idle word
  int min_gap = 8;                // bytes from a terminate to the next start, the terminate included
};

// start of a frame as it entered a path
struct StartInfo {
  size_t index;  // index into the segment
  std::string name;
  bool lane4;
  size_t send_id;
};

// follower value of one ingress start, resolved from the path's output
struct IngressTime {
  bool valid = false;
  uint64_t follower = 0;
  bool has_ideal = false;     // R_cont of the sample edge is known
  uint64_t ideal_base = 0;
  long double ideal_fraction = 0;
  bool steady = false;        // the accuracy target applies
  bool partial = false;       // a reset cut the field on its way out
};

// one stretch of a path's stream between resets
struct Segment {
  std::vector<Word> in, out;
  std::vector<uint32_t> hint;   // hint driven in each cycle
  std::vector<uint64_t> time;   // picoseconds of the edge that ends each cycle
  std::vector<StartInfo> starts;
  bool cut = false;
  bool has_reset_out = false;   // output in the first reset cycle after the segment
  Word reset_out;
  int epoch = -1;               // egress: index of the core epoch
  std::vector<uint64_t> time_fs;              // femtoseconds of the same edges
  std::map<size_t, IngressTime> ingress_time;  // ingress: by start word index
  size_t loose_from = ~size_t{0};  // ingress: output words from here on compared on control lanes only
};

struct PathState {
  bool ingress = false;
  int port = 0;
  std::string name;
  std::deque<Send> queue;
  TrafficPlan plan;
  std::deque<std::pair<uint8_t, bool>> lanes;  // pending bytes and their control flags
  int64_t position = 0;         // lane position of the next byte to be queued
  int64_t last_start = -1000;   // lane position of the last start
  int64_t last_term = -1000;    // lane position of the last terminate
  int alternate = 0;
  Word current;                 // word driven in the current cycle
  uint32_t hint = 0;            // hint driven in the current cycle
  bool pending_hint = false;    // egress: a start left in the previous cycle
  bool pending_lane4 = false;
  bool reset_first = true;
  std::vector<Segment> segments;
  bool open = false;
  size_t starts_driven = 0;     // start words driven so far
  int current_send = -1;        // send id of the start in the current word
  uint64_t cycle = 0;           // domain cycles since the beginning
  std::vector<Send> sends;      // every frame sent, by send id
};

// ----------------------------------------------------------------------------
// Settings history
// ----------------------------------------------------------------------------
struct SettingsChange {
  uint64_t time;     // picoseconds from which these settings apply
  bool valid;
  Settings settings;
};

struct CoreEpoch {
  std::vector<uint64_t> res;
  std::vector<Tod> tod;
  std::vector<uint64_t> time;
  std::vector<uint64_t> time_fs;
};

// what the follower rules allow for an ingress start at a given time
enum class TimeWindow { INVALID, EITHER, VALID };
struct TimeState {
  TimeWindow window = TimeWindow::INVALID;
  bool steady = false;  // no increment or follower setting written since the last reset
};

// correction operand and correctionField of one candidate, both directions
struct TimeRecord {
  bool ingress = false;
  int port = 0;
  std::string name;
  size_t send_id = 0;
  uint64_t time_fs = 0;       // ingress capture edge, egress edge that begins the sample cycle
  bool lane4 = false;
  int op = 0;
  bool valid = false;         // ingress time valid (egress: always)
  bool written = false;       // correctionField written
  uint64_t operand = 0;       // ingress F - L - H, egress R + L + H
  uint64_t latency = 0, hint = 0;
  int64_t asym = 0;           // asymmetry term added to correctionField
  uint64_t field_in = 0, field_out = 0;
  bool has_ideal = false;
  long double error = 0;      // ingress operand minus its ideal, 2^-16 ns
  bool steady = false;
  uint64_t ideal_base = 0;    // R_cont at the sample edge
  long double ideal_fraction = 0;
};

// a counter read whose expected value is computed after the run
struct CounterRead {
  uint64_t time;
  int port;
  int kind;  // 0 edited, 1 skipped, 2 errored
  uint32_t value;
  uint64_t base_time;   // previous read of the same counter, or the core reset
  uint32_t base_value;
};

// a frame that the model counts, with the edges that bound its counter event
struct CountRecord {
  bool ingress = false;
  int port = 0;
  int kind = 0;           // 0 edited, 1 skipped, 2 errored
  std::string name;
  uint64_t start_fs = 0;  // edge that begins the entry cycle of the start word
  uint64_t end_fs = 0;    // edge that begins the entry cycle of the word that ends the frame
  uint64_t out_fs = 0;    // edge that ends the cycle in which that word leaves, 0 if it did not leave
};

// one read of a back-to-back run
struct ApbRead {
  uint32_t addr;
  uint32_t value;
  bool err;
  uint64_t done_fs;  // edge that ends the access cycle
};

struct Failure {
  std::string text;
};

// ----------------------------------------------------------------------------
// Bench
// ----------------------------------------------------------------------------
class Bench {
 public:
  Bench(const std::string& test, uint32_t seed, int argc, char** argv);
  ~Bench();

  // clocks and resets
  void set_rx_ppm(int port, double ppm);
  void retune_rx(int port, double ppm);  // new offset from the next edge on, without a phase step
  void stop_rx(int port, uint64_t duration_fs);  // the receive clock holds its level that long
  void core_reset(int cycles);           // asserts the core reset from the next core cycle
  void rx_reset(int port, int cycles);   // asserts a receive reset from the next receive cycle
  void run_core(uint64_t cycles);
  void run_until(const std::function<bool()>& done, uint64_t limit);
  void quiesce(uint64_t extra = 80);     // waits until every queue and line is idle

  // APB
  uint32_t read(uint32_t addr, bool* err = nullptr);
  bool write(uint32_t addr, uint32_t value, uint32_t strb = 0xF);
  void expect_read(uint32_t addr, uint32_t value, const std::string& what);
  void expect_write(uint32_t addr, uint32_t value, bool ok, const std::string& what,
                    uint32_t strb = 0xF);
  bool commit(int port, const Settings& tx, const Settings& rx, bool expect_rx = true);
  void write_shadow(int port, const Settings& tx, const Settings& rx);
  bool commit_go(int port, const Settings& tx, const Settings& rx, bool expect_rx);
  // the ingress side of a commit whose GO a test wrote itself, its access ending at go_ps
  bool commit_wait(int port, const Settings& tx, const Settings& rx, bool expect_rx, uint64_t go_ps);
  // settings history from the given time in ps, for a test that drives a commit of its own
  void settings_change(bool ingress, int port, uint64_t time, bool valid, const Settings& settings);
  bool rx_in_reset(int port) const { return !rx_rst_high_[port]; }
  bool core_in_reset() const { return !core_rst_high_; }
  int core_reset_left() const { return core_reset_left_; }
  int rx_reset_left(int port) const { return rx_reset_left_[port]; }
  void read_counters();                  // reads every counter, checked after the run
  std::vector<ApbRead> read_run(const std::vector<uint32_t>& addresses);  // no idle cycle between reads
  std::vector<ApbRead> write_run(const std::vector<std::pair<uint32_t, uint32_t>>& writes);  // nor between writes
  std::vector<ApbRead> write_read_run(const std::vector<std::pair<uint32_t, uint32_t>>& writes,
                                      const std::vector<uint32_t>& addresses);  // writes, then reads
  void mark_fuzzy(uint64_t from, uint64_t to);

  // follower time
  uint64_t now_fs() const { return now_fs_; }
  TimeState time_state(int port, uint64_t time_fs) const;
  uint64_t last_reset_end_fs(int port, uint64_t time_fs) const;  // latest end of a reset that stops it
  uint32_t lock_count = LOCK_COUNT_RESET;
  std::vector<TimeRecord> time_records;  // filled by finish
  std::vector<CountRecord> count_records;  // filled by finish

  // traffic
  PathState& path(bool ingress, int port) { return paths_[(ingress ? NUM_PORTS : 0) + port]; }
  void send(bool ingress, int port, const Send& send) { path(ingress, port).queue.push_back(send); }
  bool traffic_idle() const;

  // results
  void fail(const std::string& text);
  int finish();  // runs the model and every check, prints the result, returns the exit code

  std::mt19937 rng;
  std::string test_name;
  std::string out_dir;
  uint64_t now() const { return now_ps_; }
  uint64_t core_cycle() const { return core_cycles_; }
  uint64_t phc_cycle() const { return phc_n_; }
  agr_model::Phc& phc() { return phc_; }
  bool random_hints = false;
  std::function<uint32_t(const PathState&, uint64_t, bool)> hint_source;  // replaces the PCS hint when set
  uint32_t hint_of(const PathState& path, uint64_t cycle, bool lane4) const;

  // queue, event and interrupt monitors
  std::vector<std::function<void()>> core_monitors;  // end of each pre-edge step of the core clock
  std::vector<std::function<void()>> final_checks;   // run by finish() after the path checks
  const std::vector<CoreEpoch>& epochs() const { return epochs_; }
  agr_model::Sample frame_sample(const PathState& path, const Segment& segment, size_t index) {
    return sample(path, segment, index);
  }
  void set_event(int input, bool level);
  bool pps_out() const;
  bool strobe_out() const;
  bool irq_out() const;

 private:
  struct Clock {
    uint64_t period_fs;
    uint64_t phase_fs;
    uint64_t count = 0;   // rising edges so far
    bool high = false;
  };
  enum class Apb { IDLE, REQUEST, SETUP, ACCESS };

  void step();  // processes the next clock event
  void pre_edge_core();
  void post_edge_core();
  void pre_edge_rx(int port);
  void post_edge_rx(int port);
  void record(PathState& path, bool rst_high, const Word& out);
  Word next_word(PathState& path);
  void fill_lanes(PathState& path);
  void drive_path(PathState& path);
  Word read_out(const PathState& path) const;
  uint64_t edge_time(const Clock& clock, bool rising) const;
  void apb_complete(uint32_t rdata, bool err);
  agr_model::Sample sample(const PathState& path, const Segment& segment, size_t index);
  void check_path(PathState& path);
  void resolve_ingress_time(PathState& path, Segment& segment);
  void record_times(const PathState& path, const Segment& segment, const agr_model::PathDetail& detail);
  void record_counts(const PathState& path, const Segment& segment, const agr_model::PathDetail& detail);
  bool ideal_follower(uint64_t time_fs, uint64_t* base, long double* fraction);
  void check_counters();
  void run_tshark();
  void cover_segment(const PathState& path, const Segment& segment,
                     const agr_model::PathDetail& detail);
  void cover_access(uint32_t offset, bool write, uint32_t rdata, bool err);

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vagr_top> top_;
  Clock core_clock_;
  Clock rx_clock_[NUM_PORTS];
  uint64_t now_ps_ = 0;
  uint64_t now_fs_ = 0;
  uint64_t core_cycles_ = 0;
  uint64_t phc_n_ = 0;
  bool core_rst_high_ = false;
  int core_reset_left_ = 8;
  int rx_reset_left_[NUM_PORTS];
  bool rx_rst_high_[NUM_PORTS];
  PathState paths_[NUM_PATHS];
  agr_model::Phc phc_;
  std::vector<CoreEpoch> epochs_;

  // resets and time changes seen by the followers
  struct Span {
    uint64_t start, end;  // end is ~0 while the reset lasts
  };
  std::vector<Span> rx_resets_[NUM_PORTS];
  std::vector<Span> core_resets_;
  std::vector<Span> rx_stops_[NUM_PORTS];  // from the stop to the first edge after it
  std::vector<uint64_t> time_changes_fs_;  // increment or follower settings written
  std::vector<agr_model::ResidenceLine> lines_;
  size_t time_failures_ = 0;

  // APB state
  Apb apb_state_ = Apb::IDLE;
  bool apb_write_ = false;
  uint32_t apb_addr_ = 0, apb_wdata_ = 0, apb_strb_ = 0xF;
  bool apb_done_ = false;
  uint32_t apb_rdata_ = 0;
  bool apb_err_ = false;
  std::deque<uint32_t> apb_run_;            // reads still to come in a back-to-back run
  std::deque<std::pair<uint32_t, uint32_t>> apb_write_run_;  // writes still to come in such a run
  std::vector<ApbRead>* apb_run_out_ = nullptr;

  // register-side expectations
  Settings shadow_tx_, shadow_rx_;
  std::vector<SettingsChange> history_[NUM_PATHS];
  std::vector<CounterRead> counter_reads_;
  std::vector<std::pair<uint64_t, uint64_t>> fuzzy_;
  std::vector<uint64_t> last_read_time_;
  std::vector<uint32_t> last_read_value_;

  std::vector<Failure> failures_;
  struct PcapJob {
    std::string in_file, out_file, path;
    std::vector<int> allowed;  // per output frame: 0 same status, 1 FCS may go bad, 2 UDP may go bad,
                               // 4 a UDP checksum must verify in and out
  };
  std::vector<PcapJob> pcap_jobs_;
};

// ----------------------------------------------------------------------------
// Helpers shared by the checks and the tests
// ----------------------------------------------------------------------------
struct FrameView {
  std::vector<uint8_t> bytes;   // data value of every lane from frame byte 0 to the terminate
  std::vector<bool> control;    // lane held a control character
  size_t start_index = 0;       // word index of the start
  bool lane4 = false;
  bool terminated = false;
};
std::vector<FrameView> split_frames(const std::vector<Word>& words);

// what the specification makes a frame: enough to pick expectations
struct Parsed {
  int cls = 0;           // 0 none, 1 L2, 2 IPv4
  int msg_type = -1;
  size_t ptp_off = 0;
  size_t csum_off = 0;   // UDP checksum byte offset in the frame
  bool malformed = false;
  bool origin_nonzero = false;
};
Parsed parse_frame(const std::vector<uint8_t>& bytes);

// recognized layout of a frame, with its UDP/IPv6 trailer
struct FrameLayout {
  std::string name;    // l2, udp4, udp4_options, udp6, udp6_hop, udp6_dest, udp6_hop_dest; empty if none
  int tags = 0;
  size_t udp = 0;      // UDP header offset, 0 on L2
  size_t ptp = 0;
  long trailer = -1;   // frame byte of an IPv6 trailer, -1 when none
};
FrameLayout frame_layout(const std::vector<uint8_t>& bytes);
uint16_t udp4_checksum(const std::vector<uint8_t>& frame);  // computed value, field taken as zero
void tune_checksum_pad(std::vector<uint8_t>& bytes, uint64_t new_corr);  // updated checksum computes to zero

std::string hex_word(const Word& word);
uint32_t pack_actions(const agr_model::Action actions[4]);
Settings make_settings(uint32_t latency, int32_t asym, int op, bool asym_bit = false,
                       bool queue = false);
// one op per messageType 0 to 3, with their ASYM and QUEUE bits as masks
Settings per_type(uint32_t latency, int32_t asym, std::initializer_list<int> ops, uint32_t asym_bits = 0,
                  uint32_t queue_bits = 0);

// ----------------------------------------------------------------------------
// Tests of other files
// ----------------------------------------------------------------------------
struct NamedTest {
  std::function<void(Bench&)> body;
  uint32_t seed;
};
std::map<std::string, NamedTest>& extra_tests();

struct RegisterTest {
  RegisterTest(const std::string& name, std::function<void(Bench&)> body, uint32_t seed = 1) {
    extra_tests()[name] = NamedTest{std::move(body), seed};
  }
};

}  // namespace bench
