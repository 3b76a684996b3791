// ============================================================================
// cover.cpp: cover points of the top-level tests
// ============================================================================
#include "cover.h"

#include <cstdio>
#include <cstdlib>
#include <map>
#include <stdexcept>

#include "bench.h"

namespace bench {
namespace cover {
namespace {

const char* const OP_NAMES[4] = {"pass", "subtract", "add", "insert"};
const char* const COUNT_NAMES[4] = {"none", "edited", "skipped", "errored"};

std::vector<std::string> declare() {
  std::vector<std::string> list;
  for (const char* direction : {"egress", "ingress"}) {
    const std::string dir = direction;
    list.push_back("lane." + dir + ".0");
    list.push_back("lane." + dir + ".4");
    for (const char* layout : {"l2", "udp4", "udp4_options", "udp6", "udp6_hop", "udp6_dest",
                               "udp6_hop_dest"}) {
      list.push_back("layout." + dir + "." + layout);
    }
    for (int tags = 0; tags <= 2; ++tags) list.push_back("vlan." + dir + "." + std::to_string(tags));
    for (int type = 0; type < 4; ++type) {
      for (const char* op : OP_NAMES) {
        list.push_back("action." + dir + ".type" + std::to_string(type) + "." + op);
      }
    }
    list.push_back("action." + dir + ".queue");
    list.push_back("action." + dir + ".asym");
    for (int count = 1; count < 4; ++count) list.push_back("count." + dir + "." + COUNT_NAMES[count]);
    list.push_back("split." + dir + ".correction");
    for (const char* field : {"flags", "correction", "origin", "trailer", "fcs"}) {
      list.push_back("control." + dir + "." + field);
    }
    list.push_back("checksum." + dir + ".zero_kept");
    list.push_back("checksum." + dir + ".sent_ffff");
    list.push_back("udp6." + dir + ".no_trailer");
    list.push_back("udp6." + dir + ".odd_trailer");
  }
  list.push_back("queue.full");
  for (const char* cause : {"commit_drop", "origin_nonzero", "step_done", "tsq_push", "tsq_drop",
                            "strobe_disarm", "lock_lost", "pps", "event"}) {
    list.push_back(std::string("irq.") + cause);
  }
  list.push_back("reset.core.mid_traffic");
  list.push_back("reset.core.access_first_cycle");
  list.push_back("reset.rx.mid_traffic");
  list.push_back("reset.rx.start_first_cycle");
  list.push_back("commit.drop_stopped");
  return list;
}

std::map<std::string, uint64_t>& counts() {
  static std::map<std::string, uint64_t> table = [] {
    std::map<std::string, uint64_t> initial;
    for (const std::string& name : points()) initial[name] = 0;
    return initial;
  }();
  return table;
}

uint16_t get16(const std::vector<uint8_t>& bytes, size_t offset) {
  return static_cast<uint16_t>((bytes[offset] << 8) | bytes[offset + 1]);
}

}  // namespace

const std::vector<std::string>& points() {
  static const std::vector<std::string> list = declare();
  return list;
}

void hit(const std::string& name) {
  auto found = counts().find(name);
  if (found == counts().end()) throw std::logic_error("undeclared cover point " + name);
  found->second++;
}

uint64_t count(const std::string& name) {
  auto found = counts().find(name);
  if (found == counts().end()) throw std::logic_error("undeclared cover point " + name);
  return found->second;
}

bool write_report() {
  const char* path = std::getenv("AGR_COVER_FILE");
  if (path == nullptr || *path == '\0') return true;
  FILE* file = std::fopen(path, "a");
  if (file == nullptr) return false;
  for (const std::string& name : points()) {
    std::fprintf(file, "%s %llu\n", name.c_str(), static_cast<unsigned long long>(counts()[name]));
  }
  return std::fclose(file) == 0;
}

}  // namespace cover

// ----------------------------------------------------------------------------
// Frame cover points of one segment
// ----------------------------------------------------------------------------
void Bench::cover_segment(const PathState& state, const Segment& segment,
                          const agr_model::PathDetail& detail) {
  const std::string dir = state.ingress ? "ingress" : "egress";

  // the model's output frames pair with the input frames in order
  std::vector<Word> predicted(detail.result.out.begin(), detail.result.out.end());
  const auto frames_in = split_frames(segment.in);
  const auto frames_out = split_frames(predicted);

  for (const agr_model::FrameInfo& info : detail.frames) {
    if (info.cls == 0) continue;
    const StartInfo* start = nullptr;
    for (const StartInfo& candidate : segment.starts) {
      if (candidate.index == info.start) start = &candidate;
    }
    if (start == nullptr) continue;
    const Send& sent = state.sends[start->send_id];
    const FrameLayout layout = frame_layout(sent.frame.bytes);
    if (layout.name.empty()) continue;

    cover::hit("lane." + dir + (info.lane4 ? ".4" : ".0"));
    cover::hit("layout." + dir + "." + layout.name);
    cover::hit("vlan." + dir + "." + std::to_string(layout.tags));
    if (info.count > 0) cover::hit("count." + dir + "." + cover::COUNT_NAMES[info.count]);

    // action at the sample point
    const agr_model::Sample point = sample(state, segment, info.start);
    if (point.settings_valid && info.msg_type >= 0 && info.msg_type < 4) {
      const agr_model::Action& action = point.settings.actions[info.msg_type];
      cover::hit("action." + dir + ".type" + std::to_string(info.msg_type) + "." +
                 cover::OP_NAMES[action.op & 3]);
      if (action.enqueue) cover::hit("action." + dir + ".queue");
      if (action.asym) cover::hit("action." + dir + ".asym");
    }

    // correctionField across two data words
    const long lane_shift = info.lane4 ? 4 : 0;
    if (info.corr_written && ((info.corr_at + lane_shift) % 8) != 0) {
      cover::hit("split." + dir + ".correction");
    }

    // control character inside a field
    const long inject = sent.inject_offset;
    const long frame_end = static_cast<long>(sent.frame.bytes.size());
    if (inject >= 0 && info.corr_at >= 0) {
      const long corr = info.corr_at;
      if (inject >= corr - 2 && inject < corr) cover::hit("control." + dir + ".flags");
      if (inject >= corr && inject < corr + 8) cover::hit("control." + dir + ".correction");
      if (inject >= corr + 26 && inject < corr + 36) cover::hit("control." + dir + ".origin");
      if (layout.trailer >= 0 && inject >= layout.trailer && inject < layout.trailer + 2) {
        cover::hit("control." + dir + ".trailer");
      }
      if (inject >= frame_end - 4 && inject < frame_end) cover::hit("control." + dir + ".fcs");
    }

    // IPv6 trailer cases
    if (layout.name.rfind("udp6", 0) == 0) {
      if (layout.trailer < 0) {
        cover::hit("udp6." + dir + ".no_trailer");
      } else if ((layout.trailer - static_cast<long>(layout.udp)) % 2 != 0) {
        cover::hit("udp6." + dir + ".odd_trailer");
      }
    }

    // UDP/IPv4 checksum of zero, and a sum sent as all ones
    if (layout.name.rfind("udp4", 0) == 0 && sent.frame.bytes.size() >= layout.udp + 8) {
      const uint16_t checksum_in = cover::get16(sent.frame.bytes, layout.udp + 6);
      for (size_t index = 0; index < frames_in.size() && index < frames_out.size(); ++index) {
        if (frames_in[index].start_index != info.start) continue;
        const FrameView& out = frames_out[index];
        if (out.bytes.size() < layout.udp + 8) break;
        const uint16_t checksum_out = cover::get16(out.bytes, layout.udp + 6);
        if (checksum_in == 0 && checksum_out == 0 && info.corr_written) {
          cover::hit("checksum." + dir + ".zero_kept");
        }
        if (checksum_in != 0 && checksum_out == 0xFFFF && info.count == 1) {
          cover::hit("checksum." + dir + ".sent_ffff");
        }
        break;
      }
    }
  }
}

// ----------------------------------------------------------------------------
// Register cover points
// ----------------------------------------------------------------------------
void Bench::cover_access(uint32_t offset, bool write, uint32_t rdata, bool err) {
  static const char* const CAUSES[] = {"commit_drop", "origin_nonzero", "step_done", "tsq_push", "tsq_drop",
                                       "strobe_disarm", "lock_lost", "pps", "event"};
  if (write || err) return;
  if (offset == REG_IRQ_STATUS) {
    for (int cause = 0; cause < 9; ++cause) {
      if ((rdata >> cause) & 1) cover::hit(std::string("irq.") + CAUSES[cause]);
    }
  }
  if (offset == REG_TSQ_DROPS && rdata != 0) cover::hit("queue.full");
}

}  // namespace bench
