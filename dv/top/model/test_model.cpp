// ============================================================================
// test_model.cpp: known-answer self-test of the reference model
// ============================================================================
#include <zlib.h>

#include <cstdio>
#include <cstdlib>
#include <string>

#include "agr_model.h"
#include "follower_model.h"

using agr_model::Action;
using agr_model::FrameInfo;
using agr_model::PathDetail;
using agr_model::Sample;
using agr_model::Word;
using Bytes = std::vector<uint8_t>;

namespace {

int failures = 0;

void check(bool ok, const std::string& what) {
  if (!ok) {
    std::fprintf(stderr, "FAIL %s\n", what.c_str());
    ++failures;
  }
}

void check_eq(uint64_t seen, uint64_t expected, const std::string& what) {
  if (seen != expected) {
    std::fprintf(stderr, "FAIL %s: seen 0x%llx expected 0x%llx\n", what.c_str(),
                 static_cast<unsigned long long>(seen), static_cast<unsigned long long>(expected));
    ++failures;
  }
}

// ============================================================================
// Frame construction
// ============================================================================
void put16(Bytes& b, uint16_t v) {
  b.push_back(static_cast<uint8_t>(v >> 8));
  b.push_back(static_cast<uint8_t>(v));
}

void put_n(Bytes& b, uint64_t v, int count) {
  for (int k = count - 1; k >= 0; --k) b.push_back(static_cast<uint8_t>(v >> (8 * k)));
}

uint64_t get_n(const Bytes& b, size_t at, int count) {
  uint64_t v = 0;
  for (int k = 0; k < count; ++k) v = (v << 8) | b[at + k];
  return v;
}

Bytes mac_header(const std::vector<uint16_t>& tags, uint16_t type) {
  Bytes b = {0x01, 0x1B, 0x19, 0x00, 0x00, 0x00, 0x02, 0x00, 0x5E, 0x10, 0x20, 0x30};
  for (uint16_t tpid : tags) {
    put16(b, tpid);
    put16(b, 0x0065);
  }
  put16(b, type);
  return b;
}

struct Ptp {
  int type = 0;
  uint8_t flags = 0x02;
  uint64_t corr = 0x10000;
  uint64_t origin_sec = 0;
  uint32_t origin_nsec = 0;
  int length = 44;
  int body = 44;  // bytes actually placed
};

Bytes ptp_message(const Ptp& m) {
  Bytes b;
  b.push_back(static_cast<uint8_t>(0x10 | m.type));
  b.push_back(0x02);
  put16(b, static_cast<uint16_t>(m.length));
  b.push_back(24);
  b.push_back(0);
  b.push_back(m.flags);
  b.push_back(0x08);
  put_n(b, m.corr, 8);
  put_n(b, 0, 4);
  put_n(b, 0xACDE480001020304ull, 8);
  put16(b, 0x0001);
  put16(b, 0x1234);
  b.push_back(0x00);
  b.push_back(0xFD);
  put_n(b, m.origin_sec, 6);
  put_n(b, m.origin_nsec, 4);
  while (static_cast<int>(b.size()) < m.body) b.push_back(static_cast<uint8_t>(0xA0 + b.size()));
  return b;
}

void append_fcs(Bytes& frame) {
  const uint32_t fcs = static_cast<uint32_t>(crc32(0L, frame.data(), static_cast<uInt>(frame.size())));
  for (int k = 0; k < 4; ++k) frame.push_back(static_cast<uint8_t>(fcs >> (8 * k)));
}

bool fcs_good(const Bytes& frame) {
  const size_t n = frame.size() - 4;
  const uint32_t fcs = static_cast<uint32_t>(crc32(0L, frame.data(), static_cast<uInt>(n)));
  for (int k = 0; k < 4; ++k)
    if (frame[n + k] != static_cast<uint8_t>(fcs >> (8 * k))) return false;
  return true;
}

// Ones' complement sum folded to 16 bits
uint32_t fold(uint64_t sum) {
  while (sum >> 16) sum = (sum & 0xFFFF) + (sum >> 16);
  return static_cast<uint32_t>(sum);
}

uint64_t words(const Bytes& b, size_t from, size_t to) {
  uint64_t sum = 0;
  for (size_t i = from; i < to; i += 2) sum += (b[i] << 8) | (i + 1 < to ? b[i + 1] : 0);
  return sum;
}

const uint8_t IP4_SRC[4] = {192, 168, 1, 10};
const uint8_t IP4_DST[4] = {224, 0, 1, 129};

// UDP checksum status of an IPv4 frame: ones' sum over pseudo header and datagram, 0xFFFF when valid
uint32_t udp4_status(const Bytes& f, size_t ip, size_t udp, size_t udp_length) {
  uint64_t sum = words(f, ip + 12, ip + 20) + 17 + udp_length + words(f, udp, udp + udp_length);
  return fold(sum);
}

Bytes ipv4_frame(const Bytes& payload, int ihl, bool zero_csum, const std::vector<uint16_t>& tags = {}) {
  Bytes f = mac_header(tags, 0x0800);
  const size_t ip = f.size();
  const uint16_t udp_length = static_cast<uint16_t>(8 + payload.size());
  f.push_back(static_cast<uint8_t>(0x40 | ihl));
  f.push_back(0xB8);
  put16(f, static_cast<uint16_t>(4 * ihl + udp_length));
  put16(f, 0x4321);
  put16(f, 0x4000);
  f.push_back(1);
  f.push_back(17);
  put16(f, 0);
  f.insert(f.end(), IP4_SRC, IP4_SRC + 4);
  f.insert(f.end(), IP4_DST, IP4_DST + 4);
  for (int k = 5; k < ihl; ++k) put_n(f, 0x01010101, 4);
  const uint32_t header = ~fold(words(f, ip, ip + 4 * ihl)) & 0xFFFF;
  f[ip + 10] = static_cast<uint8_t>(header >> 8);
  f[ip + 11] = static_cast<uint8_t>(header);
  const size_t udp = f.size();
  put16(f, 319);
  put16(f, 319);
  put16(f, udp_length);
  put16(f, 0);
  f.insert(f.end(), payload.begin(), payload.end());
  if (!zero_csum) {
    uint32_t csum = ~udp4_status(f, ip, udp, udp_length) & 0xFFFF;
    if (csum == 0) csum = 0xFFFF;
    f[udp + 6] = static_cast<uint8_t>(csum >> 8);
    f[udp + 7] = static_cast<uint8_t>(csum);
  }
  return f;
}

uint32_t udp6_status(const Bytes& f, size_t ip, size_t udp, size_t udp_length) {
  uint64_t sum = words(f, ip + 8, ip + 40) + udp_length + 17 + words(f, udp, udp + udp_length);
  return fold(sum);
}

// IPv6 with optional hop-by-hop and destination options; extra bytes follow the message
Bytes ipv6_frame(const Bytes& payload, bool hop, bool dest, int extra) {
  Bytes f = mac_header({}, 0x86DD);
  const size_t ip = f.size();
  Bytes ext;
  int first = 17;
  if (dest) {
    Bytes d = {17, 1};
    d.resize(16, 0x01);
    ext = d;
    first = 60;
  }
  if (hop) {
    Bytes h = {static_cast<uint8_t>(first), 0};
    h.resize(8, 0x00);
    h.insert(h.end(), ext.begin(), ext.end());
    ext = h;
    first = 0;
  }
  const uint16_t udp_length = static_cast<uint16_t>(8 + payload.size() + extra);
  put_n(f, 0x60000000, 4);
  put16(f, static_cast<uint16_t>(ext.size() + udp_length));
  f.push_back(static_cast<uint8_t>(first));
  f.push_back(64);
  for (int k = 0; k < 16; ++k) f.push_back(static_cast<uint8_t>(0x20 + k));
  for (int k = 0; k < 16; ++k) f.push_back(static_cast<uint8_t>(0xF0 + (k & 7)));
  f.insert(f.end(), ext.begin(), ext.end());
  const size_t udp = f.size();
  put16(f, 319);
  put16(f, 319);
  put16(f, udp_length);
  put16(f, 0);
  f.insert(f.end(), payload.begin(), payload.end());
  for (int k = 0; k < extra; ++k) f.push_back(k < extra - 2 ? 0x5C : 0x00);
  uint32_t csum = ~udp6_status(f, ip, udp, udp_length) & 0xFFFF;
  if (csum == 0) csum = 0xFFFF;
  f[udp + 6] = static_cast<uint8_t>(csum >> 8);
  f[udp + 7] = static_cast<uint8_t>(csum);
  return f;
}

// ============================================================================
// Stream helpers
// ============================================================================
constexpr size_t LEAD = 3;

struct Placed {
  std::vector<Word> words;
  std::vector<size_t> starts;
  std::vector<bool> lane4;
};

void idles(Placed& p, int count) {
  for (int k = 0; k < count; ++k) p.words.push_back(Word{});
}

void place(Placed& p, const Bytes& frame, bool lane4) {
  p.starts.push_back(p.words.size());
  p.lane4.push_back(lane4);
  const std::vector<Word> w = agr_model::frame_to_words(frame, lane4);
  p.words.insert(p.words.end(), w.begin(), w.end());
}

struct Seen {
  Bytes data;
  std::vector<bool> control;
};

Seen extract(const std::vector<Word>& out, size_t start, bool lane4, size_t length) {
  Seen s;
  for (size_t b = 0; b < length; ++b) {
    const size_t loff = b + (lane4 ? 4 : 0);
    const Word& w = out[start + 1 + loff / 8];
    s.data.push_back(static_cast<uint8_t>(w.data >> (8 * (loff % 8))));
    s.control.push_back((w.ctrl >> (loff % 8)) & 1u);
  }
  return s;
}

// Byte of frame position b as placed on the input words
uint8_t p_in_word(const Bytes& frame, bool lane4, size_t b) {
  const std::vector<Word> w = agr_model::frame_to_words(frame, lane4);
  const size_t loff = b + (lane4 ? 4 : 0);
  return static_cast<uint8_t>(w[1 + loff / 8].data >> (8 * (loff % 8)));
}

Sample egress_sample() {
  Sample s;
  s.time_valid = true;
  s.settings_valid = true;
  return s;
}

PathDetail run_one(bool ingress, const Bytes& frame, bool lane4, const Sample& sample, Seen* seen,
                   int max_vlan = 2) {
  Placed p;
  idles(p, LEAD);
  place(p, frame, lane4);
  idles(p, 12);
  PathDetail d = agr_model::run_path_detail(ingress, p.words, [&](size_t) { return sample; }, max_vlan);
  check_eq(d.result.out.size(), p.words.size(), "output length");
  *seen = extract(d.result.out, p.starts[0], lane4, frame.size());
  return d;
}

int count_of(const PathDetail& d) { return d.frames.empty() ? -1 : d.frames[0].count; }

// Every byte outside the listed ranges is unchanged and no control bit appears
void check_only(const Bytes& before, const Seen& after, const std::vector<std::pair<size_t, size_t>>& ranges,
                const std::string& what) {
  for (size_t b = 0; b + 4 < before.size(); ++b) {
    bool inside = false;
    for (auto& r : ranges) inside = inside || (b >= r.first && b < r.second);
    if (!inside && after.data[b] != before[b]) check(false, what + " byte " + std::to_string(b) + " changed");
  }
  for (size_t b = 0; b < before.size(); ++b)
    if (after.control[b]) check(false, what + " control at byte " + std::to_string(b));
}

}  // namespace

// ============================================================================
// CRC and word packing
// ============================================================================
static void test_crc_and_words() {
  const uint8_t check_string[] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
  check_eq(agr_model::crc32_fcs(check_string, 9), 0xCBF43926u, "crc check value");
  uint32_t seed = 1;
  for (int len = 0; len < 300; len += 7) {
    Bytes b;
    for (int k = 0; k < len; ++k) {
      seed = seed * 1103515245u + 12345u;
      b.push_back(static_cast<uint8_t>(seed >> 16));
    }
    check_eq(agr_model::crc32_fcs(b.data(), b.size()),
             static_cast<uint32_t>(crc32(0L, b.data(), static_cast<uInt>(b.size()))), "crc vs zlib");
  }

  const Bytes eight = {1, 2, 3, 4, 5, 6, 7, 8};
  std::vector<Word> w = agr_model::frame_to_words(eight, false);
  check_eq(w.size(), size_t{3}, "lane 0 words");
  check_eq(w[0].data, 0xD5555555555555FBull, "lane 0 start data");
  check_eq(w[0].ctrl, uint8_t{0x01}, "lane 0 start ctrl");
  check_eq(w[1].data, 0x0807060504030201ull, "lane 0 data");
  check_eq(w[1].ctrl, uint8_t{0x00}, "lane 0 data ctrl");
  check_eq(w[2].data, 0x07070707070707FDull, "lane 0 terminate");
  check_eq(w[2].ctrl, uint8_t{0xFF}, "lane 0 terminate ctrl");
  w = agr_model::frame_to_words(eight, true);
  check_eq(w.size(), size_t{3}, "lane 4 words");
  check_eq(w[0].data, 0x555555FB07070707ull, "lane 4 start data");
  check_eq(w[0].ctrl, uint8_t{0x1F}, "lane 4 start ctrl");
  check_eq(w[1].data, 0x04030201D5555555ull, "lane 4 data");
  check_eq(w[1].ctrl, uint8_t{0x00}, "lane 4 data ctrl");
  check_eq(w[2].data, 0x070707FD08070605ull, "lane 4 terminate");
  check_eq(w[2].ctrl, uint8_t{0xF0}, "lane 4 terminate ctrl");
}

// ============================================================================
// Layer 2 edits
// ============================================================================
static Bytes l2_frame(const Ptp& m, const std::vector<uint16_t>& tags = {}, size_t pad_to = 60) {
  Bytes f = mac_header(tags, 0x88F7);
  const Bytes p = ptp_message(m);
  f.insert(f.end(), p.begin(), p.end());
  while (f.size() < pad_to) f.push_back(0);
  append_fcs(f);
  return f;
}

static void test_l2_egress_add() {
  Ptp m;
  const Bytes f = l2_frame(m);
  check_eq(f.size(), size_t{64}, "minimum frame size");
  Sample s = egress_sample();
  s.corr = 0x123456789ABCull;
  s.settings.latency = 0xABCD;
  s.hint = 0x10000;
  s.settings.actions[0] = Action{false, 2, false};
  Seen seen;
  PathDetail d = run_one(false, f, false, s, &seen);
  check_eq(get_n(seen.data, 22, 8), 0x1234567B4689ull, "egress add correction");
  check(fcs_good(seen.data), "egress add fcs");
  check_only(f, seen, {{22, 30}}, "egress add");
  check_eq(d.result.events.edited, uint64_t{1}, "egress add edited");
  check_eq(d.result.events.errored + d.result.events.skipped, uint64_t{0}, "egress add other counts");

  // Same frame with a bad FCS stays bad by the same amount
  Bytes bad = f;
  bad[61] ^= 0x5A;
  Seen seen_bad;
  run_one(false, bad, false, s, &seen_bad);
  check(!fcs_good(seen_bad.data), "bad fcs stays bad");
  seen_bad.data[61] ^= 0x5A;
  check(fcs_good(seen_bad.data), "bad fcs differs by the same amount");
}

// Lane-4 start splits correctionField over two words
static void test_l2_lane4_insert() {
  Ptp m;
  m.flags = 0x02;
  const Bytes f = l2_frame(m);
  Sample s = egress_sample();
  s.tod = {5, 999999999u, 0x80000000u};
  s.settings.asym = 0x1000;
  s.settings.actions[0] = Action{true, 3, true};
  Seen seen;
  PathDetail d = run_one(false, f, true, s, &seen);
  check_eq(seen.data[20], uint8_t{0x00}, "two-step flag cleared");
  check_eq(get_n(seen.data, 22, 8), 0xF000ull, "egress asymmetry subtracted");
  check_eq(get_n(seen.data, 48, 6), 6ull, "origin seconds after rollover");
  check_eq(get_n(seen.data, 54, 4), 0ull, "origin nanoseconds after rollover");
  check(fcs_good(seen.data), "lane 4 insert fcs");
  check_only(f, seen, {{20, 21}, {22, 30}, {48, 58}}, "lane 4 insert");
  check_eq(d.result.events.edited, uint64_t{1}, "lane 4 insert edited");

  // correctionField bytes 5 and 6 sit in lane 7 and lane 0 of consecutive words
  const size_t start = LEAD;
  check_eq(static_cast<uint8_t>(d.result.out[start + 4].data >> 56), uint8_t{0x00}, "split word high lane");
  check_eq(static_cast<uint8_t>(d.result.out[start + 5].data), uint8_t{0xF0}, "split word low lane");
  check_eq(static_cast<uint8_t>(p_in_word(f, true, 27)), uint8_t{0x01}, "split word old lane");
  check_eq(static_cast<uint8_t>(d.result.out[start + 4].data >> 16), uint8_t{0x00}, "correction byte 0 lane 2");
}

struct RoundCase {
  uint64_t sec;
  uint32_t nsec;
  uint32_t frac;
  uint32_t latency;
  uint32_t hint;
  uint64_t want_sec;
  uint32_t want_nsec;
};

static void test_rounding() {
  const RoundCase cases[] = {
      {7, 10, 0, 0x8000, 0, 7, 11},
      {7, 10, 0, 0x7FFF, 0, 7, 10},
      {0xFFFFFFFFFFFFull, 999999999u, 0x7FFFFFFF, 0x4000, 0x4000, 0, 0},
      {0x123456789Aull, 999990000u, 0xFFFFFFFFu, 0xFFFFFF, 0xFFFFFFFFu, 0x123456789Bull, 55793},
  };
  for (const RoundCase& c : cases) {
    Ptp m;
    Sample s = egress_sample();
    s.tod = {c.sec, c.nsec, c.frac};
    s.settings.latency = c.latency;
    s.hint = c.hint;
    s.settings.actions[0] = Action{false, 3, false};
    Seen seen;
    run_one(false, l2_frame(m), false, s, &seen);
    check_eq(get_n(seen.data, 48, 6), c.want_sec, "rounded seconds");
    check_eq(get_n(seen.data, 54, 4), uint64_t{c.want_nsec}, "rounded nanoseconds");
    check(fcs_good(seen.data), "rounding fcs");
  }
}

// Ingress subtract with a negative asymmetry, then egress add: the residence time remains
static void test_residence() {
  Ptp m;
  m.type = 1;
  m.corr = 0x7FFF;
  const Bytes f = l2_frame(m);
  Sample in = egress_sample();
  in.corr = 0x0000010000000000ull;
  in.settings.latency = 0x1000;
  in.hint = 0x2345;
  in.settings.asym = static_cast<int32_t>(0xFFFF000);
  in.settings.actions[1] = Action{false, 1, true};
  Seen seen;
  PathDetail d = run_one(true, f, false, in, &seen);
  check_eq(get_n(seen.data, 22, 8), 0xFFFFFF000000A344ull, "ingress subtract with asymmetry");
  check(fcs_good(seen.data), "ingress fcs");
  check_eq(d.result.events.edited, uint64_t{1}, "ingress edited");

  in.settings.asym = 0;
  in.settings.actions[1] = Action{false, 1, false};
  run_one(true, f, false, in, &seen);
  Sample out = egress_sample();
  out.corr = 0x0000010000050000ull;
  out.settings.latency = 0x300;
  out.hint = 0x40;
  out.settings.actions[1] = Action{false, 2, false};
  Seen seen2;
  run_one(false, seen.data, true, out, &seen2);
  check_eq(get_n(seen2.data, 22, 8), 0x5B684ull, "residence time");
  check(fcs_good(seen2.data), "residence fcs");
}

// ============================================================================
// UDP/IPv4
// ============================================================================
static Bytes ipv4_ptp(const Ptp& m, int ihl, bool zero_csum, const std::vector<uint16_t>& tags = {}) {
  Bytes f = ipv4_frame(ptp_message(m), ihl, zero_csum, tags);
  append_fcs(f);
  return f;
}

static void test_ipv4() {
  for (int variant = 0; variant < 4; ++variant) {
    const bool lane4 = variant & 1;
    const int ihl = (variant & 2) ? 7 : 5;
    Ptp m;
    m.corr = 0x0123456789ABCDEFull;
    const Bytes f = ipv4_ptp(m, ihl, false);
    const size_t ip = 14;
    const size_t udp = ip + 4 * ihl;
    const size_t p = udp + 8;
    Sample s = egress_sample();
    s.corr = 0xFEDCBA9876543210ull;
    s.tod = {0x0000AABBCCDDull, 123456789u, 0x12345678u};
    s.settings.latency = 0x20000;
    s.hint = 0x3000;
    s.settings.asym = -5;
    s.settings.actions[0] = Action{false, 3, true};
    s.settings.actions[1] = Action{true, 2, true};
    Seen seen;
    PathDetail d = run_one(false, f, lane4, s, &seen);
    const std::string tag = "ipv4 variant " + std::to_string(variant);
    check_eq(udp4_status(seen.data, ip, udp, 52), 0xFFFFu, tag + " checksum valid");
    check(fcs_good(seen.data), tag + " fcs");
    check_eq(seen.data[p + 6], uint8_t{0x00}, tag + " flags");
    check_eq(get_n(seen.data, p + 8, 8), 0x0123456789ABCDEFull + 5, tag + " correction");
    check_eq(get_n(seen.data, p + 34, 6), 0xAABBCCDDull, tag + " origin seconds");
    check_eq(get_n(seen.data, p + 40, 4), uint64_t{123456789u + 2 + 0}, tag + " origin nanoseconds");
    check_only(f, seen, {{udp + 6, udp + 8}, {p + 6, p + 7}, {p + 8, p + 16}, {p + 34, p + 44}}, tag);
    check_eq(d.result.events.edited, uint64_t{1}, tag + " edited");

    // Pdelay_Req with add and asymmetry
    Ptp q;
    q.type = 1;
    const Bytes g = ipv4_ptp(q, ihl, false);
    run_one(false, g, lane4, s, &seen);
    check_eq(udp4_status(seen.data, ip, udp, 52), 0xFFFFu, tag + " add checksum valid");
    check_eq(get_n(seen.data, p + 8, 8), 0x10000ull + 0xFEDCBA9876543210ull + 0x23000 + 5, tag + " add");
    check(fcs_good(seen.data), tag + " add fcs");
  }
}

static void test_ipv4_checksum_zero() {
  Ptp m;
  const Bytes f = ipv4_ptp(m, 5, true);
  Sample s = egress_sample();
  s.corr = 0x1111;
  s.settings.actions[0] = Action{false, 2, false};
  Seen seen;
  PathDetail d = run_one(false, f, false, s, &seen);
  check_eq(get_n(seen.data, 40, 2), 0ull, "zero checksum stays zero");
  check_eq(get_n(seen.data, 50, 8), 0x10000ull + 0x1111, "zero checksum frame corrected");
  check(fcs_good(seen.data), "zero checksum fcs");
  check_eq(d.result.events.edited, uint64_t{1}, "zero checksum edited");

  // A message word chosen so that the new checksum computes to zero
  Ptp z;
  z.body = 46;
  z.length = 46;
  Bytes g = ipv4_frame(ptp_message(z), 5, false);
  Bytes expect = g;
  for (int k = 0; k < 8; ++k) expect[50 + k] = static_cast<uint8_t>((0x10000ull + 0x1111) >> (8 * (7 - k)));
  expect[40] = expect[41] = 0;
  expect[84] = expect[85] = 0;
  const uint32_t rest = udp4_status(expect, 14, 34, 54);
  const uint32_t word = 0xFFFF - rest;
  g[84] = expect[84] = static_cast<uint8_t>(word >> 8);
  g[85] = expect[85] = static_cast<uint8_t>(word);
  g[40] = g[41] = 0;
  uint32_t csum = ~udp4_status(g, 14, 34, 54) & 0xFFFF;
  if (csum == 0) csum = 0xFFFF;
  g[40] = static_cast<uint8_t>(csum >> 8);
  g[41] = static_cast<uint8_t>(csum);
  append_fcs(g);
  run_one(false, g, false, s, &seen);
  check_eq(get_n(seen.data, 40, 2), 0xFFFFull, "computed zero sent as 0xFFFF");
  check_eq(udp4_status(seen.data, 14, 34, 54), 0xFFFFu, "0xFFFF checksum valid");
  check(fcs_good(seen.data), "computed zero fcs");
}

static void test_ipv4_origin_nonzero() {
  for (int lane4 = 0; lane4 < 2; ++lane4) {
    Ptp m;
    m.origin_sec = 0x0102;
    m.origin_nsec = 0x03040506;
    const Bytes f = ipv4_ptp(m, 5, false);
    Sample s = egress_sample();
    s.tod = {77, 500, 0};
    s.settings.actions[0] = Action{false, 3, false};
    Seen seen;
    PathDetail d = run_one(false, f, lane4, s, &seen);
    const uint32_t old_origin = fold(0x0000 + 0x0000 + 0x0102 + 0x0304 + 0x0506);
    check_eq(fold(udp4_status(seen.data, 14, 34, 52) + old_origin), 0xFFFFu, "non-zero origin checksum");
    check(udp4_status(seen.data, 14, 34, 52) != 0xFFFFu, "non-zero origin checksum invalid");
    check_eq(get_n(seen.data, 76, 6), 77ull, "non-zero origin still inserted");
    check(fcs_good(seen.data), "non-zero origin fcs");
    check_eq(d.result.events.errored, uint64_t{1}, "non-zero origin errored");
    check_eq(d.result.events.origin_nonzero, uint64_t{1}, "non-zero origin pulse");
  }
}

// The frame ends inside originTimestamp: checksum and correction stay, origin is cancelled
static void test_ipv4_cut() {
  Ptp m;
  Bytes full = ipv4_frame(ptp_message(m), 5, false);
  Bytes f(full.begin(), full.begin() + 80);
  append_fcs(f);
  Sample s = egress_sample();
  s.corr = 0x100;
  s.tod = {9, 1000, 0};
  s.settings.actions[0] = Action{false, 3, true};
  s.settings.asym = 0x40;
  Seen seen;
  PathDetail d = run_one(false, f, false, s, &seen);

  Bytes edited = full;
  edited[48] &= static_cast<uint8_t>(~0x02);
  for (int k = 0; k < 8; ++k) edited[50 + k] = static_cast<uint8_t>((0x10000ull - 0x40) >> (8 * (7 - k)));
  for (int k = 0; k < 10; ++k) edited[76 + k] = k == 5 ? 9 : (k == 8 ? 0x03 : (k == 9 ? 0xE8 : 0));
  edited[40] = edited[41] = 0;
  uint32_t csum = ~udp4_status(edited, 14, 34, 52) & 0xFFFF;
  if (csum == 0) csum = 0xFFFF;
  check_eq(get_n(seen.data, 40, 2), uint64_t{csum}, "cut frame checksum covers every planned field");
  check_eq(get_n(seen.data, 50, 8), 0x10000ull - 0x40, "cut frame correction written");
  check_eq(seen.data[48], uint8_t{0x00}, "cut frame flags written");
  for (size_t b = 58; b < 76; ++b) check_eq(seen.data[b], f[b], "cut frame body");
  check(fcs_good(seen.data), "cut frame fcs");
  check_eq(d.result.events.errored, uint64_t{1}, "cut frame errored");
}

// ============================================================================
// UDP/IPv6
// ============================================================================
static void test_ipv6() {
  for (int variant = 0; variant < 4; ++variant) {
    const bool odd = variant & 1;
    const bool ext = variant & 2;
    Ptp m;
    m.body = odd ? 45 : 44;
    m.origin_sec = 0x00FF00FF00FFull;
    m.origin_nsec = 0x1F2E3D4C;
    Bytes f = ipv6_frame(ptp_message(m), ext, ext, 2);
    append_fcs(f);
    const size_t udp = 14 + 40 + (ext ? 24 : 0);
    const size_t udp_length = 8 + m.body + 2;
    const size_t p = udp + 8;
    const size_t trailer = udp + udp_length - 2;
    Sample s = egress_sample();
    s.corr = 0x0F0F0F0F0F0F0F0Full;
    s.tod = {1, 2, 3};
    s.settings.actions[0] = Action{false, 3, true};
    s.settings.asym = 0x0ABCDEF;
    Seen seen;
    PathDetail d = run_one(false, f, variant == 2, s, &seen);
    const std::string tag = "ipv6 variant " + std::to_string(variant);
    check_eq(udp6_status(seen.data, 14, udp, udp_length), 0xFFFFu, tag + " checksum valid");
    check(fcs_good(seen.data), tag + " fcs");
    check_eq(get_n(seen.data, p + 8, 8), 0x10000ull - 0x0ABCDEF, tag + " correction");
    check_eq(get_n(seen.data, p + 34, 6), 1ull, tag + " origin");
    check(get_n(seen.data, trailer, 2) != 0, tag + " trailer rewritten");
    check_only(f, seen, {{p + 6, p + 7}, {p + 8, p + 16}, {p + 34, p + 44}, {trailer, trailer + 2}}, tag);
    check_eq(d.result.events.edited, uint64_t{1}, tag + " edited");
  }

  // No trailer: unedited and skipped
  Ptp m;
  Bytes f = ipv6_frame(ptp_message(m), false, false, 0);
  append_fcs(f);
  Sample s = egress_sample();
  s.corr = 0x1234;
  s.settings.actions[0] = Action{true, 2, false};
  Seen seen;
  PathDetail d = run_one(false, f, false, s, &seen);
  check(seen.data == f, "ipv6 without trailer unedited");
  check_eq(d.result.events.skipped, uint64_t{1}, "ipv6 without trailer skipped");
}

// ============================================================================
// Refusals, cancels and counting
// ============================================================================
static void test_runt() {
  Ptp m;
  const Bytes f = l2_frame(m, {}, 56);
  check_eq(f.size(), size_t{62}, "runt size");
  Sample s = egress_sample();
  s.corr = 0x5555;
  s.settings.actions[0] = Action{false, 2, false};
  Seen seen;
  PathDetail d = run_one(false, f, false, s, &seen);
  check(seen.data == f, "egress runt unedited");
  check_eq(d.result.events.errored, uint64_t{1}, "egress runt errored");

  s.time_valid = true;
  s.settings.actions[0] = Action{false, 1, false};
  d = run_one(true, f, true, s, &seen);
  for (size_t b = 0; b + 1 < f.size(); ++b) check_eq(seen.data[b], f[b], "ingress runt body");
  check_eq(seen.data[61], uint8_t{0xFE}, "ingress runt error data");
  check(seen.control[61], "ingress runt error control");
  check_eq(d.result.events.errored, uint64_t{1}, "ingress runt errored");
  check(d.frames[0].error_char, "ingress runt error flag");

  // Queue only and insert decoded as pass: a runt is still errored, without an error character
  s.settings.actions[0] = Action{true, 0, false};
  d = run_one(false, f, false, s, &seen);
  check(seen.data == f && count_of(d) == 3, "queue-only runt errored");
  s.settings.actions[0] = Action{false, 3, false};
  d = run_one(true, f, false, s, &seen);
  check(seen.data == f && count_of(d) == 3 && !d.frames[0].error_char, "ingress insert runt errored");
}

static PathDetail run_marked(bool ingress, const Bytes& f, bool lane4, const std::vector<size_t>& marks,
                             const Sample& s, Seen* seen);
static bool passes(const Bytes& f, const Seen& seen, const std::vector<size_t>& marks);

static void test_control_in_field() {
  Ptp m;
  m.corr = 0x0000FE000000FE00ull;
  const Bytes f = l2_frame(m, {}, 70);
  Sample s = egress_sample();
  s.corr = 0x77;
  s.tod = {3, 4, 0};
  s.settings.actions[0] = Action{false, 3, true};
  s.settings.asym = 1;
  Seen seen;

  // byte 28 (correctionField byte 6) is past the four bytes after flagField
  PathDetail d = run_marked(false, f, false, {28}, s, &seen);
  check_eq(seen.data[20], uint8_t{0x00}, "flags before the cut field written");
  check_eq(get_n(seen.data, 22, 8), m.corr, "correction with control character unchanged");
  check_eq(get_n(seen.data, 48, 10), 0ull, "origin after the cut field unchanged");
  check(seen.control[28], "control character kept");
  check(fcs_good(seen.data), "control character frame fcs");
  check_eq(d.result.events.errored, uint64_t{1}, "control character errored");

  // byte 24 is one of the four bytes after flagField, so nothing is written
  d = run_marked(false, f, false, {24}, s, &seen);
  check(passes(f, seen, {24}) && count_of(d) == 3, "control after flagField cancels every edit");

  // Ingress subtract: error character at the last FCS byte
  s.settings.actions[0] = Action{false, 1, false};
  d = run_marked(true, f, false, {24}, s, &seen);
  check_eq(get_n(seen.data, 22, 8), m.corr, "ingress cut correction unchanged");
  check(seen.control[f.size() - 1] && seen.data[f.size() - 1] == 0xFE, "ingress cut error character");
  for (size_t b = 0; b + 1 < f.size(); ++b) check_eq(seen.data[b], f[b], "ingress cut body");
  check_eq(d.result.events.errored, uint64_t{1}, "ingress cut errored");
}

// The four bytes after a written field must have entered as data
static void test_field_guard() {
  Ptp m;
  m.origin_sec = 0x0A0B0C0D0E0Full;
  m.origin_nsec = 0x01020304;
  const Bytes f = l2_frame(m);
  Sample s = egress_sample();
  s.corr = 0x55;
  s.tod = {0x21, 0x3344, 0};
  Seen seen;

  // correctionField 22..29 under add: bytes 30 to 33 cancel, byte 34 does not
  s.settings.actions[0] = Action{false, 2, false};
  for (size_t byte : {size_t{30}, size_t{33}}) {
    for (int lane4 = 0; lane4 < 2; ++lane4) {
      PathDetail d = run_marked(false, f, lane4, {byte}, s, &seen);
      check(passes(f, seen, {byte}) && count_of(d) == 3,
            "control at byte " + std::to_string(byte) + " after correctionField cancels add");
    }
  }
  PathDetail d = run_marked(false, f, true, {34}, s, &seen);
  check_eq(get_n(seen.data, 22, 8), 0x10055ull, "control at byte 34 corrected");
  check(seen.control[34] && fcs_good(seen.data) && count_of(d) == 1, "control at byte 34 edited");

  // originTimestamp 48..57 under insert: an FCS byte 60 or 61 cancels it, 62 does not
  s.settings.actions[0] = Action{false, 3, false};
  for (size_t byte : {size_t{58}, size_t{60}, size_t{61}}) {
    d = run_marked(false, f, false, {byte}, s, &seen);
    const std::string tag = "control at byte " + std::to_string(byte) + " after originTimestamp";
    check_eq(seen.data[20], uint8_t{0x00}, tag + " flags written");
    check_eq(get_n(seen.data, 48, 6), 0x0A0B0C0D0E0Full, tag + " origin seconds kept");
    check_eq(get_n(seen.data, 54, 4), 0x01020304ull, tag + " origin nanoseconds kept");
    check(seen.control[byte] && count_of(d) == 3, tag + " errored");
  }
  d = run_marked(false, f, false, {62}, s, &seen);
  check_eq(get_n(seen.data, 48, 6), 0x21ull, "control at byte 62 origin seconds");
  check_eq(get_n(seen.data, 54, 4), 0x3344ull, "control at byte 62 origin nanoseconds");
  check(seen.control[62] && count_of(d) == 1, "control at byte 62 edited");

  // UDP/IPv6 trailer right before the FCS: an error character in the last FCS byte cancels the trailer
  Ptp q;
  Bytes g = ipv6_frame(ptp_message(q), false, false, 2);
  append_fcs(g);
  check_eq(g.size(), size_t{112}, "ipv6 guard frame size");
  s.settings.actions[0] = Action{false, 2, false};
  d = run_marked(false, g, false, {111}, s, &seen);
  check_eq(get_n(seen.data, 70, 8), 0x10055ull, "ipv6 trailer guard correction written");
  check_eq(get_n(seen.data, 106, 2), 0ull, "ipv6 trailer guard trailer kept");
  check(seen.control[111] && count_of(d) == 3, "ipv6 trailer guard errored");
  for (size_t b = 0; b < 108; ++b) {
    if (b < 70 || b >= 78) check_eq(seen.data[b], g[b], "ipv6 trailer guard body");
  }
  d = run_one(false, g, false, s, &seen);
  check_eq(get_n(seen.data, 106, 2), 0xFFFFull - 0x55, "ipv6 trailer without control");
  check_eq(udp6_status(seen.data, 14, 54, 54), 0xFFFFu, "ipv6 trailer without control checksum");
  check(fcs_good(seen.data) && count_of(d) == 1, "ipv6 trailer without control edited");
}

// One-step frame: flagField is still a written field of insert
static void test_control_in_flags() {
  Ptp m;
  m.flags = 0x00;
  const Bytes f = l2_frame(m);
  Placed p;
  idles(p, LEAD);
  place(p, f, true);
  idles(p, 12);
  const size_t loff = 20 + 4;
  p.words[LEAD + 1 + loff / 8].ctrl |= 1u << (loff % 8);
  Sample s = egress_sample();
  s.tod = {3, 4, 0};
  s.settings.actions[0] = Action{false, 3, false};
  PathDetail d = agr_model::run_path_detail(false, p.words, [&](size_t) { return s; });
  for (size_t i = 0; i < p.words.size(); ++i) {
    check_eq(d.result.out[i].data, p.words[i].data, "flags cut passes");
  }
  check_eq(d.result.events.errored, uint64_t{1}, "flags cut errored");

  Seen seen;
  d = run_one(false, f, true, s, &seen);
  check_eq(get_n(seen.data, 48, 6), 3ull, "one-step insert");
  check(fcs_good(seen.data) && count_of(d) == 1, "one-step insert edited");
}

static void test_ingress_rules() {
  Ptp m;
  m.type = 0;
  const Bytes f = l2_frame(m);
  Seen seen;
  Sample s = egress_sample();
  s.corr = 0x999;

  s.settings.actions[0] = Action{false, 3, false};
  PathDetail d = run_one(true, f, false, s, &seen);
  check(seen.data == f && d.result.events.skipped == 1, "ingress insert decodes as pass");

  s.settings.actions[0] = Action{true, 0, false};
  d = run_one(true, f, false, s, &seen);
  check(seen.data == f && d.result.events.skipped == 1, "queue only skipped");

  s.settings.actions[0] = Action{};
  d = run_one(true, f, false, s, &seen);
  check(seen.data == f && count_of(d) == 0, "zero action not counted");

  s.settings_valid = false;
  d = run_one(true, f, false, s, &seen);
  check(seen.control[63] && seen.data[63] == 0xFE && count_of(d) == 3, "invalid settings error character");

  s.settings_valid = true;
  s.time_valid = false;
  s.settings.actions[0] = Action{false, 2, false};
  d = run_one(true, f, false, s, &seen);
  check(seen.control[63] && count_of(d) == 3, "time invalid error character");

  s.settings.actions[0] = Action{false, 0, true};
  s.settings.asym = 0x20;
  d = run_one(true, f, false, s, &seen);
  check_eq(get_n(seen.data, 22, 8), 0x10020ull, "asymmetry alone without time");
  check(fcs_good(seen.data) && count_of(d) == 1, "asymmetry alone edited");

  Ptp bad;
  bad.length = 40;
  s.time_valid = true;
  s.settings.actions[0] = Action{false, 1, false};
  d = run_one(true, l2_frame(bad), false, s, &seen);
  check(seen.control[63] && count_of(d) == 3 && d.frames[0].malformed, "malformed error character");

  Ptp follow;
  follow.type = 8;
  s.settings.actions[0] = Action{false, 1, false};
  d = run_one(true, l2_frame(follow), false, s, &seen);
  check(count_of(d) == 0 && d.frames[0].cls == 0, "general message not a candidate");
}

static void test_vlan() {
  Ptp m;
  Sample s = egress_sample();
  s.corr = 0x42;
  s.settings.actions[0] = Action{false, 2, false};
  Seen seen;
  const Bytes two = l2_frame(m, {0x88A8, 0x8100});
  PathDetail d = run_one(false, two, true, s, &seen);
  check_eq(get_n(seen.data, 30, 8), 0x10042ull, "two tags corrected");
  check(fcs_good(seen.data) && count_of(d) == 1, "two tags edited");

  d = run_one(false, l2_frame(m, {0x8100, 0x8100, 0x8100}), false, s, &seen);
  check(d.frames[0].cls == 0, "three tags not a candidate");
  d = run_one(false, l2_frame(m, {0x8100}), false, s, &seen, 0);
  check(d.frames[0].cls == 0, "tag without VLAN support not a candidate");

  const Bytes four = ipv4_ptp(m, 5, false, {0x8100});
  d = run_one(false, four, false, s, &seen);
  check_eq(udp4_status(seen.data, 18, 38, 52), 0xFFFFu, "tagged ipv4 checksum");
  check(fcs_good(seen.data) && count_of(d) == 1, "tagged ipv4 edited");
}


// ============================================================================
// Settled rules: candidates, IPv4 reads, unwritten fields, IPv6 skip
// ============================================================================
static PathDetail run_marked(bool ingress, const Bytes& f, bool lane4, const std::vector<size_t>& marks,
                             const Sample& s, Seen* seen) {
  Placed p;
  idles(p, LEAD);
  place(p, f, lane4);
  idles(p, 12);
  for (size_t byte : marks) {
    const size_t loff = byte + (lane4 ? 4 : 0);
    p.words[LEAD + 1 + loff / 8].ctrl |= static_cast<uint8_t>(1u << (loff % 8));
  }
  PathDetail d = agr_model::run_path_detail(ingress, p.words, [&](size_t) { return s; });
  *seen = extract(d.result.out, LEAD, lane4, f.size());
  return d;
}

// Data unchanged and the control bits exactly at the marks
static bool passes(const Bytes& f, const Seen& seen, const std::vector<size_t>& marks) {
  if (seen.data != f) return false;
  for (size_t b = 0; b < f.size(); ++b) {
    bool marked = false;
    for (size_t m : marks) marked = marked || m == b;
    if (seen.control[b] != marked) return false;
  }
  return true;
}

static Bytes truncated(const Bytes& frame, size_t body) {
  Bytes f(frame.begin(), frame.begin() + static_cast<long>(body));
  append_fcs(f);
  return f;
}

// A control character anywhere from byte 0 through H+3, or an end before H+3, is not a candidate
static void test_candidate_header() {
  Ptp m;
  const Bytes f = l2_frame(m);
  Sample s = egress_sample();
  s.corr = 0x42;
  s.settings.actions[0] = Action{true, 2, false};
  Seen seen;
  for (size_t byte : {size_t{3}, size_t{12}, size_t{15}, size_t{17}}) {
    const std::string tag = "control at byte " + std::to_string(byte);
    for (int lane4 = 0; lane4 < 2; ++lane4) {
      PathDetail d = run_marked(false, f, lane4, {byte}, s, &seen);
      check(passes(f, seen, {byte}), tag + " egress passes");
      check(d.frames[0].cls == 0 && count_of(d) == 0, tag + " egress not a candidate");
      check_eq(d.result.events.edited + d.result.events.skipped + d.result.events.errored, 0, tag + " counts");
    }
    Sample in = s;
    in.settings.actions[0] = Action{false, 1, false};
    PathDetail d = run_marked(true, f, false, {byte}, in, &seen);
    check(passes(f, seen, {byte}) && !d.frames[0].error_char, tag + " ingress no error character");
    check(count_of(d) == 0, tag + " ingress not counted");
  }

  // domainNumber (H+4) is past the candidate check and is not written
  PathDetail d = run_marked(false, f, false, {18}, s, &seen);
  check_eq(get_n(seen.data, 22, 8), 0x10042ull, "control at H+4 corrected");
  check(seen.control[18] && fcs_good(seen.data) && count_of(d) == 1, "control at H+4 edited");

  // IPv4 identification sits inside the header range
  const Bytes g = ipv4_ptp(m, 5, false);
  d = run_marked(false, g, false, {18}, s, &seen);
  check(passes(g, seen, {18}) && d.frames[0].cls == 0 && count_of(d) == 0, "control in ipv4 header");

  // A frame of 17 bytes ends before H+3 = 17; one of 18 bytes is a candidate and a runt
  const Bytes short17(f.begin(), f.begin() + 17);
  d = run_one(false, short17, false, s, &seen);
  check(seen.data == short17 && d.frames[0].cls == 0 && count_of(d) == 0, "end before H+3");
  const Bytes short18(f.begin(), f.begin() + 18);
  d = run_one(false, short18, false, s, &seen);
  check(seen.data == short18 && d.frames[0].cls == 1 && count_of(d) == 3, "end at H+3 runt");
  Sample in = s;
  in.settings.actions[0] = Action{false, 1, false};
  d = run_one(true, short17, false, in, &seen);
  check(seen.data == short17 && !seen.control[16] && count_of(d) == 0, "ingress end before H+3");
  d = run_one(true, short18, false, in, &seen);
  check(seen.control[17] && seen.data[17] == 0xFE && count_of(d) == 3, "ingress end at H+3 error character");
}

// Edited IPv4 frame with a checksum over the whole datagram, old originTimestamp as zero
static uint32_t ipv4_expected_checksum(Bytes full, size_t udp, size_t p, size_t udp_length, uint8_t flags,
                                       uint64_t corr, bool insert, uint64_t sec, uint32_t nsec) {
  full[p + 6] = flags;
  for (int k = 0; k < 8; ++k) full[p + 8 + k] = static_cast<uint8_t>(corr >> (8 * (7 - k)));
  for (int k = 0; k < 10; ++k) {
    const uint64_t origin = k < 6 ? sec >> (8 * (5 - k)) : nsec >> (8 * (9 - k));
    if (insert) full[p + 34 + k] = static_cast<uint8_t>(origin);
  }
  full[udp + 6] = full[udp + 7] = 0;
  uint32_t csum = ~udp4_status(full, 14, udp, udp_length) & 0xFFFF;
  return csum == 0 ? 0xFFFF : csum;
}

// The IPv4 checksum reads flagField and correctionField: trouble there cancels every edit
static void test_ipv4_reads() {
  Ptp m;
  m.corr = 0x0000000000FE0000ull;
  const Bytes f = ipv4_ptp(m, 5, false);
  const size_t p = 42;
  Sample s = egress_sample();
  s.corr = 0x1234;
  s.tod = {6, 7, 0};
  Seen seen;

  // flagField low byte under add
  s.settings.actions[0] = Action{false, 2, false};
  PathDetail d = run_marked(false, f, false, {p + 7}, s, &seen);
  check(passes(f, seen, {p + 7}) && count_of(d) == 3, "ipv4 control in flagField cancels add");
  s.settings.actions[0] = Action{false, 1, false};
  d = run_marked(true, f, true, {p + 7}, s, &seen);
  check(seen.control[f.size() - 1] && seen.data[f.size() - 1] == 0xFE && count_of(d) == 3,
        "ipv4 ingress control in flagField error character");
  for (size_t b = 0; b + 1 < f.size(); ++b) check_eq(seen.data[b], f[b], "ipv4 ingress flagField body");

  // correctionField under insert without asymmetry
  s.settings.actions[0] = Action{false, 3, false};
  d = run_marked(false, f, false, {p + 13}, s, &seen);
  check(passes(f, seen, {p + 13}) && count_of(d) == 3, "ipv4 control in correctionField cancels insert");

  // Zero checksum: no checksum edit, so an unwritten flag byte cancels nothing
  const Bytes z = ipv4_ptp(m, 5, true);
  s.settings.actions[0] = Action{false, 2, false};
  d = run_marked(false, z, false, {p + 7}, s, &seen);
  check_eq(get_n(seen.data, p + 8, 8), 0xFE0000ull + 0x1234, "zero checksum flag control corrected");
  check(fcs_good(seen.data) && count_of(d) == 1, "zero checksum flag control edited");

  // Non-zero checksum: the four bytes after correctionField count even when only insert writes
  s.settings.actions[0] = Action{false, 3, false};
  for (size_t byte : {p + 16, p + 19}) {
    for (int lane4 = 0; lane4 < 2; ++lane4) {
      d = run_marked(false, f, lane4, {byte}, s, &seen);
      check(passes(f, seen, {byte}) && count_of(d) == 3,
            "ipv4 control at H+" + std::to_string(byte - p) + " cancels insert");
    }
  }
  d = run_marked(false, f, false, {p + 20}, s, &seen);
  check_eq(get_n(seen.data, p + 34, 6), 6ull, "ipv4 control at H+20 origin");
  check(seen.data[p + 6] == 0x00 && count_of(d) == 1, "ipv4 control at H+20 edited");
  check_eq(udp4_status(seen.data, 14, 34, 52), 0xFFFFu, "ipv4 control at H+20 checksum");

  // Zero checksum: insert does not write correctionField, so nothing there cancels it
  for (size_t byte : {p + 13, p + 17}) {
    d = run_marked(false, z, false, {byte}, s, &seen);
    const std::string tag = "zero checksum insert with control at H+" + std::to_string(byte - p);
    check_eq(get_n(seen.data, 40, 2), 0ull, tag + " checksum stays zero");
    check_eq(seen.data[p + 6], uint8_t{0x00}, tag + " flags");
    check_eq(get_n(seen.data, p + 34, 6), 6ull, tag + " origin seconds");
    check_eq(get_n(seen.data, p + 40, 4), 7ull, tag + " origin nanoseconds");
    check(seen.control[byte] && count_of(d) == 1, tag + " edited");
  }

  // End before correctionField plus four bytes: IHL 15 puts H at 82, so 101 bytes is cut and 102 is not
  Ptp q;
  q.corr = 0x500;
  const Bytes full = ipv4_frame(ptp_message(q), 15, false);
  const size_t udp = 74;
  const size_t h = 82;
  s.tod = {0x0102030405ull, 999999000u, 0};
  s.settings.asym = 0x300;
  s.settings.actions[0] = Action{false, 3, true};
  const Bytes cut = truncated(full, h + 15);
  check_eq(cut.size(), size_t{101}, "cut size");
  d = run_one(false, cut, false, s, &seen);
  check(seen.data == cut && count_of(d) == 3, "ipv4 cut correctionField cancels every edit");

  s.settings.actions[0] = Action{false, 3, false};
  d = run_one(false, cut, false, s, &seen);
  check(seen.data == cut && count_of(d) == 3, "ipv4 cut correctionField cancels insert alone");

  // Same cut with a zero checksum: flagField is written, originTimestamp is cut
  const Bytes zero_full = ipv4_frame(ptp_message(q), 15, true);
  const Bytes zero_cut = truncated(zero_full, h + 15);
  d = run_one(false, zero_cut, false, s, &seen);
  Bytes zero_flags(zero_cut.begin(), zero_cut.end() - 4);
  zero_flags[h + 6] = 0x00;
  append_fcs(zero_flags);
  check(seen.data == zero_flags && count_of(d) == 3, "zero checksum cut writes flags only");

  s.settings.actions[0] = Action{false, 3, true};
  const Bytes kept = truncated(full, h + 16);
  d = run_one(false, kept, false, s, &seen);
  const uint32_t csum = ipv4_expected_checksum(full, udp, h, 52, 0x00, 0x500 - 0x300, true, 0x0102030405ull,
                                               999999000u);
  check_eq(get_n(seen.data, udp + 6, 2), uint64_t{csum}, "ipv4 origin cut checksum keeps every delta");
  check_eq(seen.data[h + 6], uint8_t{0x00}, "ipv4 origin cut flags");
  check_eq(get_n(seen.data, h + 8, 8), 0x200ull, "ipv4 origin cut correction");
  check(fcs_good(seen.data) && count_of(d) == 3, "ipv4 origin cut errored with good fcs");
  check_only(kept, seen, {{udp + 6, udp + 8}, {h + 6, h + 7}, {h + 8, h + 16}}, "ipv4 origin cut");
}

// A control character in a field that the action does not write cancels nothing
static void test_unwritten_field() {
  Ptp m;
  m.corr = 0x0000FE00FE00FE00ull;
  const Bytes f = l2_frame(m);
  Sample s = egress_sample();
  s.tod = {0x10, 20, 0};
  s.settings.actions[0] = Action{false, 3, false};
  Seen seen;
  for (size_t byte : {size_t{26}, size_t{28}}) {
    const std::string tag = "unwritten control at byte " + std::to_string(byte);
    PathDetail d = run_marked(false, f, true, {byte}, s, &seen);
    check_eq(seen.data[20], uint8_t{0x00}, tag + " flags");
    check_eq(get_n(seen.data, 22, 8), m.corr, tag + " correction kept");
    check_eq(get_n(seen.data, 48, 6), 0x10ull, tag + " origin seconds");
    check_eq(get_n(seen.data, 54, 4), 20ull, tag + " origin nanoseconds");
    check(seen.control[byte] && fcs_good(seen.data) && count_of(d) == 1, tag + " edited");
  }

  // correctionField bytes 22 to 25 are the four bytes after flagField
  PathDetail d = run_marked(false, f, true, {24}, s, &seen);
  check(passes(f, seen, {24}) && count_of(d) == 3, "control after flagField cancels insert");

  // flagField is written whole under insert, so its second byte cancels the insert
  Ptp two;
  const Bytes g = l2_frame(two);
  d = run_marked(false, g, false, {21}, s, &seen);
  check(passes(g, seen, {21}) && count_of(d) == 3, "control in flagField byte 1 cancels insert");

  // Queue only with a control character in correctionField is skipped
  s.settings.actions[0] = Action{true, 0, false};
  d = run_marked(true, f, false, {24}, s, &seen);
  check(passes(f, seen, {24}) && count_of(d) == 2 && !d.frames[0].error_char, "queue only control skipped");
}

// Ingress UDP/IPv6 without a trailer: subtract or add gets the error character and is skipped
static void test_ipv6_no_trailer_ingress() {
  Ptp m;
  Bytes f = ipv6_frame(ptp_message(m), false, false, 0);
  append_fcs(f);
  const size_t last = f.size() - 1;
  Sample s = egress_sample();
  s.corr = 0x1234;
  Seen seen;
  for (int op = 1; op <= 2; ++op) {
    s.settings.actions[0] = Action{op == 1, op, false};
    PathDetail d = run_one(true, f, op == 2, s, &seen);
    const std::string tag = "ipv6 no trailer ingress op " + std::to_string(op);
    for (size_t b = 0; b < last; ++b) check_eq(seen.data[b], f[b], tag + " body");
    check(seen.control[last] && seen.data[last] == 0xFE, tag + " error character");
    check(d.frames[0].error_char && d.result.events.skipped == 1 && d.result.events.errored == 0, tag + " skipped");
  }
  s.settings.actions[0] = Action{true, 3, true};
  PathDetail d = run_one(true, f, false, s, &seen);
  check(seen.data == f && !seen.control[last] && count_of(d) == 2, "ipv6 no trailer ingress insert");
  s.settings.actions[0] = Action{false, 2, false};
  d = run_one(false, f, false, s, &seen);
  check(seen.data == f && !seen.control[last] && count_of(d) == 2, "ipv6 no trailer egress add");
}

// ============================================================================
// Displaced frames, frames cut by a start, ingress time and settings
// ============================================================================
static Sample timed_sample(uint64_t corr) {
  Sample s = egress_sample();
  s.corr = corr;
  return s;
}

static uint64_t total(const PathDetail& d) {
  return d.result.events.edited + d.result.events.skipped + d.result.events.errored;
}

// A start within four words of an earlier start displaces the earlier frame
static void test_displaced() {
  Ptp m;
  const Bytes big = l2_frame(m);
  const Bytes head18(big.begin(), big.begin() + 18);
  const Bytes head20(big.begin(), big.begin() + 20);
  const Bytes head17(big.begin(), big.begin() + 17);

  for (int ingress = 0; ingress < 2; ++ingress) {
    for (int op : {0, 2}) {
      const std::string tag = std::string(ingress ? "ingress" : "egress") + " op " + std::to_string(op);
      Sample s = timed_sample(0x42);
      s.settings.actions[0] = Action{false, ingress && op ? 1 : op, false};
      const uint64_t corr_new = op == 0 ? 0x10000 : ingress ? 0x10000 - 0x42 : 0x10000 + 0x42;

      // 18-byte candidate ending in word S+3, next start in lane 0 of word S+4
      Placed p;
      idles(p, LEAD);
      place(p, head18, false);
      place(p, big, false);
      idles(p, 12);
      PathDetail d = agr_model::run_path_detail(ingress, p.words, [&](size_t) { return s; });
      check_eq(p.starts[1] - p.starts[0], size_t{4}, tag + " displaced distance");
      check(d.frames.size() == 2 && d.frames[0].displaced && !d.frames[1].displaced, tag + " displaced flag");
      check_eq(d.result.events.errored, uint64_t{1}, tag + " displaced errored");
      check_eq(d.result.events.edited, uint64_t{op != 0}, tag + " new frame edited");
      const Word& w = d.result.out[p.starts[0] + 3];
      check_eq(p.words[p.starts[0] + 3].data, 0x0707070707FD2C00ull, tag + " displaced input word");
      check_eq(w.data, ingress ? 0x0707070707FDFE00ull : 0x0707070707FD2C00ull, tag + " displaced data");
      check_eq(w.ctrl, ingress ? uint8_t{0xFE} : uint8_t{0xFC}, tag + " displaced control");
      for (size_t i = 0; i < p.starts[1]; ++i) {
        if (i != p.starts[0] + 3) check_eq(d.result.out[i].data, p.words[i].data, tag + " displaced body");
      }
      const Seen next = extract(d.result.out, p.starts[1], false, big.size());
      check_eq(get_n(next.data, 22, 8), corr_new, tag + " new frame correction");
      check(fcs_good(next.data), tag + " new frame fcs");

      // 20-byte candidate, next start in lane 4 of word S+4
      p = Placed{};
      idles(p, LEAD);
      place(p, head20, false);
      place(p, big, true);
      idles(p, 12);
      d = agr_model::run_path_detail(ingress, p.words, [&](size_t) { return s; });
      check_eq(p.starts[1] - p.starts[0], size_t{4}, tag + " lane 4 distance");
      check_eq(d.result.events.errored, uint64_t{1}, tag + " lane 4 displaced errored");
      const Word& v = d.result.out[p.starts[0] + 3];
      check_eq(p.words[p.starts[0] + 3].data, 0x070707FD00182C00ull, tag + " lane 4 input word");
      check_eq(v.data, ingress ? 0x070707FDFE182C00ull : 0x070707FD00182C00ull, tag + " lane 4 data");
      check_eq(v.ctrl, ingress ? uint8_t{0xF8} : uint8_t{0xF0}, tag + " lane 4 control");

      // One idle word more: five words apart, not displaced, a runt counted only for a non-zero action
      p = Placed{};
      idles(p, LEAD);
      place(p, head18, false);
      idles(p, 1);
      place(p, big, false);
      idles(p, 12);
      d = agr_model::run_path_detail(ingress, p.words, [&](size_t) { return s; });
      check(!d.frames[0].displaced, tag + " five words not displaced");
      check_eq(d.result.events.errored, uint64_t{op != 0}, tag + " five words errored");
      check_eq(d.result.out[p.starts[0] + 3].ctrl, ingress && op ? uint8_t{0xFE} : uint8_t{0xFC},
               tag + " five words control");

      // 17 bytes end before H+3: not a candidate, so a displaced frame is neither counted nor marked
      p = Placed{};
      idles(p, LEAD);
      place(p, head17, false);
      place(p, big, false);
      idles(p, 12);
      d = agr_model::run_path_detail(ingress, p.words, [&](size_t) { return s; });
      check(d.frames[0].displaced && d.frames[0].cls == 0, tag + " short displaced layout");
      check_eq(d.result.events.errored, uint64_t{0}, tag + " short displaced not counted");
      check_eq(total(d), uint64_t{op != 0}, tag + " short displaced total");
      for (size_t i = 0; i < p.starts[1]; ++i) {
        check(d.result.out[i].data == p.words[i].data && d.result.out[i].ctrl == p.words[i].ctrl,
              tag + " short displaced passes");
      }

      // Start in word S+3 cuts the frame at byte 16, before H+3 has entered
      p = Placed{};
      idles(p, LEAD);
      const std::vector<Word> head = agr_model::frame_to_words(big, false);
      p.starts.push_back(p.words.size());
      p.words.insert(p.words.end(), head.begin(), head.begin() + 3);
      place(p, big, false);
      idles(p, 12);
      d = agr_model::run_path_detail(ingress, p.words, [&](size_t) { return s; });
      check(d.frames[0].displaced && !d.frames[0].terminated && d.frames[0].cls == 0, tag + " early cut layout");
      check_eq(d.result.events.errored, uint64_t{0}, tag + " early cut not counted");
    }
  }

  // Settings invalid or queue only: a displaced candidate is errored all the same
  Sample s = timed_sample(0);
  s.settings_valid = false;
  Placed p;
  idles(p, LEAD);
  place(p, head18, false);
  place(p, head18, false);
  idles(p, 12);
  PathDetail d = agr_model::run_path_detail(true, p.words, [&](size_t) { return s; });
  check_eq(d.result.events.errored, uint64_t{2}, "displaced with invalid settings");
  check_eq(d.result.out[p.starts[0] + 3].ctrl, uint8_t{0xFE}, "displaced with invalid settings control");
}

// A frame ended by a start keeps its edits without an FCS update
static void test_cut_by_start() {
  Ptp m;
  const Bytes big = l2_frame(m, {}, 86);
  check_eq(big.size(), size_t{90}, "cut frame size");
  const std::vector<Word> words = agr_model::frame_to_words(big, false);
  const Bytes follow = l2_frame(m);

  struct Case {
    bool ingress;
    Action action;
    uint64_t corr;
    int count;
  };
  const Case cases[] = {
      {false, Action{false, 2, false}, 0x10000 + 0x33, 3},  // add written, errored
      {false, Action{false, 0, false}, 0x10000, 0},         // zero action not counted
      {false, Action{true, 0, false}, 0x10000, 3},          // queue only errored
      {true, Action{false, 1, false}, 0x10000 - 0x33, 3},   // subtract written, no error character
      {true, Action{false, 3, false}, 0x10000, 3},          // insert decoded as pass, errored
  };
  for (const Case& c : cases) {
    const std::string tag = std::string("cut by start ") + (c.ingress ? "ingress" : "egress") + " op " +
                            std::to_string(c.action.op) + " queue " + std::to_string(c.action.enqueue);
    Placed p;
    idles(p, LEAD);
    p.starts.push_back(p.words.size());
    p.words.insert(p.words.end(), words.begin(), words.begin() + 10);  // bytes 0 to 71
    place(p, follow, false);
    idles(p, 12);
    Sample s = timed_sample(0x33);
    s.settings.actions[0] = c.action;
    s.settings.actions[1] = Action{};
    PathDetail d = agr_model::run_path_detail(c.ingress, p.words, [&](size_t index) {
      Sample t = s;
      if (index != p.starts[0]) t.settings.actions[0] = Action{};
      return t;
    });
    check(d.frames.size() == 2 && d.frames[0].cut_by_start && !d.frames[0].displaced, tag + " layout");
    check_eq(d.frames[0].length, size_t{72}, tag + " length");
    const Seen seen = extract(d.result.out, p.starts[0], false, 72);
    check_eq(get_n(seen.data, 22, 8), c.corr, tag + " correction");
    for (size_t b = 0; b < 72; ++b) {
      if (b < 22 || b >= 30) check_eq(seen.data[b], big[b], tag + " other bytes");
      check(!seen.control[b], tag + " no control character");
    }
    check_eq(count_of(d), static_cast<uint64_t>(c.count), tag + " count");
    check_eq(total(d), uint64_t{c.count != 0}, tag + " total");
  }
}

// Ingress without time: subtract, add and QUEUE write nothing and are errored
static void test_time_invalid() {
  Ptp m;
  const Bytes f = l2_frame(m);
  Sample s = timed_sample(0x777);
  s.time_valid = false;
  s.settings.asym = 0x20;
  Seen seen;
  struct Case {
    Action action;
    bool error_char;
  };
  const Case cases[] = {
      {Action{true, 0, false}, false}, {Action{true, 0, true}, false}, {Action{false, 1, true}, true},
      {Action{false, 2, false}, true}, {Action{true, 3, false}, false}, {Action{true, 3, true}, false},
  };
  for (const Case& c : cases) {
    const std::string tag = "time invalid queue " + std::to_string(c.action.enqueue) + " op " +
                            std::to_string(c.action.op) + " asym " + std::to_string(c.action.asym);
    s.settings.actions[0] = c.action;
    PathDetail d = run_one(true, f, false, s, &seen);
    for (size_t b = 0; b + 1 < f.size(); ++b) check_eq(seen.data[b], f[b], tag + " body");
    check_eq(seen.data[63], c.error_char ? uint8_t{0xFE} : f[63], tag + " last byte");
    check(seen.control[63] == c.error_char && d.frames[0].error_char == c.error_char, tag + " error character");
    check(count_of(d) == 3 && total(d) == 1, tag + " errored");
  }

  // Insert decoded as pass needs no time
  s.settings.actions[0] = Action{false, 3, false};
  PathDetail d = run_one(true, f, false, s, &seen);
  check(seen.data == f && count_of(d) == 2, "time invalid insert skipped");

  // UDP/IPv6 without a trailer: the missing time comes first in the counting order
  Bytes g = ipv6_frame(ptp_message(m), false, false, 0);
  append_fcs(g);
  s.settings.actions[0] = Action{true, 0, false};
  d = run_one(true, g, false, s, &seen);
  check(seen.data == g && count_of(d) == 3, "time invalid ipv6 without trailer queue errored");
}

// Ingress settings invalid: every candidate is errored with the error character
static void test_settings_invalid() {
  Ptp m;
  Sample s = timed_sample(0x10);
  s.settings_valid = false;
  Seen seen;

  Bytes g = ipv6_frame(ptp_message(m), true, true, 0);
  append_fcs(g);
  PathDetail d = run_one(true, g, true, s, &seen);
  const size_t last = g.size() - 1;
  check(seen.control[last] && seen.data[last] == 0xFE && count_of(d) == 3, "invalid settings ipv6");

  const Bytes runt = l2_frame(m, {}, 56);
  d = run_one(true, runt, false, s, &seen);
  check(seen.control[61] && seen.data[61] == 0xFE && count_of(d) == 3, "invalid settings runt");

  const Bytes four = ipv4_ptp(m, 7, false, {0x88A8});
  d = run_one(true, four, false, s, &seen);
  check(seen.control[four.size() - 1] && count_of(d) == 3, "invalid settings tagged ipv4");

  Ptp follow;
  follow.type = 8;
  const Bytes general = l2_frame(follow);
  d = run_one(true, general, false, s, &seen);
  check(seen.data == general && !seen.control[63] && count_of(d) == 0, "invalid settings general message");
}

// Slew at load and step edges, and writes to read-only registers
static void test_phc_slew_edges() {
  agr_model::Phc phc;
  auto tod_is = [&](uint64_t n, uint64_t sec, uint32_t nsec, uint32_t frac) {
    const agr_model::Tod t = phc.tod(n);
    const std::string at = " at cycle " + std::to_string(n);
    check_eq(t.sec, sec, "slew edge seconds" + at);
    check_eq(t.nsec, nsec, "slew edge nanoseconds" + at);
    check_eq(t.frac, frac, "slew edge fraction" + at);
  };
  auto status_is = [&](uint64_t n, uint32_t want) {
    bool err = true;
    check_eq(phc.read(n, 0x104, &err), want, "slew edge status at cycle " + std::to_string(n));
    check(!err, "slew edge status error");
  };
  check(phc.write(10, 0x128, 0x40000000), "rate");
  check(phc.write(11, 0x124, 1), "total");
  check(phc.write(12, 0x114, 5), "seconds");
  check(phc.write(13, 0x118, 0), "nanoseconds");
  check(phc.write(14, 0x100, 0x8), "slew");
  check(phc.write(15, 0x100, 0x2), "load");
  status_is(17, 0x03);
  tod_is(17, 0, 44, 0x051EB856);
  tod_is(18, 5, 0, 0x00000000);
  status_is(19, 0x10);
  tod_is(19, 5, 2, 0xCF5C28F6);
  status_is(20, 0x10);
  tod_is(20, 5, 5, 0x5EB851EC);
  tod_is(21, 5, 7, 0xEE147AE2);

  check(phc.write(31, 0x114, 0), "step seconds");
  check(phc.write(32, 0x118, 100), "step nanoseconds");
  check(phc.write(78, 0x100, 0x4), "step");
  check(phc.write(79, 0x100, 0x8), "second slew");
  tod_is(80, 5, 158, 0xF851EB94);
  status_is(81, 0x13);
  tod_is(81, 5, 161, 0xC7AE148A);
  status_is(82, 0x22);
  tod_is(82, 5, 264, 0x970A3D80);
  tod_is(83, 5, 267, 0x66666676);
  tod_is(84, 5, 270, 0x35C28F6C);
  tod_is(85, 5, 272, 0xC51EB862);
  check_eq(phc.res(85), 0xD99999ull, "slew edge residence");

  // Read-only registers take writes without an error and keep their value
  check(phc.write(90, 0x104, 0xFFFFFFFF), "status write accepted");
  check(phc.write(91, 0x11C, 0x5), "residence write accepted");
  status_is(92, 0x20);
  bool err = true;
  check_eq(phc.read(93, 0x11C, &err), 0u, "residence unchanged");
  check(!err, "residence read error");
}

// ============================================================================
// PHC
// ============================================================================
struct PhcStep {
  char kind;
  uint64_t n;
  uint32_t offset;
  uint32_t value;
  uint64_t a;
  uint32_t b;
  uint32_t c;
  uint64_t d;
};

static const PhcStep PHC_STEPS[] = {
    {'T', 1, 0x000, 0, 0x0, 2, 0x8F5C28F6, 0x28F5C},
    {'T', 2, 0x000, 0, 0x0, 5, 0x1EB851EC, 0x51EB8},
    {'W', 10, 0x114, 0x1, 0x1, 0, 0, 0},
    {'W', 11, 0x118, 0x3B9AC9FB, 0x1, 0, 0, 0},
    {'W', 12, 0x110, 0x0, 0x1, 0, 0, 0},
    {'W', 20, 0x100, 0x2, 0x1, 0, 0, 0},
    {'R', 21, 0x104, 0x0, 0x1, 0, 0, 0},
    {'T', 22, 0x000, 0, 0x0, 56, 0x51EB8524, 0x3851EB},
    {'W', 22, 0x100, 0x4, 0x0, 0, 0, 0},
    {'T', 23, 0x000, 0, 0x1, 999999995, 0x00000000, 0x3AE147},
    {'T', 24, 0x000, 0, 0x1, 999999997, 0x8F5C28F6, 0x3D70A3},
    {'T', 25, 0x000, 0, 0x2, 0, 0x1EB851EC, 0x400000},
    {'R', 23, 0x104, 0x0, 0x10, 0, 0, 0},
    {'W', 30, 0x110, 0xFFFF, 0x1, 0, 0, 0},
    {'W', 31, 0x114, 0xFFFFFFFF, 0x1, 0, 0, 0},
    {'W', 32, 0x118, 0x29B92700, 0x1, 0, 0, 0},
    {'W', 33, 0x100, 0x4, 0x1, 0, 0, 0},
    {'R', 34, 0x104, 0x0, 0x11, 0, 0, 0},
    {'W', 35, 0x100, 0x4, 0x0, 0, 0, 0},
    {'W', 36, 0x118, 0x1, 0x0, 0, 0, 0},
    {'W', 37, 0x100, 0x1, 0x0, 0, 0, 0},
    {'W', 38, 0x100, 0x3, 0x0, 0, 0, 0},
    {'W', 39, 0x100, 0xA, 0x0, 0, 0, 0},
    {'R', 86, 0x104, 0x0, 0x11, 0, 0, 0},
    {'T', 86, 0x000, 0, 0x2, 156, 0x47AE148A, 0xDC28F5},
    {'T', 87, 0x000, 0, 0x1, 700000158, 0xD70A3D80, 0xDEB851},
    {'R', 87, 0x104, 0x0, 0x20, 0, 0, 0},
    {'T', 88, 0x000, 0, 0x1, 700000161, 0x66666676, 0xE147AE},
    {'W', 100, 0x118, 0x3B9ACA00, 0x1, 0, 0, 0},
    {'W', 101, 0x100, 0x2, 0x0, 0, 0, 0},
    {'W', 102, 0x100, 0x4, 0x0, 0, 0, 0},
    {'R', 103, 0x104, 0x0, 0x20, 0, 0, 0},
    {'W', 200, 0x100, 0x1, 0x1, 0, 0, 0},
    {'T', 200, 0x000, 0, 0x1, 700000448, 0x1EB85216, 0x2000000},
    {'R', 201, 0x114, 0x0, 0x1, 0, 0, 0},
    {'R', 201, 0x110, 0x0, 0x0, 0, 0, 0},
    {'R', 201, 0x118, 0x0, 0x29B928C0, 0, 0, 0},
    {'R', 201, 0x11C, 0x0, 0x0, 0, 0, 0},
    {'R', 201, 0x120, 0x0, 0x2000000, 0, 0, 0},
    {'W', 300, 0x108, 0x0, 0x1, 0, 0, 0},
    {'W', 301, 0x10C, 0x3, 0x1, 0, 0, 0},
    {'R', 302, 0x10C, 0x0, 0x3, 0, 0, 0},
    {'R', 302, 0x108, 0x0, 0x0, 0, 0, 0},
    {'T', 301, 0x000, 0, 0x1, 700000709, 0x3D70A41A, 0x3051EB8},
    {'T', 302, 0x000, 0, 0x1, 700000709, 0x3D70A41A, 0x3051EB8},
    {'T', 303, 0x000, 0, 0x1, 700000712, 0x3D70A41A, 0x3081EB8},
    {'W', 304, 0x10C, 0x0, 0x0, 0, 0, 0},
    {'W', 305, 0x10C, 0x4, 0x0, 0, 0, 0},
    {'R', 306, 0x10C, 0x0, 0x3, 0, 0, 0},
    {'W', 400, 0x128, 0x40000000, 0x1, 0, 0, 0},
    {'W', 401, 0x124, 0x1, 0x1, 0, 0, 0},
    {'W', 402, 0x100, 0x8, 0x1, 0, 0, 0},
    {'R', 403, 0x104, 0x0, 0x22, 0, 0, 0},
    {'T', 403, 0x000, 0, 0x1, 700001012, 0x3D70A41A, 0x4341EB8},
    {'R', 404, 0x104, 0x0, 0x22, 0, 0, 0},
    {'T', 404, 0x000, 0, 0x1, 700001015, 0x7D70A41A, 0x4371EB8},
    {'R', 405, 0x104, 0x0, 0x22, 0, 0, 0},
    {'T', 405, 0x000, 0, 0x1, 700001018, 0xBD70A41A, 0x43A1EB8},
    {'R', 406, 0x104, 0x0, 0x22, 0, 0, 0},
    {'T', 406, 0x000, 0, 0x1, 700001021, 0xFD70A41A, 0x43D1EB8},
    {'R', 407, 0x104, 0x0, 0x20, 0, 0, 0},
    {'T', 407, 0x000, 0, 0x1, 700001025, 0x3D70A41A, 0x4401EB8},
    {'R', 408, 0x104, 0x0, 0x20, 0, 0, 0},
    {'T', 408, 0x000, 0, 0x1, 700001028, 0x3D70A41A, 0x4431EB8},
    {'R', 409, 0x104, 0x0, 0x20, 0, 0, 0},
    {'T', 409, 0x000, 0, 0x1, 700001031, 0x3D70A41A, 0x4461EB8},
    {'W', 500, 0x128, 0x30000000, 0x1, 0, 0, 0},
    {'W', 501, 0x124, 0xFFFFFFFF, 0x1, 0, 0, 0},
    {'W', 502, 0x100, 0x8, 0x1, 0, 0, 0},
    {'T', 503, 0x000, 0, 0x1, 700001313, 0x3D70A41A, 0x5601EB8},
    {'T', 504, 0x000, 0, 0x1, 700001316, 0x0D70A41A, 0x5631EB8},
    {'T', 505, 0x000, 0, 0x1, 700001318, 0xDD70A41A, 0x5661EB8},
    {'T', 506, 0x000, 0, 0x1, 700001321, 0xAD70A41A, 0x5691EB8},
    {'T', 507, 0x000, 0, 0x1, 700001324, 0x7D70A41A, 0x56C1EB8},
    {'T', 508, 0x000, 0, 0x1, 700001327, 0x4D70A41A, 0x56F1EB8},
    {'T', 509, 0x000, 0, 0x1, 700001330, 0x3D70A41A, 0x5721EB8},
    {'T', 510, 0x000, 0, 0x1, 700001333, 0x3D70A41A, 0x5751EB8},
    {'W', 600, 0x110, 0x0, 0x1, 0, 0, 0},
    {'W', 601, 0x114, 0x0, 0x1, 0, 0, 0},
    {'W', 602, 0x118, 0x64, 0x1, 0, 0, 0},
    {'W', 603, 0x100, 0x2, 0x1, 0, 0, 0},
    {'R', 605, 0x104, 0x0, 0x21, 0, 0, 0},
    {'W', 605, 0x110, 0xFFFF, 0x0, 0, 0, 0},
    {'T', 605, 0x000, 0, 0x1, 700001618, 0x3D70A41A, 0x6921EB8},
    {'T', 606, 0x000, 0, 0x0, 100, 0x00000000, 0x6951EB8},
    {'R', 606, 0x104, 0x0, 0x30, 0, 0, 0},
    {'W', 607, 0x110, 0xFFFF, 0x1, 0, 0, 0},
    {'W', 608, 0x114, 0xFFFFFFFF, 0x1, 0, 0, 0},
    {'W', 609, 0x118, 0x29B92700, 0x1, 0, 0, 0},
    {'W', 610, 0x100, 0x4, 0x1, 0, 0, 0},
    {'R', 611, 0x104, 0x0, 0x31, 0, 0, 0},
    {'T', 669, 0x000, 0, 0x0, 289, 0x00000000, 0x7521EB8},
    {'R', 669, 0x104, 0x0, 0x31, 0, 0, 0},
    {'T', 670, 0x000, 0, 0xFFFFFFFFFFFF, 700000292, 0x00000000, 0x7551EB8},
    {'R', 670, 0x104, 0x0, 0x0, 0, 0, 0},
    {'T', 671, 0x000, 0, 0xFFFFFFFFFFFF, 700000295, 0x00000000, 0x7581EB8},
    {'W', 800, 0x100, 0x10, 0x1, 0, 0, 0},
    {'R', 802, 0x100, 0x0, 0x0, 0, 0, 0},
    {'R', 802, 0x128, 0x0, 0x30000000, 0, 0, 0},
    {'T', 1000000, 0x000, 0, 0xFFFFFFFFFFFF, 702998282, 0x00000000, 0x2DC63B1EB8},
};

static void test_phc() {
  agr_model::Phc phc;
  for (const PhcStep& step : PHC_STEPS) {
    const std::string at = " at cycle " + std::to_string(step.n);
    if (step.kind == 'W') {
      check_eq(uint64_t{phc.write(step.n, step.offset, step.value)}, step.a, "phc write accepted" + at);
    } else if (step.kind == 'R') {
      bool err = true;
      check_eq(uint64_t{phc.read(step.n, step.offset, &err)}, step.a, "phc read" + at);
      check(!err, "phc read error" + at);
    } else {
      const agr_model::Tod tod = phc.tod(step.n);
      check_eq(tod.sec, step.a, "phc seconds" + at);
      check_eq(tod.nsec, step.b, "phc nanoseconds" + at);
      check_eq(tod.frac, step.c, "phc fraction" + at);
      check_eq(phc.res(step.n), step.d, "phc residence" + at);
    }
  }
  bool err = false;
  phc.read(1000001, 0x12C, &err);
  check(err, "phc unmapped read refused");
  check(!phc.write(1000002, 0x130, 1), "phc unmapped write refused");

  phc.reset();
  const agr_model::Tod first = phc.tod(1);
  check(first.sec == 0 && first.nsec == 2 && first.frac == 0x8F5C28F6u, "phc after reset");
}

// ============================================================================
// Follower ideal
// ============================================================================
static void test_follower_ideal() {
  agr_model::ResidenceLine line;
  line.add_edge(1000000, 0x1000);
  line.add_edge(3560000, 0x1000 + 167772);
  line.add_edge(6120000, 0x1000 + 335545);
  uint64_t base = 0;
  long double fraction = 0;
  check(!line.at(999999, &base, &fraction), "ideal before the first edge");
  check(!line.at(6120001, &base, &fraction), "ideal after the last edge");
  check(line.at(2280000, &base, &fraction) && base == 0x1000 && fraction == 83886.0L, "ideal half way");
  check(line.at(3560000, &base, &fraction) && base == 0x1000 + 167772 && fraction == 0.0L, "ideal on an edge");
  check(line.at(6120000, &base, &fraction) && base == 0x1000 + 167772 && fraction == 167773.0L,
        "ideal on the last edge");
  check(agr_model::residence_error(0x1000 + 167772 + 10, base, 0.5L) == 9.5L, "error above the ideal");
  check(agr_model::residence_error(0xFFFFFFFFFFFFFFF0ull, 0x10, 0.0L) == -32.0L, "error across the wrap");

  // the follower value comes back from the field that a path wrote
  Ptp m;
  m.corr = 0x123456789ull;
  const Bytes f = l2_frame(m);
  Sample s = egress_sample();
  s.settings.latency = 0x4321;
  s.settings.asym = -0x55;
  for (int op = 1; op <= 2; ++op) {
    for (bool lane4 : {false, true}) {
      s.settings.actions[0] = Action{false, op, true};
      Seen first, second;
      s.corr = 0xFFFFFFFFFFF00000ull;
      const PathDetail d = run_one(true, f, lane4, s, &first);
      s.corr = 0x0000000000012345ull;
      run_one(true, f, lane4, s, &second);
      check(d.frames[0].corr_written && d.frames[0].corr_at == 22 && d.frames[0].op == op,
            "frame detail of an ingress edit");
      const uint64_t back = agr_model::recover_follower(op, 0xFFFFFFFFFFF00000ull, get_n(first.data, 22, 8),
                                                        get_n(second.data, 22, 8));
      check_eq(back, 0x12345ull, "follower value recovered from the field");
    }
  }
}

int main() {
  test_crc_and_words();
  test_l2_egress_add();
  test_l2_lane4_insert();
  test_rounding();
  test_residence();
  test_ipv4();
  test_ipv4_checksum_zero();
  test_ipv4_origin_nonzero();
  test_ipv4_cut();
  test_ipv6();
  test_runt();
  test_control_in_field();
  test_field_guard();
  test_control_in_flags();
  test_ingress_rules();
  test_vlan();
  test_candidate_header();
  test_ipv4_reads();
  test_unwritten_field();
  test_ipv6_no_trailer_ingress();
  test_displaced();
  test_cut_by_start();
  test_time_invalid();
  test_settings_invalid();
  test_phc();
  test_phc_slew_edges();
  test_follower_ideal();
  if (failures != 0) {
    std::fprintf(stderr, "%d checks failed\n", failures);
    return 1;
  }
  std::printf("TEST PASSED model_selftest\n");
  return 0;
}
