// ============================================================================
// tests_meet.cpp: requests that meet on one register, hold or cycle
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "bench.h"
#include "steps.h"
#include "tsq_model.h"

using namespace bench;
using namespace steps;
using agr_model::Timeline;
using agr_model::TsqTag;
using agr_model::Units;

namespace {

constexpr int64_t CORE_PS = static_cast<int64_t>(CORE_PERIOD_FS / 1000);
constexpr size_t NONE = ~size_t{0};

// core cycles from one core edge to another, negative when to comes first
int cycles_between(uint64_t from_ps, uint64_t to_ps) {
  const int64_t span = static_cast<int64_t>(to_ps) - static_cast<int64_t>(from_ps);
  return static_cast<int>(span >= 0 ? span / CORE_PS : -((-span + CORE_PS - 1) / CORE_PS));
}

// core cycle whose ending edge is at time_fs, in the current core epoch
size_t cycle_at(Bench& b, uint64_t time_fs) {
  const std::vector<uint64_t>& edges = b.epochs().back().time_fs;
  const auto found = std::lower_bound(edges.begin(), edges.end(), time_fs);
  if (found == edges.end() || *found != time_fs) return NONE;
  return static_cast<size_t>(found - edges.begin());
}

// ----------------------------------------------------------------------------
// Common steps
// ----------------------------------------------------------------------------
size_t send_frame(Bench& b, bool ingress, int port, const Frame& frame, int lane4 = 0) {
  PathState& path = b.path(ingress, port);
  Send send;
  send.frame = frame;
  send.lane4 = lane4;
  b.send(ingress, port, send);
  return path.sends.size() + path.queue.size() - 1;
}

// queues a frame and runs until its start word is driven, returning that path cycle
uint64_t start_now(Bench& b, bool ingress, int port, const Frame& frame, size_t* id) {
  PathState& path = b.path(ingress, port);
  *id = send_frame(b, ingress, port, frame);
  b.run_until([&] { return path.starts_driven > *id; }, 4000);
  return path.cycle;
}

struct Located {
  const Segment* segment = nullptr;
  size_t index = 0;
};

Located locate(Bench& b, bool ingress, int port, size_t send_id) {
  Located where;
  for (const Segment& segment : b.path(ingress, port).segments) {
    for (const StartInfo& start : segment.starts) {
      if (start.send_id != send_id) continue;
      where.segment = &segment;
      where.index = start.index;
    }
  }
  return where;
}

// edge that ends the sample cycle of an egress start, 0 when not recorded
uint64_t egress_sample_ps(Bench& b, const Located& where) {
  if (!where.segment || where.segment->epoch < 0) return 0;
  const CoreEpoch& epoch = b.epochs()[static_cast<size_t>(where.segment->epoch)];
  const size_t point = where.index + LATENCY;
  return point < epoch.time.size() ? epoch.time[point] : 0;
}

// bit k set when the model with candidates[k] gives the frame's output words
uint32_t matching(Bench& b, bool ingress, int port, size_t send_id, const std::vector<Settings>& candidates) {
  const Located where = locate(b, ingress, port, send_id);
  if (!where.segment) return 0;
  const Segment& segment = *where.segment;
  const PathState& path = b.path(ingress, port);
  const size_t length = path.sends[send_id].frame.bytes.size() / 8 + 4;
  if (where.index + LATENCY + length > segment.out.size()) return 0;
  const std::vector<Word> in(segment.in.begin() + static_cast<long>(where.index),
                             segment.in.begin() + static_cast<long>(where.index + length));
  uint32_t mask = 0;
  for (size_t choice = 0; choice < candidates.size(); ++choice) {
    auto sampler = [&](size_t) {
      agr_model::Sample point = b.frame_sample(path, segment, where.index);
      point.settings = candidates[choice];
      point.settings_valid = true;
      return point;
    };
    const auto result = agr_model::run_path_detail(ingress, in, sampler, MAX_VLAN).result;
    bool equal = result.out.size() == length;
    for (size_t k = 0; k < length && equal; ++k) {
      const Word& seen = segment.out[where.index + LATENCY + k];
      equal = seen.data == result.out[k].data && seen.ctrl == result.out[k].ctrl;
    }
    if (equal) mask |= 1u << choice;
  }
  return mask;
}

agr_model::Action unpack_action(uint32_t nibble) {
  return agr_model::Action{(nibble & 8) != 0, static_cast<int>((nibble >> 1) & 3), (nibble & 1) != 0};
}

int32_t sign28(uint32_t value) { return static_cast<int32_t>(value << 4) >> 4; }

// ----------------------------------------------------------------------------
// Queue entries of frames
// ----------------------------------------------------------------------------
struct Want {
  uint32_t tag = 0;
  uint32_t time = 0;
  bool ingress = false;
  int port = 0;
  size_t order = 0;        // place among the entries of its own source
  uint64_t start_ps = 0;
  std::string what;
};

// frames whose start entered after from_ps and whose action queues them; ingress frames are taken
// as sampled with the time valid, so the caller runs them on locked ports only
std::vector<Want> queued_frames(Bench& b, uint64_t from_ps) {
  std::vector<Want> list;
  for (int ingress = 0; ingress < 2; ++ingress) {
    for (int port = 0; port < NUM_PORTS; ++port) {
      PathState& path = b.path(ingress != 0, port);
      size_t order = 0;
      for (const Segment& segment : path.segments) {
        for (const StartInfo& start : segment.starts) {
          if (segment.time[start.index] <= from_ps) continue;
          const Frame& frame = path.sends[start.send_id].frame;
          const agr_model::PtpFields fields = agr_model::ptp_fields(frame.bytes, MAX_VLAN);
          if (!fields.found) continue;
          const agr_model::Sample sample = b.frame_sample(path, segment, start.index);
          if (!sample.settings_valid || !sample.settings.actions[fields.msg_type & 3].enqueue) continue;
          TsqTag tag;
          tag.port = port;
          tag.ingress = ingress != 0;
          tag.msg_type = fields.msg_type & 3;
          tag.domain = fields.domain;
          tag.seq_id = fields.seq_id;
          Want want;
          want.tag = agr_model::pack_tag(tag);
          want.ingress = ingress != 0;
          want.port = port;
          want.order = order++;
          want.start_ps = segment.time[start.index];
          if (!want.ingress) want.time = agr_model::egress_time_word(sample);
          want.what = path.name + " seq " + hex(static_cast<uint32_t>(fields.seq_id));
          list.push_back(want);
        }
      }
    }
  }
  return list;
}

struct Pop {
  uint32_t tag = 0, time = 0;
  size_t epoch = 0, cycle = 0;
};

// TSQ_TAG and TSQ_TIME back to back; false when the queue was empty
bool pop(Bench& b, std::vector<Pop>* pops) {
  const std::vector<ApbRead> reads = b.read_run({REG_TSQ_TAG, REG_TSQ_TIME});
  if (reads.size() != 2 || reads[0].err) return false;
  pops->push_back(Pop{reads[0].value, reads[1].value, b.epochs().size() - 1, b.phc_cycle() - 1});
  return true;
}

void drain(Bench& b, std::vector<Pop>* pops) {
  for (int count = 0; count < 2 * TSQ_DEPTH + 8 && pop(b, pops); ++count) {
  }
}

// The ingress time of a popped entry is known once the path checks have resolved the follower value.
void check_ingress_time(Bench& b, const Want& want, const Pop& seen, const std::string& what) {
  const int port = want.port;
  const uint64_t start_ps = want.start_ps;
  const Pop record = seen;
  b.final_checks.push_back([&b, port, start_ps, record, what] {
    const PathState& path = b.path(true, port);
    for (const Segment& segment : path.segments) {
      for (const StartInfo& start : segment.starts) {
        if (segment.time[start.index] != start_ps) continue;
        const agr_model::Sample sample = b.frame_sample(path, segment, start.index);
        const Timeline line = timeline(b, record.epoch);
        const double error = agr_model::time_word_error(
            record.time, agr_model::ingress_time(sample, line.tod(record.cycle), line.res(record.cycle)));
        if (std::abs(error) > INGRESS_TOLERANCE_NS) {
          char text[240];
          std::snprintf(text, sizeof(text), "%s: TSQ_TIME %s is %.3f ns from the ingress time of the frame",
                        what.c_str(), hex(record.time).c_str(), error);
          b.fail(text);
        }
      }
    }
  });
}

// Every popped entry must belong to one wanted frame, appear once, keep its source's order and carry
// the model's time; returns the number of wanted entries seen.
size_t match_pops(Bench& b, const std::vector<Want>& wants, const std::vector<Pop>& pops, const std::string& what) {
  std::map<uint32_t, size_t> by_tag;
  for (size_t k = 0; k < wants.size(); ++k) {
    if (!by_tag.emplace(wants[k].tag, k).second) b.fail(what + ": testbench: two frames with tag " + hex(wants[k].tag));
  }
  std::set<size_t> seen;
  std::map<int, size_t> last_order;
  for (size_t k = 0; k < pops.size(); ++k) {
    const Pop& record = pops[k];
    const std::string name = what + ", pop " + std::to_string(k + 1);
    const auto found = by_tag.find(record.tag & 0x7FFFFFFF);
    if (found == by_tag.end()) {
      b.fail(name + ": TSQ_TAG " + hex(record.tag) + " belongs to no queued frame");
      continue;
    }
    const Want& want = wants[found->second];
    if (!seen.insert(found->second).second) b.fail(name + ": " + want.what + " popped twice");
    if (record.tag >> 31) b.fail(name + ": STEP set on " + want.what + " with no load or step");
    if (!want.ingress && record.time != want.time) {
      b.fail(name + ": TSQ_TIME " + hex(record.time) + " for " + want.what + ", the model gives " + hex(want.time));
    }
    if (want.ingress) check_ingress_time(b, want, record, name + " (" + want.what + ")");
    const int source = (want.ingress ? 8 : 0) + want.port;
    const auto previous = last_order.find(source);
    if (previous != last_order.end() && previous->second >= want.order) {
      b.fail(name + ": " + want.what + " popped after a later frame of the same path");
    }
    last_order[source] = want.order;
  }
  return seen.size();
}

// ----------------------------------------------------------------------------
// Shadow writes around a commit
// ----------------------------------------------------------------------------
struct Shadow {
  int port = 0;
  Settings tx, rx;
};

void apply(Shadow& shadow, uint32_t reg, uint32_t value) {
  switch (reg) {
    case REG_SET_PORT: shadow.port = static_cast<int>(value & 7); break;
    case REG_SET_TX_LATENCY: shadow.tx.latency = value & LATENCY_MASK; break;
    case REG_SET_RX_LATENCY: shadow.rx.latency = value & LATENCY_MASK; break;
    case REG_SET_ASYMMETRY: shadow.tx.asym = shadow.rx.asym = sign28(value & ASYMMETRY_MASK); break;
    case REG_SET_TX_ACTIONS:
      for (int type = 0; type < 4; ++type) shadow.tx.actions[type] = unpack_action(value >> (4 * type));
      break;
    case REG_SET_RX_ACTIONS:
      for (int type = 0; type < 4; ++type) shadow.rx.actions[type] = unpack_action(value >> (4 * type));
      break;
    default: break;
  }
}

uint32_t read_value(const Shadow& shadow, uint32_t reg) {
  switch (reg) {
    case REG_SET_PORT: return static_cast<uint32_t>(shadow.port);
    case REG_SET_TX_LATENCY: return shadow.tx.latency;
    case REG_SET_RX_LATENCY: return shadow.rx.latency;
    case REG_SET_ASYMMETRY: return static_cast<uint32_t>(shadow.tx.asym);
    case REG_SET_TX_ACTIONS: return pack_actions(shadow.tx.actions);
    case REG_SET_RX_ACTIONS: return pack_actions(shadow.rx.actions);
    default: return 0;
  }
}

// a value of the register that differs from the shadow's in every field
uint32_t other_value(const Shadow& shadow, uint32_t reg, uint32_t salt) {
  switch (reg) {
    case REG_SET_PORT: return static_cast<uint32_t>((shadow.port + 1 + salt) % NUM_PORTS);
    case REG_SET_TX_LATENCY: return (shadow.tx.latency ^ (0x5A5A5 + 0x10101 * salt)) & LATENCY_MASK;
    case REG_SET_RX_LATENCY: return (shadow.rx.latency ^ (0x3C3C3 + 0x20202 * salt)) & LATENCY_MASK;
    case REG_SET_ASYMMETRY: return (static_cast<uint32_t>(-shadow.tx.asym) - 0x7771 - 0x1000 * salt) & ASYMMETRY_MASK;
    case REG_SET_TX_ACTIONS: return pack_actions(shadow.tx.actions) ^ (0x2222 + 0x1111 * (salt & 1)) ^ 0x1001;
    case REG_SET_RX_ACTIONS: return pack_actions(shadow.rx.actions) ^ (0x6666 - 0x2222 * (salt & 1)) ^ 0x0110;
    default: return 0;
  }
}

const uint32_t SHADOW_REGS[] = {REG_SET_PORT, REG_SET_TX_LATENCY, REG_SET_RX_LATENCY, REG_SET_ASYMMETRY,
                                REG_SET_TX_ACTIONS, REG_SET_RX_ACTIONS};

void send_mixed(Bench& b, bool ingress, int port, const std::vector<Frame>& frames, size_t count, size_t salt) {
  for (size_t k = 0; k < count; ++k) send_frame(b, ingress, port, frames[(k * 7 + salt) % frames.size()], -1);
}

// A write to one shadow register just before GO (no idle cycle), refused writes to the shadow, the
// follower registers and SET_COMMIT in the accesses right after GO and while BUSY, then frames of both
// directions on the committed port. The bench compares every frame with the model under the settings
// that the test records as committed, so a refused write that leaked into the shadow or a commit that
// missed the last write changes the edits.
void test_meet_shadow_commit(Bench& b) {
  boot(b);
  auto frames = load_frames("l2_events");
  const auto udp4 = load_frames("udp4_events");
  frames.insert(frames.end(), udp4.begin(), udp4.end());

  Shadow base;
  base.tx = per_type(0x012345, 0x13579, {ADD, INSERT, SUB, ADD}, 0x9);
  base.rx = per_type(0x023456, 0x13579, {SUB, PASS, ADD, SUB}, 0x6);
  for (int port = 0; port < NUM_PORTS; ++port) b.commit(port, base.tx, base.rx);
  if (!wait_locked(b)) return;

  uint32_t lock_bound = 0x8000;
  const int cases = NUM_PORTS > 1 ? 6 : 5;
  for (int round = 0; round < 4 * cases; ++round) {
    const uint32_t reg = SHADOW_REGS[NUM_PORTS > 1 ? round % 6 : 1 + round % 5];
    const uint32_t other = SHADOW_REGS[NUM_PORTS > 1 ? (round + 3) % 6 : 1 + (round + 2) % 5];
    const std::string what = "round " + std::to_string(round) + " (" + hex(reg) + " before GO)";
    Shadow shadow = base;
    shadow.port = round % NUM_PORTS;
    shadow.tx.latency = (0x010000 + 0x0F0F1 * static_cast<uint32_t>(round)) & LATENCY_MASK;
    shadow.rx.latency = (0x020000 + 0x1E1E3 * static_cast<uint32_t>(round)) & LATENCY_MASK;
    shadow.tx.asym = shadow.rx.asym = sign28(0x0123457u * static_cast<uint32_t>(round + 1) & ASYMMETRY_MASK) / 64;
    b.write_shadow(shadow.port, shadow.tx, shadow.rx);

    // last write before GO, refused writes in the accesses right after it
    const uint32_t last = other_value(shadow, reg, 0);
    apply(shadow, reg, last);
    const Shadow committed = shadow;
    const uint32_t first_refused = other_value(shadow, reg, 1);
    const uint32_t second_refused = other_value(shadow, other, 2);
    const std::vector<std::pair<uint32_t, uint32_t>> writes = {
        {reg, last}, {REG_SET_COMMIT, 1}, {reg, first_refused}, {REG_SET_COMMIT, 1},
        {other, second_refused}, {REG_TF_LOCK_BOUND, 0x9100}};
    const std::vector<ApbRead> run = b.write_read_run(writes, {REG_SET_COMMIT});
    if (run.size() != writes.size() + 1) {
      b.fail(what + ": testbench: " + std::to_string(run.size()) + " accesses in the run");
      continue;
    }
    const uint64_t go_ps = run[1].done_fs / 1000;
    const bool busy_after = (run.back().value & 1) != 0;
    if (run[0].err || run[1].err) b.fail(what + ": the write before GO or GO itself was refused");
    if (!run[2].err) b.fail(what + ": shadow write in the first access after GO accepted, expected PSLVERR while BUSY");
    if (!run[3].err) b.fail(what + ": GO in the second access after GO accepted, expected PSLVERR while BUSY");
    if (busy_after && (!run[4].err || !run[5].err)) {
      b.fail(what + ": a write in the run was accepted although SET_COMMIT.BUSY still reads 1 after it");
    }
    if (!run[4].err) apply(shadow, other, second_refused);
    if (!run[5].err) lock_bound = 0x9100;

    // writes while BUSY, each followed at once by reads of SET_COMMIT and the register
    for (int poll = 0; poll < 200; ++poll) {
      const uint32_t target = SHADOW_REGS[(round + poll) % 6 == 0 && NUM_PORTS == 1 ? 1 : (round + poll) % 6];
      const uint32_t value = other_value(shadow, target, 3 + static_cast<uint32_t>(poll));
      const std::vector<ApbRead> probe = b.write_read_run({{target, value}}, {REG_SET_COMMIT, target});
      if (probe.size() != 3) break;
      const bool busy = (probe[1].value & 1) != 0;
      if (busy && !probe[0].err) b.fail(what + ": write of " + hex(target) + " accepted while BUSY");
      if (!probe[0].err) apply(shadow, target, value);
      if (probe[2].value != read_value(shadow, target)) {
        b.fail(what + ": " + hex(target) + " reads " + hex(probe[2].value) + " in the access after a " +
               (probe[0].err ? "refused" : "accepted") + " write, expected " + hex(read_value(shadow, target)));
      }
      if (!busy) break;
    }

    b.settings_change(false, committed.port, go_ps, true, committed.tx);
    b.commit_wait(committed.port, committed.tx, committed.rx, true, go_ps);

    // the shadow and the follower register after the commit
    std::vector<uint32_t> addresses(std::begin(SHADOW_REGS), std::end(SHADOW_REGS));
    addresses.push_back(REG_TF_LOCK_BOUND);
    const std::vector<ApbRead> reads = b.read_run(addresses);
    for (size_t k = 0; k < reads.size(); ++k) {
      const uint32_t want = k < 6 ? read_value(shadow, addresses[k]) : lock_bound;
      if (reads[k].err || reads[k].value != want) {
        b.fail(what + ": " + hex(addresses[k]) + " reads " + hex(reads[k].value) + " after the commit, expected " +
               hex(want));
      }
    }

    send_mixed(b, false, committed.port, frames, 8, static_cast<size_t>(round));
    send_mixed(b, true, committed.port, frames, 8, static_cast<size_t>(round) + 3);
    b.quiesce(60);
  }
  b.read_counters();
}

// ----------------------------------------------------------------------------
// First access after a reset
// ----------------------------------------------------------------------------
struct Writable {
  uint32_t reg;
  uint32_t reset;
  bool write;       // written by the test
  uint32_t value;
  uint32_t read;    // read after that write
};

const std::vector<Writable>& writables() {
  static const std::vector<Writable> list = {
      {REG_IRQ_STATUS, 0, false, 0, 0},
      {REG_IRQ_ENABLE, 0, true, 0x1A5, 0x1A5},
      {REG_RX_DROPPED, 0, false, 0, 0},
      {REG_SET_PORT, 0, true, 0x5, 0x5},
      {REG_SET_TX_LATENCY, 0, true, 0x00ABCDEF, 0x00ABCDEF},
      {REG_SET_RX_LATENCY, 0, true, 0x00123457, 0x00123457},
      {REG_SET_ASYMMETRY, 0, true, 0x08765432, 0xF8765432},
      {REG_SET_TX_ACTIONS, 0, true, 0x5D4D, 0x5D4D},
      {REG_SET_RX_ACTIONS, 0, true, 0x3A2B, 0x3A2B},
      {REG_SET_COMMIT, 0, false, 0, 0},
      {REG_PHC_INCR_FRAC, 0x8F5C28F6, true, 0x12345678, 0x12345678},
      {REG_PHC_INCR_NS, 0x2, true, 0x3, 0x3},
      {REG_PHC_SEC_HI, 0, true, 0xBEEF, 0xBEEF},
      {REG_PHC_SEC_LO, 0, true, 0x07654321, 0x07654321},
      {REG_PHC_NSEC, 0, true, 123456789, 123456789},
      {REG_PHC_SLEW_TOTAL, 0, true, 0x55, 0x55},
      {REG_PHC_SLEW_RATE, 0, true, 0x1234, 0x1234},
      {REG_TF_GAIN, 0xE06, true, 0x0B05, 0x0B05},
      {REG_TF_LOCK_BOUND, 0x8000, true, 0x4100, 0x4100},
      {REG_TF_LOCK_COUNT, 0x1000, true, 0x2300, 0x2300},
      {REG_PPS_WIDTH, 0, true, 0x77, 0x77},
      {REG_STROBE_SEC, 0, true, 0x1000, 0x1000},
      {REG_STROBE_NSEC, 0, true, 5000, 5000},
      {REG_STROBE_PERIOD, 0, true, 1000, 1000},
      {REG_STROBE_CTRL, 0, false, 0, 0},
      {REG_EVENT_CTRL, 0, true, 0xF, 0xF},
  };
  return list;
}

// A core reset asserted while an APB transfer waits, so that its access phase completes in the first
// cycle with PREADY high: a read of every read-write register (written away from its reset value
// before), a write followed at once by its read-back, and a refused partial write. Then a GO at every
// core cycle around the end of a receive reset, whose outcome must agree with RX_VALID and the frames.
void test_meet_reset_first_access(Bench& b) {
  boot(b);
  std::map<size_t, int> completion;

  for (const Writable& entry : writables()) {
    const std::string name = hex(entry.reg);
    if (entry.write) b.expect_write(entry.reg, entry.value, true, name + " before the reset");
    b.core_reset(RESET_CYCLES);
    bool err = false;
    const uint32_t got = b.read(entry.reg, &err);
    completion[b.phc_cycle() - 1]++;
    if (err || got != entry.reset) {
      b.fail(name + " in the first access after the core reset reads " + hex(got) + " PSLVERR " + std::to_string(err) +
             ", reset value " + hex(entry.reset));
    }
    if (!entry.write) continue;

    b.core_reset(RESET_CYCLES);
    const std::vector<ApbRead> run = b.write_read_run({{entry.reg, entry.value}}, {entry.reg});
    if (run.size() != 2) {
      b.fail("testbench: " + std::to_string(run.size()) + " accesses after the reset");
      continue;
    }
    const size_t cycle = cycle_at(b, run[0].done_fs);
    completion[cycle]++;
    if (run[0].err) b.fail(name + ": write in the first access after the core reset refused");
    if (run[1].err || run[1].value != entry.read) {
      b.fail(name + ": read in the access after the first write reads " + hex(run[1].value) + ", written " +
             hex(entry.value) + " (expected " + hex(entry.read) + ")");
    }
  }

  // a refused write to a shadow register in the first access
  b.expect_write(REG_SET_TX_LATENCY, 0x345678, true, "SET_TX_LATENCY before the reset");
  b.core_reset(RESET_CYCLES);
  if (b.write(REG_SET_TX_LATENCY, 0x000888, 0x3)) {
    b.fail("SET_TX_LATENCY: partial write in the first access after the core reset accepted");
  }
  completion[b.phc_cycle() - 1]++;
  const uint32_t after = b.read(REG_SET_TX_LATENCY);
  if (after != 0) b.fail("SET_TX_LATENCY after a refused write in the first access reads " + hex(after) + ", expected 0");
  for (const auto& entry : completion) {
    std::printf("first accesses completed in core cycle %zu after the reset: %d\n", entry.first, entry.second);
  }
  if (completion.size() != 1) b.fail("the first access after a core reset did not always complete in the same cycle");

  // GO around the end of a receive reset, with receive clocks that drift against the core clock
  const auto frames = load_frames("l2_events");
  const double ppm[] = {35, -70, 80, -20, 55, -45, 15, -95};
  for (int port = 0; port < NUM_PORTS; ++port) b.set_rx_ppm(port, ppm[port % 8]);
  int trial = 0;
  for (int port = 0; port < NUM_PORTS; ++port) {
    int first_valid = 100;
    int last_invalid = -100;
    for (int offset = -5; offset <= 9; ++offset, ++trial) {
      const std::string what = "port " + std::to_string(port) + ", GO aimed " + std::to_string(offset) +
                               " core cycles from the end of the receive reset";
      const int32_t asym = 0x2000 + 0x135 * trial;
      const Settings tx = make_settings(0, asym, PASS);
      const Settings rx = make_settings(0x4000 + static_cast<uint32_t>(trial), asym, PASS, true);
      b.write_shadow(port, tx, rx);
      b.expect_write(REG_RX_DROPPED, 0xFF, true, what + ": RX_DROPPED clear");

      uint64_t end_ps = 0;
      bool track = false;
      b.core_monitors.push_back([&b, &end_ps, &track, port] {
        if (track && end_ps == 0 && !b.rx_in_reset(port)) end_ps = b.now();
      });
      b.rx_reset(port, 14);
      b.run_until([&] { return b.rx_in_reset(port); }, 100);
      track = true;
      b.run_until([&] { return b.rx_reset_left(port) <= 8; }, 100);
      b.run_core(static_cast<uint64_t>(offset + 6));
      b.expect_write(REG_SET_COMMIT, 1, true, what + ": GO");
      const uint64_t go_ps = b.now();
      b.settings_change(false, port, go_ps, true, tx);
      const bool valid = b.commit_wait(port, tx, rx, false, go_ps);
      b.run_until([&] { return end_ps != 0; }, 200);
      track = false;
      b.core_monitors.pop_back();
      const int delta = cycles_between(end_ps, go_ps);
      const uint32_t dropped = b.read(REG_RX_DROPPED);
      std::printf("%s: GO edge %d core cycles after the first core edge out of reset, ingress part %s\n",
                  what.c_str(), delta, valid ? "applied" : "dropped");
      if (!((dropped >> port) & 1)) b.fail(what + ": RX_DROPPED " + hex(dropped) + " after the receive reset");
      if (delta <= -2 && valid) b.fail(what + ": GO while the receive reset was asserted, yet RX_VALID set");
      if (delta >= 6 && !valid) b.fail(what + ": GO " + std::to_string(delta) + " cycles after the receive reset ended was dropped");
      if (valid) first_valid = std::min(first_valid, delta);
      if (!valid) last_invalid = std::max(last_invalid, delta);

      send_frame(b, true, port, frames[static_cast<size_t>(trial) % frames.size()]);
      b.quiesce(40);
    }
    if (last_invalid > first_valid) {
      b.fail("port " + std::to_string(port) + ": a GO " + std::to_string(last_invalid) +
             " cycles after the reset end was dropped although one at " + std::to_string(first_valid) + " applied");
    }
  }
  b.read_counters();
}

// ----------------------------------------------------------------------------
// Back-to-back writes to one block
// ----------------------------------------------------------------------------
std::vector<size_t> rises(const std::vector<uint8_t>& levels, size_t from, size_t to) {
  std::vector<size_t> list;
  for (size_t cycle = std::max<size_t>(from, 1); cycle < to && cycle < levels.size(); ++cycle) {
    if (levels[cycle] && !levels[cycle - 1]) list.push_back(cycle);
  }
  return list;
}

size_t high_run(const std::vector<uint8_t>& levels, size_t from) {
  size_t length = 0;
  while (from + length < levels.size() && levels[from + length]) length++;
  return length;
}

void expect_run(Bench& b, const std::vector<ApbRead>& run, size_t count, const std::string& what) {
  if (run.size() != count) {
    b.fail(what + ": testbench: " + std::to_string(run.size()) + " accesses of " + std::to_string(count));
    return;
  }
  for (const ApbRead& access : run) {
    if (access.err) b.fail(what + ": access to " + hex(access.addr) + " gave PSLVERR");
  }
}

void expect_value(Bench& b, const ApbRead& access, uint32_t value, const std::string& what) {
  if (access.value != value) {
    b.fail(what + ": " + hex(access.addr) + " reads " + hex(access.value) + ", written " + hex(value));
  }
}

// Pairs of writes with no idle cycle between them, each pair read back at once and used at once: the
// settings shadow by a GO in the next access and frames, the increment, slew and shadow time by a
// CAPTURE or LOAD in the next access and frames in flight, PPS_WIDTH by the next pulse, the strobe
// targets and period by an ARM in the next access, EVENT_CTRL by an edge, and the follower registers
// by the lock time after the next commit.
void test_meet_write_pairs(Bench& b) {
  auto watch = attach(b);
  boot(b);
  const auto frames = load_frames("tsq_events");

  // settings shadow
  for (int round = 0; round < 2 * NUM_PORTS; ++round) {
    const int port = round % NUM_PORTS;
    const std::string what = "settings round " + std::to_string(round);
    const Settings tx = per_type(0x30000 + 0x1357 * static_cast<uint32_t>(round), -0x2345 - round,
                                 {ADD, INSERT, ADD, SUB}, 0x5);
    Settings rx = per_type(0x50000 + 0x2468 * static_cast<uint32_t>(round), -0x2345 - round, {PASS, PASS, PASS, PASS}, 0xF);
    const std::vector<ApbRead> first = b.write_read_run(
        {{REG_SET_PORT, static_cast<uint32_t>(port)}, {REG_SET_TX_LATENCY, tx.latency}},
        {REG_SET_PORT, REG_SET_TX_LATENCY});
    expect_run(b, first, 4, what);
    if (first.size() == 4) {
      expect_value(b, first[2], static_cast<uint32_t>(port), what);
      expect_value(b, first[3], tx.latency, what);
    }
    const std::vector<ApbRead> second = b.write_read_run(
        {{REG_SET_RX_LATENCY, rx.latency}, {REG_SET_ASYMMETRY, static_cast<uint32_t>(tx.asym) & ASYMMETRY_MASK}},
        {REG_SET_RX_LATENCY, REG_SET_ASYMMETRY});
    expect_run(b, second, 4, what);
    if (second.size() == 4) {
      expect_value(b, second[2], rx.latency, what);
      expect_value(b, second[3], static_cast<uint32_t>(tx.asym), what);
    }
    const std::vector<ApbRead> third = b.write_run({{REG_SET_TX_ACTIONS, pack_actions(tx.actions)},
                                                   {REG_SET_RX_ACTIONS, pack_actions(rx.actions)},
                                                   {REG_SET_COMMIT, 1}});
    expect_run(b, third, 3, what);
    if (third.size() != 3) continue;
    const uint64_t go_ps = third[2].done_fs / 1000;
    b.settings_change(false, port, go_ps, true, tx);
    b.commit_wait(port, tx, rx, true, go_ps);
    const std::vector<ApbRead> back = b.read_run({REG_SET_TX_ACTIONS, REG_SET_RX_ACTIONS});
    expect_value(b, back[0], pack_actions(tx.actions), what);
    expect_value(b, back[1], pack_actions(rx.actions), what);
    send_mixed(b, false, port, frames, 6, static_cast<size_t>(round));
    send_mixed(b, true, port, frames, 6, static_cast<size_t>(round) + 5);
    b.quiesce(40);
  }

  // increment, slew and shadow time, with egress frames in flight on every port
  const uint32_t fractions[] = {0x80000000, 0x00000001, 0xFFFFFFFF, 0x8F5C28F6};
  const uint32_t nanoseconds[] = {2, 1, 3, 2};
  for (int round = 0; round < 4; ++round) {
    const std::string what = "PHC round " + std::to_string(round);
    for (int port = 0; port < NUM_PORTS; ++port) send_mixed(b, false, port, frames, 6, static_cast<size_t>(round + port));
    b.run_core(static_cast<uint64_t>(20 + 3 * round));
    const std::vector<ApbRead> increment = b.write_read_run(
        {{REG_PHC_INCR_FRAC, fractions[round]}, {REG_PHC_INCR_NS, nanoseconds[round]}},
        {REG_PHC_INCR_FRAC, REG_PHC_INCR_NS});
    expect_run(b, increment, 4, what + " increment");
    const std::vector<ApbRead> capture =
        b.write_read_run({{REG_PHC_CMD, PHC_CAPTURE}}, {REG_PHC_SEC_LO, REG_PHC_NSEC, REG_PHC_RES_HI, REG_PHC_RES_LO});
    expect_run(b, capture, 5, what + " capture");

    const std::vector<ApbRead> slew = b.write_read_run(
        {{REG_PHC_SLEW_RATE, 0x20000000u >> round}, {REG_PHC_SLEW_TOTAL, static_cast<uint32_t>(round & 1 ? -40 : 55)},
         {REG_PHC_CMD, PHC_SLEW}, {REG_PHC_CMD, PHC_CAPTURE}},
        {REG_PHC_SLEW_RATE, REG_PHC_SLEW_TOTAL, REG_PHC_STATUS, REG_PHC_NSEC, REG_PHC_RES_LO});
    expect_run(b, slew, 9, what + " slew");

    const std::vector<ApbRead> shadow = b.write_read_run(
        {{REG_PHC_SEC_LO, 0x100 + static_cast<uint32_t>(round)}, {REG_PHC_NSEC, NSEC_PER_SEC - 500 + 50 * static_cast<uint32_t>(round)},
         {REG_PHC_CMD, round & 1 ? PHC_STEP : PHC_LOAD}},
        {REG_PHC_SEC_LO, REG_PHC_NSEC, REG_PHC_STATUS});
    expect_run(b, shadow, 6, what + " shadow time");
    wait_idle_phc(b);
    const std::vector<ApbRead> after =
        b.write_read_run({{REG_PHC_CMD, PHC_CAPTURE}}, {REG_PHC_SEC_HI, REG_PHC_SEC_LO, REG_PHC_NSEC});
    expect_run(b, after, 4, what + " capture after the load");
    b.quiesce(40);
  }

  // PPS_WIDTH, then EVENT_CTRL in the next access, meeting the next pulse
  b.expect_write(REG_IRQ_ENABLE, 0, true, "IRQ_ENABLE");
  b.expect_write(REG_PPS_WIDTH, 3, true, "PPS_WIDTH");
  uint32_t width = 3;
  std::set<int> gaps;
  for (int trial = 0; trial < 16; ++trial) {
    const std::string what = "PPS trial " + std::to_string(trial);
    load_time(b, 20 + static_cast<uint64_t>(trial), NSEC_PER_SEC - 40);
    b.run_core(static_cast<uint64_t>(trial % 14));
    const uint32_t next = 5 + static_cast<uint32_t>(trial);
    const uint32_t event = static_cast<uint32_t>(trial) & 0xF;
    const std::vector<ApbRead> run = b.write_read_run({{REG_PPS_WIDTH, next}, {REG_EVENT_CTRL, event}},
                                                      {REG_PPS_WIDTH, REG_EVENT_CTRL});
    expect_run(b, run, 4, what);
    if (run.size() != 4) continue;
    expect_value(b, run[2], next, what);
    expect_value(b, run[3], event, what);
    const size_t access = cycle_at(b, run[0].done_fs);
    const size_t epoch = b.epochs().size() - 1;
    b.run_core(120);
    const std::vector<size_t> want = timeline(b, epoch).pps_cycles(access > 40 ? access - 40 : 1, watch->epoch[epoch]);
    const std::vector<size_t> seen = rises(watch->pps[epoch], access > 40 ? access - 40 : 1, watch->pps[epoch].size());
    if (want.size() != 1 || seen != want) {
      b.fail(what + ": o_pps rose " + std::to_string(seen.size()) + " times, first in cycle " +
             std::to_string(seen.empty() ? 0 : seen[0]) + ", the rule gives " + std::to_string(want.size()) +
             " rise(s), first in cycle " + std::to_string(want.empty() ? 0 : want[0]));
      width = next;
      continue;
    }
    // the rise is decided two edges before it becomes visible; a write that lands in those edges
    // may still miss the pulse
    const int gap = static_cast<int>(want[0]) - static_cast<int>(access);
    gaps.insert(gap);
    const size_t length = high_run(watch->pps[epoch], want[0]);
    const bool either = gap >= 1 && gap <= 3;
    if (gap > 3 && length != next) {
      b.fail(what + ": pulse " + std::to_string(gap) + " cycles after the PPS_WIDTH write is " + std::to_string(length) +
             " cycles wide, written " + std::to_string(next));
    } else if (either && length != next && length != width) {
      b.fail(what + ": pulse " + std::to_string(gap) + " cycles after the PPS_WIDTH write is " + std::to_string(length) +
             " cycles wide, neither the old " + std::to_string(width) + " nor the new " + std::to_string(next));
    } else if (gap <= 0 && length != width) {
      b.fail(what + ": pulse that rose before the PPS_WIDTH write is " + std::to_string(length) + " cycles wide, expected " +
             std::to_string(width));
    }
    std::printf("%s: pulse %d cycles after the write, %zu cycles wide (old %u, new %u)\n", what.c_str(), gap, length,
                width, next);
    width = next;
  }
  if (gaps.count(1) + gaps.count(2) + gaps.count(3) + gaps.count(4) < 4) b.fail("PPS: testbench missed a write distance of 1 to 4 cycles");
  b.expect_write(REG_PPS_WIDTH, 0, true, "PPS_WIDTH");

  // EVENT_CTRL, and an edge of input 0 taken at edges around its access
  for (int delta = -2; delta <= 3; ++delta) {
    const std::string what = "EVENT_CTRL with an edge taken " + std::to_string(delta) + " cycles from its access";
    b.expect_write(REG_EVENT_CTRL, 0, true, "EVENT_CTRL off");
    b.run_core(20);
    std::vector<Pop> stale;
    drain(b, &stale);
    const uint64_t call = b.core_cycle();
    size_t a = NONE;
    // the write's access phase ends at edge call + 3, so cycle call + 2 is its access cycle
    watch->at_edge.insert({call + 3 + static_cast<uint64_t>(delta), [&b, &a] {
                             b.set_event(0, true);
                             a = b.phc_cycle();
                           }});
    const std::vector<ApbRead> run = b.write_read_run({{REG_EVENT_CTRL, 0x1}, {REG_PPS_WIDTH, 0}}, {REG_EVENT_CTRL});
    const size_t access = cycle_at(b, run[0].done_fs);
    b.run_core(30);
    b.set_event(0, false);
    std::vector<Pop> pops;
    drain(b, &pops);
    if (a == NONE || run.size() != 3) {
      b.fail(what + ": testbench: the edge was not applied");
      continue;
    }
    // the edge is seen in cycle a + 1 and captured when that cycle follows the access cycle
    const bool captured = a + 1 > access;
    if (captured != !pops.empty() || pops.size() > 1) {
      b.fail(what + ": " + std::to_string(pops.size()) + " entries, the edge is seen in cycle " + std::to_string(a + 1) +
             " and the access cycle is " + std::to_string(access));
      continue;
    }
    if (captured) {
      TsqTag tag;
      tag.kind = true;
      const uint32_t word = timeline(b, b.epochs().size() - 1).capture_word(a);
      if (pops[0].tag != agr_model::pack_tag(tag) || pops[0].time != word) {
        b.fail(what + ": entry " + hex(pops[0].tag) + " " + hex(pops[0].time) + ", expected " +
               hex(agr_model::pack_tag(tag)) + " " + hex(word));
      }
    }
  }
  b.expect_write(REG_EVENT_CTRL, 0, true, "EVENT_CTRL off");

  // strobe start and period, armed in the next access
  for (int trial = 0; trial < 4; ++trial) {
    const std::string what = "strobe trial " + std::to_string(trial);
    const std::vector<ApbRead> now = b.write_read_run({{REG_PHC_CMD, PHC_CAPTURE}}, {REG_PHC_SEC_LO, REG_PHC_NSEC});
    if (now.size() != 3) continue;
    uint64_t start = static_cast<uint64_t>(now[1].value) * NSEC_PER_SEC + now[2].value + 200 + 7 * static_cast<uint64_t>(trial);
    const uint32_t seconds = static_cast<uint32_t>(start / NSEC_PER_SEC);
    const uint32_t nsec = static_cast<uint32_t>(start % NSEC_PER_SEC);
    const uint32_t period = 32 + 37 * static_cast<uint32_t>(trial);
    const std::vector<ApbRead> run = b.write_read_run(
        {{REG_STROBE_SEC, seconds}, {REG_STROBE_NSEC, nsec}, {REG_STROBE_PERIOD, period}, {REG_STROBE_CTRL, 1}},
        {REG_STROBE_SEC, REG_STROBE_NSEC, REG_STROBE_PERIOD, REG_STROBE_CTRL});
    expect_run(b, run, 8, what);
    if (run.size() != 8) continue;
    expect_value(b, run[4], seconds, what);
    expect_value(b, run[5], nsec, what);
    expect_value(b, run[6], period, what);
    expect_value(b, run[7], 1, what);
    const size_t access = cycle_at(b, run[3].done_fs);
    const size_t epoch = b.epochs().size() - 1;
    b.run_core(600);
    b.expect_write(REG_STROBE_CTRL, 0, true, what + ": disarm");
    const size_t end = b.phc_cycle() - 1;
    b.run_core(10);
    const Timeline line = timeline(b, epoch);
    std::vector<size_t> want;
    Units target = (static_cast<Units>(seconds) * NSEC_PER_SEC + nsec) << 8;
    for (size_t from = access;;) {
      const size_t n = line.reached(target, from);
      if (n + 2 >= end) break;
      if (n <= access) {
        b.fail(what + ": the rule gives a missed start");
        break;
      }
      want.push_back(n + 2);
      target += static_cast<Units>(period) << 8;
      from = n + 1;
    }
    const std::vector<size_t> seen = rises(watch->strobe[epoch], access + 1, end);
    if (seen != want || want.size() < 4) {
      b.fail(what + ": " + std::to_string(seen.size()) + " strobe pulses, the rule gives " + std::to_string(want.size()) +
             (seen.empty() || want.empty() ? "" : ", first at cycle " + std::to_string(seen[0]) + " against " +
                                                      std::to_string(want[0])));
    }
  }
  if (b.read(REG_IRQ_STATUS) & IRQ_STROBE_DISARM) b.fail("STROBE_DISARM set: a strobe start armed in time was missed");

  // follower registers: a short lock count carried by the GO in the next access
  if (!wait_locked(b)) return;
  const int port = NUM_PORTS - 1;
  const Settings tx = make_settings(0, 0, PASS), rx = make_settings(0, 0, PASS);
  b.write_shadow(port, tx, rx);
  for (int round = 0; round < 2; ++round) {
    const uint32_t count = round == 0 ? 0x100 : LOCK_COUNT_RESET;
    const std::string what = "lock count " + std::to_string(count);
    b.rx_reset(port, RESET_CYCLES);
    b.run_until([&] { return b.rx_reset_left(port) == 0 && !b.rx_in_reset(port); }, 100);
    const uint64_t reset_end = b.core_cycle();
    b.run_core(20);
    const std::vector<ApbRead> run = b.write_read_run(
        {{REG_TF_LOCK_COUNT, count}, {REG_TF_LOCK_BOUND, 0x8000}, {REG_SET_COMMIT, 1}},
        {REG_TF_LOCK_COUNT, REG_TF_LOCK_BOUND});
    expect_run(b, run, 5, what);
    if (run.size() != 5) continue;
    expect_value(b, run[3], count, what);
    expect_value(b, run[4], 0x8000, what);
    const uint64_t go_ps = run[2].done_fs / 1000;
    b.settings_change(false, port, go_ps, true, tx);
    b.commit_wait(port, tx, rx, true, go_ps);
    uint64_t locked = 0;
    while (b.core_cycle() < reset_end + 8000) {
      if ((b.read(REG_PORT_STATUS) >> (8 + port)) & 1) {
        locked = b.core_cycle() - reset_end;
        break;
      }
      b.run_core(8);
    }
    // lock follows the handshake, the phase set, 512 cycles of SETTLE and N + 1 cycles in bound
    const uint64_t least = 512 + count + 1;
    const uint64_t most = least + 10 + 200 + 150;
    std::printf("%s: RX_LOCKED %llu core cycles after the receive reset\n", what.c_str(),
                static_cast<unsigned long long>(locked));
    if (locked < least * 9999 / 10000 || locked > most) {
      b.fail(what + ": RX_LOCKED " + std::to_string(locked) + " core cycles after the receive reset, the rule gives " +
             std::to_string(least) + " to " + std::to_string(most));
    }
  }
  b.read_counters();
}

// ----------------------------------------------------------------------------
// CAPTURE while the shadow is read, event captures while entries wait
// ----------------------------------------------------------------------------
struct Capture {
  size_t cycle = NONE;  // access cycle of the CAPTURE that the shadow holds
};

uint32_t captured(Bench& b, const Capture& capture, uint32_t reg) {
  const Timeline line = timeline(b, b.epochs().size() - 1);
  const agr_model::Tod& tod = line.tod(capture.cycle);
  const uint64_t res = line.res(capture.cycle);
  switch (reg) {
    case REG_PHC_SEC_HI: return static_cast<uint32_t>(tod.sec >> 32) & 0xFFFF;
    case REG_PHC_SEC_LO: return static_cast<uint32_t>(tod.sec);
    case REG_PHC_NSEC: return tod.nsec;
    case REG_PHC_RES_HI: return static_cast<uint32_t>(res >> 32);
    case REG_PHC_RES_LO: return static_cast<uint32_t>(res);
    default: return 0;
  }
}

// CAPTUREs between and right before the reads of the shadow, across a second rollover: every read
// must return its field of the latest accepted CAPTURE, taken in that CAPTURE's access cycle. Then
// event edges on both inputs while earlier captures wait in the queue and TSQ_TAG reads pop them.
void test_meet_capture_read(Bench& b) {
  auto watch = attach(b);
  boot(b);
  const std::vector<uint32_t> fields = {REG_PHC_SEC_HI, REG_PHC_SEC_LO, REG_PHC_NSEC, REG_PHC_RES_HI, REG_PHC_RES_LO};
  for (int pass = 0; pass < 2; ++pass) {
    load_time(b, 0xFFFFFFFFull + pass, NSEC_PER_SEC - 90);
    Capture capture;
    auto check = [&](const std::vector<ApbRead>& run, const std::string& what) {
      for (const ApbRead& access : run) {
        if (access.addr == REG_PHC_CMD) {
          if (!access.err) capture.cycle = cycle_at(b, access.done_fs);
          continue;
        }
        if (capture.cycle == NONE) continue;
        const uint32_t want = captured(b, capture, access.addr);
        if (access.err || access.value != want) {
          b.fail(what + ": " + hex(access.addr) + " reads " + hex(access.value) + ", the CAPTURE in cycle " +
                 std::to_string(capture.cycle) + " gives " + hex(want));
        }
      }
    };
    for (int k = 0; k < 40; ++k) {
      const std::string what = "pass " + std::to_string(pass) + " step " + std::to_string(k);
      const size_t split = static_cast<size_t>(k) % fields.size();
      switch (k % 4) {
        case 0:
          check(b.write_read_run({{REG_PHC_CMD, PHC_CAPTURE}}, fields), what + ", reads right after CAPTURE");
          break;
        case 1: {
          std::vector<uint32_t> head(fields.begin(), fields.begin() + static_cast<long>(split));
          std::vector<uint32_t> tail(fields.begin() + static_cast<long>(split), fields.end());
          check(b.read_run(head.empty() ? std::vector<uint32_t>{REG_PHC_SEC_LO} : head), what + ", reads before");
          check(b.write_read_run({{REG_PHC_CMD, PHC_CAPTURE}}, tail), what + ", reads after a CAPTURE between them");
          break;
        }
        case 2:
          check(b.write_read_run({{REG_PHC_CMD, PHC_CAPTURE}, {REG_PHC_CMD, PHC_CAPTURE}}, fields),
                what + ", two CAPTUREs back to back");
          break;
        default:
          check(b.write_read_run({{REG_PHC_CMD, PHC_CAPTURE}}, {fields[split]}), what + ", one read");
          check(b.write_read_run({{REG_PHC_CMD, PHC_CAPTURE}}, fields), what + ", the next CAPTURE");
          break;
      }
      b.run_core(static_cast<uint64_t>(k % 3));
    }
    if (capture.cycle == NONE || captured(b, capture, REG_PHC_SEC_LO) != static_cast<uint32_t>(pass)) {
      b.fail("pass " + std::to_string(pass) + ": the captures did not cross the second rollover (testbench)");
    }

    // a CAPTURE right after a LOAD is refused and leaves the written shadow
    const std::vector<ApbRead> pending = b.write_read_run(
        {{REG_PHC_SEC_LO, 77}, {REG_PHC_NSEC, 1234}, {REG_PHC_CMD, PHC_LOAD}, {REG_PHC_CMD, PHC_CAPTURE}},
        {REG_PHC_SEC_LO, REG_PHC_NSEC});
    if (pending.size() != 6 || pending[2].err || !pending[3].err || pending[4].value != 77 || pending[5].value != 1234) {
      b.fail("pass " + std::to_string(pass) + ": CAPTURE in the access after a LOAD was not refused with the shadow kept");
    }
    wait_idle_phc(b);
  }

  // event captures while earlier ones wait in the queue
  b.expect_write(REG_EVENT_CTRL, 0x1 | 0x2 | 0x8, true, "EVENT_CTRL");
  b.set_event(1, true);
  b.run_core(8);
  struct Edge {
    int input;
    size_t a;
  };
  for (int trial = 0; trial < 12; ++trial) {
    const std::string what = "event trial " + std::to_string(trial);
    b.run_core(40);
    auto edges = std::make_shared<std::vector<Edge>>();
    const uint64_t base = b.core_cycle() + 6;
    const int spread = trial % 6;
    auto toggle = [&b, edges](int input, bool level) {
      return [&b, edges, input, level] {
        b.set_event(input, level);
        const bool captured_edge = input == 0 ? level : !level;
        if (captured_edge) edges->push_back(Edge{input, b.phc_cycle()});
      };
    };
    // input 0 rises, falls and rises again; input 1 falls and rises
    watch->at_edge.insert({base, toggle(0, true)});
    watch->at_edge.insert({base + 2, toggle(0, false)});
    watch->at_edge.insert({base + 4, toggle(0, true)});
    watch->at_edge.insert({base + static_cast<uint64_t>(spread), toggle(1, false)});
    watch->at_edge.insert({base + 8, toggle(0, false)});
    watch->at_edge.insert({base + 9 + static_cast<uint64_t>(spread), toggle(1, true)});

    // TSQ_TAG reads around the pushes
    std::vector<Pop> pops;
    b.run_core(static_cast<uint64_t>(trial % 4));
    for (int attempt = 0; attempt < 12 && pops.size() < 3; ++attempt) pop(b, &pops);
    b.run_core(30);
    drain(b, &pops);

    std::stable_sort(edges->begin(), edges->end(),
                     [](const Edge& x, const Edge& y) { return x.a < y.a || (x.a == y.a && x.input < y.input); });
    const Timeline line = timeline(b, b.epochs().size() - 1);
    if (edges->size() != 3 || pops.size() != 3) {
      b.fail(what + ": " + std::to_string(pops.size()) + " entries popped for " + std::to_string(edges->size()) +
             " captured edges");
      continue;
    }
    for (size_t k = 0; k < 3; ++k) {
      TsqTag tag;
      tag.kind = true;
      tag.port = (*edges)[k].input;
      const uint32_t word = line.capture_word((*edges)[k].a);
      if (pops[k].tag != agr_model::pack_tag(tag) || pops[k].time != word) {
        b.fail(what + ", entry " + std::to_string(k + 1) + ": " + hex(pops[k].tag) + " " + hex(pops[k].time) +
               ", expected input " + std::to_string(tag.port) + " " + hex(agr_model::pack_tag(tag)) + " " + hex(word));
      }
    }
  }
  b.expect_read(REG_TSQ_DROPS, 0, "TSQ_DROPS");
}

// ----------------------------------------------------------------------------
// Queue holds at minimum frame spacing
// ----------------------------------------------------------------------------
// Queued frames at the minimum gap, first on one egress path and then on every path of both
// directions, while TSQ_TAG and TSQ_TIME pairs pop entries back to back. Every entry is popped once
// in its path's order with its model tag and time, or counted in TSQ_DROPS.
void test_meet_queue_next(Bench& b) {
  boot(b);
  const auto frames = load_frames("tsq_events");
  const Settings tx = per_type(0x4321, 0, {ADD, INSERT, ADD, SUB}, 0, 0xF);
  const Settings rx = per_type(0x1234, 0, {SUB, PASS, SUB, ADD}, 0, 0xF);
  for (int port = 0; port < NUM_PORTS; ++port) b.commit(port, tx, rx);
  if (!wait_locked(b)) return;
  uint16_t sequence = 0x2000;

  for (int phase = 0; phase < 2; ++phase) {
    const std::string what = phase == 0 ? "one egress path" : "every path";
    const uint32_t drops_before = b.read(REG_TSQ_DROPS);
    const uint64_t from = b.now();
    const int count = phase == 0 ? 60 : 40;
    for (int k = 0; k < count; ++k) {
      if (phase == 0) {
        send_frame(b, false, NUM_PORTS - 1, renumber(frames[static_cast<size_t>(k) % frames.size()], sequence++));
        continue;
      }
      for (int port = 0; port < NUM_PORTS; ++port) {
        send_frame(b, false, port, renumber(frames[static_cast<size_t>(k + port) % frames.size()], sequence++));
        send_frame(b, true, port, renumber(frames[static_cast<size_t>(k + 2 * port + 1) % frames.size()], sequence++));
      }
    }
    std::vector<Pop> pops;
    while (!b.traffic_idle()) pop(b, &pops);
    b.run_core(120);
    drain(b, &pops);
    const uint32_t drops = b.read(REG_TSQ_DROPS) - drops_before;
    const std::vector<Want> wants = queued_frames(b, from);
    const size_t seen = match_pops(b, wants, pops, what);
    std::printf("%s: %zu entries queued by the frames, %zu popped, %u counted as dropped\n", what.c_str(),
                wants.size(), pops.size(), drops);
    if (seen + drops != wants.size()) {
      b.fail(what + ": " + std::to_string(seen) + " entries popped and " + std::to_string(drops) + " counted as dropped for " +
             std::to_string(wants.size()) + " queued frames");
    }
    if (phase == 0 && drops != 0) b.fail(what + ": TSQ_DROPS rose by " + std::to_string(drops) + " while pops kept up");
    if (wants.size() < static_cast<size_t>(count)) b.fail(what + ": testbench: only " + std::to_string(wants.size()) + " queued frames");
  }
  b.read_counters();
}

// ----------------------------------------------------------------------------
// Receive reset while the mailbox holds an entry
// ----------------------------------------------------------------------------
// A queued ingress probe on one port and a frame at the same time on every other port, so that the
// probe's mailbox entry waits for the grant, then a receive reset of the probe's port at a receive
// cycle from the probe's start through well after its entry. The probe is queued at most once, with
// its own tag and time, and once lost at one distance it is lost at every shorter one. Nothing else
// changes: the other ports' entries are queued once, and TSQ_DROPS does not count the loss.
void test_meet_rx_reset_mailbox(Bench& b) {
  boot(b);
  const auto frames = load_frames("tsq_events");
  const Settings tx = make_settings(0, 0, PASS);
  const Settings rx = per_type(0x2000, 0, {SUB, ADD, SUB, PASS}, 0, 0xF);
  for (int port = 0; port < NUM_PORTS; ++port) b.commit(port, tx, rx);
  if (!wait_locked(b)) return;
  const int words = static_cast<int>(frames[0].bytes.size() + 8) / 8 + 1;
  const int last = words + LATENCY + 16;
  uint16_t sequence = 0x3000;

  std::vector<int> ports = {NUM_PORTS - 1};
  if (NUM_PORTS > 1) ports.push_back(0);
  for (int port : ports) {
    std::string present;
    for (int distance = 0; distance <= last; ++distance) {
      const std::string what = "port " + std::to_string(port) + ", reset " + std::to_string(distance) +
                               " receive cycles after the probe's start";
      const uint64_t from = b.now();
      const uint32_t drops_before = b.read(REG_TSQ_DROPS);
      send_frame(b, true, port, renumber(frames[1], sequence++));
      b.quiesce(30);
      for (int other = 0; other < NUM_PORTS; ++other) {
        if (other != port) send_frame(b, true, other, renumber(frames[static_cast<size_t>(other + 2)], sequence++));
      }
      size_t id = 0;
      const uint16_t probe = sequence++;
      const uint64_t cycle = start_now(b, true, port, renumber(frames[static_cast<size_t>(distance) % 4], probe), &id);
      const uint64_t begin = b.now();
      PathState& path = b.path(true, port);
      b.run_until([&] { return path.cycle >= cycle + static_cast<uint64_t>(distance); }, 200);
      b.rx_reset(port, RESET_CYCLES);
      b.run_until([&] { return b.rx_reset_left(port) == 0 && !b.rx_in_reset(port); }, 100);
      b.mark_fuzzy(begin > 100000 ? begin - 100000 : 0, b.now() + 100000);
      b.quiesce(60);

      std::vector<Pop> pops;
      drain(b, &pops);
      const std::vector<Want> wants = queued_frames(b, from);
      std::vector<Want> required;
      const Want* probe_want = nullptr;
      for (const Want& want : wants) {
        if (want.port == port && want.ingress && (want.tag & 0xFFFF) == probe) {
          probe_want = &want;
        } else {
          required.push_back(want);
        }
      }
      const size_t seen = match_pops(b, wants, pops, what);
      bool probe_seen = false;
      for (const Pop& record : pops) probe_seen = probe_seen || (probe_want && (record.tag & 0x7FFFFFFF) == probe_want->tag);
      if (!probe_want) b.fail(what + ": testbench: the probe is not a queued frame");
      if (seen != required.size() + (probe_seen ? 1 : 0)) {
        b.fail(what + ": " + std::to_string(seen) + " entries popped, " + std::to_string(required.size()) +
               " frames of other ports or before the probe must be queued");
      }
      const uint32_t drops = b.read(REG_TSQ_DROPS) - drops_before;
      if (drops != 0) b.fail(what + ": TSQ_DROPS rose by " + std::to_string(drops));
      present += probe_seen ? '1' : '0';

      b.expect_write(REG_RX_DROPPED, 0xFF, true, "RX_DROPPED clear");
      b.commit(port, tx, rx);
      if (!wait_locked(b)) return;
    }
    std::printf("port %d: probe queued by reset distance from its start: %s\n", port, present.c_str());
    for (size_t k = 1; k < present.size(); ++k) {
      if (present[k - 1] == '1' && present[k] == '0') {
        b.fail("port " + std::to_string(port) + ": the probe was queued with the reset " + std::to_string(k - 1) +
               " cycles after its start but lost at " + std::to_string(k) + " (" + present + ")");
      }
    }
    if (present.empty() || present.back() != '1') b.fail("port " + std::to_string(port) + ": the probe was lost with the reset long after it");
    if (present.find('0') == std::string::npos) b.fail("port " + std::to_string(port) + ": testbench: no reset early enough to drop the probe");
  }
  b.read_counters();
}

// ----------------------------------------------------------------------------
// Load or step between an egress sample and its edits
// ----------------------------------------------------------------------------
// An egress frame with insert or add and QUEUE, and a STEP or LOAD whose effect edge falls from one
// cycle before its sample cycle to past its last edited byte. The bench compares the edits with the
// model at the time of the sample cycle. The entry carries the time of the sample cycle, and STEP
// tells whether the epoch of the sample cycle differs from the one at intake; the intake cycle is
// taken from the TSQ_PUSH interrupt, three or four cycles before o_irq rises.
void test_meet_step_insert(Bench& b) {
  auto watch = attach(b);
  boot(b);
  auto frames = load_frames("l2_events");
  const auto udp4 = load_frames("udp4_events");
  frames.insert(frames.end(), udp4.begin(), udp4.end());
  const Settings tx = per_type(0x6543, 0x321, {INSERT, ADD, INSERT, SUB}, 0x2, 0xF);
  for (int port = 0; port < NUM_PORTS; ++port) b.commit(port, tx, make_settings(0, 0x321, PASS));
  b.expect_write(REG_IRQ_ENABLE, IRQ_TSQ_PUSH, true, "IRQ_ENABLE");
  uint16_t sequence = 0x4000;
  std::set<int> distances;
  int trial = 0;
  for (int layout = 0; layout < 2; ++layout) {
    for (int k = -1; k <= 15; ++k, ++trial) {
      const bool load = (trial & 1) != 0;
      const int port = trial % NUM_PORTS;
      const std::string what = std::string(load ? "LOAD" : "STEP") + " trial " + std::to_string(trial);
      const uint64_t from = b.now();
      b.run_core(80);
      b.expect_write(REG_IRQ_STATUS, 0x1FF, true, "IRQ_STATUS clear");
      if (load) {
        b.write_run({{REG_PHC_SEC_HI, 0}, {REG_PHC_SEC_LO, 1000 + static_cast<uint32_t>(trial)},
                     {REG_PHC_NSEC, NSEC_PER_SEC - 1000 + static_cast<uint32_t>(trial)}});
      } else {
        b.write_run({{REG_PHC_SEC_HI, trial % 3 == 0 ? 0xFFFFu : 0u},
                     {REG_PHC_SEC_LO, trial % 3 == 0 ? 0xFFFFFFFFu : 2u},
                     {REG_PHC_NSEC, 300000000 + 12345 * static_cast<uint32_t>(trial)}});
      }
      const Frame frame = renumber(frames[static_cast<size_t>(24 * layout + 6 * (trial % 4) + trial % 6)], sequence++);
      size_t id = 0;
      const uint64_t start = start_now(b, false, port, frame, &id);
      PathState& path = b.path(false, port);
      // The command's access ends at edge X + 3 for a call after edge X, and its effect edge F is
      // X + 5. The start word driven after edge X leaves in the cycle that ends at edge X + 7.
      const uint64_t call = start + 1 + static_cast<uint64_t>(k + 1);
      b.run_until([&] { return path.cycle + 1 >= call; }, 100);
      b.expect_write(REG_PHC_CMD, load ? PHC_LOAD : PHC_STEP, true, what);
      b.quiesce(80);

      const Located where = locate(b, false, port, id);
      const size_t epoch = b.epochs().size() - 1;
      if (!where.segment || where.segment->epoch != static_cast<int>(epoch)) {
        b.fail(what + ": testbench: frame not found");
        continue;
      }
      const size_t sample = where.index + LATENCY;
      const std::vector<uint8_t>& epochs = watch->epoch[epoch];
      size_t effect = NONE;
      for (size_t n = sample > 8 ? sample - 8 : 1; n < epochs.size() && n < sample + 40; ++n) {
        if (epochs[n] != epochs[n - 1]) {
          effect = n;
          break;
        }
      }
      if (effect == NONE) {
        b.fail(what + ": testbench: no epoch change near the sample");
        continue;
      }
      const int distance = static_cast<int>(effect) - static_cast<int>(sample);
      distances.insert(distance);

      std::vector<Pop> pops;
      drain(b, &pops);
      const std::vector<Want> wants = queued_frames(b, from);
      if (wants.size() != 1 || pops.size() != 1) {
        b.fail(what + ": " + std::to_string(pops.size()) + " entries popped for " + std::to_string(wants.size()) + " queued frame");
        continue;
      }
      const Want& want = wants[0];
      if ((pops[0].tag & 0x7FFFFFFF) != want.tag || pops[0].time != want.time) {
        b.fail(what + ": entry " + hex(pops[0].tag) + " " + hex(pops[0].time) + ", the model gives " + hex(want.tag) + " " +
               hex(want.time) + " from the sample cycle");
      }
      const size_t rise = [&] {
        const std::vector<uint8_t>& irq = watch->irq[epoch];
        for (size_t n = sample; n < irq.size(); ++n) {
          if (irq[n] && !irq[n - 1]) return n;
        }
        return NONE;
      }();
      if (rise == NONE || rise < sample + 4) {
        b.fail(what + ": no o_irq rise from TSQ_PUSH after the sample");
        continue;
      }
      const bool step = pops[0].tag >> 31;
      const bool early = epochs[rise - 4] != epochs[sample];
      const bool late = epochs[rise - 3] != epochs[sample];
      std::printf("%s: effect edge %d cycles after the sample cycle, intake %zu or %zu cycles after it, STEP %d\n",
                  what.c_str(), distance, rise - 4 - sample, rise - 3 - sample, step);
      if (early == late && step != early) {
        b.fail(what + ": STEP " + std::to_string(step) + " with the effect edge " + std::to_string(distance) +
               " cycles after the sample cycle and the intake " + std::to_string(rise - 4 - sample) + " or " +
               std::to_string(rise - 3 - sample) + " cycles after it");
      }
    }
  }
  for (int distance = 0; distance <= 12; ++distance) {
    if (!distances.count(distance)) b.fail("testbench: no trial with the effect edge " + std::to_string(distance) + " cycles after the sample");
  }
  b.read_counters();
}

// ----------------------------------------------------------------------------
// Frame sample in the cycles around a commit
// ----------------------------------------------------------------------------
// One egress frame per trial whose sample cycle lies from four cycles before to four cycles after
// the access cycle of GO, with the old settings in force and the new ones in the shadow. Both sets
// write correctionField of every type with another latency, asymmetry and action, so a frame edited
// with a mixture matches neither. A sample up to the access cycle must use the old set and a later
// one the new set.
void test_meet_sample_commit(Bench& b) {
  boot(b);
  auto frames = load_frames("l2_events");
  const auto udp4 = load_frames("udp4_events");
  frames.insert(frames.end(), udp4.begin(), udp4.end());
  const Settings rx = make_settings(0, 0, PASS);
  std::map<int, std::string> seen_by_offset;
  int trial = 0;
  for (int round = 0; round < 8; ++round) {
    for (int offset = -4; offset <= 4; ++offset, ++trial) {
      const int port = trial % NUM_PORTS;
      const std::string what = "trial " + std::to_string(trial) + ", sample aimed " + std::to_string(offset) +
                               " cycles from the GO access";
      Settings old_tx = per_type(0x111111 + 0x1010 * static_cast<uint32_t>(trial), 0x1234 + trial, {ADD, ADD, SUB, INSERT}, 0x5);
      Settings new_tx = per_type(0x2A2A2A - 0x0F0F * static_cast<uint32_t>(trial), -0x2345 - trial, {INSERT, SUB, ADD, ADD}, 0xA);
      if (round & 1) std::swap(old_tx, new_tx);
      b.quiesce(20);
      b.commit(port, old_tx, rx);
      b.write_shadow(port, new_tx, rx);

      const Frame& frame = frames[static_cast<size_t>(24 * (round / 4 % 2) + 6 * (trial % 4) + (trial / 4) % 6)];
      size_t id = 0;
      const uint64_t start = start_now(b, false, port, frame, &id);
      PathState& path = b.path(false, port);
      b.run_until([&] { return path.cycle + static_cast<uint64_t>(offset) >= start + 4; }, 100);
      b.expect_write(REG_SET_COMMIT, 1, true, what + ": GO");
      const uint64_t go_ps = b.now();
      b.commit_wait(port, new_tx, rx, true, go_ps);
      b.quiesce(30);

      const Located where = locate(b, false, port, id);
      const uint64_t sample_ps = egress_sample_ps(b, where);
      const int distance = cycles_between(go_ps, sample_ps);
      const uint32_t mask = sample_ps ? matching(b, false, port, id, {old_tx, new_tx}) : 0;
      const char* names[4] = {"neither set (a mixture)", "the old set", "the new set", "both sets (testbench)"};
      seen_by_offset[distance] += mask == 1 ? 'o' : mask == 2 ? 'n' : 'x';
      if (!sample_ps) {
        b.fail(what + ": testbench: frame not recorded");
      } else if (mask == 0 || mask == 3) {
        b.fail(what + ": frame sampled " + std::to_string(distance) + " cycles after the GO access matches " + names[mask]);
      } else if (distance <= 0 && mask != 1) {
        b.fail(what + ": frame sampled " + std::to_string(-distance) + " cycles before the end of the GO access uses the new set");
      } else if (distance >= 1 && mask != 2) {
        b.fail(what + ": frame sampled " + std::to_string(distance) + " cycles after the GO access uses the old set");
      }
      b.settings_change(false, port, go_ps, true, new_tx);
    }
  }
  for (const auto& entry : seen_by_offset) {
    std::printf("sample %+d cycles from the GO access: %s (o old, n new)\n", entry.first, entry.second.c_str());
  }
  for (int distance = -4; distance <= 4; ++distance) {
    if (!seen_by_offset.count(distance)) b.fail("testbench: no frame sampled " + std::to_string(distance) + " cycles from the GO access");
  }
  b.read_counters();
}

// ----------------------------------------------------------------------------
// Slew rate written while a slew runs
// ----------------------------------------------------------------------------
constexpr uint32_t SLEW_ACTIVE = 1u << 1;
constexpr uint32_t RATE_MAX = 0x7FFFFFFF;

struct Snapshot {
  size_t cycle = NONE;   // access cycle of the CAPTURE
  uint32_t status = 0;
  uint64_t seconds = 0;
  uint32_t nanoseconds = 0;
  uint64_t residence = 0;
};

// CAPTURE and its reads with no idle cycle, PHC_STATUS read in the access right after the CAPTURE
Snapshot snapshot(Bench& b, const std::string& what) {
  Snapshot shot;
  const std::vector<ApbRead> run = b.write_read_run(
      {{REG_PHC_CMD, PHC_CAPTURE}}, {REG_PHC_STATUS, REG_PHC_SEC_HI, REG_PHC_SEC_LO, REG_PHC_NSEC, REG_PHC_RES_HI, REG_PHC_RES_LO});
  expect_run(b, run, 7, what + " capture");
  if (run.size() != 7 || run[0].err) return shot;
  shot.cycle = cycle_at(b, run[0].done_fs);
  shot.status = run[1].value;
  shot.seconds = (static_cast<uint64_t>(run[2].value) << 32) | run[3].value;
  shot.nanoseconds = run[4].value;
  shot.residence = (static_cast<uint64_t>(run[5].value) << 32) | run[6].value;
  return shot;
}

// model SLEW_ACTIVE of a cycle in the current core epoch
bool slew_active(Bench& b, const CoreWatch& watch, size_t cycle) {
  const std::vector<uint8_t>& levels = watch.slew[b.epochs().size() - 1];
  return cycle < levels.size() && levels[cycle] != 0;
}

// the snapshot against the time of day of the model in the CAPTURE cycle and its status two cycles later
void expect_model(Bench& b, const CoreWatch& watch, const Snapshot& shot, const std::string& what) {
  if (shot.cycle == NONE) return;
  const Timeline line = timeline(b, b.epochs().size() - 1);
  const agr_model::Tod& tod = line.tod(shot.cycle);
  const uint32_t status = slew_active(b, watch, shot.cycle + 2) ? SLEW_ACTIVE : 0;
  if (shot.seconds != tod.sec || shot.nanoseconds != tod.nsec) {
    b.fail(what + ": CAPTURE in cycle " + std::to_string(shot.cycle) + " gives " + std::to_string(shot.seconds) + " s " +
           std::to_string(shot.nanoseconds) + " ns, the slew rule gives " + std::to_string(tod.sec) + " s " +
           std::to_string(tod.nsec) + " ns (fraction " + hex(tod.frac) + ")");
  }
  if ((shot.status & SLEW_ACTIVE) != (status & SLEW_ACTIVE)) {
    b.fail(what + ": SLEW_ACTIVE reads " + std::to_string((shot.status >> 1) & 1) + ", the slew rule gives " +
           std::to_string((status >> 1) & 1));
  }
}

// time of day less the residence counter, in 2^-16 ns
int64_t offset_units(const Snapshot& shot) {
  const int64_t tod = static_cast<int64_t>(shot.seconds * NSEC_PER_SEC + shot.nanoseconds);
  return tod * 65536 - static_cast<int64_t>(shot.residence);
}

// Four edges of the increment {2, fraction}, then the increment {2, 0} again; the time-of-day fraction
// is left at the model's value, which the caller needs near one end of its range.
uint32_t shift_fraction(Bench& b, uint32_t fraction, const std::string& what) {
  const std::vector<ApbRead> run = b.write_run(
      {{REG_PHC_INCR_FRAC, fraction}, {REG_PHC_INCR_NS, 2}, {REG_PHC_INCR_FRAC, 0}, {REG_PHC_INCR_NS, 2}});
  expect_run(b, run, 4, what + " fraction shift");
  b.run_core(4);
  return b.epochs().back().tod.back().frac;
}

struct RateCase {
  int32_t total;
  uint32_t start, first, second;
};

// The increment is exactly 2 ns, so the time-of-day fraction holds still outside the slew. It is set
// to 2^32 - 4 before the slew, which makes a time of day that gained even 4 units more than the
// remainder lost read one nanosecond high, and to 0 afterwards, which shows any shortfall.
void test_meet_slew_rate(Bench& b) {
  auto watch = attach(b);
  boot(b);
  const std::vector<ApbRead> exact = b.write_run({{REG_PHC_INCR_FRAC, 0}, {REG_PHC_INCR_NS, 2}});
  expect_run(b, exact, 2, "increment of 2 ns");

  const RateCase cases[] = {
      {100, RATE_MAX, 0x00000001, 0x40000000},
      {-100, 0x00000001, RATE_MAX, 0x40000000},
      {100, 0x12345678, 0x00000000, 0x40000001},
      {-100, 0x00000000, 0x7FFFFFFE, 0x20000000},
      {100, RATE_MAX, 0x20000000, 0x00000000},
  };
  std::set<int> first_gaps, second_gaps;
  int trial = 0;
  for (const RateCase& rates : cases) {
    for (int delay = -1; delay <= 17; ++delay, ++trial) {
      const int later = (delay + 5 * (trial / 19) + 1) % 19 - 1;
      const std::string what = "slew " + std::to_string(rates.total) + " ns, rates " + hex(rates.start) + " " +
                               hex(rates.first) + " " + hex(rates.second) + ", trial " + std::to_string(trial);

      // time base
      load_time(b, 0x2000 + static_cast<uint64_t>(trial), 500000000);
      const uint32_t high = shift_fraction(b, 0x3FFFFFFF, what);
      if (high < 0xFFFFFFF0u) b.fail(what + ": testbench: time-of-day fraction " + hex(high) + " before the slew");
      expect_run(b, b.write_run({{REG_PHC_SLEW_RATE, rates.start}, {REG_PHC_SLEW_TOTAL, static_cast<uint32_t>(rates.total)}}),
                 2, what + " slew setup");
      const Snapshot before = snapshot(b, what + " before the slew");
      expect_model(b, *watch, before, what + " before the slew");

      // SLEW, then two rate writes at the swept distances
      std::vector<ApbRead> accesses;
      auto write_after = [&](std::vector<std::pair<uint32_t, uint32_t>> writes, int idle) {
        if (idle > 0) b.run_core(static_cast<uint64_t>(idle));
        for (const ApbRead& access : b.write_run(writes)) accesses.push_back(access);
      };
      // a distance of -1 chains the write into the previous run, with no idle cycle
      std::vector<std::vector<std::pair<uint32_t, uint32_t>>> runs = {{{REG_PHC_CMD, PHC_SLEW}}};
      std::vector<int> idle = {0};
      for (const auto& next : {std::make_pair(delay, rates.first), std::make_pair(later, rates.second)}) {
        if (next.first < 0) {
          runs.back().push_back({REG_PHC_SLEW_RATE, next.second});
        } else {
          runs.push_back({{REG_PHC_SLEW_RATE, next.second}});
          idle.push_back(next.first);
        }
      }
      for (size_t k = 0; k < runs.size(); ++k) write_after(runs[k], idle[k]);
      expect_run(b, accesses, 3, what + " rate writes");
      if (accesses.size() != 3) continue;
      const int first_gap = static_cast<int>(cycle_at(b, accesses[1].done_fs) - cycle_at(b, accesses[0].done_fs));
      const int second_gap = static_cast<int>(cycle_at(b, accesses[2].done_fs) - cycle_at(b, accesses[1].done_fs));
      first_gaps.insert(first_gap);
      second_gaps.insert(second_gap);

      // while the slew runs, CAPTUREs at spacings that give the fraction several phases
      const Timeline line = timeline(b, b.epochs().size() - 1);
      for (int probe = 0; probe < 6; ++probe) {
        const std::vector<ApbRead> run = b.write_read_run({{REG_PHC_CMD, PHC_CAPTURE}}, {REG_PHC_STATUS, REG_PHC_NSEC});
        if (run.size() != 3 || run[0].err) {
          b.fail(what + ": testbench: CAPTURE probe " + std::to_string(probe) + " not completed");
          break;
        }
        const size_t cycle = cycle_at(b, run[0].done_fs);
        const bool active = (run[1].value & SLEW_ACTIVE) != 0;
        if (run[2].value != line.tod(cycle).nsec || active != slew_active(b, *watch, cycle + 2)) {
          b.fail(what + ": probe " + std::to_string(probe) + ", CAPTURE in cycle " + std::to_string(cycle) + " gives " +
                 std::to_string(run[2].value) + " ns, SLEW_ACTIVE " + std::to_string(active) + "; the slew rule gives " +
                 std::to_string(line.tod(cycle).nsec) + " ns (fraction " + hex(line.tod(cycle).frac) + "), SLEW_ACTIVE " +
                 std::to_string(slew_active(b, *watch, cycle + 2)));
        }
        b.run_core(static_cast<uint64_t>(probe % 3));
      }
      const Snapshot during = snapshot(b, what + " during the slew");
      expect_model(b, *watch, during, what + " during the slew");
      if (during.cycle != NONE && !slew_active(b, *watch, during.cycle + 2)) {
        b.fail(what + ": testbench: the slew ended inside the window");
      }

      // to the end of the slew
      b.expect_write(REG_PHC_SLEW_RATE, RATE_MAX, true, what + " finishing rate");
      b.run_until([&] { return (b.read(REG_PHC_STATUS) & SLEW_ACTIVE) == 0; }, 1200);
      const Snapshot after = snapshot(b, what + " after the slew");
      expect_model(b, *watch, after, what + " after the slew");
      const int64_t gained = offset_units(after) - offset_units(before);
      if (gained != static_cast<int64_t>(rates.total) * 65536) {
        b.fail(what + " (SLEW " + std::to_string(first_gap) + " cycles before the first rate write, " +
               std::to_string(second_gap) + " between the rate writes): the time of day gained " +
               std::to_string(static_cast<double>(gained) / 65536) + " ns over the residence counter, PHC_SLEW_TOTAL is " +
               std::to_string(rates.total) + " ns");
      }
      const uint32_t low = shift_fraction(b, 1, what);
      if (low != 0) b.fail(what + ": testbench: time-of-day fraction " + hex(low) + " after the slew");
      const Snapshot settled = snapshot(b, what + " with fraction 0");
      expect_model(b, *watch, settled, what + " with fraction 0");
    }
  }

  std::string list;
  for (int gap : first_gaps) list += " " + std::to_string(gap);
  std::printf("SLEW to first rate write, access cycles apart:%s\n", list.c_str());
  list.clear();
  for (int gap : second_gaps) list += " " + std::to_string(gap);
  std::printf("first to second rate write, access cycles apart:%s\n", list.c_str());
  for (int gap = 2; gap < 18; ++gap) {
    if (!first_gaps.count(gap) || !second_gaps.count(gap)) {
      b.fail("testbench: no rate write " + std::to_string(gap) + " cycles after the previous access");
    }
  }
}

// ----------------------------------------------------------------------------
// Reset values in use right after a core reset
// ----------------------------------------------------------------------------
constexpr uint64_t INCR_RESET = (2ull << 32) | 0x8F5C28F6u;

// time of day of cycle n after a reset with the reset increment in force throughout, in 2^-32 ns
unsigned __int128 reset_time(size_t n) { return static_cast<unsigned __int128>(n) * INCR_RESET; }

void expect_reset_time(Bench& b, const CoreWatch& watch, const Snapshot& shot, const std::string& what) {
  if (shot.cycle == NONE) return;
  const unsigned __int128 units = reset_time(shot.cycle);
  const uint64_t ns = static_cast<uint64_t>(units >> 32);
  const uint64_t res = static_cast<uint64_t>(units >> 16);
  if (shot.seconds * NSEC_PER_SEC + shot.nanoseconds != ns || shot.residence != res) {
    b.fail(what + ": CAPTURE in cycle " + std::to_string(shot.cycle) + " gives " + std::to_string(shot.seconds) + " s " +
           std::to_string(shot.nanoseconds) + " ns, residence " + std::to_string(shot.residence) +
           "; the reset increment 2.56 ns from cycle 0 gives " + std::to_string(ns) + " ns, residence " +
           std::to_string(res));
  }
  expect_model(b, watch, shot, what);
}

// Every register away from its reset value, a slew running and the strobe armed, then a core reset
// and, from its first access on, a PHC_INCR_NS write that must apply the reset PHC_INCR_FRAC, SLEW
// commands on the reset PHC_SLEW_TOTAL and PHC_SLEW_RATE, a PPS with the reset PPS_WIDTH of 0 and a
// strobe armed on the reset STROBE_PERIOD of 0 (one-shot).
void test_meet_reset_values_use(Bench& b) {
  auto watch = attach(b);
  boot(b);

  // held state away from reset
  for (const Writable& entry : writables()) {
    if (entry.write) b.expect_write(entry.reg, entry.value, true, hex(entry.reg) + " before the reset");
  }
  b.expect_write(REG_PHC_SLEW_RATE, RATE_MAX, true, "PHC_SLEW_RATE before the reset");
  b.expect_write(REG_PHC_SLEW_TOTAL, 100000, true, "PHC_SLEW_TOTAL before the reset");
  b.expect_write(REG_PHC_CMD, PHC_SLEW, true, "SLEW before the reset");
  b.expect_write(REG_STROBE_CTRL, 1, true, "strobe armed before the reset");
  b.run_core(40);
  b.expect_read(REG_PHC_STATUS, SLEW_ACTIVE, "slew running before the reset");
  b.core_reset(RESET_CYCLES);

  // increment: the first access writes NS alone
  const std::vector<ApbRead> first = b.write_read_run({{REG_PHC_INCR_NS, 2}}, {REG_PHC_INCR_FRAC, REG_PHC_INCR_NS});
  expect_run(b, first, 3, "PHC_INCR_NS in the first access");
  if (first.size() == 3) {
    const size_t cycle = cycle_at(b, first[0].done_fs);
    std::printf("PHC_INCR_NS write completed in core cycle %zu after the reset\n", cycle);
    if (cycle == NONE || cycle > 2) b.fail("testbench: the PHC_INCR_NS write was not the first access after the reset");
    expect_value(b, first[1], 0x8F5C28F6, "PHC_INCR_FRAC after the first write");
    expect_value(b, first[2], 2, "PHC_INCR_NS after the first write");
  }
  const Snapshot early = snapshot(b, "first CAPTURE");
  expect_reset_time(b, *watch, early, "first CAPTURE after the reset");
  b.run_core(10000);
  const Snapshot late = snapshot(b, "second CAPTURE");
  expect_reset_time(b, *watch, late, "second CAPTURE after the reset");
  if (early.cycle != NONE && late.cycle != NONE) {
    const double cycles = static_cast<double>(late.cycle - early.cycle);
    const double gained = static_cast<double>(late.nanoseconds) - static_cast<double>(early.nanoseconds);
    const double want = cycles * static_cast<double>(INCR_RESET) / 4294967296.0;
    std::printf("%.0f cycles between the CAPTUREs: %.0f ns, %.3f ns per cycle\n", cycles, gained, gained / cycles);
    if (std::fabs(gained - want) >= 1.0) {
      b.fail("the time of day gained " + std::to_string(gained) + " ns in " + std::to_string(cycles) +
             " cycles, the reset increment {2, 0x8F5C28F6} gives " + std::to_string(want) + " ns");
    }
  }

  // SLEW on the reset total, then on a written total with the reset rate
  b.expect_write(REG_PHC_CMD, PHC_SLEW, true, "SLEW with the reset total");
  b.run_core(200);
  expect_reset_time(b, *watch, snapshot(b, "after SLEW"), "200 cycles after a SLEW with the reset PHC_SLEW_TOTAL");
  b.expect_write(REG_PHC_SLEW_TOTAL, 40, true, "PHC_SLEW_TOTAL");
  b.expect_write(REG_PHC_CMD, PHC_SLEW, true, "SLEW with the reset rate");
  b.run_core(200);
  const Snapshot stalled = snapshot(b, "after SLEW of 40 ns");
  expect_reset_time(b, *watch, stalled, "200 cycles after a SLEW of 40 ns with the reset PHC_SLEW_RATE");
  if (!(stalled.status & SLEW_ACTIVE)) b.fail("SLEW of 40 ns at rate 0: SLEW_ACTIVE reads 0, the remainder is 40 ns");
  b.expect_read(REG_PHC_SLEW_RATE, 0, "PHC_SLEW_RATE after the SLEW");
  b.expect_write(REG_PHC_SLEW_TOTAL, 0, true, "PHC_SLEW_TOTAL");
  b.expect_write(REG_PHC_CMD, PHC_SLEW, true, "SLEW of 0");
  b.expect_read(REG_PHC_STATUS, 0, "PHC_STATUS after a SLEW of 0");

  // PPS with the reset width: no pulse, the cause still set
  const size_t epoch = b.epochs().size() - 1;
  load_time(b, 7, NSEC_PER_SEC - 600);
  const size_t loaded = b.phc_cycle() - 1;
  if (b.read(REG_IRQ_STATUS) & IRQ_PPS) b.fail("PPS cause set before the second");
  b.run_core(400);
  const std::vector<size_t> want = timeline(b, epoch).pps_cycles(loaded, watch->epoch[epoch]);
  const std::vector<size_t> seen = rises(watch->pps[epoch], 1, watch->pps[epoch].size());
  if (want.size() != 1) b.fail("testbench: the rule gives " + std::to_string(want.size()) + " PPS rises after the load");
  if (!seen.empty()) {
    b.fail("o_pps rose in cycle " + std::to_string(seen[0]) + " with the reset PPS_WIDTH of 0, " +
           std::to_string(high_run(watch->pps[epoch], seen[0])) + " cycles wide; expected no pulse");
  }
  if (!(b.read(REG_IRQ_STATUS) & IRQ_PPS)) b.fail("PPS cause not set after the second with PPS_WIDTH 0");

  // strobe armed without a period write
  const Snapshot now = snapshot(b, "strobe start");
  if (now.cycle == NONE) return;
  const uint64_t start = now.seconds * NSEC_PER_SEC + now.nanoseconds + 300;
  const uint32_t seconds = static_cast<uint32_t>(start / NSEC_PER_SEC);
  const uint32_t nsec = static_cast<uint32_t>(start % NSEC_PER_SEC);
  const std::vector<ApbRead> arm = b.write_read_run(
      {{REG_STROBE_SEC, seconds}, {REG_STROBE_NSEC, nsec}, {REG_STROBE_CTRL, 1}}, {REG_STROBE_PERIOD, REG_STROBE_CTRL});
  expect_run(b, arm, 5, "strobe arm");
  if (arm.size() != 5) return;
  expect_value(b, arm[3], 0, "STROBE_PERIOD at its reset value");
  expect_value(b, arm[4], 1, "STROBE_CTRL armed");
  const size_t access = cycle_at(b, arm[2].done_fs);
  b.run_core(900);
  const size_t end = b.phc_cycle() - 1;
  const Timeline line = timeline(b, epoch);
  const size_t reach = line.reached((static_cast<Units>(seconds) * NSEC_PER_SEC + nsec) << 8, access + 1);
  const std::vector<size_t> pulses = rises(watch->strobe[epoch], access + 1, end);
  if (reach + 2 >= end || pulses.size() != 1 || pulses[0] != reach + 2) {
    b.fail("strobe with the reset STROBE_PERIOD of 0: " + std::to_string(pulses.size()) + " pulses, first in cycle " +
           std::to_string(pulses.empty() ? 0 : pulses[0]) + "; expected one pulse in cycle " + std::to_string(reach + 2));
  }
  b.expect_read(REG_STROBE_CTRL, 0, "STROBE_CTRL after the one-shot pulse");
  if (b.read(REG_IRQ_STATUS) & IRQ_STROBE_DISARM) b.fail("STROBE_DISARM set after a one-shot pulse");
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
const RegisterTest registered[] = {
    {"meet_shadow_commit", test_meet_shadow_commit},
    {"meet_reset_first_access", test_meet_reset_first_access},
    {"meet_write_pairs", test_meet_write_pairs},
    {"meet_capture_read", test_meet_capture_read},
    {"meet_queue_next", test_meet_queue_next},
    {"meet_rx_reset_mailbox", test_meet_rx_reset_mailbox},
    {"meet_step_insert", test_meet_step_insert},
    {"meet_sample_commit", test_meet_sample_commit},
    {"meet_slew_rate", test_meet_slew_rate},
    {"meet_reset_values_use", test_meet_reset_values_use},
};

}  // namespace
