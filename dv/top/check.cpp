// ============================================================================
// check.cpp: output checks against the model, zlib and tshark
// ============================================================================
#include <zlib.h>

#include <algorithm>
#include <cstdio>
#include <fstream>
#include <map>
#include <set>
#include <sstream>

#include "bench.h"

namespace bench {

namespace {

const Word IDLE_WORD{};

bool same(const Word& a, const Word& b) { return a.data == b.data && a.ctrl == b.ctrl; }

// same control lanes and the same bytes in them
bool same_control(const Word& a, const Word& b) {
  uint64_t mask = 0;
  for (int lane = 0; lane < 8; ++lane) {
    if ((a.ctrl >> lane) & 1) mask |= 0xFFull << (8 * lane);
  }
  return a.ctrl == b.ctrl && (a.data & mask) == (b.data & mask);
}

uint8_t lane_byte(const Word& word, int lane) { return static_cast<uint8_t>(word.data >> (8 * lane)); }
bool lane_ctrl(const Word& word, int lane) { return (word.ctrl >> lane) & 1; }

uint32_t syndrome(const std::vector<uint8_t>& bytes) {
  if (bytes.size() < 4) return 0xFFFFFFFF;
  const size_t body = bytes.size() - 4;
  const uint32_t crc = static_cast<uint32_t>(crc32(0L, bytes.data(), static_cast<uInt>(body)));
  const uint32_t fcs = bytes[body] | (bytes[body + 1] << 8) | (bytes[body + 2] << 16) |
                       (static_cast<uint32_t>(bytes[body + 3]) << 24);
  return crc ^ fcs;
}

uint16_t get16(const std::vector<uint8_t>& bytes, size_t offset) {
  return static_cast<uint16_t>((bytes[offset] << 8) | bytes[offset + 1]);
}

std::string normalize(const std::string& text) {
  std::string result;
  for (char c : text) {
    if (std::isxdigit(static_cast<unsigned char>(c)) && !std::isalpha(static_cast<unsigned char>(c))) {
      if (result.empty() || result.back() != '#') result += '#';
    } else {
      result += c;
    }
  }
  return result;
}

}  // namespace

// ----------------------------------------------------------------------------
// Frame helpers
// ----------------------------------------------------------------------------
std::vector<FrameView> split_frames(const std::vector<Word>& words) {
  std::vector<FrameView> frames;
  bool open = false;
  int preamble = 0;
  for (size_t index = 0; index < words.size(); ++index) {
    for (int lane = 0; lane < 8; ++lane) {
      const uint8_t value = lane_byte(words[index], lane);
      const bool control = lane_ctrl(words[index], lane);
      if (control && value == 0xFB && (lane == 0 || lane == 4)) {
        FrameView frame;
        frame.start_index = index;
        frame.lane4 = lane == 4;
        frames.push_back(frame);
        open = true;
        preamble = 7;
        continue;
      }
      if (!open) continue;
      if (preamble > 0) {
        preamble--;
        continue;
      }
      if (control && value == 0xFD) {
        frames.back().terminated = true;
        open = false;
        continue;
      }
      frames.back().bytes.push_back(value);
      frames.back().control.push_back(control);
    }
  }
  return frames;
}

Parsed parse_frame(const std::vector<uint8_t>& bytes) {
  Parsed parsed;
  if (bytes.size() < 14) return parsed;
  size_t offset = 12;
  uint16_t type = get16(bytes, offset);
  for (int tags = 0; (type == 0x8100 || type == 0x88A8) && tags < MAX_VLAN && offset + 6 <= bytes.size();
       ++tags) {
    offset += 4;
    type = get16(bytes, offset);
  }
  offset += 2;
  if (type == 0x88F7) {
    parsed.cls = 1;
    parsed.ptp_off = offset;
  } else if (type == 0x0800 && bytes.size() >= offset + 20) {
    const uint8_t version_ihl = bytes[offset];
    const size_t ihl = version_ihl & 0xF;
    const uint16_t fragment = get16(bytes, offset + 6);
    if ((version_ihl >> 4) != 4 || ihl < 5 || (fragment & 0x3FFF) != 0 || bytes[offset + 9] != 17) {
      return parsed;
    }
    const size_t udp = offset + 4 * ihl;
    if (bytes.size() < udp + 8 || get16(bytes, udp + 2) != 319) return parsed;
    parsed.cls = 2;
    parsed.csum_off = udp + 6;
    parsed.ptp_off = udp + 8;
    if (get16(bytes, udp + 4) < 8 + 44) parsed.malformed = true;
  } else {
    return parsed;
  }
  if (bytes.size() < parsed.ptp_off + 4) {
    parsed.cls = 0;
    return parsed;
  }
  const uint8_t type_nibble = bytes[parsed.ptp_off] & 0xF;
  if ((bytes[parsed.ptp_off + 1] & 0xF) != 2 || type_nibble > 3) {
    parsed.cls = 0;
    return parsed;
  }
  parsed.msg_type = type_nibble;
  if (get16(bytes, parsed.ptp_off + 2) < 44) parsed.malformed = true;
  if (bytes.size() >= parsed.ptp_off + 44) {
    for (size_t k = 34; k < 44; ++k) {
      if (bytes[parsed.ptp_off + k] != 0) parsed.origin_nonzero = true;
    }
  }
  return parsed;
}

// Sets the last padding word of a UDP/IPv4 frame so that the checksum updated for new_corr in
// correctionField computes to zero, then refreshes the received checksum and the FCS.
void tune_checksum_pad(std::vector<uint8_t>& bytes, uint64_t new_corr) {
  const Parsed parsed = parse_frame(bytes);
  const size_t pad = bytes.size() - 4 - 2;
  std::vector<uint8_t> edited(bytes.begin(), bytes.end() - 4);
  for (int k = 0; k < 8; ++k) {
    edited[parsed.ptp_off + 8 + k] = static_cast<uint8_t>(new_corr >> (56 - 8 * k));
  }
  edited[pad] = edited[pad + 1] = 0;
  const uint16_t sum = static_cast<uint16_t>(~udp4_checksum(edited));
  const uint16_t word = static_cast<uint16_t>(0xFFFF - sum);
  bytes[pad] = static_cast<uint8_t>(word >> 8);
  bytes[pad + 1] = static_cast<uint8_t>(word);

  // valid received checksum and FCS
  std::vector<uint8_t> body(bytes.begin(), bytes.end() - 4);
  uint16_t checksum = udp4_checksum(body);
  if (checksum == 0) checksum = 0xFFFF;
  bytes[parsed.csum_off] = static_cast<uint8_t>(checksum >> 8);
  bytes[parsed.csum_off + 1] = static_cast<uint8_t>(checksum);
  body.assign(bytes.begin(), bytes.end() - 4);
  const uint32_t crc = static_cast<uint32_t>(crc32(0L, body.data(), static_cast<uInt>(body.size())));
  for (int k = 0; k < 4; ++k) bytes[body.size() + k] = static_cast<uint8_t>(crc >> (8 * k));
}

// recognized layout, with the UDP/IPv6 trailer
FrameLayout frame_layout(const std::vector<uint8_t>& bytes) {
  FrameLayout layout;
  if (bytes.size() < 14) return layout;
  size_t offset = 12;
  uint16_t type = get16(bytes, offset);
  while ((type == 0x8100 || type == 0x88A8) && layout.tags < MAX_VLAN && offset + 6 <= bytes.size()) {
    offset += 4;
    layout.tags++;
    type = get16(bytes, offset);
  }
  offset += 2;
  if (type == 0x88F7) {
    layout.name = "l2";
    layout.ptp = offset;
    return layout;
  }
  if (type == 0x0800 && bytes.size() >= offset + 20) {
    const size_t ihl = bytes[offset] & 0xF;
    layout.udp = offset + 4 * ihl;
    layout.name = ihl > 5 ? "udp4_options" : "udp4";
  } else if (type == 0x86DD && bytes.size() >= offset + 40) {
    uint8_t next = bytes[offset + 6];
    size_t header = offset + 40;
    bool hop = false, dest = false;
    if (next == 0 && bytes.size() >= header + 8) {
      hop = true;
      next = bytes[header];
      header += 8 * (bytes[header + 1] + 1);
    }
    if (next == 60 && bytes.size() >= header + 8) {
      dest = true;
      next = bytes[header];
      header += 8 * (bytes[header + 1] + 1);
    }
    if (next != 17) return layout;
    layout.udp = header;
    layout.name = hop && dest ? "udp6_hop_dest" : hop ? "udp6_hop" : dest ? "udp6_dest" : "udp6";
  } else {
    return layout;
  }
  if (bytes.size() < layout.udp + 8) {
    layout.name.clear();
    return layout;
  }
  layout.ptp = layout.udp + 8;
  if (type == 0x86DD && bytes.size() >= layout.ptp + 4) {
    const size_t udp_length = get16(bytes, layout.udp + 4);
    const size_t message_length = get16(bytes, layout.ptp + 2);
    if (udp_length >= message_length + 10) layout.trailer = static_cast<long>(layout.udp + udp_length - 2);
  }
  return layout;
}

uint16_t udp4_checksum(const std::vector<uint8_t>& frame) {
  const Parsed parsed = parse_frame(frame);
  const size_t udp = parsed.csum_off - 6;
  const size_t ip = udp - 4 * (frame[14] & 0xF);
  const size_t ip_start = 14;
  (void)ip;
  const size_t length = get16(frame, udp + 4);
  uint32_t sum = 0;
  for (size_t k = 12; k < 20; k += 2) sum += get16(frame, ip_start + k);
  sum += 17 + length;
  for (size_t k = 0; k < length; k += 2) {
    if (k == 6) continue;
    const uint16_t high = frame[udp + k];
    const uint16_t low = (k + 1 < length) ? frame[udp + k + 1] : 0;
    sum += static_cast<uint16_t>((high << 8) | low);
  }
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  return static_cast<uint16_t>(~sum);
}

// ----------------------------------------------------------------------------
// Model inputs
// ----------------------------------------------------------------------------
agr_model::Sample Bench::sample(const PathState& state, const Segment& segment, size_t index) {
  agr_model::Sample result;
  uint64_t time = 0;
  if (state.ingress) {
    time = segment.time[std::min(index, segment.time.size() - 1)];
    result.hint = segment.hint[std::min(index, segment.hint.size() - 1)];
    const auto found = segment.ingress_time.find(index);
    result.time_valid = found != segment.ingress_time.end() && found->second.valid;
    result.corr = found != segment.ingress_time.end() ? found->second.follower : 0;
  } else {
    const CoreEpoch& epoch = epochs_[segment.epoch];
    if (epoch.res.empty()) return result;
    const size_t point = std::min(index + LATENCY, epoch.res.size() - 1);
    result.corr = epoch.res[point];
    result.tod = epoch.tod[point];
    time = epoch.time[point];
    result.hint = segment.hint[std::min(index + LATENCY + 1, segment.hint.size() - 1)];
    result.time_valid = true;
  }
  const auto& history = history_[(state.ingress ? NUM_PORTS : 0) + state.port];
  const SettingsChange* active = &history.front();
  for (const SettingsChange& change : history) {
    if (change.time < time) active = &change;
  }
  // a frame sampled while a commit runs takes the new settings here; commit_go marks that
  // window doubtful for the counters, and tests choose actions that make both outcomes equal
  result.settings = active->settings;
  result.settings_valid = active->valid;
  return result;
}

// ----------------------------------------------------------------------------
// Path checks
// ----------------------------------------------------------------------------
void Bench::check_path(PathState& state) {
  std::vector<FrameView> pcap_in, pcap_out;
  std::vector<int> allowed;

  for (size_t number = 0; number < state.segments.size(); ++number) {
    Segment& segment = state.segments[number];
    if (segment.in.empty()) continue;
    if (state.ingress) resolve_ingress_time(state, segment);
    const auto detail = agr_model::run_path_detail(
        state.ingress, segment.in,
        [&](size_t index) { return sample(state, segment, index); }, MAX_VLAN);
    const auto& result = detail.result;
    record_times(state, segment, detail);
    record_counts(state, segment, detail);
    cover_segment(state, segment, detail);
    if (result.out.size() != segment.in.size()) {
      fail(state.name + ": model returned " + std::to_string(result.out.size()) + " words for " +
           std::to_string(segment.in.size()));
      continue;
    }
    auto expected_at = [&](size_t k) { return k < LATENCY ? IDLE_WORD : result.out[k - LATENCY]; };

    // frame context of an input word
    auto context = [&](size_t input) {
      std::string text = "idle or ordered set";
      for (const StartInfo& start : segment.starts) {
        if (start.index > input) break;
        char buffer[160];
        std::snprintf(buffer, sizeof(buffer), "frame '%s' (send %zu, start lane %d, entered %llu ps)",
                      start.name.c_str(), start.send_id, start.lane4 ? 4 : 0,
                      static_cast<unsigned long long>(segment.time[start.index]));
        text = buffer;
        const Send& sent = state.sends[start.send_id];
        if (sent.inject_offset >= 0) {
          std::snprintf(buffer, sizeof(buffer), " with control 0x%02x at frame byte %d", sent.inject_char,
                        sent.inject_offset);
          text += buffer;
        }

        // action of the frame at its sample point, for triage
        const Parsed parsed = parse_frame(sent.frame.bytes);
        const agr_model::Sample point = sample(state, segment, start.index);
        if (parsed.msg_type >= 0 && parsed.msg_type < 4) {
          const agr_model::Action& action = point.settings.actions[parsed.msg_type];
          std::snprintf(buffer, sizeof(buffer), ", type %d action queue %d op %d asym %d%s", parsed.msg_type,
                        action.enqueue ? 1 : 0, action.op, action.asym ? 1 : 0,
                        point.settings_valid ? "" : " (settings invalid)");
          text += buffer;
        }
      }
      return text;
    };

    // word for word against the model
    size_t mismatches = 0;
    for (size_t k = 0; k < segment.out.size(); ++k) {
      const Word expected = expected_at(k);
      if (same(expected, segment.out[k])) continue;
      if (k >= segment.loose_from && same_control(expected, segment.out[k])) continue;
      if (++mismatches <= 4) {
        char text[400];
        const size_t input = k >= LATENCY ? k - LATENCY : 0;
        std::snprintf(text, sizeof(text),
                      "%s segment %zu: output at %llu ps (input word %s entered %llu ps) is %s, "
                      "model expects %s; %s",
                      state.name.c_str(), number, static_cast<unsigned long long>(segment.time[k]),
                      hex_word(segment.in[input]).c_str(),
                      static_cast<unsigned long long>(segment.time[input]),
                      hex_word(segment.out[k]).c_str(), hex_word(expected).c_str(),
                      context(input).c_str());
        fail(text);
      }
    }
    if (mismatches > 4) {
      fail(state.name + " segment " + std::to_string(number) + ": " + std::to_string(mismatches) +
           " output words differ from the model in all");
    }
    if (segment.has_reset_out) {
      const Word expected = expected_at(segment.out.size());
      const bool loose = segment.out.size() >= segment.loose_from && same_control(segment.reset_out, expected);
      if (!same(segment.reset_out, expected) && !same(segment.reset_out, IDLE_WORD) && !loose) {
        fail(state.name + ": output in the first reset cycle is " + hex_word(segment.reset_out) +
             ", expected idle or " + hex_word(expected));
      }
    }

    // latency: control characters keep their place exactly six cycles later
    for (size_t k = LATENCY; k < segment.out.size(); ++k) {
      const Word& in = segment.in[k - LATENCY];
      const Word& out = segment.out[k];
      bool good = true;
      for (int lane = 0; lane < 8 && good; ++lane) {
        if (lane_ctrl(in, lane)) {
          good = lane_ctrl(out, lane) && lane_byte(out, lane) == lane_byte(in, lane);
        } else if (lane_ctrl(out, lane)) {
          good = lane_byte(out, lane) == 0xFE && state.ingress;
        }
      }
      if (in.ctrl == 0xFF && !same(in, out)) good = false;
      if (!good) {
        int shift = 0;
        for (int delta = -3; delta <= 3 && shift == 0; ++delta) {
          const int64_t source = static_cast<int64_t>(k) - LATENCY - delta;
          if (delta != 0 && source >= 0 && source < static_cast<int64_t>(segment.in.size()) &&
              same(segment.in[source], out) && !same(out, IDLE_WORD)) {
            shift = delta;
          }
        }
        char text[300];
        std::snprintf(text, sizeof(text),
                      "%s: word %s entered at %llu ps but the word six cycles later is %s%s",
                      state.name.c_str(), hex_word(in).c_str(),
                      static_cast<unsigned long long>(segment.time[k - LATENCY]),
                      hex_word(out).c_str(),
                      shift ? (" (latency looks like " + std::to_string(LATENCY + shift) + ")").c_str()
                            : "");
        fail(text);
        break;
      }
    }

    // frames: FCS with zlib, spec rules, pcap pairs
    const auto frames_in = split_frames(segment.in);
    std::vector<Word> shifted;
    for (size_t k = LATENCY; k < segment.out.size(); ++k) shifted.push_back(segment.out[k]);
    const auto frames_out = split_frames(shifted);
    std::vector<Word> predicted(result.out.begin(), result.out.end() - std::min(result.out.size(), size_t{LATENCY}));
    const auto frames_model = split_frames(predicted);
    size_t next_out = 0;
    for (const FrameView& in : frames_in) {
      while (next_out < frames_out.size() && frames_out[next_out].start_index < in.start_index) {
        next_out++;
      }
      const bool complete = in.terminated && in.start_index + LATENCY < segment.out.size();
      if (next_out >= frames_out.size() || frames_out[next_out].start_index != in.start_index) {
        if (complete && in.start_index + LATENCY + 2 < shifted.size()) {
          fail(state.name + ": frame entered at " + std::to_string(segment.time[in.start_index]) +
               " ps has no start six cycles later");
        }
        continue;
      }
      const FrameView& out = frames_out[next_out];
      if (!in.terminated || !out.terminated) continue;

      const StartInfo* info = nullptr;
      for (const StartInfo& start : segment.starts) {
        if (start.index == in.start_index) info = &start;
      }
      const Send* sent = info && info->send_id < state.sends.size() ? &state.sends[info->send_id] : nullptr;
      std::string name = info ? info->name : "?";
      if (sent && sent->inject_offset >= 0) {
        char buffer[64];
        std::snprintf(buffer, sizeof(buffer), " with control 0x%02x at frame byte %d", sent->inject_char,
                      sent->inject_offset);
        name += buffer;
      }
      const bool injected = sent && sent->inject_offset >= 0;
      const bool in_control = std::find(in.control.begin(), in.control.end(), true) != in.control.end();

      // input sanity: frames from the case files carry a good FCS
      if (!injected && !in_control && name.find("badfcs") == std::string::npos &&
          syndrome(in.bytes) != 0) {
        fail(state.name + ": input frame '" + name + "' has a bad FCS (testbench fault)");
      }

      // FCS status out equals status in, unless the error character took the last FCS byte
      const bool error_last = !out.control.empty() && out.control.back() && out.bytes.back() == 0xFE;
      if (out.bytes.size() != in.bytes.size()) {
        fail(state.name + ": frame '" + name + "' entered at " +
             std::to_string(segment.time[in.start_index]) + " ps changed length from " +
             std::to_string(in.bytes.size()) + " to " + std::to_string(out.bytes.size()));
        continue;
      }
      // a control character among the FCS bytes cannot take the delta, so that frame is bad anyway
      bool fcs_control = false;
      for (size_t k = in.bytes.size() >= 4 ? in.bytes.size() - 4 : 0; k < in.bytes.size(); ++k) {
        fcs_control = fcs_control || in.control[k];
      }
      if (!error_last && !fcs_control && syndrome(out.bytes) != syndrome(in.bytes)) {
        char text[300];
        std::snprintf(text, sizeof(text),
                      "%s: frame '%s' entered at %llu ps: FCS residue out 0x%08x, in 0x%08x "
                      "(zlib crc32 over the frame as it left)",
                      state.name.c_str(), name.c_str(),
                      static_cast<unsigned long long>(segment.time[in.start_index]),
                      syndrome(out.bytes), syndrome(in.bytes));
        fail(text);
      }

      // rules checked without the model
      const Parsed parsed = parse_frame(in.bytes);
      const agr_model::Sample point = sample(state, segment, in.start_index);
      const bool clean = !injected && !in_control && !parsed.malformed && in.bytes.size() >= 64;
      const int op = parsed.msg_type >= 0 ? point.settings.actions[parsed.msg_type].op : 0;
      if (state.ingress && parsed.cls != 0 && clean) {
        const bool must_error = !point.settings_valid || ((op == 1 || op == 2) && !point.time_valid);
        if (must_error != error_last) {
          fail(state.name + ": ingress candidate '" + name + "' entered at " +
               std::to_string(segment.time[in.start_index]) + " ps with op " + std::to_string(op) +
               (point.settings_valid ? "" : " (settings invalid)") +
               (must_error ? ": expected an error character in place of its last FCS byte, none seen"
                           : ": unexpected error character"));
        }
      }
      // an error character that entered in the last FCS byte is the test's own and passes through
      const bool error_entered = !in.control.empty() && in.control.back() && in.bytes.back() == 0xFE;
      if (!state.ingress && error_last && !error_entered) {
        fail(state.name + ": egress frame '" + name + "' left with an error character");
      }
      if (parsed.cls == 2 && clean && get16(in.bytes, parsed.csum_off) == 0 &&
          get16(out.bytes, parsed.csum_off) != 0) {
        fail(state.name + ": frame '" + name + "' had UDP checksum 0 and left with 0x" +
             std::to_string(get16(out.bytes, parsed.csum_off)));
      }
      if (parsed.cls == 2 && clean && name.find("csum_target") != std::string::npos && !state.ingress &&
          get16(out.bytes, parsed.csum_off) != 0xFFFF) {
        int model_value = -1;
        for (const FrameView& frame : frames_model) {
          if (frame.start_index == in.start_index && frame.bytes.size() > parsed.csum_off + 1) {
            model_value = get16(frame.bytes, parsed.csum_off);
          }
        }
        char text[240];
        std::snprintf(text, sizeof(text),
                      "%s: frame '%s' whose updated UDP checksum computes to zero left with 0x%04x "
                      "(model 0x%04x), expected 0xffff",
                      state.name.c_str(), name.c_str(), get16(out.bytes, parsed.csum_off), model_value);
        fail(text);
      }

      int allow = 0;
      if (error_last) allow |= 1;
      // a control character among the FCS bytes shows in the pcap as its data byte, which can equal
      // the byte that the delta gives
      if (fcs_control) allow |= 1;
      if (!state.ingress && parsed.cls == 2 && parsed.origin_nonzero && op == 3) allow |= 2;
      // a cut originTimestamp cancels the insert after the checksum has taken it in
      if (!state.ingress && parsed.cls == 2 && op == 3 && (injected || in_control)) allow |= 2;
      // a cut UDP/IPv6 trailer leaves the checksum wrong by the edits made before it
      if (frame_layout(in.bytes).name.rfind("udp6", 0) == 0 && (injected || in_control)) allow |= 2;
      // tagged and UDP/IPv6 case frames carry a good UDP checksum, and an edit must keep it good
      const bool checksum_kept = name.rfind("vlan_", 0) == 0 || name.rfind("udp6_", 0) == 0;
      if (checksum_kept && !injected && !in_control) allow |= 4;
      pcap_in.push_back(in);
      pcap_out.push_back(out);
      allowed.push_back(allow);
    }
  }

  // pcaps
  auto write_pcap = [&](const std::string& file, const std::vector<FrameView>& frames) {
    std::ofstream output(file, std::ios::binary);
    const uint32_t header[6] = {0xA1B2C3D4, 0x00040002, 0, 0, 65535, 1};
    output.write(reinterpret_cast<const char*>(header), sizeof(header));
    for (size_t k = 0; k < frames.size(); ++k) {
      const uint32_t length = static_cast<uint32_t>(frames[k].bytes.size());
      const uint32_t record[4] = {static_cast<uint32_t>(k), 0, length, length};
      output.write(reinterpret_cast<const char*>(record), sizeof(record));
      output.write(reinterpret_cast<const char*>(frames[k].bytes.data()), length);
    }
  };
  PcapJob job;
  job.path = state.name;
  job.in_file = out_dir + "/" + state.name + "_in.pcap";
  job.out_file = out_dir + "/" + state.name + "_out.pcap";
  job.allowed = allowed;
  write_pcap(job.in_file, pcap_in);
  write_pcap(job.out_file, pcap_out);
  if (!pcap_in.empty()) pcap_jobs_.push_back(job);
}

// ----------------------------------------------------------------------------
// tshark
// ----------------------------------------------------------------------------
namespace {

struct Decoded {
  std::string fcs, udp;
  std::multiset<std::string> warnings;
};

std::map<int, Decoded> read_decode(const std::string& file, bool* ok) {
  std::map<int, Decoded> frames;
  std::ifstream input(file);
  if (!input) {
    *ok = false;
    return frames;
  }
  std::string line;
  while (std::getline(input, line)) {
    std::vector<std::string> fields;
    std::stringstream stream(line);
    std::string field;
    while (std::getline(stream, field, '\t')) fields.push_back(field);
    if (fields.empty() || fields[0].empty() || !std::isdigit(static_cast<unsigned char>(fields[0][0]))) {
      continue;
    }
    fields.resize(5);
    Decoded& decoded = frames[std::stoi(fields[0])];
    decoded.fcs = fields[1];
    decoded.udp = fields[2];
    std::vector<std::string> severities, messages;
    std::stringstream severity_stream(fields[3]), message_stream(fields[4]);
    while (std::getline(severity_stream, field, '|')) severities.push_back(field);
    while (std::getline(message_stream, field, '|')) messages.push_back(field);
    for (size_t k = 0; k < severities.size() && k < messages.size(); ++k) {
      // warnings (0x600000) and errors (0x800000), checksums compared through their status fields
      if (std::stoul(severities[k]) < 0x600000) continue;
      if (messages[k].rfind("Bad checksum", 0) == 0) continue;
      decoded.warnings.insert(normalize(messages[k]));
    }
  }
  return frames;
}

}  // namespace

void Bench::run_tshark() {
  if (pcap_jobs_.empty()) return;
  const std::string options =
      " -n -o eth.fcs:Always -o eth.check_fcs:TRUE -o udp.check_checksum:TRUE"
      " -o ip.check_checksum:TRUE -o ptp.analyze_ptp_messages:FALSE -T fields -E occurrence=a -E 'aggregator=|'"
      " -e frame.number -e eth.fcs.status -e udp.checksum.status"
      " -e _ws.expert.severity -e _ws.expert.message";
  std::string command = "(";
  for (const PcapJob& job : pcap_jobs_) {
    for (const std::string& file : {job.in_file, job.out_file}) {
      command += " tshark -r '" + file + "'" + options + " > '" + file + ".txt' 2> '" + file +
                 ".err' &";
    }
  }
  command += " wait) ";
  if (std::system(command.c_str()) != 0) {
    fail("tshark could not be run");
    return;
  }

  for (const PcapJob& job : pcap_jobs_) {
    bool ok_in = true, ok_out = true;
    const auto decoded_in = read_decode(job.in_file + ".txt", &ok_in);
    const auto decoded_out = read_decode(job.out_file + ".txt", &ok_out);
    if (!ok_in || !ok_out || decoded_out.size() != job.allowed.size() ||
        decoded_in.size() != job.allowed.size()) {
      fail(job.path + ": tshark decoded " + std::to_string(decoded_out.size()) + " of " +
           std::to_string(job.allowed.size()) + " frames (see " + job.out_file + ".err)");
      continue;
    }
    int reported = 0;
    for (size_t k = 0; k < job.allowed.size() && reported < 4; ++k) {
      const Decoded& in = decoded_in.at(static_cast<int>(k + 1));
      const Decoded& out = decoded_out.at(static_cast<int>(k + 1));
      std::string problem;
      // an error character shows in the pcap as its data byte 0xFE, which can equal the FCS byte
      if (!(job.allowed[k] & 1) && out.fcs != in.fcs) {
        problem = "FCS status " + out.fcs + " (input " + in.fcs + ")";
      }
      if (!(job.allowed[k] & 2) && out.udp != in.udp) {
        problem += " UDP checksum status " + out.udp + " (input " + in.udp + ")";
      }
      // status 1 is a verified checksum; an L2 frame has none
      if ((job.allowed[k] & 4) && !in.udp.empty() && (in.udp != "1" || out.udp != "1")) {
        problem += " UDP checksum not verified good (status in " + in.udp + ", out " + out.udp + ")";
      }
      // a frame never gains a warning on its way through
      for (const auto& text : out.warnings) {
        if (out.warnings.count(text) > in.warnings.count(text)) {
          problem += " new expert warning [" + text + "]";
          break;
        }
      }
      if (!problem.empty()) {
        reported++;
        fail(job.path + ": tshark frame " + std::to_string(k + 1) + " of " + job.out_file + ": " +
             problem);
      }
    }
  }
}

// ----------------------------------------------------------------------------
// Counters
// ----------------------------------------------------------------------------
void Bench::check_counters() {
  const char* kinds[3] = {"CNT_EDITED", "CNT_SKIPPED", "CNT_ERRORED"};
  auto fuzzy = [this](uint64_t time) {
    for (const auto& window : fuzzy_) {
      if (time >= window.first && time <= window.second) return true;
    }
    return false;
  };

  for (const CounterRead& read : counter_reads_) {
    uint64_t low = 0, doubtful = 0;
    for (int ingress = 0; ingress < 2; ++ingress) {
      PathState& state = path(ingress != 0, read.port);
      for (Segment& segment : state.segments) {
        if (segment.in.empty() || segment.time.front() > read.time || segment.time.back() <= read.base_time) {
          continue;
        }
        // words entered after the previous read and before this one
        size_t first = 0;
        while (first < segment.time.size() && segment.time[first] <= read.base_time) first++;
        size_t last = first;
        while (last < segment.time.size() && segment.time[last] <= read.time) last++;
        std::vector<Word> slice(segment.in.begin() + first, segment.in.begin() + last);

        // frames near a reset may count or not: blank them and count them apart
        const auto frames = split_frames(slice);
        const size_t lead = frames.empty() ? slice.size() : frames.front().start_index;
        bool tail = false;
        for (size_t w = 0; w < lead; ++w) {
          if (slice[w].ctrl != 0xFF && (slice[w].data & 0xFF) != 0x9C) tail = true;
          slice[w] = Word{};
        }
        if (tail && fuzzy(segment.time[first])) doubtful++;
        for (size_t k = 0; k < frames.size(); ++k) {
          const size_t begin = frames[k].start_index;
          const bool cut = segment.cut && !frames[k].terminated;
          if (!fuzzy(segment.time[first + begin]) && !cut) continue;
          doubtful++;
          const size_t end = k + 1 < frames.size() ? frames[k + 1].start_index : slice.size();
          for (size_t w = begin; w < end; ++w) slice[w] = Word{};
        }
        // a frame that began before the slice is a tail without a start, which the model ignores
        const auto result = agr_model::run_path_detail(
            state.ingress, slice,
            [&](size_t index) { return sample(state, segment, index + first); }, MAX_VLAN).result;
        const uint64_t counts[3] = {result.events.edited, result.events.skipped, result.events.errored};
        low += counts[read.kind];
      }
    }
    const uint32_t delta = read.value - read.base_value;
    if (delta < low || delta > low + doubtful) {
      char text[300];
      std::snprintf(text, sizeof(text),
                    "%s(%d) read at %llu ps: rose by %u since %llu ps, the model's events give %llu"
                    "%s",
                    kinds[read.kind], read.port, static_cast<unsigned long long>(read.time), delta,
                    static_cast<unsigned long long>(read.base_time),
                    static_cast<unsigned long long>(low),
                    doubtful ? (" to " + std::to_string(low + doubtful) + " (frames near a reset)").c_str()
                             : "");
      fail(text);
    }
  }
}

// The event of an edited or skipped frame cannot come before the word that ends the frame has
// entered, because a new start in its place would make it errored. An errored frame can be known
// from its start on.
void Bench::record_counts(const PathState& state, const Segment& segment, const agr_model::PathDetail& detail) {
  const std::vector<uint64_t>& times = segment.time_fs;
  auto begin_of = [&](size_t index) -> uint64_t {
    if (index == 0) return times.front() > 2 * CORE_PERIOD_FS ? times.front() - 2 * CORE_PERIOD_FS : 0;
    return times[std::min(index, times.size()) - 1];
  };
  for (const agr_model::FrameInfo& frame : detail.frames) {
    if (frame.count == 0) continue;
    CountRecord record;
    record.ingress = state.ingress;
    record.port = state.port;
    record.kind = frame.count - 1;
    record.name = "?";
    for (const StartInfo& start : segment.starts) {
      if (start.index == frame.start) record.name = start.name;
    }

    // the terminate, or the start that cut the frame
    const bool closed = frame.terminated || frame.cut_by_start;
    const size_t end = frame.start + 1 + (frame.length + (frame.lane4 ? 4 : 0)) / 8;
    record.start_fs = begin_of(frame.start);
    record.end_fs = closed ? begin_of(end) : begin_of(times.size());
    record.out_fs = closed && end + LATENCY < times.size() ? times[end + LATENCY] : 0;
    count_records.push_back(record);
  }
}

// ----------------------------------------------------------------------------
// Result
// ----------------------------------------------------------------------------
int Bench::finish() {
  run_core(20);
  for (PathState& state : paths_) check_path(state);
  check_counters();
  for (const auto& check : final_checks) check();
  run_tshark();
  if (!cover::write_report()) fail("cover points: the file named by AGR_COVER_FILE cannot be written");
  if (failures_.empty()) {
    std::printf("TEST PASSED %s\n", test_name.c_str());
    return 0;
  }
  for (const Failure& failure : failures_) {
    std::printf("FAIL %s: %s\n", test_name.c_str(), failure.text.c_str());
  }
  std::printf("TEST FAILED %s (%zu findings)\n", test_name.c_str(), failures_.size());
  return 1;
}

}  // namespace bench
