// ============================================================================
// bench.cpp: clocks, MAC and PCS models, APB driver
// ============================================================================
#include "bench.h"

#include <sys/stat.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>
#include <type_traits>

#include "Vagr_top.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace bench {

// ----------------------------------------------------------------------------
// Port access
// ----------------------------------------------------------------------------
namespace {

template <typename T>
void put_bits(T& signal, int lsb, int width, uint64_t value) {
  if constexpr (std::is_arithmetic_v<T>) {
    const uint64_t mask = (width >= 64) ? ~0ull : ((1ull << width) - 1);
    uint64_t word = static_cast<uint64_t>(signal);
    word = (word & ~(mask << lsb)) | ((value & mask) << lsb);
    signal = static_cast<T>(word);
  } else {
    for (int bit = 0; bit < width; ++bit) {
      const int position = lsb + bit;
      const uint32_t mask = 1u << (position % 32);
      if ((value >> bit) & 1) {
        signal[position / 32] |= mask;
      } else {
        signal[position / 32] &= ~mask;
      }
    }
  }
}

template <typename T>
uint64_t get_bits(const T& signal, int lsb, int width) {
  if constexpr (std::is_arithmetic_v<T>) {
    const uint64_t mask = (width >= 64) ? ~0ull : ((1ull << width) - 1);
    return (static_cast<uint64_t>(signal) >> lsb) & mask;
  } else {
    uint64_t value = 0;
    for (int bit = 0; bit < width; ++bit) {
      const int position = lsb + bit;
      value |= static_cast<uint64_t>((signal[position / 32] >> (position % 32)) & 1) << bit;
    }
    return value;
  }
}

uint64_t mix64(uint64_t value) {
  value += 0x9E3779B97F4A7C15ull;
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

bool is_idle(const Word& word) { return word.ctrl == 0xFF && word.data == 0x0707070707070707ull; }

bool start_lane(const Word& word, bool* lane4) {
  if ((word.ctrl & 0x01) && (word.data & 0xFF) == 0xFB) {
    *lane4 = false;
    return true;
  }
  if ((word.ctrl & 0x10) && ((word.data >> 32) & 0xFF) == 0xFB) {
    *lane4 = true;
    return true;
  }
  return false;
}

}  // namespace

std::map<std::string, NamedTest>& extra_tests() {
  static std::map<std::string, NamedTest> tests;
  return tests;
}

// ----------------------------------------------------------------------------
// Frame files
// ----------------------------------------------------------------------------
std::vector<Frame> load_frames(const std::string& set) {
  const char* folder = std::getenv("AGR_CASES");
  const std::string file = std::string(folder ? folder : "build/harness/cases") + "/" + set + ".txt";
  std::ifstream input(file);
  if (!input) {
    std::fprintf(stderr, "FAIL: cannot open frame file %s\n", file.c_str());
    std::exit(1);
  }
  std::vector<Frame> frames;
  std::string line;
  while (std::getline(input, line)) {
    std::istringstream fields(line);
    Frame frame;
    std::string hex;
    if (!(fields >> frame.name >> hex)) continue;
    for (size_t i = 0; i + 1 < hex.size(); i += 2) {
      frame.bytes.push_back(static_cast<uint8_t>(std::stoul(hex.substr(i, 2), nullptr, 16)));
    }
    frames.push_back(frame);
  }
  if (frames.empty()) {
    std::fprintf(stderr, "FAIL: frame file %s is empty\n", file.c_str());
    std::exit(1);
  }
  return frames;
}

// ----------------------------------------------------------------------------
// Construction
// ----------------------------------------------------------------------------
Bench::Bench(const std::string& test, uint32_t seed, int argc, char** argv)
    : rng(seed), test_name(test) {
  context_ = std::make_unique<VerilatedContext>();
  context_->commandArgs(argc, argv);
  top_ = std::make_unique<Vagr_top>(context_.get());

  const char* folder = std::getenv("AGR_OUT");
  out_dir = std::string(folder ? folder : "build/harness/out") + "/" + test;
  std::string command = "mkdir -p '" + out_dir + "'";
  if (std::system(command.c_str()) != 0) {
    std::fprintf(stderr, "FAIL: cannot create %s\n", out_dir.c_str());
    std::exit(1);
  }

  core_clock_ = Clock{CORE_PERIOD_FS, 0};
  for (int port = 0; port < NUM_PORTS; ++port) {
    rx_clock_[port] = Clock{CORE_PERIOD_FS, 0};
    rx_clock_[port].phase_fs = 1000 * (std::uniform_int_distribution<uint64_t>(1, 2559)(rng));
    rx_reset_left_[port] = 8;
    rx_rst_high_[port] = false;
  }
  for (int index = 0; index < NUM_PATHS; ++index) {
    PathState& state = paths_[index];
    state.ingress = index >= NUM_PORTS;
    state.port = index % NUM_PORTS;
    state.name = std::string(state.ingress ? "rx" : "tx") + std::to_string(state.port);
    history_[index].push_back(SettingsChange{0, !state.ingress, Settings{}});
  }
  for (int port = 0; port < NUM_PORTS; ++port) rx_resets_[port].push_back(Span{0, ~0ull});
  core_resets_.push_back(Span{0, ~0ull});

  top_->i_clk = 0;
  top_->i_rst_n = 0;
  top_->i_rx_clk = 0;
  top_->i_rx_rst_n = 0;
  top_->i_psel = 0;
  top_->i_penable = 0;
  top_->i_pwrite = 0;
  top_->i_paddr = 0;
  top_->i_pwdata = 0;
  top_->i_pstrb = 0;
  top_->i_pprot = 0;
  top_->i_event = 0;
  for (PathState& state : paths_) drive_path(state);
  top_->eval();
}

Bench::~Bench() {
  top_->final();
#if VM_COVERAGE
  // the coverage run names its data file; a plain run writes none
  if (const char* file = std::getenv("AGR_COVERAGE_FILE")) context_->coveragep()->write(file);
#endif
}

void Bench::set_rx_ppm(int port, double ppm) {
  // positive offsets make the receive clock faster than the core clock
  rx_clock_[port].period_fs =
      static_cast<uint64_t>(static_cast<double>(CORE_PERIOD_FS) * 1e6 / (1e6 + ppm) + 0.5);
}

void Bench::retune_rx(int port, double ppm) {
  // keep the next rising edge where it is; the clock counts in modulo-2^64 femtoseconds
  Clock& clock = rx_clock_[port];
  const uint64_t next = clock.phase_fs + clock.count * clock.period_fs;
  set_rx_ppm(port, ppm);
  clock.phase_fs = next - clock.count * clock.period_fs;
}

void Bench::stop_rx(int port, uint64_t duration_fs) {
  Clock& clock = rx_clock_[port];
  clock.phase_fs += duration_fs;
  rx_stops_[port].push_back(Span{now_fs_, clock.phase_fs + clock.count * clock.period_fs});
}

void Bench::core_reset(int cycles) { core_reset_left_ = cycles; }

void Bench::rx_reset(int port, int cycles) { rx_reset_left_[port] = cycles; }

void Bench::mark_fuzzy(uint64_t from, uint64_t to) { fuzzy_.push_back({from, to}); }

// ----------------------------------------------------------------------------
// Event loop
// ----------------------------------------------------------------------------
uint64_t Bench::edge_time(const Clock& clock, bool rising) const {
  if (rising) return clock.phase_fs + clock.count * clock.period_fs;
  return clock.phase_fs + (clock.count - 1) * clock.period_fs + clock.period_fs / 2;
}

void Bench::step() {
  // pick the earliest edge among all clocks
  int chosen = -1;
  uint64_t best = ~0ull;
  for (int index = 0; index <= NUM_PORTS; ++index) {
    const Clock& clock = index == 0 ? core_clock_ : rx_clock_[index - 1];
    const uint64_t time = edge_time(clock, !clock.high);
    if (time < best) {
      best = time;
      chosen = index;
    }
  }
  now_ps_ = best / 1000;
  now_fs_ = best;
  Clock& clock = chosen == 0 ? core_clock_ : rx_clock_[chosen - 1];

  if (clock.high) {
    clock.high = false;
    if (chosen == 0) {
      top_->i_clk = 0;
    } else {
      put_bits(top_->i_rx_clk, chosen - 1, 1, 0);
    }
    top_->eval();
    return;
  }

  if (chosen == 0) {
    pre_edge_core();
    top_->i_clk = 1;
  } else {
    pre_edge_rx(chosen - 1);
    put_bits(top_->i_rx_clk, chosen - 1, 1, 1);
  }
  clock.high = true;
  clock.count++;
  top_->eval();
  if (chosen == 0) {
    post_edge_core();
  } else {
    post_edge_rx(chosen - 1);
  }
  top_->eval();
}

void Bench::run_core(uint64_t cycles) {
  const uint64_t target = core_cycles_ + cycles;
  while (core_cycles_ < target) step();
}

void Bench::run_until(const std::function<bool()>& done, uint64_t limit) {
  const uint64_t target = core_cycles_ + limit;
  while (!done()) {
    if (core_cycles_ >= target) {
      fail("timeout: condition not reached within " + std::to_string(limit) + " core cycles");
      return;
    }
    step();
  }
}

bool Bench::traffic_idle() const {
  for (const PathState& state : paths_) {
    if (!state.queue.empty()) return false;
    for (const auto& lane : state.lanes) {
      if (!(lane.second && (lane.first == 0x07 || lane.first == 0x9C))) {
        if (lane.second) return false;
      }
    }
  }
  return true;
}

void Bench::quiesce(uint64_t extra) {
  run_until([this] { return traffic_idle(); }, 2000000);
  // let the words in the lines and the counter crossings settle
  run_core(extra);
}

// ----------------------------------------------------------------------------
// PCS hint
// ----------------------------------------------------------------------------
uint32_t Bench::hint_of(const PathState& state, uint64_t cycle, bool lane4) const {
  if (hint_source) return hint_source(state, cycle, lane4);
  if (random_hints) {
    const uint64_t key = (static_cast<uint64_t>(state.ingress) << 60) ^
                         (static_cast<uint64_t>(state.port) << 56) ^ cycle;
    return static_cast<uint32_t>(mix64(key ^ 0x5EED0000ull));
  }
  // RS-FEC codeword of 80 blocks: the delay depends on the block's place in it
  constexpr uint64_t NS = 65536;
  constexpr uint64_t BLOCK = 167772;  // 2.56 ns
  const uint64_t base = (state.ingress ? 180 : 120) * NS + state.port * 7 * NS + 0x1234;
  const uint64_t place = cycle % 80;
  const uint64_t wait = state.ingress ? (79 - place) : place;
  return static_cast<uint32_t>(base + wait * BLOCK + (lane4 ? BLOCK / 2 : 0));
}

// ----------------------------------------------------------------------------
// MAC model
// ----------------------------------------------------------------------------
void Bench::fill_lanes(PathState& state) {
  while (state.lanes.size() < 8) {
    if (!state.queue.empty()) {
      Send& next = state.queue.front();
      bool lane4;
      if (next.lane4 >= 0) {
        lane4 = next.lane4 != 0;
      } else {
        switch (state.plan.lane) {
          case Lane::ZERO: lane4 = false; break;
          case Lane::FOUR: lane4 = true; break;
          case Lane::ALTERNATE: lane4 = (state.alternate++ & 1) != 0; break;
          default: lane4 = (rng() & 1) != 0; break;
        }
        next.lane4 = lane4 ? 1 : 0;
        if (state.plan.random_gap > 0) {
          next.extra_gap += std::uniform_int_distribution<int>(0, state.plan.random_gap)(rng);
        }
      }

      // frame plus preamble plus gap is at least ten words, the gap at least the plan's minimum
      int64_t earliest = state.last_term + state.plan.min_gap + next.extra_gap;
      if (!next.close) earliest = std::max(earliest, state.last_start + 80);
      earliest = std::max(earliest, state.position);
      int64_t target = (earliest + 3) & ~int64_t{3};
      if (((target & 7) == 4) != lane4) target += 4;

      if (state.position < target) {
        const bool ordered = (state.position & 3) == 0 && target - state.position >= 4 &&
                             state.position - state.last_term >= 4 &&
                             state.plan.ordered_set_rate > 0.0 &&
                             std::uniform_real_distribution<double>(0, 1)(rng) <
                                 state.plan.ordered_set_rate;
        if (ordered) {
          state.lanes.push_back({0x9C, true});
          for (int k = 0; k < 3; ++k) state.lanes.push_back({static_cast<uint8_t>(rng()), false});
          state.position += 4;
        } else {
          state.lanes.push_back({0x07, true});
          state.position += 1;
        }
        continue;
      }

      // the start is placed now
      if (next.patch) next.patch(next, static_cast<uint64_t>(target / 8) - state.cycle);
      state.last_start = target;
      state.lanes.push_back({0xFB, true});
      for (int k = 0; k < 6; ++k) state.lanes.push_back({0x55, false});
      state.lanes.push_back({0xD5, false});
      const std::vector<uint8_t>& bytes = next.frame.bytes;
      size_t length = bytes.size();
      for (size_t k = 0; k < length; ++k) {
        if (static_cast<int>(k) == next.inject_offset) {
          state.lanes.push_back({next.inject_char, true});
          if (next.inject_char == 0xFD) {
            length = k;
            break;
          }
          continue;
        }
        state.lanes.push_back({bytes[k], false});
      }
      const bool terminated_early = next.inject_offset >= 0 && next.inject_char == 0xFD &&
                                    static_cast<size_t>(next.inject_offset) < bytes.size();
      if (!terminated_early) state.lanes.push_back({0xFD, true});
      state.position = target + 8 + static_cast<int64_t>(length) + 1;
      state.last_term = state.position - 1;
      state.sends.push_back(next);
      state.queue.pop_front();
      continue;
    }

    const bool ordered = (state.position & 3) == 0 && state.position - state.last_term >= 4 &&
                         state.plan.ordered_set_rate > 0.0 &&
                         std::uniform_real_distribution<double>(0, 1)(rng) <
                             state.plan.ordered_set_rate;
    if (ordered) {
      state.lanes.push_back({0x9C, true});
      for (int k = 0; k < 3; ++k) state.lanes.push_back({static_cast<uint8_t>(rng()), false});
      state.position += 4;
    } else {
      state.lanes.push_back({0x07, true});
      state.position += 1;
    }
  }
}

Word Bench::next_word(PathState& state) {
  fill_lanes(state);
  Word word;
  word.data = 0;
  word.ctrl = 0;
  for (int lane = 0; lane < 8; ++lane) {
    const auto entry = state.lanes.front();
    state.lanes.pop_front();
    word.data |= static_cast<uint64_t>(entry.first) << (8 * lane);
    if (entry.second) word.ctrl |= static_cast<uint8_t>(1u << lane);
  }
  return word;
}

// drives the word and hint of the path's next cycle
void Bench::drive_path(PathState& state) {
  state.current = next_word(state);
  bool lane4 = false;
  const bool start = start_lane(state.current, &lane4);
  state.current_send = start ? static_cast<int>(state.starts_driven++) : -1;
  if (state.ingress) {
    state.hint = hint_of(state, state.cycle, start && lane4);
  } else {
    state.hint = hint_of(state, state.cycle, state.pending_hint && state.pending_lane4);
  }

  const int port = state.port;
  if (state.ingress) {
    put_bits(top_->i_rx_pcs_data, 64 * port, 64, state.current.data);
    put_bits(top_->i_rx_pcs_ctrl, 8 * port, 8, state.current.ctrl);
    put_bits(top_->i_rx_pcs_hint, 32 * port, 32, state.hint);
  } else {
    put_bits(top_->i_tx_mac_data, 64 * port, 64, state.current.data);
    put_bits(top_->i_tx_mac_ctrl, 8 * port, 8, state.current.ctrl);
    put_bits(top_->i_tx_pcs_hint, 32 * port, 32, state.hint);
  }
}

Word Bench::read_out(const PathState& state) const {
  Word word;
  if (state.ingress) {
    word.data = get_bits(top_->o_rx_mac_data, 64 * state.port, 64);
    word.ctrl = static_cast<uint8_t>(get_bits(top_->o_rx_mac_ctrl, 8 * state.port, 8));
  } else {
    word.data = get_bits(top_->o_tx_pcs_data, 64 * state.port, 64);
    word.ctrl = static_cast<uint8_t>(get_bits(top_->o_tx_pcs_ctrl, 8 * state.port, 8));
  }
  return word;
}

// ----------------------------------------------------------------------------
// Stream recording
// ----------------------------------------------------------------------------
void Bench::record(PathState& state, bool rst_high, const Word& out) {
  if (rst_high) {
    if (!state.open) {
      state.segments.emplace_back();
      state.segments.back().epoch = state.ingress ? -1 : static_cast<int>(epochs_.size()) - 1;
      state.open = true;
    }
    Segment& segment = state.segments.back();
    bool lane4 = false;
    if (start_lane(state.current, &lane4) && state.current_send >= 0) {
      const size_t send_id = static_cast<size_t>(state.current_send);
      segment.starts.push_back(
          StartInfo{segment.in.size(), state.sends[send_id].frame.name, lane4, send_id});
    }
    segment.in.push_back(state.current);
    segment.out.push_back(out);
    segment.hint.push_back(state.hint);
    segment.time.push_back(now_ps_);
    segment.time_fs.push_back(now_fs_);
    state.reset_first = true;
    return;
  }
  // the first reset cycle shows what the line held before the reset edge
  const bool first = state.reset_first;
  state.reset_first = false;
  if (state.open) {
    Segment& segment = state.segments.back();
    segment.cut = true;
    segment.has_reset_out = true;
    segment.reset_out = out;
    state.open = false;
    return;
  }
  if (!first && !is_idle(out)) {
    char text[160];
    std::snprintf(text, sizeof(text), "%s: output during reset at %llu ps is %s, expected idle",
                  state.name.c_str(), static_cast<unsigned long long>(now_ps_),
                  hex_word(out).c_str());
    fail(text);
  }
}

void Bench::pre_edge_core() {
  // a new epoch begins at the first edge that samples the reset high
  if (core_rst_high_ && (epochs_.empty() || phc_n_ == 0)) {
    if (epochs_.empty() || !epochs_.back().res.empty()) epochs_.emplace_back();
  }

  for (int port = 0; port < NUM_PORTS; ++port) {
    PathState& state = path(false, port);
    const Word out = read_out(state);
    record(state, core_rst_high_, out);
    bool lane4 = false;
    state.pending_hint = core_rst_high_ && start_lane(out, &lane4);
    state.pending_lane4 = lane4;
  }

  if (apb_state_ == Apb::ACCESS) {
    const bool ready = top_->o_pready != 0;
    if (ready) {
      apb_complete(top_->o_prdata, top_->o_pslverr != 0);
    } else if (core_rst_high_) {
      // zero wait states outside reset
      fail("APB: PREADY low outside core reset at " + std::to_string(now_ps_) + " ps");
    }
  }

  if (core_rst_high_) {
    CoreEpoch& epoch = epochs_.back();
    epoch.res.push_back(phc_.res(phc_n_));
    epoch.tod.push_back(phc_.tod(phc_n_));
    epoch.time.push_back(now_ps_);
    epoch.time_fs.push_back(now_fs_);
    phc_n_++;
  } else if (phc_n_ != 0 || epochs_.empty()) {
    // entering reset
    phc_.reset();
    phc_n_ = 0;
    shadow_tx_ = Settings{};
    shadow_rx_ = Settings{};
    for (int port = 0; port < NUM_PORTS; ++port) {
      settings_change(false, port, now_ps_, true, Settings{});
      settings_change(true, port, now_ps_, false, Settings{});
    }
    last_read_time_.assign(NUM_PORTS * 3, now_ps_);
    last_read_value_.assign(NUM_PORTS * 3, 0);
    if (epochs_.empty()) epochs_.emplace_back();
  }

  for (const auto& monitor : core_monitors) monitor();
}

void Bench::post_edge_core() {
  core_cycles_++;
  const bool was_high = core_rst_high_;
  if (core_reset_left_ > 0) {
    core_reset_left_--;
    core_rst_high_ = false;
  } else {
    core_rst_high_ = true;
  }
  if (was_high && !core_rst_high_) core_resets_.push_back(Span{now_fs_, ~0ull});
  if (!was_high && core_rst_high_) core_resets_.back().end = now_fs_;
  if (was_high && !core_rst_high_ && core_cycles_ > 1 && !traffic_idle()) cover::hit("reset.core.mid_traffic");
  if (!was_high && core_rst_high_ && core_cycles_ > 16 && apb_state_ != Apb::IDLE) {
    cover::hit("reset.core.access_first_cycle");
  }
  top_->i_rst_n = core_rst_high_ ? 1 : 0;

  for (int port = 0; port < NUM_PORTS; ++port) {
    PathState& state = path(false, port);
    state.cycle++;
    drive_path(state);
  }

  // APB phases
  switch (apb_state_) {
    case Apb::IDLE:
      top_->i_psel = 0;
      top_->i_penable = 0;
      break;
    case Apb::REQUEST:
      top_->i_psel = 1;
      top_->i_penable = 0;
      top_->i_pwrite = apb_write_ ? 1 : 0;
      top_->i_paddr = apb_addr_;
      top_->i_pwdata = apb_wdata_;
      top_->i_pstrb = apb_strb_;
      top_->i_pprot = static_cast<uint8_t>(rng() & 7);
      apb_state_ = Apb::SETUP;
      break;
    case Apb::SETUP:
      top_->i_penable = 1;
      apb_state_ = Apb::ACCESS;
      break;
    case Apb::ACCESS:
      break;
  }
}

void Bench::pre_edge_rx(int port) {
  PathState& state = path(true, port);
  record(state, rx_rst_high_[port], read_out(state));
}

void Bench::post_edge_rx(int port) {
  PathState& state = path(true, port);
  const bool was_high = rx_rst_high_[port];
  if (rx_reset_left_[port] > 0) {
    rx_reset_left_[port]--;
    if (rx_rst_high_[port]) settings_change(true, port, now_ps_, false, Settings{});
    rx_rst_high_[port] = false;
  } else {
    rx_rst_high_[port] = true;
  }
  put_bits(top_->i_rx_rst_n, port, 1, rx_rst_high_[port] ? 1 : 0);
  if (was_high && !rx_rst_high_[port]) rx_resets_[port].push_back(Span{now_fs_, ~0ull});
  if (!was_high && rx_rst_high_[port]) rx_resets_[port].back().end = now_fs_;
  if (was_high && !rx_rst_high_[port] && (state.open || !state.queue.empty())) {
    cover::hit("reset.rx.mid_traffic");
  }
  state.cycle++;
  drive_path(state);
  const bool start_word = ((state.current.ctrl & 0x01) && (state.current.data & 0xFF) == 0xFB) ||
                          ((state.current.ctrl & 0x10) && ((state.current.data >> 32) & 0xFF) == 0xFB);
  if (!was_high && rx_rst_high_[port] && state.cycle > 16 && start_word) cover::hit("reset.rx.start_first_cycle");
}

// ----------------------------------------------------------------------------
// Time outputs, event inputs and interrupt
// ----------------------------------------------------------------------------
void Bench::set_event(int input, bool level) { put_bits(top_->i_event, input, 1, level ? 1 : 0); }

bool Bench::pps_out() const { return top_->o_pps != 0; }

bool Bench::strobe_out() const { return top_->o_strobe != 0; }

bool Bench::irq_out() const { return top_->o_irq != 0; }

// ----------------------------------------------------------------------------
// APB driver
// ----------------------------------------------------------------------------
void Bench::apb_complete(uint32_t rdata, bool err) {
  apb_rdata_ = rdata;
  apb_err_ = err;
  apb_done_ = true;
  apb_state_ = Apb::IDLE;
  const uint64_t cycle = phc_n_;
  const uint32_t offset = apb_addr_ & 0xFFC;
  cover_access(offset, apb_write_, rdata, err);

  // a new increment or new follower settings end the steady state of the followers
  const bool time_change = offset == REG_PHC_INCR_NS || (offset >= REG_TF_GAIN && offset <= REG_TF_LOCK_COUNT);
  if (apb_write_ && !err && time_change) time_changes_fs_.push_back(now_fs_);

  // the time-of-day model takes every access to its window in cycle order
  if (offset >= 0x100 && offset < 0x140) {
    if (apb_write_) {
      const bool ok = phc_.write(cycle, offset, apb_wdata_ & 0xFFFFFFFF);
      if (apb_strb_ == 0xF && ok == err) {
        char text[200];
        std::snprintf(text, sizeof(text),
                      "APB write 0x%03x <- 0x%08x in PHC cycle %llu: PSLVERR %d, expected %d",
                      offset, apb_wdata_, static_cast<unsigned long long>(cycle), err, !ok);
        fail(text);
      }
    } else {
      bool expect_err = false;
      const uint32_t expected = phc_.read(cycle, offset, &expect_err);
      if (expected != rdata || expect_err != err) {
        char text[200];
        std::snprintf(text, sizeof(text),
                      "APB read 0x%03x in PHC cycle %llu: got 0x%08x err %d, expected 0x%08x err %d",
                      offset, static_cast<unsigned long long>(cycle), rdata, err, expected,
                      expect_err);
        fail(text);
      }
    }
  }

  // a run goes on with the next setup phase in the cycle after this access phase
  if (apb_run_out_) {
    apb_run_out_->push_back(ApbRead{apb_addr_, rdata, err, now_fs_});
    if (!apb_write_run_.empty()) {
      apb_addr_ = apb_write_run_.front().first;
      apb_wdata_ = apb_write_run_.front().second;
      apb_write_run_.pop_front();
      apb_done_ = false;
      apb_state_ = Apb::REQUEST;
    } else if (!apb_run_.empty()) {
      apb_write_ = false;
      apb_wdata_ = 0;
      apb_strb_ = 0;
      apb_addr_ = apb_run_.front();
      apb_run_.pop_front();
      apb_done_ = false;
      apb_state_ = Apb::REQUEST;
    }
  }
}

uint32_t Bench::read(uint32_t addr, bool* err) {
  apb_write_ = false;
  apb_addr_ = addr;
  apb_strb_ = 0;
  apb_wdata_ = 0;
  apb_done_ = false;
  apb_state_ = Apb::REQUEST;
  while (!apb_done_) step();
  if (err) *err = apb_err_;
  return apb_rdata_;
}

std::vector<ApbRead> Bench::read_run(const std::vector<uint32_t>& addresses) {
  std::vector<ApbRead> results;
  if (addresses.empty()) return results;
  apb_run_.assign(addresses.begin() + 1, addresses.end());
  apb_run_out_ = &results;
  read(addresses.front());
  apb_run_out_ = nullptr;
  return results;
}

std::vector<ApbRead> Bench::write_run(const std::vector<std::pair<uint32_t, uint32_t>>& writes) {
  std::vector<ApbRead> results;
  if (writes.empty()) return results;
  apb_write_run_.assign(writes.begin() + 1, writes.end());
  apb_run_out_ = &results;
  write(writes.front().first, writes.front().second);
  apb_run_out_ = nullptr;
  return results;
}

std::vector<ApbRead> Bench::write_read_run(const std::vector<std::pair<uint32_t, uint32_t>>& writes,
                                           const std::vector<uint32_t>& addresses) {
  std::vector<ApbRead> results;
  if (writes.empty()) return read_run(addresses);
  apb_write_run_.assign(writes.begin() + 1, writes.end());
  apb_run_.assign(addresses.begin(), addresses.end());
  apb_run_out_ = &results;
  write(writes.front().first, writes.front().second);
  apb_run_out_ = nullptr;
  return results;
}

bool Bench::write(uint32_t addr, uint32_t value, uint32_t strb) {
  apb_write_ = true;
  apb_addr_ = addr;
  apb_wdata_ = value;
  apb_strb_ = strb;
  apb_done_ = false;
  apb_state_ = Apb::REQUEST;
  while (!apb_done_) step();
  return !apb_err_;
}

void Bench::expect_read(uint32_t addr, uint32_t value, const std::string& what) {
  bool err = false;
  const uint32_t got = read(addr, &err);
  if (got != value || err) {
    char text[240];
    std::snprintf(text, sizeof(text), "%s: read 0x%03x returned 0x%08x PSLVERR %d, expected 0x%08x",
                  what.c_str(), addr, got, err, value);
    fail(text);
  }
}

void Bench::expect_write(uint32_t addr, uint32_t value, bool ok, const std::string& what,
                         uint32_t strb) {
  const bool got = write(addr, value, strb);
  if (got != ok) {
    char text[240];
    std::snprintf(text, sizeof(text), "%s: write 0x%03x <- 0x%08x strobe %x gave PSLVERR %d, expected %d",
                  what.c_str(), addr, value, strb, !got, !ok);
    fail(text);
  }
}

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
uint32_t pack_actions(const agr_model::Action actions[4]) {
  uint32_t value = 0;
  for (int type = 0; type < 4; ++type) {
    const uint32_t nibble = (actions[type].enqueue ? 8u : 0u) |
                            (static_cast<uint32_t>(actions[type].op & 3) << 1) |
                            (actions[type].asym ? 1u : 0u);
    value |= nibble << (4 * type);
  }
  return value;
}

Settings make_settings(uint32_t latency, int32_t asym, int op, bool asym_bit, bool queue) {
  Settings settings;
  settings.latency = latency;
  settings.asym = asym;
  for (auto& action : settings.actions) {
    action.op = op;
    action.asym = asym_bit;
    action.enqueue = queue;
  }
  return settings;
}

Settings per_type(uint32_t latency, int32_t asym, std::initializer_list<int> ops, uint32_t asym_bits,
                  uint32_t queue_bits) {
  Settings settings;
  settings.latency = latency;
  settings.asym = asym;
  int type = 0;
  for (int op : ops) {
    settings.actions[type].op = op;
    settings.actions[type].asym = (asym_bits >> type) & 1;
    settings.actions[type].enqueue = (queue_bits >> type) & 1;
    type++;
  }
  return settings;
}

void Bench::settings_change(bool ingress, int port, uint64_t time, bool valid,
                            const Settings& settings) {
  history_[(ingress ? NUM_PORTS : 0) + port].push_back(SettingsChange{time, valid, settings});
}

void Bench::write_shadow(int port, const Settings& tx, const Settings& rx) {
  const std::string what = "shadow for port " + std::to_string(port);
  expect_write(REG_SET_PORT, static_cast<uint32_t>(port), true, what);
  expect_write(REG_SET_TX_LATENCY, tx.latency & 0xFFFFFF, true, what);
  expect_write(REG_SET_RX_LATENCY, rx.latency & 0xFFFFFF, true, what);
  expect_write(REG_SET_ASYMMETRY, static_cast<uint32_t>(tx.asym) & 0x0FFFFFFF, true, what);
  expect_write(REG_SET_TX_ACTIONS, pack_actions(tx.actions), true, what);
  expect_write(REG_SET_RX_ACTIONS, pack_actions(rx.actions), true, what);
}

bool Bench::commit(int port, const Settings& tx, const Settings& rx, bool expect_rx) {
  write_shadow(port, tx, rx);
  return commit_go(port, tx, rx, expect_rx);
}

bool Bench::commit_go(int port, const Settings& tx, const Settings& rx, bool expect_rx) {
  expect_write(REG_SET_COMMIT, 1, true, "commit port " + std::to_string(port));
  // the egress set is written at the edge that completes the GO access
  settings_change(false, port, now_ps_, true, tx);
  return commit_wait(port, tx, rx, expect_rx, now_ps_);
}

bool Bench::commit_wait(int port, const Settings& tx, const Settings& rx, bool expect_rx, uint64_t go_ps) {
  const std::string what = "commit port " + std::to_string(port);
  Settings rx_full = rx;
  rx_full.asym = tx.asym;
  const uint64_t started = go_ps;
  settings_change(true, port, go_ps, true, rx_full);

  uint32_t status = 1;
  for (int poll = 0; poll < 400 && (status & 1); ++poll) status = read(REG_SET_COMMIT);
  if (status & 1) {
    fail(what + ": SET_COMMIT.BUSY still set after 400 polls");
    return false;
  }
  const uint32_t port_status = read(REG_PORT_STATUS);
  const bool valid = (port_status >> (16 + port)) & 1;
  if (expect_rx && !valid) {
    char text[200];
    std::snprintf(text, sizeof(text),
                  "%s: PORT_STATUS 0x%08x after the commit, expected RX_VALID[%d] set", what.c_str(),
                  port_status, port);
    fail(text);
  }
  settings_change(true, port, now_ps_, valid, rx_full);
  fuzzy_.push_back({started, now_ps_});
  return valid;
}

// ----------------------------------------------------------------------------
// Counters
// ----------------------------------------------------------------------------
void Bench::read_counters() {
  for (int port = 0; port < NUM_PORTS; ++port) {
    for (int kind = 0; kind < 3; ++kind) {
      bool err = false;
      const uint32_t value = read(counter_reg(port, kind), &err);
      if (err) fail("counter read of port " + std::to_string(port) + " gave PSLVERR");
      const size_t key = static_cast<size_t>(port * 3 + kind);
      CounterRead entry{now_ps_, port, kind, value, last_read_time_[key], last_read_value_[key]};
      counter_reads_.push_back(entry);
      last_read_time_[key] = now_ps_;
      last_read_value_[key] = value;
    }
  }
}

void Bench::fail(const std::string& text) {
  if (failures_.size() < 200) failures_.push_back(Failure{text});
}

// ----------------------------------------------------------------------------
// Formatting
// ----------------------------------------------------------------------------
std::string hex_word(const Word& word) {
  char text[48];
  std::snprintf(text, sizeof(text), "%02x:%016llx", word.ctrl,
                static_cast<unsigned long long>(word.data));
  return text;
}

}  // namespace bench
