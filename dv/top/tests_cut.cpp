// ============================================================================
// tests_cut.cpp: frames cut short and the frames after them
// ============================================================================
#include <zlib.h>

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "bench.h"
#include "frame_bytes.h"
#include "steps.h"
#include "tsq_model.h"

using namespace bench;
using namespace frame_bytes;

namespace {

constexpr uint32_t TX_LATENCY = 0x1A0;
constexpr uint32_t RX_LATENCY = 0x240;
constexpr int32_t ASYMMETRY = 0x2345;
constexpr int PAIR_GAP = 24;            // idle bytes ahead of each pair
constexpr int REPORTED = 12;
constexpr size_t INTAKE_CYCLES = 48;    // core cycles after a frame in which its queue entry may be taken
constexpr double INGRESS_TOLERANCE_NS = 2.56 + 0.5 + 0.01;

enum Count { NONE = 0, EDITED = 1, SKIPPED = 2, ERRORED = 3 };
const char* const COUNT_NAMES[] = {"not counted", "edited", "skipped", "errored"};

// ----------------------------------------------------------------------------
// Frames
// ----------------------------------------------------------------------------
Frame find(const std::string& set, const std::string& name) {
  static std::map<std::string, std::vector<Frame>> sets;
  if (!sets.count(set)) sets[set] = load_frames(set);
  for (const Frame& frame : sets[set]) {
    if (frame.name == name) return frame;
  }
  std::fprintf(stderr, "FAIL: frame %s not in set %s\n", name.c_str(), set.c_str());
  std::exit(1);
}

// UDP/IPv6 Sync whose trailer starts at frame byte `trailer`
Frame long_frame(bool tagged, long trailer) {
  return find("cut_long", std::string("cut") + (tagged ? "_vlan" : "") + "_t" + std::to_string(trailer));
}

const char* const TYPE_NAMES[] = {"sync", "delay_req", "pdelay_req", "pdelay_resp"};

// whole event frame of class l2, udp4 or udp6
Frame next_frame(const std::string& cls, bool tagged, int type) {
  return find("cut_next", std::string(tagged ? "vlan_" : "") + cls + "_next_" + TYPE_NAMES[type & 3]);
}

uint32_t residue(const std::vector<uint8_t>& bytes) {
  if (bytes.size() < 4) return 0xFFFFFFFF;
  const size_t body = bytes.size() - 4;
  const uint32_t crc = static_cast<uint32_t>(crc32(0L, bytes.data(), static_cast<uInt>(body)));
  uint32_t fcs = 0;
  for (int k = 0; k < 4; ++k) fcs |= static_cast<uint32_t>(bytes[body + k]) << (8 * k);
  return crc ^ fcs;
}

std::string hex(uint64_t value, int digits) {
  char text[24];
  std::snprintf(text, sizeof(text), "0x%0*llx", digits, static_cast<unsigned long long>(value));
  return text;
}

// ----------------------------------------------------------------------------
// Pairs
// ----------------------------------------------------------------------------
// A frame that ends early and the frame after it, with the outcome of the first as the
// specification gives it. The second is a whole frame that must be edited.
struct Pair {
  bool ingress = false;
  int port = 0;
  size_t first = 0, second = 0;  // send ids
  std::string stimulus;
  Frame second_frame;
  int first_count = ERRORED;
  bool first_written = false;    // correctionField of the first frame written
  bool first_error = false;      // error character in place of its last FCS byte
  bool by_start = false;         // the first frame ends at the second's start
  int distance = -1;             // start words apart, where the stimulus fixes it
  int gap = -1;                  // bytes from the terminate to the next start, where the stimulus fixes it
};

struct Run {
  explicit Run(Bench& bench) : b(bench) {}
  Bench& b;
  std::vector<Pair> pairs;
  size_t next_id[2][NUM_PORTS] = {};
  uint32_t counters_before[NUM_PORTS][3] = {};

  size_t queue(bool ingress, int port, const Send& send) {
    b.send(ingress, port, send);
    return next_id[ingress][port]++;
  }
};

// first frame ended by a terminate at frame byte `end`, then the second at `gap` idle bytes more than
// the minimum
void send_pair(Run& run, Pair pair, const Frame& first, int first_lane4, long end, const Frame& second,
               int second_lane4, int gap, bool close = false) {
  Send cut;
  cut.frame = first;
  cut.lane4 = first_lane4;
  cut.inject_offset = static_cast<int>(end);
  cut.inject_char = 0xFD;
  cut.extra_gap = PAIR_GAP;
  pair.first = run.queue(pair.ingress, pair.port, cut);
  Send next;
  next.frame = second;
  next.lane4 = second_lane4;
  next.extra_gap = gap;
  next.close = close;
  pair.second = run.queue(pair.ingress, pair.port, next);
  pair.second_frame = second;
  run.pairs.push_back(pair);
}

// First frame ended by the second's start at frame byte `at`. The MAC model places one start per
// send, so the second frame rides in the first one's bytes after a start character put in by
// injection, and its patch adds the entry of the first to the sends list ahead of its own.
void send_cut_by_start(Run& run, Pair pair, const Frame& first, int first_lane4, long at, const Frame& second) {
  Send joined;
  joined.frame = first;
  joined.frame.bytes.resize(static_cast<size_t>(at) + 1);
  for (int k = 0; k < 6; ++k) joined.frame.bytes.push_back(0x55);
  joined.frame.bytes.push_back(0xD5);
  joined.frame.bytes.insert(joined.frame.bytes.end(), second.bytes.begin(), second.bytes.end());
  joined.frame.name = second.name;
  joined.lane4 = first_lane4;
  joined.inject_offset = static_cast<int>(at);
  joined.inject_char = 0xFB;
  joined.extra_gap = PAIR_GAP;
  Bench* bench = &run.b;
  const bool ingress = pair.ingress;
  const int port = pair.port;
  const std::string first_name = first.name;
  joined.patch = [bench, ingress, port, first_name](Send& next, uint64_t) {
    Send entry = next;
    entry.frame.name = first_name;
    entry.patch = nullptr;
    bench->path(ingress, port).sends.push_back(entry);
  };
  pair.first = run.queue(pair.ingress, pair.port, joined);
  pair.second = run.next_id[pair.ingress][pair.port]++;
  pair.second_frame = second;
  pair.by_start = true;
  run.pairs.push_back(pair);
}

// the second frame's entry takes its own bytes back, so the path checks see a clean frame
void restore_sends(Run& run) {
  for (const Pair& pair : run.pairs) {
    if (!pair.by_start) continue;
    std::vector<Send>& sends = run.b.path(pair.ingress, pair.port).sends;
    if (pair.second >= sends.size()) continue;
    sends[pair.second].frame = pair.second_frame;
    sends[pair.second].inject_offset = -1;
  }
}

// ----------------------------------------------------------------------------
// Settings and counters
// ----------------------------------------------------------------------------
// add with ASYM for every messageType in the tested directions, pass in the other
void commit_add(Bench& b, bool ingress, bool egress, bool queue) {
  const Settings tx = egress ? make_settings(TX_LATENCY, ASYMMETRY, ADD, true, queue)
                             : make_settings(TX_LATENCY, ASYMMETRY, PASS);
  const Settings rx = ingress ? make_settings(RX_LATENCY, ASYMMETRY, ADD, true, queue)
                              : make_settings(RX_LATENCY, ASYMMETRY, PASS);
  for (int port = 0; port < NUM_PORTS; ++port) b.commit(port, tx, rx);
}

void read_before(Run& run) {
  for (int port = 0; port < NUM_PORTS; ++port) {
    for (int kind = 0; kind < 3; ++kind) run.counters_before[port][kind] = run.b.read(counter_reg(port, kind));
  }
}

// counter rises against the pairs' counts as the specification gives them
void check_counters(Run& run) {
  uint32_t want[NUM_PORTS][3] = {};
  for (const Pair& pair : run.pairs) {
    if (pair.first_count != NONE) want[pair.port][pair.first_count - 1]++;
    want[pair.port][EDITED - 1]++;
  }
  const char* names[3] = {"CNT_EDITED", "CNT_SKIPPED", "CNT_ERRORED"};
  for (int port = 0; port < NUM_PORTS; ++port) {
    for (int kind = 0; kind < 3; ++kind) {
      const uint32_t rise = run.b.read(counter_reg(port, kind)) - run.counters_before[port][kind];
      if (rise != want[port][kind]) {
        run.b.fail(std::string(names[kind]) + "(" + std::to_string(port) + ") rose by " + std::to_string(rise) +
                   ", the specification gives " + std::to_string(want[port][kind]) + " for the frames sent");
      }
    }
  }
}

// ----------------------------------------------------------------------------
// Frame checks after the run
// ----------------------------------------------------------------------------
struct Located {
  const FrameView* in = nullptr;
  const FrameView* out = nullptr;
  const FrameView* model = nullptr;
  const agr_model::FrameInfo* info = nullptr;
};

struct PathFrames {
  std::vector<FrameView> in, out, model;
  agr_model::PathDetail detail;
  std::map<size_t, size_t> start_of;  // send id to start word index
};

const FrameView* at_start(const std::vector<FrameView>& frames, size_t start) {
  for (const FrameView& frame : frames) {
    if (frame.start_index == start) return &frame;
  }
  return nullptr;
}

// frames of one path by start word, from its one segment
std::unique_ptr<PathFrames> path_frames(Bench& b, bool ingress, int port) {
  PathState& state = b.path(ingress, port);
  if (state.segments.size() != 1) {
    b.fail(state.name + ": " + std::to_string(state.segments.size()) + " segments, one expected");
    return nullptr;
  }
  Segment& segment = state.segments.front();
  auto frames = std::make_unique<PathFrames>();
  frames->detail = agr_model::run_path_detail(
      ingress, segment.in, [&](size_t index) { return b.frame_sample(state, segment, index); }, MAX_VLAN);
  frames->in = split_frames(segment.in);
  std::vector<Word> shifted(segment.out.begin() + std::min(segment.out.size(), size_t{LATENCY}), segment.out.end());
  frames->out = split_frames(shifted);
  frames->model = split_frames(frames->detail.result.out);
  for (const StartInfo& start : segment.starts) frames->start_of[start.send_id] = start.index;
  return frames;
}

Located locate(const PathFrames& frames, size_t send_id) {
  Located found;
  const auto start = frames.start_of.find(send_id);
  if (start == frames.start_of.end()) return found;
  found.in = at_start(frames.in, start->second);
  found.out = at_start(frames.out, start->second);
  found.model = at_start(frames.model, start->second);
  for (const agr_model::FrameInfo& info : frames.detail.frames) {
    if (info.start == start->second) found.info = &info;
  }
  return found;
}

// lane position of a frame's start character in its path's stream
long line_position(const FrameView& frame) {
  return 8 * static_cast<long>(frame.start_index) + (frame.lane4 ? 4 : 0);
}

bool has_control(const FrameView& frame, size_t from) {
  for (size_t k = from; k < frame.control.size(); ++k) {
    if (frame.control[k]) return true;
  }
  return false;
}

// first frame byte at which two views differ, or -1
long first_difference(const FrameView& a, const FrameView& b) {
  const size_t common = std::min(a.bytes.size(), b.bytes.size());
  for (size_t k = 0; k < common; ++k) {
    if (a.bytes[k] != b.bytes[k] || a.control[k] != b.control[k]) return static_cast<long>(k);
  }
  return a.bytes.size() == b.bytes.size() ? -1 : static_cast<long>(common);
}

// status fields of a frame as it left, for the reports
std::string describe(const FrameView& frame) {
  const FrameLayout layout = frame_layout(frame.bytes);
  std::string text;
  if (layout.trailer >= 0 && static_cast<size_t>(layout.trailer) + 1 < frame.bytes.size()) {
    text += "trailer " + hex(read16(frame.bytes, static_cast<size_t>(layout.trailer)), 4) + ", ";
  }
  if (layout.udp != 0 && !is_udp6(layout) && layout.udp + 7 < frame.bytes.size()) {
    text += "UDP checksum " + hex(read16(frame.bytes, layout.udp + 6), 4) + ", ";
  }
  if (!layout.name.empty() && layout.ptp + 16 <= frame.bytes.size()) {
    uint64_t correction = 0;
    for (int k = 0; k < 8; ++k) correction = (correction << 8) | frame.bytes[layout.ptp + 8 + k];
    text += "correctionField " + hex(correction, 16) + ", ";
  }
  if (frame.terminated) {
    static const char* const STATUS[] = {"no UDP checksum", "UDP checksum good", "UDP checksum bad"};
    text += STATUS[udp_status(frame.bytes)];
    text += fcs_good(frame.bytes) ? ", FCS good" : ", FCS bad";
  }
  return text;
}

using steps::Findings;

// the frame after the cut one: its own edits only, bit for bit as the model gives
void check_second(Findings& findings, const Pair& pair, const Located& frame) {
  const std::string where = pair.stimulus + ": second frame '" + pair.second_frame.name + "'";
  if (!frame.in || !frame.out || !frame.model || !frame.info) {
    findings.add(where + " not found in the input, the output or the model");
    return;
  }
  if (!frame.out->terminated || frame.out->bytes.size() != frame.in->bytes.size()) {
    findings.add(where + " did not leave whole");
    return;
  }
  const long differs = first_difference(*frame.out, *frame.model);
  if (differs >= 0) {
    findings.add(where + ": expected " + describe(*frame.model) + " (model); seen " + describe(*frame.out) +
                 ", first difference at frame byte " + std::to_string(differs));
  }
  if (!fcs_good(frame.out->bytes)) findings.add(where + " left with a bad FCS (zlib CRC-32)");
  const int status = udp_status(frame.in->bytes);
  if (udp_status(frame.out->bytes) != status || status == 2) {
    findings.add(where + ": UDP checksum status " + std::to_string(udp_status(frame.out->bytes)) +
                 " out, " + std::to_string(status) + " in, expected good in and out");
  }
  if (has_control(*frame.out, 0)) findings.add(where + " left with a control character");
  if (frame.info->count != EDITED || !frame.info->corr_written) {
    findings.add(where + ": the model gives " + COUNT_NAMES[frame.info->count] +
                 (frame.info->corr_written ? "" : " without correctionField") + ", the specification edited");
  }
}

// the cut frame: correctionField as the specification gives, nothing else changed, FCS status kept
void check_first(Findings& findings, const Pair& pair, const Located& frame) {
  const std::string where = pair.stimulus + ": cut frame";
  if (!frame.in || !frame.out || !frame.info) {
    findings.add(where + " not found in the input, the output or the model");
    return;
  }
  if (frame.info->count != pair.first_count || frame.info->corr_written != pair.first_written ||
      frame.info->error_char != pair.first_error) {
    findings.add(where + ": the model gives " + COUNT_NAMES[frame.info->count] +
                 (frame.info->corr_written ? ", correctionField written" : "") +
                 (frame.info->error_char ? ", error character" : "") + "; the specification gives " +
                 COUNT_NAMES[pair.first_count] + (pair.first_written ? ", correctionField written" : "") +
                 (pair.first_error ? ", error character" : ""));
  }
  const FrameView& in = *frame.in;
  const FrameView& out = *frame.out;
  if (out.bytes.size() < in.bytes.size() || out.terminated != in.terminated) {
    findings.add(where + " changed length or lost its end");
    return;
  }
  const FrameLayout layout = frame_layout(in.bytes);
  const size_t corr = layout.ptp + 8;
  const size_t length = in.bytes.size();
  const size_t fcs = pair.by_start || length < 4 ? length : length - 4;
  bool corr_changed = false;
  for (size_t k = 0; k < length; ++k) {
    const bool in_corr = !layout.name.empty() && k >= corr && k < corr + 8;
    const bool last = pair.first_error && k + 1 == length;
    if (last) {
      if (!out.control[k] || out.bytes[k] != 0xFE) findings.add(where + ": no error character in its last byte");
      continue;
    }
    if (out.control[k] != in.control[k]) {
      findings.add(where + ": control flag changed at frame byte " + std::to_string(k));
      return;
    }
    if (in_corr) {
      corr_changed = corr_changed || out.bytes[k] != in.bytes[k];
    } else if (k < fcs && out.bytes[k] != in.bytes[k]) {
      findings.add(where + ": frame byte " + std::to_string(k) + " changed outside correctionField");
      return;
    }
  }
  if (corr_changed != pair.first_written) {
    findings.add(where + ": correctionField " + (corr_changed ? "changed" : "unchanged") + ", expected " +
                 (pair.first_written ? "written" : "unchanged"));
  }
  if (!pair.by_start && !pair.first_error && residue(out.bytes) != residue(in.bytes)) {
    findings.add(where + ": FCS residue " + hex(residue(out.bytes), 8) + " out, " + hex(residue(in.bytes), 8) +
                 " in, expected equal");
  }
  if (frame.model && first_difference(out, *frame.model) >= 0) {
    findings.add(where + ": differs from the model at frame byte " + std::to_string(first_difference(out, *frame.model)));
  }
}

void check_pairs(Run& run) {
  Findings findings(run.b, REPORTED);
  std::map<std::pair<bool, int>, std::unique_ptr<PathFrames>> paths;
  size_t checked = 0;
  for (const Pair& pair : run.pairs) {
    auto& frames = paths[{pair.ingress, pair.port}];
    if (!frames) frames = path_frames(run.b, pair.ingress, pair.port);
    if (!frames) return;
    const Located first = locate(*frames, pair.first);
    const Located second = locate(*frames, pair.second);
    if (pair.distance >= 0 && first.in && second.in &&
        second.in->start_index - first.in->start_index != static_cast<size_t>(pair.distance)) {
      findings.add(pair.stimulus + ": starts " + std::to_string(second.in->start_index - first.in->start_index) +
                   " words apart, the stimulus needs " + std::to_string(pair.distance) + " (testbench fault)");
    }
    if (pair.gap >= 0 && first.in && second.in) {
      const long gap = line_position(*second.in) - line_position(*first.in) - 8 -
                       static_cast<long>(first.in->bytes.size());
      if (gap != pair.gap) {
        findings.add(pair.stimulus + ": " + std::to_string(gap) + " bytes from the terminate to the next start, " +
                     "the stimulus needs " + std::to_string(pair.gap) + " (testbench fault)");
      }
    }
    check_first(findings, pair, first);
    check_second(findings, pair, second);
    checked++;
  }
  std::printf("cut frames: %zu pairs checked\n", checked);
  if (checked == 0) run.b.fail("no pair was sent");
}

// ----------------------------------------------------------------------------
// Queue
// ----------------------------------------------------------------------------
struct Pop {
  uint64_t ps;
  uint32_t tag, time;
};

// entries of the second frames, popped in batches, against the model's frames in order per source
struct QueueCheck {
  explicit QueueCheck(Bench& bench) : b(bench) {}
  Bench& b;
  std::vector<Pop> pops;
  uint32_t drops = 0;

  void drain() {
    for (int count = 0; count < 64; ++count) {
      bool err = false;
      const uint32_t tag = b.read(REG_TSQ_TAG, &err);
      if (err) break;
      const uint32_t time = b.read(REG_TSQ_TIME, &err);
      if (err) b.fail("TSQ_TIME read gave PSLVERR");
      pops.push_back(Pop{b.now(), tag, time});
    }
    drops = b.read(REG_TSQ_DROPS);
  }

  void check() {
    if (drops != 0) b.fail("TSQ_DROPS reads " + std::to_string(drops) + ", no entry may be dropped");
    const CoreEpoch& core = b.epochs().back();
    const agr_model::Timeline line(core.res, core.tod, core.time);
    std::map<std::pair<bool, int>, std::vector<const Pop*>> popped;
    for (const Pop& pop : pops) {
      const agr_model::TsqTag tag = agr_model::unpack_tag(pop.tag);
      popped[{tag.ingress, tag.port}].push_back(&pop);
    }
    Findings findings(b, REPORTED);
    size_t expected = 0;
    for (int index = 0; index < NUM_PATHS; ++index) {
      const bool ingress = index >= NUM_PORTS;
      const int port = index % NUM_PORTS;
      PathState& state = b.path(ingress, port);
      const auto& list = popped[{ingress, port}];
      size_t next = 0;
      for (Segment& segment : state.segments) {
        auto sampler = [&](size_t at) { return b.frame_sample(state, segment, at); };
        const auto detail = agr_model::run_path_detail(ingress, segment.in, sampler, MAX_VLAN);
        const auto views = split_frames(segment.in);
        for (const agr_model::FrameInfo& frame : detail.frames) {
          if (frame.cls == 0 || (frame.count != EDITED && frame.count != SKIPPED)) continue;
          const agr_model::Sample sample = sampler(frame.start);
          if (!sample.settings_valid || !sample.settings.actions[frame.msg_type & 3].enqueue) continue;
          const FrameView* view = at_start(views, frame.start);
          if (!view) continue;
          expected++;
          const agr_model::PtpFields fields = agr_model::ptp_fields(view->bytes, MAX_VLAN);
          const std::string where = state.name + " frame seq " + hex(static_cast<uint64_t>(fields.seq_id), 4) +
                                    " entered " + std::to_string(segment.time[frame.start]) + " ps";
          if (next >= list.size()) {
            findings.add(where + ": no queue entry popped for it");
            continue;
          }
          const Pop& pop = *list[next++];
          agr_model::TsqTag want;
          want.port = port;
          want.ingress = ingress;
          want.msg_type = frame.msg_type & 3;
          want.domain = fields.domain;
          want.seq_id = fields.seq_id;
          if (agr_model::pack_tag(want) != pop.tag) {
            findings.add(where + ": queue tag " + hex(pop.tag, 8) + ", expected " + hex(agr_model::pack_tag(want), 8));
            continue;
          }
          if (!ingress) {
            const uint32_t word = agr_model::egress_time_word(sample);
            if (pop.time != word) findings.add(where + ": queue time " + hex(pop.time, 8) + ", expected " + hex(word, 8));
            continue;
          }
          // ingress: some intake cycle after the frame's last word gives the time within the bound
          const size_t first = line.cycle_at(segment.time[frame.start]);
          const size_t last = std::min(line.cycles() - 1, first + (frame.length + 16) / 8 + 1 + INTAKE_CYCLES);
          double best = 1e30;
          for (size_t k = first; k <= last; ++k) {
            const double error =
                agr_model::time_word_error(pop.time, agr_model::ingress_time(sample, line.tod(k), line.res(k)));
            if (std::fabs(error) < std::fabs(best)) best = error;
          }
          if (std::fabs(best) > INGRESS_TOLERANCE_NS) {
            findings.add(where + ": queue time " + hex(pop.time, 8) + " off by " + std::to_string(best) + " ns");
          }
        }
      }
      if (next < list.size()) {
        findings.add(state.name + ": " + std::to_string(list.size() - next) + " queue entries more than the model gives");
      }
    }
    std::printf("queue: %zu entries popped, %zu expected\n", pops.size(), expected);
    if (expected == 0) b.fail("no queue entry expected, the queue check is empty");
  }
};

// ----------------------------------------------------------------------------
// Stimulus
// ----------------------------------------------------------------------------
std::string direction_name(bool ingress) { return ingress ? "ingress" : "egress"; }

// Fault case of the specification's cut-field rule: a UDP/IPv6 Sync with its trailer in data word 14
// ends with a terminate in lane 4 of data word 12, and a UDP/IPv6 event frame starts 8 bytes later.
void cut_case(Run& run, bool ingress, int port) {
  Pair pair;
  pair.ingress = ingress;
  pair.port = port;
  pair.stimulus = direction_name(ingress) + " port " + std::to_string(port) +
                  ": UDP/IPv6 trailer at frame byte 112, terminate at frame byte 100 (lane 4, data word 12), "
                  "next start in lane 4 at an 8-byte gap";
  pair.first_count = ERRORED;
  pair.first_written = true;
  pair.distance = 14;
  send_pair(run, pair, long_frame(false, 112), 0, 100, next_frame("udp6", false, 0), 1, 0);
}

// Fault case of the runt rule: a UDP/IPv4 Sync ends with a terminate at H+8 (frame byte 50, lane 2 of
// data word 6), and the next frame starts in lane 4 of the word after.
void runt_case(Run& run, bool ingress, int port) {
  Pair pair;
  pair.ingress = ingress;
  pair.port = port;
  pair.stimulus = direction_name(ingress) + " port " + std::to_string(port) +
                  ": UDP/IPv4 terminate at frame byte 50 (H+8, lane 2), next start in lane 4 of the next word";
  pair.first_count = ERRORED;
  pair.first_written = false;
  pair.first_error = ingress;
  pair.distance = 8;
  send_pair(run, pair, next_frame("udp4", false, 0), 0, 50, next_frame("udp4", false, 1), 1, 0, true);
}

// ----------------------------------------------------------------------------
// Sweeps
// ----------------------------------------------------------------------------
const char* const CLASSES[] = {"udp6", "udp4", "l2"};
const char* const CLASS_NAMES[] = {"UDP/IPv6", "UDP/IPv4", "L2"};
constexpr long CUT_WORD = 12;                    // data word of the terminate
const long TRAILER_LANES[] = {0, 3, 6, 1};       // lane of the trailer, one to four words on
constexpr long TRAILER_FIRST = 106;              // lowest trailer byte of the long frames, untagged

struct Spread {
  int paths = 0;
  int port() { return paths++ % NUM_PORTS; }
};

std::string lane_text(int lane4) { return lane4 ? "lane 4" : "lane 0"; }

// frame byte of a trailer in the lane that TRAILER_LANES gives for `ahead`, or -1 where the lowest
// trailer byte lies past data word `word`
long trailer_byte(bool tagged, long word, int ahead, long shift) {
  const long lowest = TRAILER_FIRST + (tagged ? 4 : 0);
  const long trailer = std::max(8 * word + TRAILER_LANES[ahead - 1] - shift, lowest);
  return (trailer + shift) / 8 == word ? trailer : -1;
}

// Cut frame ended by a terminate in every lane of data word 12, its trailer one to four words on, in
// both start lanes, untagged and tagged. Each meets the second frame of every class in both start
// lanes at the minimum gap, and one more a word later.
void cut_sweep(Run& run, bool ingress, Spread& spread) {
  int index = 0;
  for (int tagged = 0; tagged < 2; ++tagged) {
    for (int lane4 = 0; lane4 < 2; ++lane4) {
      for (int lane = 0; lane < 8; ++lane) {
        for (int ahead = 1; ahead <= 4; ++ahead) {
          const long shift = lane4 ? 4 : 0;
          const long end = 8 * CUT_WORD + lane - shift;
          const long word = CUT_WORD + ahead;
          const long trailer = trailer_byte(tagged != 0, word, ahead, shift);
          if (trailer < 0) continue;
          for (int round = 0; round < 7; ++round) {
            const int cls = round < 6 ? round % 3 : index % 3;
            const int next_lane4 = round < 6 ? round / 3 : (index / 3) % 2;
            const int next_tagged = (index + round) % 2;
            const int gap = round < 6 ? 0 : 8;
            const int type = (index + round) % 4;
            Pair pair;
            pair.ingress = ingress;
            pair.port = spread.port();
            pair.first_count = ERRORED;
            pair.first_written = true;
            char text[300];
            std::snprintf(text, sizeof(text),
                          "%s port %d: UDP/IPv6%s from %s, trailer at frame byte %ld (data word %ld), terminate at "
                          "frame byte %ld (lane %d of data word %ld), then %s%s type %d from %s at %s",
                          direction_name(ingress).c_str(), pair.port, tagged ? " tagged" : "", lane_text(lane4).c_str(),
                          trailer, word, end, lane, CUT_WORD, CLASS_NAMES[cls], next_tagged ? " tagged" : "", type,
                          lane_text(next_lane4).c_str(), gap ? "the minimum gap and a word" : "the minimum gap");
            pair.stimulus = text;
            send_pair(run, pair, long_frame(tagged != 0, trailer), lane4, end,
                      next_frame(CLASSES[cls], next_tagged != 0, type), next_lane4, gap);
          }
          index++;
        }
      }
    }
  }
}

// Cut frame ended by the second frame's start at line offsets 88 to 104, after its correctionField
// entered, with its trailer one to four words after the start's word
void start_sweep(Run& run, bool ingress, Spread& spread) {
  int index = 0;
  for (int tagged = 0; tagged < 2; ++tagged) {
    for (int lane4 = 0; lane4 < 2; ++lane4) {
      for (long offset = 88; offset <= 104; offset += 4) {
        for (int ahead = 1; ahead <= 4; ++ahead) {
          const long shift = lane4 ? 4 : 0;
          const long at = offset - shift;
          const long header = 62 + (tagged ? 4 : 0);
          const long word = offset / 8 + ahead;
          const long trailer = trailer_byte(tagged != 0, word, ahead, shift);
          if (trailer < 0) continue;
          for (int cls = 0; cls < 3; ++cls) {
            const int next_tagged = (index + cls) % 2;
            const int type = (index + cls) % 4;
            Pair pair;
            pair.ingress = ingress;
            pair.port = spread.port();
            pair.by_start = true;
            pair.first_count = ERRORED;
            // the four bytes after correctionField must have entered as data
            pair.first_written = at >= header + 20;
            char text[300];
            std::snprintf(text, sizeof(text),
                          "%s port %d: UDP/IPv6%s from %s, trailer at frame byte %ld (data word %ld), ended at frame "
                          "byte %ld by the start of %s%s type %d",
                          direction_name(ingress).c_str(), pair.port, tagged ? " tagged" : "", lane_text(lane4).c_str(),
                          trailer, word, at, CLASS_NAMES[cls], next_tagged ? " tagged" : "", type);
            pair.stimulus = text;
            send_cut_by_start(run, pair, long_frame(tagged != 0, trailer), lane4, at,
                              next_frame(CLASSES[cls], next_tagged != 0, type));
          }
          index++;
        }
      }
    }
  }
}

// ----------------------------------------------------------------------------
// Short gaps
// ----------------------------------------------------------------------------
const int SHORT_GAPS[] = {5, 6, 7};

// line offset of the first legal start at least `gap` bytes after a terminate at line offset `end`
long earliest_start(long end, int gap) { return ((end + gap + 3) / 4) * 4; }

void set_gap(Bench& b, bool ingress, int gap) {
  for (int port = 0; port < NUM_PORTS; ++port) b.path(ingress, port).plan.min_gap = gap;
}

struct GapTally {
  int pairs = 0;
  int below_eight = 0;  // gaps that the 8-byte minimum never gives
  int next_word = 0;    // terminate in lanes 5 to 7, next start in lane 4 of the next word
};

void tally(GapTally& counts, long end, long next) {
  counts.pairs++;
  if (next - end < 8) counts.below_eight++;
  if (end % 8 >= 5 && next % 8 == 4 && next / 8 == end / 8 + 1) counts.next_word++;
}

// The trailer sweep with the next frame of every class at the earliest start that a gap of `gap` bytes
// allows
void short_cut_sweep(Run& run, bool ingress, int gap, Spread& spread, GapTally& counts) {
  int index = 0;
  for (int tagged = 0; tagged < 2; ++tagged) {
    for (int lane4 = 0; lane4 < 2; ++lane4) {
      for (int lane = 0; lane < 8; ++lane) {
        for (int ahead = 1; ahead <= 4; ++ahead) {
          const long shift = lane4 ? 4 : 0;
          const long terminate = 8 * CUT_WORD + lane;
          const long end = terminate - shift;
          const long word = CUT_WORD + ahead;
          const long trailer = trailer_byte(tagged != 0, word, ahead, shift);
          if (trailer < 0) continue;
          const long next = earliest_start(terminate, gap);
          const int next_lane4 = next % 8 == 4 ? 1 : 0;
          for (int cls = 0; cls < 3; ++cls) {
            const int next_tagged = (index + cls) % 2;
            const int type = (index + cls) % 4;
            Pair pair;
            pair.ingress = ingress;
            pair.port = spread.port();
            pair.first_count = ERRORED;
            pair.first_written = true;
            pair.distance = static_cast<int>(next / 8 + 1);
            pair.gap = static_cast<int>(next - terminate);
            char text[300];
            std::snprintf(text, sizeof(text),
                          "%s port %d: UDP/IPv6%s from %s, trailer at frame byte %ld (data word %ld), terminate "
                          "at frame byte %ld (lane %d of data word %ld), then %s%s type %d from %s of data word %ld, "
                          "a %d-byte gap",
                          direction_name(ingress).c_str(), pair.port, tagged ? " tagged" : "", lane_text(lane4).c_str(),
                          trailer, word, end, lane, CUT_WORD, CLASS_NAMES[cls], next_tagged ? " tagged" : "", type,
                          lane_text(next_lane4).c_str(), next / 8, pair.gap);
            pair.stimulus = text;
            send_pair(run, pair, long_frame(tagged != 0, trailer), lane4, end,
                      next_frame(CLASSES[cls], next_tagged != 0, type), next_lane4, 0);
            tally(counts, terminate, next);
          }
          index++;
        }
      }
    }
  }
}

// UDP runts that end at H+4 to H+13, each followed by a whole frame of its class at the earliest start
// that a gap of `gap` bytes allows. At the minimum gap of 8 bytes that start is in the next word unless
// the terminate is in lanes 5 to 7. Short gaps, given with `counts`, are fixed in the pair and tallied.
void runt_sweep(Run& run, bool ingress, int cls, int gap, Spread& spread, GapTally* counts) {
  const long header = cls == 0 ? 62 : 42;
  for (int lane4 = 0; lane4 < 2; ++lane4) {
    for (long past = 4; past <= 13; ++past) {
      const long shift = lane4 ? 4 : 0;
      const long end = header + past;
      const long next = earliest_start(end + shift, gap);
      const int next_lane4 = next % 8 == 4 ? 1 : 0;
      const int type = static_cast<int>(past % 4);
      Pair pair;
      pair.ingress = ingress;
      pair.port = spread.port();
      pair.first_count = ERRORED;
      pair.first_written = false;
      pair.first_error = ingress;
      pair.distance = static_cast<int>(next / 8 + 1);
      if (counts) pair.gap = static_cast<int>(next - end - shift);
      char text[300];
      std::snprintf(text, sizeof(text),
                    "%s port %d: %s from %s, terminate at frame byte %ld (H+%ld, lane %ld), next start in %s of "
                    "data word %ld",
                    direction_name(ingress).c_str(), pair.port, CLASS_NAMES[cls], lane_text(lane4).c_str(), end, past,
                    (end + shift) % 8, lane_text(next_lane4).c_str(), next / 8);
      pair.stimulus = text;
      if (counts) pair.stimulus += ", a " + std::to_string(pair.gap) + "-byte gap";
      send_pair(run, pair, next_frame(CLASSES[cls], false, type), lane4, end,
                next_frame(CLASSES[cls], false, (type + 1) % 4), next_lane4, 0, true);
      if (counts) tally(*counts, end + shift, next);
    }
  }
}

void report(Bench& b, const std::string& what, const GapTally& counts) {
  std::printf("%s: %d pairs, %d at a gap under 8 bytes, %d with the terminate in lanes 5 to 7 and the next start "
              "in lane 4 of the next word\n",
              what.c_str(), counts.pairs, counts.below_eight, counts.next_word);
  if (counts.below_eight == 0 || counts.next_word == 0) {
    b.fail(what + ": the stimulus gave no gap under 8 bytes or no start in the word after a late terminate");
  }
}

// ----------------------------------------------------------------------------
// Line rate at the shortest gap
// ----------------------------------------------------------------------------
constexpr int LINE_FRAMES = 1200;  // per path

// event frame grown by pad bytes ahead of its FCS
Frame padded(const Frame& frame, size_t pad) {
  Frame copy = frame;
  copy.bytes.insert(copy.bytes.end() - 4, pad, uint8_t{0});
  refresh(copy.bytes);
  copy.name += "_pad" + std::to_string(pad);
  return copy;
}

// Frames 3 bytes past a multiple of 4 long, so a 5-byte gap ends exactly at a start lane. Most are
// 67 bytes, the shortest of them.
std::vector<Frame> odd_frames() {
  std::vector<Frame> shortest, others;
  for (const char* set : {"line_rate", "l2_events"}) {
    for (const Frame& frame : load_frames(set)) {
      if (frame.bytes.size() == 64) shortest.push_back(padded(frame, 3));
    }
  }
  for (const Frame& frame : load_frames("udp4_events")) others.push_back(padded(frame, (7 - frame.bytes.size() % 4) % 4));
  for (const Frame& frame : load_frames("udp6_events")) {
    if (frame.bytes.size() % 4 == 3) others.push_back(frame);
  }
  for (const Frame& frame : load_frames("vlan_events")) others.push_back(padded(frame, (7 - frame.bytes.size() % 4) % 4));
  std::vector<Frame> all;
  for (int k = 0; k < 3; ++k) all.insert(all.end(), shortest.begin(), shortest.end());
  all.insert(all.end(), others.begin(), others.end());
  return all;
}

// Back-to-back frames with their start lanes chosen so every start is the earliest that the gap allows
void queue_back_to_back(Bench& b, bool ingress, int port, const std::vector<Frame>& pool, int gap) {
  long position = 0;
  for (int k = 0; k < LINE_FRAMES; ++k) {
    Send send;
    send.frame = pool[b.rng() % pool.size()];
    send.lane4 = position % 8 == 4 ? 1 : 0;
    b.send(ingress, port, send);
    const long terminate = position + 8 + static_cast<long>(send.frame.bytes.size());
    position = std::max(earliest_start(terminate, gap), position + 80);
  }
}

// frames of every path that start exactly `gap` bytes after the terminate before them
void check_back_to_back(Bench& b, bool ingress, int gap) {
  for (int port = 0; port < NUM_PORTS; ++port) {
    PathState& state = b.path(ingress, port);
    size_t frames = 0, at_gap = 0;
    for (const Segment& segment : state.segments) {
      const auto views = split_frames(segment.in);
      frames += views.size();
      for (size_t k = 1; k < views.size(); ++k) {
        const long terminate = line_position(views[k - 1]) + 8 + static_cast<long>(views[k - 1].bytes.size());
        if (views[k - 1].terminated && line_position(views[k]) - terminate == gap) at_gap++;
      }
    }
    std::printf("%s: %zu frames, %zu of them %d bytes after the terminate before\n", state.name.c_str(), frames,
                at_gap, gap);
    if (frames < LINE_FRAMES || at_gap + 1 < frames) {
      b.fail(state.name + ": only " + std::to_string(at_gap) + " of " + std::to_string(frames) + " frames at a " +
             std::to_string(gap) + "-byte gap (testbench fault)");
    }
  }
}

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
void start(Bench& b, Run& run, bool ingress, bool egress, bool queue) {
  steps::boot(b);
  commit_add(b, ingress, egress, queue);
  if (ingress) steps::wait_locked(b);
  read_before(run);
}

void finish_run(Bench& b, const std::shared_ptr<Run>& run) {
  b.quiesce();
  restore_sends(*run);
  check_counters(*run);
  b.read_counters();
  b.final_checks.push_back([run] { check_pairs(*run); });
}

void test_cut_next(Bench& b, bool ingress) {
  auto run = std::make_shared<Run>(b);
  start(b, *run, ingress, !ingress, false);
  cut_case(*run, ingress, 0);
  b.quiesce();
  Spread spread;
  cut_sweep(*run, ingress, spread);
  start_sweep(*run, ingress, spread);
  finish_run(b, run);
}

// The queue holds 32 entries, so it is drained after every batch of runt pairs.
void test_cut_superseded(Bench& b) {
  auto run = std::make_shared<Run>(b);
  auto queue = std::make_shared<QueueCheck>(b);
  start(b, *run, true, true, true);
  runt_case(*run, true, 0);
  runt_case(*run, false, 1 % NUM_PORTS);
  b.quiesce();
  queue->drain();
  Spread spread;
  for (int ingress = 1; ingress >= 0; --ingress) {
    for (int cls = 0; cls < 2; ++cls) {
      runt_sweep(*run, ingress != 0, cls == 0 ? 1 : 0, 8, spread, nullptr);
      b.quiesce();
      queue->drain();
    }
  }
  finish_run(b, run);
  b.final_checks.push_back([queue] { queue->check(); });
}

// Each gap is queued apart, since the testbench reads the minimum gap when it places a start.
void test_cut_short_gap(Bench& b, bool ingress) {
  auto run = std::make_shared<Run>(b);
  start(b, *run, ingress, !ingress, false);
  Spread spread;
  GapTally counts;
  for (int gap : SHORT_GAPS) {
    set_gap(b, ingress, gap);
    short_cut_sweep(*run, ingress, gap, spread, counts);
    b.quiesce();
  }
  report(b, direction_name(ingress) + " trailer sweep", counts);
  finish_run(b, run);
}

// The queue holds 32 entries, so it is drained after every gap and class.
void test_cut_short_gap_udp(Bench& b, bool ingress) {
  auto run = std::make_shared<Run>(b);
  auto queue = std::make_shared<QueueCheck>(b);
  start(b, *run, ingress, !ingress, true);
  queue->drain();
  Spread spread;
  GapTally counts;
  for (int gap : SHORT_GAPS) {
    set_gap(b, ingress, gap);
    for (int cls = 1; cls >= 0; --cls) {
      runt_sweep(*run, ingress, cls, gap, spread, &counts);
      b.quiesce();
      queue->drain();
    }
  }
  report(b, direction_name(ingress) + " runt sweep", counts);
  finish_run(b, run);
  b.final_checks.push_back([queue] { queue->check(); });
}

// Both directions at a 5-byte gap on every port, each frame checked against the model
void test_short_gap_line_rate(Bench& b) {
  steps::boot(b);
  const Settings tx = per_type(TX_LATENCY, ASYMMETRY, {ADD, INSERT, ADD, ADD}, 0b0001);
  const Settings rx = per_type(RX_LATENCY, ASYMMETRY, {SUB, ADD, SUB, ADD}, 0b0010);
  for (int port = 0; port < NUM_PORTS; ++port) b.commit(port, tx, rx);
  steps::wait_locked(b);
  const auto pool = odd_frames();
  for (int port = 0; port < NUM_PORTS; ++port) {
    for (int ingress = 0; ingress < 2; ++ingress) {
      b.path(ingress != 0, port).plan.min_gap = SHORT_GAPS[0];
      queue_back_to_back(b, ingress != 0, port, pool, SHORT_GAPS[0]);
    }
  }
  b.quiesce();
  b.read_counters();
  check_back_to_back(b, true, SHORT_GAPS[0]);
  check_back_to_back(b, false, SHORT_GAPS[0]);
}

const RegisterTest tests[] = {
    {"cut_next_ingress", [](Bench& b) { test_cut_next(b, true); }},
    {"cut_next_egress", [](Bench& b) { test_cut_next(b, false); }},
    {"cut_superseded_udp", test_cut_superseded},
    {"cut_short_gap", [](Bench& b) { test_cut_short_gap(b, true); }},
    {"cut_short_gap_egress", [](Bench& b) { test_cut_short_gap(b, false); }},
    {"cut_short_gap_udp", [](Bench& b) { test_cut_short_gap_udp(b, true); }},
    {"cut_short_gap_udp_egress", [](Bench& b) { test_cut_short_gap_udp(b, false); }},
    {"short_gap_line_rate", test_short_gap_line_rate},
};

}  // namespace
