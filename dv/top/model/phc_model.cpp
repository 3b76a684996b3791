// ============================================================================
// phc_model.cpp: time-of-day clock and residence counter
// ============================================================================
#include <algorithm>

#include "agr_model.h"

namespace agr_model {

namespace {

// ============================================================================
// Register map
// ============================================================================
constexpr uint32_t PHC_BASE = 0x100;
constexpr uint32_t PHC_SPAN = 0x40;
constexpr uint32_t PHC_CMD = 0x100;
constexpr uint32_t PHC_STATUS = 0x104;
constexpr uint32_t PHC_INCR_FRAC = 0x108;
constexpr uint32_t PHC_INCR_NS = 0x10C;
constexpr uint32_t PHC_SEC_HI = 0x110;
constexpr uint32_t PHC_SEC_LO = 0x114;
constexpr uint32_t PHC_NSEC = 0x118;
constexpr uint32_t PHC_RES_HI = 0x11C;
constexpr uint32_t PHC_RES_LO = 0x120;
constexpr uint32_t PHC_SLEW_TOTAL = 0x124;
constexpr uint32_t PHC_SLEW_RATE = 0x128;

constexpr uint32_t CMD_CAPTURE = 1u << 0;
constexpr uint32_t CMD_LOAD = 1u << 1;
constexpr uint32_t CMD_STEP = 1u << 2;
constexpr uint32_t CMD_SLEW = 1u << 3;
constexpr uint32_t CMD_MASK = 0xF;

// ============================================================================
// Time formats
// ============================================================================
using i128 = __int128;
using u128 = unsigned __int128;

constexpr uint64_t NSEC_PER_SEC = 1000000000ull;
constexpr uint64_t SEC_MASK = (1ull << 48) - 1;
constexpr uint32_t NSEC_MASK = (1u << 30) - 1;
constexpr uint32_t SLEW_RATE_MASK = 0x7FFFFFFFu;
constexpr uint32_t INCR_NS_MASK = 0x3;
constexpr uint32_t INCR_NS_RESET = 2;
constexpr uint32_t INCR_FRAC_RESET = 0x8F5C28F6u;
constexpr int RES_BITS = 80;
constexpr uint64_t STEP_SPACING = 64;
constexpr uint64_t STEP_DELAY = 2;

const i128 UNITS_PER_SEC = static_cast<i128>(NSEC_PER_SEC) << 32;
const u128 RES_MASK = (static_cast<u128>(1) << RES_BITS) - 1;

enum Pending { PENDING_NONE, PENDING_LOAD, PENDING_STEP };

// Time of day as one signed count of 2^-32 ns, seconds wrapped to 48 bits
i128 tod_units(const Tod& tod) {
  return static_cast<i128>(tod.sec) * UNITS_PER_SEC + (static_cast<i128>(tod.nsec) << 32) + tod.frac;
}

Tod tod_from_units(i128 units) {
  i128 sec = units / UNITS_PER_SEC;
  i128 rest = units % UNITS_PER_SEC;
  if (rest < 0) {
    rest += UNITS_PER_SEC;
    sec -= 1;
  }
  Tod tod;
  tod.sec = static_cast<uint64_t>(sec) & SEC_MASK;
  tod.nsec = static_cast<uint32_t>(rest >> 32);
  tod.frac = static_cast<uint32_t>(rest & 0xFFFFFFFFu);
  return tod;
}

}  // namespace

// ============================================================================
// State
// ============================================================================
struct Phc::State {
  uint64_t cycle = 0;

  // Clocks
  Tod tod;
  u128 res = 0;  // 80-bit counter, 2^-32 ns
  uint32_t incr_ns = INCR_NS_RESET;
  uint32_t incr_frac = INCR_FRAC_RESET;
  uint32_t staged_frac = INCR_FRAC_RESET;

  // Shadows
  uint64_t shadow_sec = 0;
  uint32_t shadow_nsec = 0;
  uint64_t captured_res = 0;

  // Load and step
  Pending pending = PENDING_NONE;
  uint64_t effect_edge = 0;  // edge at which the pending command takes effect
  bool any_effect = false;
  uint64_t last_effect = 0;
  uint32_t epoch = 0;

  // Slew
  uint32_t slew_total = 0;
  uint32_t slew_rate = 0;
  i128 slew_remaining = 0;  // 2^-32 ns, signed

  // Write that completes at the end of the current cycle
  bool write_due = false;
  uint32_t write_offset = 0;
  uint32_t write_value = 0;

  i128 increment() const { return (static_cast<i128>(incr_ns) << 32) | incr_frac; }

  // One rising edge: cycle -> cycle + 1
  void edge() {
    const uint64_t number = cycle + 1;
    const Tod before = tod;
    const u128 res_before = res;

    // Slew amount of this edge; a load edge takes it from the remainder without adding it
    i128 amount = 0;
    const bool load_now = pending == PENDING_LOAD && effect_edge == number;
    const bool step_now = pending == PENDING_STEP && effect_edge == number;
    if (slew_remaining != 0) {
      const i128 magnitude = slew_remaining < 0 ? -slew_remaining : slew_remaining;
      const i128 size = std::min<i128>(magnitude, slew_rate);
      amount = slew_remaining < 0 ? -size : size;
      slew_remaining -= amount;
    }

    // Time of day
    if (load_now) {
      tod.sec = shadow_sec;
      tod.nsec = shadow_nsec;
      tod.frac = 0;
    } else {
      i128 units = tod_units(tod) + increment() + amount;
      if (step_now) {
        const i128 step_sec = static_cast<int64_t>(shadow_sec << 16) >> 16;
        units += step_sec * UNITS_PER_SEC + (static_cast<i128>(shadow_nsec) << 32);
      }
      tod = tod_from_units(units);
    }
    res = (res + static_cast<u128>(increment())) & RES_MASK;

    if (load_now || step_now) {
      pending = PENDING_NONE;
      any_effect = true;
      last_effect = number;
      epoch = (epoch + 1) & 3;
    }

    // Register write completing at this edge
    if (write_due) {
      write_due = false;
      apply(number, before, res_before);
    }
    cycle = number;
  }

  void apply(uint64_t number, const Tod& before, u128 res_before) {
    switch (write_offset) {
      case PHC_CMD:
        if (write_value & CMD_CAPTURE) {
          shadow_sec = before.sec;
          shadow_nsec = before.nsec;
          captured_res = static_cast<uint64_t>(res_before >> 16);
        }
        if (write_value & (CMD_LOAD | CMD_STEP)) {
          pending = (write_value & CMD_LOAD) ? PENDING_LOAD : PENDING_STEP;
          effect_edge = number + STEP_DELAY;
          if (any_effect) effect_edge = std::max(effect_edge, last_effect + STEP_SPACING);
        }
        if (write_value & CMD_SLEW) {
          slew_remaining = static_cast<i128>(static_cast<int32_t>(slew_total)) * (static_cast<i128>(1) << 32);
        }
        break;
      case PHC_INCR_FRAC:
        staged_frac = write_value;
        break;
      case PHC_INCR_NS:
        incr_ns = write_value & INCR_NS_MASK;
        incr_frac = staged_frac;
        break;
      case PHC_SEC_HI:
        shadow_sec = (shadow_sec & 0xFFFFFFFFull) | (static_cast<uint64_t>(write_value & 0xFFFF) << 32);
        break;
      case PHC_SEC_LO:
        shadow_sec = (shadow_sec & ~0xFFFFFFFFull) | write_value;
        break;
      case PHC_NSEC:
        shadow_nsec = write_value & NSEC_MASK;
        break;
      case PHC_SLEW_TOTAL:
        slew_total = write_value;
        break;
      case PHC_SLEW_RATE:
        slew_rate = write_value & SLEW_RATE_MASK;
        break;
      default:
        break;
    }
  }

  // Advance to cycle n, jumping over edges at which nothing but the increment happens
  void advance(uint64_t n) {
    while (cycle < n) {
      if (!write_due && slew_remaining == 0) {
        uint64_t target = n;
        if (pending != PENDING_NONE) target = std::min(target, effect_edge - 1);
        if (target > cycle) {
          const u128 count = target - cycle;
          tod = tod_from_units(tod_units(tod) + static_cast<i128>(count) * increment());
          res = (res + count * static_cast<u128>(increment())) & RES_MASK;
          cycle = target;
          continue;
        }
      }
      edge();
    }
  }

  static uint32_t normalize(uint32_t offset) {
    offset &= 0xFFCu;
    return offset < PHC_SPAN ? offset + PHC_BASE : offset;
  }

  static bool mapped(uint32_t offset) { return offset >= PHC_CMD && offset <= PHC_SLEW_RATE; }
};

// ============================================================================
// Interface
// ============================================================================
Phc::Phc() : state_(new State) {}
Phc::~Phc() = default;
Phc::Phc(Phc&&) noexcept = default;
Phc& Phc::operator=(Phc&&) noexcept = default;

void Phc::reset() { *state_ = State{}; }

bool Phc::write(uint64_t n, uint32_t offset, uint32_t value) {
  State& s = *state_;
  s.advance(n);
  offset = State::normalize(offset);
  if (!State::mapped(offset)) return false;

  // Refusals
  const bool pending = s.pending != PENDING_NONE;
  if (offset == PHC_CMD) {
    const uint32_t command = value & CMD_MASK;
    if (command & (command - 1)) return false;
    if ((command & (CMD_LOAD | CMD_STEP | CMD_CAPTURE)) && pending) return false;
    if ((command & (CMD_LOAD | CMD_STEP)) && s.shadow_nsec >= NSEC_PER_SEC) return false;
    value = command;
  }
  if ((offset == PHC_SEC_HI || offset == PHC_SEC_LO || offset == PHC_NSEC) && pending) return false;
  if (offset == PHC_INCR_NS && (value & INCR_NS_MASK) == 0) return false;

  s.write_due = true;
  s.write_offset = offset;
  s.write_value = value;
  return true;
}

uint32_t Phc::read(uint64_t n, uint32_t offset, bool* err) {
  State& s = *state_;
  s.advance(n);
  offset = State::normalize(offset);
  if (err) *err = !State::mapped(offset);
  switch (offset) {
    case PHC_STATUS:
      return (s.pending != PENDING_NONE ? 1u : 0u) | (s.slew_remaining != 0 ? 2u : 0u) | (s.epoch << 4);
    case PHC_INCR_FRAC:
      return s.staged_frac;
    case PHC_INCR_NS:
      return s.incr_ns;
    case PHC_SEC_HI:
      return static_cast<uint32_t>(s.shadow_sec >> 32);
    case PHC_SEC_LO:
      return static_cast<uint32_t>(s.shadow_sec);
    case PHC_NSEC:
      return s.shadow_nsec;
    case PHC_RES_HI:
      return static_cast<uint32_t>(s.captured_res >> 32);
    case PHC_RES_LO:
      return static_cast<uint32_t>(s.captured_res);
    case PHC_SLEW_TOTAL:
      return s.slew_total;
    case PHC_SLEW_RATE:
      return s.slew_rate;
    default:
      return 0;
  }
}

uint64_t Phc::res(uint64_t n) {
  state_->advance(n);
  return static_cast<uint64_t>(state_->res >> 16);
}

Tod Phc::tod(uint64_t n) {
  state_->advance(n);
  return state_->tod;
}

}  // namespace agr_model
