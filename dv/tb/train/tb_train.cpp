// =============================================================================
// tb_train.cpp
// Self-checking testbench for the training unit
// =============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vakb_train.h"
#include "Vakb_train___024root.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#ifndef RS_DEPTH
#define RS_DEPTH 36
#endif
#ifndef FTQ_DEPTH
#define FTQ_DEPTH 48
#endif

// -----------------------------------------------------------------------------
// Encodings and sizes from the specification
// -----------------------------------------------------------------------------

enum BranchType { kNone = 0, kCond = 1, kJump = 2, kCall = 3, kRet = 4, kIjump = 5, kIcall = 6 };
enum Outcome { kUnreached = 0, kNotBranch = 1, kNotTaken = 2, kTaken = 3 };
enum Status { kUnseen = 0, kBiasedNt = 1, kBiasedT = 2, kNonBiased = 3 };
enum Level { kBase = 0, kNeural = 1, kLoop = 2 };

static const int kJobs = 16;
static const int kHalf = FTQ_DEPTH / 2;
static const int kLevelHigh = 12;
static const int kRows = 256;
static const int kTerms2d = 12;
static const int kThetaInit = 105;
static const int kEvJobCreated = 7;
static const int kEvJobDropped = 8;
static const int kEvScRight = 24;
static const int kEvScWrong = 25;
static const int kScThetaInit = 32;
static const uint64_t kPcMask = (1ULL << 47) - 1;

// Commit entry fields
static const int kCeBlank = 0;
static const int kCePc = 6;
static const int kCeNext = 53;
static const int kCeBhit = 100;
static const int kCeBway = 101;
static const int kCeBvld = 103;
static const int kCeBent = 107;
static const int kCeIhit = 171;
static const int kCeIent = 172;
static const int kCeSlot = 264;
static const int kCsW = 39;
static const int kCsValid = 0;
static const int kCsReach = 1;
static const int kCsTaken = 2;
static const int kCsCmp = 3;
static const int kCsOff = 4;
static const int kCsType = 8;
static const int kCsStat = 11;
static const int kCsSrc = 13;
static const int kCsSum = 15;
static const int kCsLhit = 28;
static const int kCsLdir = 29;
static const int kCsLid = 30;
static const int kCsScs = 36;
static const int kCsScc = 37;
static const int kCsScf = 38;

// BTB entry fields
static const int kBeTag = 52;
static const int kBeEnd = 51;
static const int kBeS0v = 50;
static const int kBeS0off = 46;
static const int kBeS0tgt = 34;
static const int kBeS0ctr = 32;
static const int kBeS0cmp = 31;
static const int kBeS1typ = 28;
static const int kBeS1off = 24;
static const int kBeS1tgt = 4;
static const int kBeS1far = 3;
static const int kBeS1cmp = 2;
static const int kBeS1ctr = 0;

// -----------------------------------------------------------------------------
// Bit helpers and port access
// -----------------------------------------------------------------------------

static uint64_t field(uint64_t value, int lsb, int width) {
  return (value >> lsb) & (width >= 64 ? ~0ULL : ((1ULL << width) - 1));
}

static uint64_t with_field(uint64_t value, int lsb, int width, uint64_t part) {
  const uint64_t mask = ((width >= 64) ? ~0ULL : ((1ULL << width) - 1)) << lsb;
  return (value & ~mask) | ((part << lsb) & mask);
}

static int64_t sext(uint64_t value, int width) {
  const uint64_t sign = 1ULL << (width - 1);
  value &= (sign << 1) - 1;
  return static_cast<int64_t>(value ^ sign) - static_cast<int64_t>(sign);
}

// Little-endian bit vector of any width
struct Bits {
  std::vector<uint32_t> word;
  int width = 0;
  explicit Bits(int bits = 0) : word((bits + 31) / 32, 0), width(bits) {}
  uint64_t get(int lsb, int count) const {
    uint64_t value = 0;
    for (int i = 0; i < count; i++) {
      const int bit = lsb + i;
      value |= static_cast<uint64_t>((word[bit / 32] >> (bit % 32)) & 1) << i;
    }
    return value;
  }
  void set(int lsb, int count, uint64_t value) {
    for (int i = 0; i < count; i++) {
      const int bit = lsb + i;
      const uint32_t mask = 1u << (bit % 32);
      word[bit / 32] = ((value >> i) & 1) ? (word[bit / 32] | mask) : (word[bit / 32] & ~mask);
    }
  }
  bool operator==(const Bits& other) const { return word == other.word; }
  bool operator!=(const Bits& other) const { return word != other.word; }
  std::string hex() const {
    std::string text;
    char part[16];
    for (int i = static_cast<int>(word.size()) - 1; i >= 0; i--) {
      snprintf(part, sizeof part, "%08x", word[i]);
      text += part;
    }
    return text;
  }
};

template <typename T>
static void put(T& port, const Bits& value) {
  if constexpr (std::is_integral_v<T>) {
    port = static_cast<T>(value.get(0, value.width));
  } else {
    // Bits above the port width must stay zero in the simulator's words
    for (size_t i = 0; i < value.word.size(); i++) port[i] = value.word[i];
    if (value.width % 32) port[value.word.size() - 1] &= (1u << (value.width % 32)) - 1;
  }
}

template <typename T>
static Bits take(const T& port, int width) {
  Bits value(width);
  if constexpr (std::is_integral_v<T>) {
    value.set(0, width, static_cast<uint64_t>(port));
  } else {
    for (size_t i = 0; i < value.word.size(); i++) value.word[i] = port[i];
  }
  return value;
}

// -----------------------------------------------------------------------------
// Hashes, written from the specification's hash and index tables
// -----------------------------------------------------------------------------

static const int kCeW = 342;
enum Role { kAlone = 0, kFirst = 1, kSecond = 2 };

static uint64_t key_fold8(uint32_t k) {
  return field(k, 0, 8) ^ field(k, 8, 8) ^ field(k, 16, 8) ^ field(k, 24, 8);
}
static uint64_t key_fold9(uint32_t k) {
  return field(k, 0, 9) ^ field(k, 9, 9) ^ field(k, 18, 9) ^ field(k, 27, 5);
}
static uint64_t key_fold11(uint32_t k) {
  return field(k, 0, 11) ^ field(k, 11, 11) ^ field(k, 22, 10);
}
static uint64_t key_fold12(uint32_t k) {
  return field(k, 0, 12) ^ field(k, 12, 12) ^ field(k, 24, 8);
}
static uint64_t pc_fold8(uint64_t p) {
  return field(p, 0, 8) ^ field(p, 8, 8) ^ field(p, 16, 8) ^ field(p, 24, 8) ^ field(p, 32, 8) ^
         field(p, 40, 7);
}
static uint64_t pc_fold9(uint64_t p) {
  return field(p, 0, 9) ^ field(p, 9, 9) ^ field(p, 18, 9) ^ field(p, 27, 9) ^ field(p, 36, 9) ^
         field(p, 45, 2);
}
static uint64_t path_fold9(uint32_t h) {
  return field(h, 0, 9) ^ field(h, 9, 9) ^ field(h, 18, 9) ^ field(h, 27, 5);
}

// Pair form of an index: the single-block hash s becomes
// {s[n-1:5], s[3:1], s[0] ^ s[4] ^ P[4], P[4]}, so bit 0 names the half
static int half_form(uint64_t s, int bits, uint64_t p) {
  const uint64_t p4 = field(p, 4, 1);
  const uint64_t upper = (((s >> 5) << 4) | (((s >> 1) & 7) << 1) | ((s ^ (s >> 4) ^ p4) & 1)) &
                         ((1ULL << (bits - 1)) - 1);
  return static_cast<int>((upper << 1) | p4);
}

static int btb_set(uint64_t p, uint32_t k, int hart) {
  return half_form(field(p, 0, 9) ^ field(p, 9, 9) ^ key_fold9(k) ^ (uint64_t(hart) << 8), 9, p);
}
static int btb_tag(uint64_t p, uint32_t k, int hart) {
  return static_cast<int>(field(p, 9, 12) ^ field(p, 21, 12) ^ field(p, 33, 12) ^ field(p, 45, 2) ^
                          key_fold12(k) ^ (uint64_t(hart) << 11));
}
static int bst_row(uint64_t p, uint32_t k, int hart) {
  const uint64_t r = p >> 4;
  return half_form(field(r, 0, 8) ^ field(r, 8, 8) ^ field(r, 16, 8) ^ field(r, 24, 8) ^
                       field(r, 32, 8) ^ field(r, 40, 3) ^ key_fold8(k) ^ (uint64_t(hart) << 7),
                   8, p);
}
static int w2d_row(uint64_t p, uint32_t k, int hart) {
  return half_form(pc_fold8(p) ^ key_fold8(k) ^ (uint64_t(hart) << 7), 8, p);
}
static int ind_idx(uint64_t p, uint32_t path, uint32_t k, int hart) {
  return half_form(pc_fold9(p) ^ path_fold9(path) ^ key_fold9(k) ^ (uint64_t(hart) << 8), 9, p);
}
static int ind_tag(uint64_t p, uint32_t k, int hart) {
  const int t = static_cast<int>(field(p, 9, 11) ^ field(p, 20, 11) ^ field(p, 31, 11) ^ field(p, 42, 5) ^
                                 key_fold11(k) ^ (uint64_t(hart) << 10));
  return t == 0 ? 1 : t;
}
static int w1d_word(int row) { return ((row >> 2) ^ (row & 3)) & 0x3f; }
static int w1d_lane(uint64_t p) {
  return static_cast<int>(field(p, 0, 2) ^ field(p, 2, 2) ^ field(p, 4, 2) ^ field(p, 6, 2) ^
                          field(p, 8, 2));
}

// -----------------------------------------------------------------------------
// Retire and job as the specification describes them
// -----------------------------------------------------------------------------

struct SlotRec {
  bool valid = false;
  bool reach = false;
  bool taken = false;
  bool cmp = false;
  int off = 0;
  int type = kNone;
  int stat = kUnseen;
  int src = 0;
  int sum = 0;
  bool lhit = false;
  bool ldir = false;
  int lid = 0;
  bool scs = false;  // SC sign bit of the neural direction
  bool scc = false;  // SC confidence bit of the neural direction
  bool scf = false;  // the SC changed the direction
};

// Replica before a block, as akb_hist gives it for lane 0 of a transfer
struct Hist {
  int w1d_row[RS_DEPTH] = {};
  bool rs_valid[RS_DEPTH] = {};
  bool rs_out[RS_DEPTH] = {};
  int ghist = 0;
  uint32_t path = 0;
};

struct Retire {
  int hart = 0;
  int level = kLoop;
  bool blank = false;
  uint64_t pc = 0;
  uint64_t next_pc = 0;
  int outcome[2] = {0, 0};
  bool bhit = false;
  int bway = 0;
  int bvld = 0;
  uint64_t bent = 0;
  bool ihit = false;
  uint64_t ient = 0;
  SlotRec slot[2];
  bool disc_valid = false;
  int disc_off = 0;
  int disc_type = 0;
  bool disc_cmp = false;
  bool disc_taken = false;
  int loop_cnt[2] = {0, 0};
  Hist hist;
  // Corrector rows that akb_hist gives for this block at its own retire
  int sc_short = 0;
  int sc_long = 0;
};

struct BtbWrite {
  int set = 0;
  int way = 0;
  bool alloc = false;
  int valid_ways = 0;
  uint64_t entry = 0;
  uint64_t pc = 0;
  bool s1_new = false;
  uint64_t s1_target = 0;
};

struct IndWrite {
  int idx = 0;
  uint64_t entry = 0;
};

// One block of a job
struct Lane {
  bool valid = false;
  uint64_t pc = 0;
  bool need_rd0 = false;  // status row, on the P0 port
  bool need_rd1 = false;  // 2D row, on the P1 port
  int bst_row = 0;
  int w2d_row = 0;
  int w1d_lane = 0;
  bool src[3] = {false, false, false};
  int off[3] = {0, 0, 0};
  bool taken[3] = {false, false, false};
  bool nb[2] = {false, false};
  bool wrong[2] = {false, false};
  bool train[2] = {false, false};
  int sum[2] = {0, 0};
  int ghist = 0;
  bool loop_slot[2] = {false, false};
  bool loop_hit[2] = {false, false};
  int loop_id[2] = {0, 0};
  int loop_cnt[2] = {0, 0};
  bool btb_we = false;
  BtbWrite btb;
  bool ind_we = false;
  IndWrite ind;
  bool btb_done = false;
  bool ind_done = false;
  // Targets changed by the BTB rule, for the counts
  bool retarget0 = false;
  bool unfit0 = false;
  bool retarget1 = false;
  // Corrector work
  bool sc_train[2] = {false, false};
  bool sc_wrong[2] = {false, false};
  bool need_sc = false;
  int sc_short = 0;
  int sc_long = 0;
};

struct Job {
  uint64_t serial = 0;
  int hart = 0;
  int kind = 0;  // how it was formed, for the counts
  Lane lane[2];
  bool rs_valid[RS_DEPTH] = {};
  bool rs_out[RS_DEPTH] = {};
  int w1d_word[RS_DEPTH] = {};
  bool need_rd0 = false;
  bool need_rd1 = false;
  // Buffer state
  bool committed = false;
  bool read0 = false;  // status read granted
  bool read1 = false;  // weight read granted
  uint64_t read0_cycle = 0;
  uint64_t read1_cycle = 0;
  uint64_t commit_cycle = 0;
  bool writes_done() const {
    for (const auto& l : lane) {
      if ((l.btb_we && !l.btb_done) || (l.ind_we && !l.ind_done)) return false;
    }
    return true;
  }
};

enum JobKind { kKindAlone = 0, kKindPair = 1, kKindSplit = 2, kKindOrphan = 3, kKindFirstDisc = 4 };

struct Created {
  uint64_t cycle = 0;
  bool decided = false;  // training and creation settled in the creation cycle
  bool create = false;
  Job job;
};
// BTB entry in fields
struct Entry {
  int tag = 0;
  bool end = false;
  bool v0 = false;
  int off0 = 0;
  int tgt0 = 0;
  int ctr0 = 0;
  bool cmp0 = false;
  int typ1 = kNone;
  int off1 = 0;
  int tgt1 = 0;
  bool far1 = false;
  bool cmp1 = false;
  int ctr1 = 0;
  bool new1 = false;
};

static Entry decode(uint64_t e) {
  Entry x;
  x.tag = static_cast<int>(field(e, kBeTag, 12));
  x.end = field(e, kBeEnd, 1);
  x.v0 = field(e, kBeS0v, 1);
  x.off0 = static_cast<int>(field(e, kBeS0off, 4));
  x.tgt0 = static_cast<int>(field(e, kBeS0tgt, 12));
  x.ctr0 = static_cast<int>(field(e, kBeS0ctr, 2));
  x.cmp0 = field(e, kBeS0cmp, 1);
  x.typ1 = static_cast<int>(field(e, kBeS1typ, 3));
  x.off1 = static_cast<int>(field(e, kBeS1off, 4));
  x.tgt1 = static_cast<int>(field(e, kBeS1tgt, 20));
  x.far1 = field(e, kBeS1far, 1);
  x.cmp1 = field(e, kBeS1cmp, 1);
  x.ctr1 = static_cast<int>(field(e, kBeS1ctr, 2));
  return x;
}

static uint64_t encode(const Entry& x) {
  uint64_t e = 0;
  e = with_field(e, kBeTag, 12, x.tag);
  e = with_field(e, kBeEnd, 1, x.end);
  e = with_field(e, kBeS0v, 1, x.v0);
  e = with_field(e, kBeS0off, 4, x.off0);
  e = with_field(e, kBeS0tgt, 12, x.tgt0);
  e = with_field(e, kBeS0ctr, 2, x.ctr0);
  e = with_field(e, kBeS0cmp, 1, x.cmp0);
  e = with_field(e, kBeS1typ, 3, x.typ1);
  e = with_field(e, kBeS1off, 4, x.off1);
  e = with_field(e, kBeS1tgt, 20, x.new1 ? 0 : x.tgt1);
  e = with_field(e, kBeS1far, 1, x.new1 ? 0 : x.far1);
  e = with_field(e, kBeS1cmp, 1, x.cmp1);
  e = with_field(e, kBeS1ctr, 2, x.ctr1);
  return e;
}

static int counter_step(int ctr, bool taken) {
  if (taken) return ctr == 3 ? 3 : ctr + 1;
  return ctr == 0 ? 0 : ctr - 1;
}

static uint64_t slot_pc(uint64_t pc, int off) { return (pc & ~0xFULL) | static_cast<uint64_t>(off); }

// Signed halfword distance from a slot PC to a target, within the 47-bit space
static int64_t distance(uint64_t target, uint64_t from) {
  return sext((target - from) & kPcMask, 47);
}

// One item of the merged slot list of the BTB rule
struct Item {
  int off = 0;
  int type = kNone;
  int kind = 0;  // 0 recorded slot 0, 1 recorded slot 1, 2 discovered branch
};

// -----------------------------------------------------------------------------
// Job creation rules
// -----------------------------------------------------------------------------

struct Settings {
  int level = kLoop;
  uint32_t key[2] = {0, 0};
};

// Global history after a block: each valid conditional slot with a resolved
// retire outcome is shifted in, slot 0 first, bit 0 newest
static int history_after(const Retire& r, int ghist) {
  for (int s = 0; s < 2; s++) {
    if (r.slot[s].valid && r.slot[s].type == kCond &&
        (r.outcome[s] == kTaken || r.outcome[s] == kNotTaken)) {
      ghist = ((ghist << 1) | (r.outcome[s] == kTaken ? 1 : 0)) & 0x7ff;
    }
  }
  return ghist;
}

static Lane build_lane(const Retire& r, const Settings& s, int ghist, uint32_t path) {
  Lane j;
  j.valid = true;
  j.pc = r.pc;
  const uint32_t key = s.key[r.hart];

  int eo[2];
  for (int i = 0; i < 2; i++) eo[i] = r.slot[i].valid ? r.outcome[i] : kUnreached;
  auto resolved = [&](int i) { return eo[i] == kNotTaken || eo[i] == kTaken; };

  // Status and loop work. Weight work waits for the creation cycle's threshold.
  const bool neural = r.level != kBase;
  for (int i = 0; i < 2; i++) {
    const bool live = neural && resolved(i) && r.slot[i].type == kCond;
    const int stat = r.slot[i].stat;
    j.off[i] = r.slot[i].off;
    j.taken[i] = eo[i] == kTaken;
    j.src[i] = live && (stat == kUnseen || (stat == kBiasedNt && j.taken[i]) ||
                        (stat == kBiasedT && !j.taken[i]));
    j.nb[i] = live && stat == kNonBiased;
    j.sum[i] = r.slot[i].sum;
    j.wrong[i] = (j.sum[i] >= 0) != j.taken[i];
    j.loop_hit[i] = r.slot[i].lhit;
    j.loop_slot[i] = r.level == kLoop && j.nb[i] && (j.loop_hit[i] || j.wrong[i]);
    j.loop_id[i] = r.slot[i].lid;
    j.loop_cnt[i] = r.loop_cnt[i];
    // SC rule: a wrong recorded sign bit of d or a clear confidence bit
    j.sc_wrong[i] = r.slot[i].scs != j.taken[i];
    j.sc_train[i] = j.nb[i] && (j.sc_wrong[i] || !r.slot[i].scc);
  }
  j.need_sc = j.sc_train[0] || j.sc_train[1];
  j.sc_short = r.sc_short;
  j.sc_long = r.sc_long;
  j.src[2] = neural && r.disc_valid && r.disc_type == kCond;
  j.off[2] = r.disc_off;
  j.taken[2] = r.disc_taken;
  j.bst_row = bst_row(r.pc, key, r.hart);
  j.w2d_row = w2d_row(r.pc, key, r.hart);
  j.w1d_lane = w1d_lane(r.pc);
  j.ghist = ghist;

  // BTB rule
  Entry e;
  if (r.bhit) {
    e = decode(r.bent);
  } else {
    e.tag = btb_tag(r.pc, key, r.hart);
  }
  if (e.v0 && resolved(0)) e.ctr0 = counter_step(e.ctr0, eo[0] == kTaken);
  if (e.typ1 == kCond && resolved(1)) e.ctr1 = counter_step(e.ctr1, eo[1] == kTaken);

  // A taken slot takes the next PC as its target, in slot 0 only where it
  // fits the 12-bit offset
  if (e.v0 && eo[0] == kTaken) {
    const int64_t t = distance(r.next_pc, slot_pc(r.pc, e.off0));
    if (t >= -2048 && t <= 2047) {
      const int tgt = static_cast<int>(field(static_cast<uint64_t>(t), 0, 12));
      if (tgt != e.tgt0) j.retarget0 = true;
      e.tgt0 = tgt;
    } else {
      j.unfit0 = true;
    }
  }
  const int64_t new_tgt1 = distance(r.next_pc, slot_pc(r.pc, e.off1));
  if ((e.typ1 == kCond || e.typ1 == kIjump || e.typ1 == kIcall) && eo[1] == kTaken) {
    const bool same =
        !e.far1 && ((slot_pc(r.pc, e.off1) + static_cast<uint64_t>(sext(e.tgt1, 20))) & kPcMask) ==
                       r.next_pc;
    if (!same) e.new1 = true;
    if (!same && e.typ1 == kCond) j.retarget1 = true;
  }
  if (e.v0 && eo[0] == kNotBranch) {
    Entry cleared = e;
    cleared.v0 = false;
    cleared.off0 = cleared.tgt0 = cleared.ctr0 = 0;
    cleared.cmp0 = false;
    e = cleared;
  }
  if (e.typ1 != kNone && eo[1] == kNotBranch) {
    e.typ1 = kNone;
    e.off1 = e.tgt1 = e.ctr1 = 0;
    e.far1 = e.cmp1 = false;
    e.end = false;
    e.new1 = false;
  }
  if (r.disc_valid && r.disc_type >= kCond && r.disc_type <= kIcall) {
    // The target of a new slot is the next PC, the fall-through of a
    // conditional branch that was not taken
    const int disc_ctr = (r.disc_type == kCond && !r.disc_taken) ? 1 : 2;
    std::vector<Item> list;
    if (e.v0 && e.off0 != r.disc_off) list.push_back({e.off0, kCond, 0});
    if (e.typ1 != kNone && e.off1 != r.disc_off) list.push_back({e.off1, e.typ1, 1});
    list.push_back({r.disc_off, r.disc_type, 2});
    for (size_t a = 1; a < list.size(); a++) {
      for (size_t b = a; b > 0 && list[b].off < list[b - 1].off; b--) std::swap(list[b], list[b - 1]);
    }
    Entry f;
    f.tag = e.tag;
    const Item* first = nullptr;
    const Item* second = nullptr;
    if (list[0].type == kCond) {
      first = &list[0];
      if (list.size() > 1) second = &list[1];
      f.end = list.size() == 3;
    } else {
      second = &list[0];
      f.end = false;
    }
    bool fit = true;
    if (first) {
      f.v0 = true;
      if (first->kind == 0) {
        f.off0 = e.off0;
        f.tgt0 = e.tgt0;
        f.ctr0 = e.ctr0;
        f.cmp0 = e.cmp0;
      } else if (first->kind == 1) {
        // A retargeted slot 1 moves with its new target
        const int64_t t = e.new1 ? new_tgt1 : sext(e.tgt1, 20);
        fit = (e.new1 || !e.far1) && t >= -2048 && t <= 2047;
        f.off0 = e.off1;
        f.tgt0 = static_cast<int>(field(static_cast<uint64_t>(t), 0, 12));
        f.ctr0 = e.ctr1;
        f.cmp0 = e.cmp1;
      } else {
        const int64_t t = distance(r.next_pc, slot_pc(r.pc, r.disc_off));
        fit = t >= -2048 && t <= 2047;
        f.off0 = r.disc_off;
        f.tgt0 = static_cast<int>(field(static_cast<uint64_t>(t), 0, 12));
        f.ctr0 = disc_ctr;
        f.cmp0 = r.disc_cmp;
      }
    }
    if (second) {
      if (second->kind == 0) {
        f.typ1 = kCond;
        f.off1 = e.off0;
        f.tgt1 = static_cast<int>(field(static_cast<uint64_t>(sext(e.tgt0, 12)), 0, 20));
        f.far1 = false;
        f.cmp1 = e.cmp0;
        f.ctr1 = e.ctr0;
      } else if (second->kind == 1) {
        f.typ1 = e.typ1;
        f.off1 = e.off1;
        f.tgt1 = e.tgt1;
        f.far1 = e.far1;
        f.cmp1 = e.cmp1;
        f.ctr1 = e.ctr1;
        f.new1 = e.new1;
      } else {
        f.typ1 = r.disc_type;
        f.off1 = r.disc_off;
        f.cmp1 = r.disc_cmp;
        f.ctr1 = disc_ctr;
        f.new1 = true;
      }
    }
    if (fit) e = f;
  }
  const uint64_t built = encode(e);
  j.btb_we = r.bhit ? (built != r.bent || e.new1) : (e.v0 || e.typ1 != kNone);
  j.btb.set = btb_set(r.pc, key, r.hart);
  j.btb.way = r.bway;
  j.btb.alloc = !r.bhit;
  j.btb.valid_ways = r.bvld;
  j.btb.entry = built;
  j.btb.pc = r.pc;
  j.btb.s1_new = e.new1;
  j.btb.s1_target = e.new1 ? r.next_pc : 0;

  // Indirect rule
  const int type1 = r.slot[1].type;
  const bool ind_go = (type1 == kIjump || type1 == kIcall) && eo[1] == kTaken &&
                      (r.next_pc >> 21) == (r.pc >> 21);
  uint64_t ie = r.ient;
  const uint64_t target = field(r.next_pc, 0, 21);
  const int ctr = static_cast<int>(field(ie, 0, 2));
  if (r.ihit) {
    if (field(ie, 2, 21) == target) {
      ie = with_field(ie, 0, 2, ctr == 3 ? 3 : ctr + 1);
    } else if (ctr == 0) {
      ie = with_field(ie, 2, 21, target);
    } else {
      ie = with_field(ie, 0, 2, ctr - 1);
    }
  } else if (ctr == 0) {
    ie = (static_cast<uint64_t>(ind_tag(r.pc, key, r.hart)) << 23) | (target << 2);
  } else {
    ie = with_field(ie, 0, 2, ctr - 1);
  }
  j.ind_we = ind_go && ie != r.ient;
  j.ind.idx = ind_idx(r.pc, path, key, r.hart);
  j.ind.entry = ie;
  return j;
}

// A job of block A and, for a pair, block B. Every index and the stack bits
// use the replica before A, and B's unfiltered terms the history after A.
static Created build_job(const Retire& a, const Retire* b, const Settings& s, int kind,
                         uint64_t serial, uint64_t cycle) {
  Created out;
  out.cycle = cycle;
  Job& j = out.job;
  j.serial = serial;
  j.hart = a.hart;
  j.kind = kind;
  j.lane[0] = build_lane(a, s, a.hist.ghist, a.hist.path);
  if (b) j.lane[1] = build_lane(*b, s, history_after(a, a.hist.ghist), a.hist.path);
  for (int d = 0; d < RS_DEPTH; d++) {
    j.rs_valid[d] = a.hist.rs_valid[d];
    j.rs_out[d] = a.hist.rs_out[d];
    j.w1d_word[d] = w1d_word(a.hist.w1d_row[d]);
  }
  return out;
}

// Weight work and creation, with the threshold of the creation cycle
static void decide(Created& c, int theta) {
  Job& j = c.job;
  c.create = false;
  j.need_rd0 = j.need_rd1 = false;
  for (auto& l : j.lane) {
    if (!l.valid) continue;
    for (int i = 0; i < 2; i++) {
      const bool small = (l.sum[i] < 0 ? -l.sum[i] : l.sum[i]) <= theta;
      l.train[i] = l.nb[i] && (l.wrong[i] || small);
    }
    l.need_rd0 = l.src[0] || l.src[1] || l.src[2];
    l.need_rd1 = l.train[0] || l.train[1];
    j.need_rd0 |= l.need_rd0;
    // The corrector rows come with the weight read of the job
    j.need_rd1 |= l.need_rd1 || l.need_sc;
    c.create |= l.need_rd0 || l.need_rd1 || l.need_sc || l.loop_slot[0] || l.loop_slot[1] || l.btb_we || l.ind_we;
  }
  c.decided = true;
}

// -----------------------------------------------------------------------------
// Neural tables kept by the testbench
// -----------------------------------------------------------------------------

struct Tables {
  uint32_t bst[kRows] = {};
  Bits w2d[kRows];
  uint16_t w1d[RS_DEPTH][kRows] = {};  // row {word, lane}
  int theta = kThetaInit;
  int tc = 0;
  // Corrector tables, counters as signed values
  int sc_bias[kRows][2][2] = {};  // row, slot, neural direction
  int sc_short[kRows][2] = {};
  int sc_long[kRows][2] = {};
  int sc_theta = kScThetaInit;
  int sc_tc = 0;
  Tables() {
    for (auto& row : w2d) row = Bits(168);
  }
};

struct Expected {
  bool bst_we[2] = {false, false};
  uint32_t bst_data[2] = {0, 0};
  uint32_t bst_mask[2] = {0, 0};
  bool w2d_we[2] = {false, false};
  Bits w2d_data[2] = {Bits(168), Bits(168)};
  bool w1d_we[RS_DEPTH] = {};
  int w1d_mask = 0;  // rows of the word written in every enabled bank
  uint16_t w1d_data[RS_DEPTH][4] = {};
  bool theta_we = false;
  int theta = 0;
  int tc = 0;
  bool sc_we[2] = {false, false};
  int sc_bias[2][2][2] = {};
  int sc_short[2][2] = {};
  int sc_long[2][2] = {};
  bool sc_theta_we = false;
  int sc_theta = 0;
  int sc_tc = 0;
};

static int sc_step(int c, bool up) {
  if (up) return c == 31 ? 31 : c + 1;
  return c == -32 ? -32 : c - 1;
}

static int weight_step(int w, bool up) {
  if (up) return w == 63 ? 63 : w + 1;
  return w == -64 ? -64 : w - 1;
}

// Status, weight and threshold rules applied to the tables as they stand
static Expected commit_rule(const Job& j, const Tables& t) {
  Expected x;
  bool any = false;
  for (int l = 0; l < 2; l++) {
    const Lane& n = j.lane[l];
    if (!n.valid) continue;
    uint32_t row = t.bst[n.bst_row];
    for (int s = 0; s < 3; s++) {
      if (!n.src[s]) continue;
      const int shift = 2 * n.off[s];
      int st = static_cast<int>((row >> shift) & 3);
      if (st == kUnseen) {
        st = n.taken[s] ? kBiasedT : kBiasedNt;
      } else if (st == kBiasedNt && n.taken[s]) {
        st = kNonBiased;
      } else if (st == kBiasedT && !n.taken[s]) {
        st = kNonBiased;
      }
      row = (row & ~(3u << shift)) | (static_cast<uint32_t>(st) << shift);
      x.bst_mask[l] |= 3u << shift;
    }
    x.bst_we[l] = n.src[0] || n.src[1] || n.src[2];
    x.bst_data[l] = row;

    x.w2d_data[l] = t.w2d[n.w2d_row];
    for (int s = 0; s < 2; s++) {
      if (!n.train[s]) continue;
      for (int i = 0; i < kTerms2d; i++) {
        const bool x_taken = i == 0 ? true : ((n.ghist >> (i - 1)) & 1);
        const int lsb = 84 * s + 7 * i;
        const int w = static_cast<int>(sext(x.w2d_data[l].get(lsb, 7), 7));
        x.w2d_data[l].set(lsb, 7, static_cast<uint64_t>(weight_step(w, x_taken == n.taken[s])) & 0x7f);
      }
    }
    x.w2d_we[l] = n.train[0] || n.train[1];
    if (x.w2d_we[l]) x.w1d_mask |= 1 << n.w1d_lane;
    any |= x.w2d_we[l];
  }

  // The pair shares one word per bank, and A's steps go before B's
  for (int d = 0; d < RS_DEPTH; d++) {
    for (int r = 0; r < 4; r++) x.w1d_data[d][r] = t.w1d[d][j.w1d_word[d] * 4 + r];
    x.w1d_we[d] = any && j.rs_valid[d];
    for (int l = 0; l < 2; l++) {
      const Lane& n = j.lane[l];
      if (!n.valid) continue;
      uint16_t& value = x.w1d_data[d][n.w1d_lane];
      for (int s = 0; s < 2; s++) {
        if (!n.train[s] || !j.rs_valid[d]) continue;
        const int w = static_cast<int>(sext((value >> (7 * s)) & 0x7f, 7));
        const int m = weight_step(w, j.rs_out[d] == n.taken[s]);
        value = static_cast<uint16_t>((value & ~(0x7f << (7 * s))) | ((m & 0x7f) << (7 * s)));
      }
    }
  }

  // Threshold and count of the commit cycle, A slot 0 to B slot 1. A right
  // sign trained for its small magnitude at creation.
  int theta = t.theta;
  int tc = t.tc;
  for (int l = 0; l < 2; l++) {
    for (int s = 0; s < 2; s++) {
      const Lane& n = j.lane[l];
      if (!n.valid || !n.train[s]) continue;
      if (n.wrong[s]) {
        tc++;
        if (tc >= 31) {
          theta = theta == 255 ? 255 : theta + 1;
          tc = 0;
        }
      } else {
        tc--;
        if (tc <= -32) {
          theta = theta == 0 ? 0 : theta - 1;
          tc = 0;
        }
      }
    }
  }
  x.theta_we = any;
  x.theta = theta;
  x.tc = tc;

  // Corrector rows and threshold. A lane writes its three rows whole, and
  // each training slot steps its own counters.
  int sc_theta = t.sc_theta;
  int sc_tc = t.sc_tc;
  bool sc_any = false;
  for (int l = 0; l < 2; l++) {
    const Lane& n = j.lane[l];
    if (!n.valid) continue;
    for (int s = 0; s < 2; s++) {
      for (int d = 0; d < 2; d++) x.sc_bias[l][s][d] = t.sc_bias[n.w2d_row][s][d];
      x.sc_short[l][s] = t.sc_short[n.sc_short][s];
      x.sc_long[l][s] = t.sc_long[n.sc_long][s];
    }
    for (int s = 0; s < 2; s++) {
      if (!n.sc_train[s]) continue;
      const int d = n.sum[s] >= 0 ? 1 : 0;
      x.sc_bias[l][s][d] = sc_step(x.sc_bias[l][s][d], n.taken[s]);
      x.sc_short[l][s] = sc_step(x.sc_short[l][s], n.taken[s]);
      x.sc_long[l][s] = sc_step(x.sc_long[l][s], n.taken[s]);
      if (n.sc_wrong[s]) {
        sc_tc++;
        if (sc_tc >= 31) {
          sc_theta = sc_theta == 255 ? 255 : sc_theta + 1;
          sc_tc = 0;
        }
      } else {
        sc_tc--;
        if (sc_tc <= -32) {
          sc_theta = sc_theta == 0 ? 0 : sc_theta - 1;
          sc_tc = 0;
        }
      }
    }
    x.sc_we[l] = n.need_sc;
    sc_any |= n.need_sc;
  }
  x.sc_theta_we = sc_any;
  x.sc_theta = sc_theta;
  x.sc_tc = sc_tc;
  return x;
}

// Row images of the corrector tables as the ports carry them
static uint64_t sc_bias_image(const int c[2][2]) {
  uint64_t v = 0;
  for (int s = 0; s < 2; s++) {
    for (int d = 0; d < 2; d++) v |= (static_cast<uint64_t>(c[s][d]) & 0x3f) << (12 * s + 6 * d);
  }
  return v;
}

static uint64_t sc_hist_image(const int c[2]) {
  return (static_cast<uint64_t>(c[0]) & 0x3f) | ((static_cast<uint64_t>(c[1]) & 0x3f) << 6);
}
// -----------------------------------------------------------------------------
// Testbench
// -----------------------------------------------------------------------------

struct Knobs {
  int retire_pct = 60;
  int pair_pct = 40;     // transfers of both blocks of a pair
  int split_pct = 25;    // FIRST retired alone
  int bdisc_pct = 4;     // SECOND of a held part discarded, per cycle
  int own_bdisc_pct = 5;  // FIRST retired alone with its SECOND discarded in that cycle
  int grant0_pct = 60;
  int grant1_pct = 60;
  int btb_ready_pct = 70;
  int ind_ready_pct = 70;
  int blank_pct = 5;
  int neural_pct = 70;   // retires with a resolved conditional slot
  int disc_pct = 25;
  int agree_pct = 0;     // resolved slots whose outcome follows the sign of the sum
  int edge_pct = 10;     // sums on the boundary that the next threshold move shifts
  int brink_every = 0;   // cycles between pushes of the count to a limit, 0 for none
  int repeat_pct = 0;    // retires that repeat the previous retire
  bool no_read = false;  // resolved slots that change no status and train no weight
  bool sweep = false;
  bool close_only = false;  // only SECONDs of held parts, or their discard
};

struct Counts {
  uint64_t created = 0;
  uint64_t committed = 0;
  uint64_t dropped_old = 0;
  uint64_t dropped_new = 0;
  uint64_t drop_commit_behind = 0;  // drops beside a commit with a job behind the victim
  uint64_t drop_commit_last = 0;    // drops beside a commit of the last uncommitted job
  uint64_t btb_writes = 0;
  uint64_t btb_repeats = 0;  // BTB writes skipped as equal to the previous one
  uint64_t s1_near = 0;      // new slot 1 targets in the near range
  uint64_t s1_far = 0;       // new slot 1 targets out of it
  uint64_t retarget0 = 0;    // taken slot 0 branches given a new target
  uint64_t unfit0 = 0;       // taken slot 0 branches whose new target does not fit
  uint64_t retarget1 = 0;    // taken slot 1 conditional branches given a new target
  uint64_t disc_nt = 0;      // discovered conditional branches that were not taken
  uint64_t wrap_pair[2] = {0, 0};    // pairs retired across the end of the hart's range, by hart mode
  uint64_t wrap_second[2] = {0, 0};  // SECONDs retired alone there after their FIRST, by hart mode
  uint64_t ind_writes = 0;
  uint64_t overlap = 0;        // commit of a job whose rows the previous commit wrote a cycle before
  uint64_t same_cycle_read = 0;  // read granted in the cycle of a commit to the same row
  uint64_t trained = 0;
  uint64_t theta_moves = 0;
  uint64_t no_read = 0;         // commits of jobs without status or weight work
  uint64_t weight_only = 0;     // weight writes without a status write
  uint64_t loop_only = 0;       // loop updates of jobs without reads
  uint64_t late_theta = 0;      // slots the commit cycle's threshold would decide otherwise
  uint64_t full_cycles = 0;
  uint64_t sweep_retires = 0;
  uint64_t resets = 0;
  uint64_t read0_grants = 0;
  uint64_t read1_grants = 0;
  uint64_t status_first = 0;    // jobs whose weight read came in a later cycle
  uint64_t weights_first = 0;   // jobs whose status read came in a later cycle
  uint64_t same_cycle = 0;      // jobs whose two reads came in one cycle
  uint64_t read_ahead = 0;      // reads of job B granted before the commit of A
  uint64_t stale_fixed = 0;     // commits whose read preceded the last commit to their row
  uint64_t level_high = 0;
  uint64_t high_no_read = 0;    // cycles at 12 or more jobs with A waiting for no read
  uint64_t quiet_high = 0;      // of those, in a phase of jobs without reads
  uint64_t kinds[5] = {0, 0, 0, 0, 0};  // committed jobs by how they were formed
  uint64_t late_orphans = 0;    // parts of hart 1 discarded together with a part of hart 0
  uint64_t skid_waits = 0;      // retire jobs that waited in the skid register
  uint64_t skid_chain = 0;      // of those, behind another one that waited
  uint64_t shared_rows = 0;     // commits in which both blocks train on one 1D row
  uint64_t both_train = 0;      // commits in which both blocks train
  uint64_t b_only = 0;          // pair commits with work in B only
  uint64_t two_btb = 0;         // second BTB write of a job
  uint64_t two_ind = 0;         // second indirect write of a job
  uint64_t wait_level = 0;      // cycles with the level high for a write wait alone
  uint64_t sc_trained = 0;      // lanes that write their corrector rows
  uint64_t sc_only = 0;         // commits with corrector work and no weight work
  uint64_t sc_theta_moves = 0;
  uint64_t sc_saturated = 0;    // corrector counters held at a limit by a step
  uint64_t sc_stale_fixed = 0;  // corrector reads older than the last commit to their row
  uint64_t sc_right = 0;
  uint64_t sc_wrong = 0;
};

class Bench {
 public:
  Bench(uint64_t seed, VerilatedContext* context)
      : rng_(seed), dut_(new Vakb_train(context)), seed_(seed) {}

  int run();

 private:
  struct Transfer {
    bool valid[2] = {false, false};
    int hart = 0;
    int role[2] = {kAlone, kAlone};
    int idx[2] = {0, 0};
    Retire r[2];
    bool bdisc[2] = {false, false};
  };

  uint64_t rnd(uint64_t n) { return n ? rng_() % n : 0; }
  bool pct(int p) { return static_cast<int>(rnd(100)) < p; }

  void fail(const char* what, const std::string& detail = "") {
    if (errors_ < 20) {
      printf("ERROR cycle %llu phase %s: %s %s\n", static_cast<unsigned long long>(cycle_),
             phase_.c_str(), what, detail.c_str());
    }
    errors_++;
  }

  void reset(int cycles);
  void step(const Knobs& k);
  Retire make_retire(const Knobs& k, int hart, int half);
  Transfer make_transfer(const Knobs& k);
  void directed_disc_cond(int level);
  void drive_transfer(const Transfer& t);
  void drive_reads();
  void check_cycle(const Knobs& k, const Transfer& t);
  void intake(const Knobs& k, const Transfer& t);
  void phase(const char* name, const Knobs& k, int cycles);
  bool drain(int limit);
  int held() const { return static_cast<int>(jobs_.size()); }
  bool parts_held() const {
    return open_[0] || open_[1] || part_valid_[0] || part_valid_[1] || skid_valid_;
  }
  void fill_tables();
  int sc_fill() {
    const int pick = static_cast<int>(rnd(8));
    return pick == 0 ? 31 : (pick == 1 ? -32 : static_cast<int>(rnd(64)) - 32);
  }
  // One hart holds the whole FTQ, two harts a half each
  int base_idx(int hart) const { return two_hart_ && hart ? kHalf : 0; }
  int last_idx(int hart) const { return two_hart_ && !hart ? kHalf - 1 : FTQ_DEPTH - 1; }
  int next_idx(int hart, int idx) const { return idx == last_idx(hart) ? base_idx(hart) : idx + 1; }
  void set_hart_mode(bool two_hart);

  std::mt19937_64 rng_;
  std::unique_ptr<Vakb_train> dut_;
  uint64_t seed_;
  uint64_t cycle_ = 0;
  uint64_t errors_ = 0;
  std::string phase_ = "reset";
  Settings set_;
  Tables tab_;
  Counts cnt_;

  // Model state
  std::deque<Job> jobs_;  // held jobs in creation order
  std::deque<Created> retired_;
  // Transfers of a directed case, sent instead of random ones
  std::deque<Transfer> forced_;
  // Last BTB write taken for one block PC
  uint64_t watch_pc_ = ~0ULL;
  bool watch_seen_ = false;
  uint64_t watch_entry_ = 0;
  uint64_t serial_ = 0;
  int64_t latency_ = -1;

  // Retire protocol: a FIRST retired alone leaves its SECOND open
  bool open_[2] = {false, false};
  int idx_[2] = {0, kHalf};
  bool two_hart_ = true;
  // Held part of the unit, per hart
  bool part_valid_[2] = {false, false};
  bool orphan_[2] = {false, false};  // its SECOND was discarded
  uint64_t orphan_since_[2] = {0, 0};
  Retire part_[2];
  // Retire job waiting one cycle in the skid register
  struct Skid {
    Retire a;
    Retire b;
    bool pair = false;
    int kind = kKindAlone;
  };
  Skid skid_;
  bool skid_valid_ = false;
  bool skid_valid_last_ = false;

  // Read data for the next cycle
  bool rd0_next_ = false;
  bool rd1_next_ = false;
  uint64_t bst_next_ = 0;
  Bits w2d_next_ = Bits(336);
  Bits w1d_next_ = Bits(RS_DEPTH * 56);
  uint64_t sc_bias_next_ = 0;
  uint64_t sc_short_next_ = 0;
  uint64_t sc_long_next_ = 0;
  int last_sc_bias_row_[2] = {-1, -1};
  int last_sc_short_row_[2] = {-1, -1};
  int last_sc_long_row_[2] = {-1, -1};

  // Rows written by the last commit, for the coverage of forwarding
  uint64_t last_commit_cycle_ = 0;
  int last_bst_row_[2] = {-1, -1};
  int last_w2d_row_[2] = {-1, -1};
  bool last_w1d_we_[RS_DEPTH] = {};
  int last_w1d_word_[RS_DEPTH] = {};

  // Last committed BTB write, for the skip of a repeated write
  bool last_btb_valid_ = false;
  BtbWrite last_btb_;
  Retire last_retire_;
  bool have_last_retire_ = false;
  Retire last_pair_;
  bool have_last_pair_ = false;

  // Cycles each write port offered a write that was refused
  int btb_wait_ = 0;
  int ind_wait_ = 0;

  // Small pools so that jobs meet on rows
  std::vector<uint64_t> pcs_;
  std::vector<int> rows_;
  int failed_phases_ = 0;
  int passed_phases_ = 0;
};

void Bench::fill_tables() {
  for (int r = 0; r < kRows; r++) {
    tab_.bst[r] = static_cast<uint32_t>(rng_());
    for (int b = 0; b < 168; b += 7) {
      const int pick = static_cast<int>(rnd(8));
      const int w = pick == 0 ? 63 : (pick == 1 ? -64 : static_cast<int>(rnd(128)) - 64);
      tab_.w2d[r].set(b, 7, static_cast<uint64_t>(w) & 0x7f);
    }
    for (int d = 0; d < RS_DEPTH; d++) {
      uint16_t v = 0;
      for (int s = 0; s < 2; s++) {
        const int pick = static_cast<int>(rnd(8));
        const int w = pick == 0 ? 63 : (pick == 1 ? -64 : static_cast<int>(rnd(128)) - 64);
        v = static_cast<uint16_t>(v | ((w & 0x7f) << (7 * s)));
      }
      tab_.w1d[d][r] = v;
    }
    for (int s = 0; s < 2; s++) {
      for (int d = 0; d < 2; d++) tab_.sc_bias[r][s][d] = sc_fill();
      tab_.sc_short[r][s] = sc_fill();
      tab_.sc_long[r][s] = sc_fill();
    }
  }
}
// A block of the hart. B of a pair takes the other half from A.
Retire Bench::make_retire(const Knobs& k, int hart, int half) {
  Retire r;
  r.hart = hart;
  r.level = set_.level;
  r.blank = pct(k.blank_pct);
  r.pc = (pcs_[rnd(pcs_.size())] & ~0xFULL) | rnd(16);
  if (half >= 0) r.pc = (r.pc & ~0x10ULL) | (static_cast<uint64_t>(half) << 4);
  const uint32_t key = set_.key[r.hart];

  // Recorded BTB entry, kept to the BTB's own invariants
  r.bhit = pct(75);
  r.bway = static_cast<int>(rnd(4));
  r.bvld = static_cast<int>(rnd(16));
  Entry e;
  e.tag = pct(80) ? btb_tag(r.pc, key, r.hart) : static_cast<int>(rnd(4096));
  e.v0 = pct(60);
  static const int types[] = {kNone, kCond, kCond, kJump, kCall, kRet, kIjump, kIcall, kIjump};
  e.typ1 = types[rnd(9)];
  if (e.v0 && e.typ1 != kNone) {
    e.off0 = static_cast<int>(rnd(15));
    e.off1 = e.off0 + 1 + static_cast<int>(rnd(15 - e.off0));
  } else {
    e.off0 = static_cast<int>(rnd(16));
    e.off1 = static_cast<int>(rnd(16));
  }
  if (e.v0) {
    e.tgt0 = static_cast<int>(rnd(4096));
    e.ctr0 = static_cast<int>(rnd(4));
    e.cmp0 = pct(50);
  } else {
    e.off0 = 0;
  }
  if (e.typ1 != kNone) {
    e.far1 = pct(20);
    e.tgt1 = pct(50) ? static_cast<int>(field(static_cast<uint64_t>(static_cast<int>(rnd(4096)) - 2048), 0, 20))
                     : static_cast<int>(rnd(1 << 20));
    e.ctr1 = static_cast<int>(rnd(4));
    e.cmp1 = pct(50);
    e.end = pct(40);
  } else {
    e.off1 = 0;
  }
  r.bent = r.bhit ? encode(e) : rng_();

  // Slots as the prediction recorded them
  for (int s = 0; s < 2; s++) {
    SlotRec& slot = r.slot[s];
    slot.valid = r.bhit && (s == 0 ? e.v0 : e.typ1 != kNone);
    slot.type = slot.valid ? (s == 0 ? kCond : e.typ1) : static_cast<int>(rnd(8));
    slot.off = slot.valid ? (s == 0 ? e.off0 : e.off1) : static_cast<int>(rnd(16));
    slot.reach = pct(80);
    slot.taken = pct(50);
    slot.cmp = pct(50);
    slot.stat = pct(50) ? kNonBiased : static_cast<int>(rnd(4));
    slot.src = static_cast<int>(rnd(4));
    // A magnitude one above the threshold becomes small when it rises, and
    // one on it stops being small when it falls. The count's sign says which
    // move comes next.
    const int spread = static_cast<int>(rnd(100));
    const int edge = (tab_.theta + (tab_.tc > 0 ? 1 : 0)) * (pct(50) ? 1 : -1);
    slot.sum = spread < 5                ? static_cast<int>(rnd(3)) - 1
               : spread < 5 + k.edge_pct ? edge
               : spread < 65             ? static_cast<int>(rnd(601)) - 300
                                         : static_cast<int>(rnd(8192)) - 4096;
    slot.lhit = pct(40);
    slot.ldir = pct(50);
    slot.lid = static_cast<int>(rnd(64));
    slot.scs = pct(50);
    slot.scc = pct(60);
    slot.scf = pct(25);
  }
  for (int s = 0; s < 2; s++) {
    const int roll = static_cast<int>(rnd(100));
    if (roll < 100 - k.neural_pct) {
      r.outcome[s] = roll < 10 ? kNotBranch : kUnreached;
    } else {
      r.outcome[s] = pct(50) ? kTaken : kNotTaken;
      if (pct(k.agree_pct)) r.outcome[s] = r.slot[s].sum >= 0 ? kTaken : kNotTaken;
    }
  }

  // Next PC: the stored target, a near one, or one far away
  const int pick = static_cast<int>(rnd(10));
  if (pick < 2 && e.typ1 != kNone) {
    r.next_pc = (slot_pc(r.pc, e.off1) + static_cast<uint64_t>(sext(e.tgt1, 20))) & kPcMask;
  } else if (pick < 3 && e.v0) {
    r.next_pc = (slot_pc(r.pc, e.off0) + static_cast<uint64_t>(sext(e.tgt0, 12))) & kPcMask;
  } else if (pick < 8) {
    r.next_pc = (r.pc + static_cast<uint64_t>(static_cast<int>(rnd(8192)) - 4096)) & kPcMask;
  } else {
    r.next_pc = rng_() & kPcMask;
  }

  // Discovered branch
  r.disc_valid = pct(k.disc_pct);
  static const int disc_types[] = {kCond, kCond, kJump, kCall, kIjump, kIcall, kRet, kNone};
  r.disc_type = disc_types[rnd(8)];
  r.disc_off = static_cast<int>(rnd(16));
  r.disc_cmp = pct(50);
  r.disc_taken = pct(75);

  // Slots that agree with a large sum and a conditional discovered branch
  // left out, so that the job has only loop, BTB and indirect work
  if (k.no_read) {
    for (int s = 0; s < 2; s++) {
      SlotRec& slot = r.slot[s];
      slot.stat = kNonBiased;
      slot.sum = (tab_.theta + 8 + static_cast<int>(rnd(500))) * (pct(50) ? 1 : -1);
      slot.lhit = pct(70);
      if (r.outcome[s] == kTaken || r.outcome[s] == kNotTaken) {
        r.outcome[s] = slot.sum >= 0 ? kTaken : kNotTaken;
      }
      slot.scs = slot.sum >= 0;
      slot.scc = true;
    }
    if (r.disc_type == kCond) r.disc_type = kJump;
  }

  // Indirect entry as read
  r.ihit = pct(50);
  r.ient = rng_() & ((1ULL << 34) - 1);
  if (pct(40)) r.ient = with_field(r.ient, 2, 21, field(r.next_pc, 0, 21));
  if (pct(30)) r.ient = with_field(r.ient, 0, 2, 0);

  // Replica before the block
  for (int d = 0; d < RS_DEPTH; d++) {
    r.hist.w1d_row[d] = rows_[rnd(rows_.size())];
    r.hist.rs_valid[d] = pct(70);
    r.hist.rs_out[d] = pct(50);
  }
  r.hist.ghist = static_cast<int>(rnd(2048));
  r.hist.path = static_cast<uint32_t>(rng_());
  r.loop_cnt[0] = static_cast<int>(rnd(1024));
  r.loop_cnt[1] = static_cast<int>(rnd(1024));
  // Corrector rows keep the half of the block in bit 0, drawn from the small
  // row pool so that jobs meet on them
  const int half_bit = static_cast<int>(field(r.pc, 4, 1));
  r.sc_short = (rows_[rnd(rows_.size())] & ~1) | half_bit;
  r.sc_long = (rows_[rnd(rows_.size())] & ~1) | half_bit;
  return r;
}

// A retire transfer that keeps the FTQ's order: a hart with an open SECOND
// retires it next, unless a flush-all discards it first
Bench::Transfer Bench::make_transfer(const Knobs& k) {
  Transfer t;
  for (int h = 0; h < 2; h++) t.bdisc[h] = open_[h] && !k.sweep && pct(k.close_only ? 30 : k.bdisc_pct);

  const bool want = k.close_only ? (open_[0] || open_[1]) : pct(k.retire_pct);
  if (!want) return t;
  int hart = two_hart_ ? static_cast<int>(rnd(2)) : 0;
  if (k.close_only && !open_[hart]) hart ^= 1;
  // The hart of a discarded SECOND sends nothing in the accepting cycle
  if (t.bdisc[hart] && two_hart_) hart ^= 1;
  if (t.bdisc[hart] || (k.close_only && !open_[hart])) return t;
  t.hart = hart;

  if (open_[hart]) {
    // The SECOND of a FIRST retired earlier, in the other half
    t.valid[0] = true;
    t.role[0] = kSecond;
    t.idx[0] = idx_[hart];
    t.r[0] = make_retire(k, hart, static_cast<int>(field(part_[hart].pc, 4, 1)) ^ 1);
    t.r[0].blank = false;
    return t;
  }

  // A repeated pair repeats both blocks, so that B's write meets A's write of
  // its own job after the same write of the job before
  const bool repeat = have_last_retire_ && last_retire_.hart == hart && pct(k.repeat_pct);
  t.valid[0] = true;
  t.idx[0] = idx_[hart];
  t.r[0] = repeat ? last_retire_ : make_retire(k, hart, -1);
  const int roll = static_cast<int>(rnd(100));
  if (roll < k.pair_pct || (repeat && have_last_pair_)) {
    t.valid[1] = true;
    t.role[0] = kFirst;
    t.role[1] = kSecond;
    t.idx[1] = next_idx(hart, t.idx[0]);
    t.r[1] = (repeat && have_last_pair_) ? last_pair_
                                         : make_retire(k, hart, static_cast<int>(field(t.r[0].pc, 4, 1)) ^ 1);
    t.r[1].blank = t.r[0].blank;
  } else if (roll < k.pair_pct + k.split_pct && !k.sweep && !t.r[0].blank) {
    t.role[0] = kFirst;
    if (pct(k.own_bdisc_pct)) t.bdisc[hart] = true;
  }
  return t;
}

void Bench::drive_transfer(const Transfer& t) {
  Bits entry(2 * kCeW);
  for (auto& w : entry.word) w = static_cast<uint32_t>(rng_());
  Bits next(94);
  for (auto& w : next.word) w = static_cast<uint32_t>(rng_());
  uint8_t outcome = static_cast<uint8_t>(rng_());
  int disc_valid = 0, disc_off = 0, disc_type = 0, disc_cmp = 0, disc_taken = 0;
  for (int l = 0; l < 2; l++) {
    if (!t.valid[l]) continue;
    const Retire& r = t.r[l];
    const int ce = l * kCeW;
    entry.set(ce + kCeBlank, 1, r.blank);
    entry.set(ce + kCePc, 47, r.pc);
    entry.set(ce + kCeNext, 47, r.next_pc);
    entry.set(ce + kCeBhit, 1, r.bhit);
    entry.set(ce + kCeBway, 2, r.bway);
    entry.set(ce + kCeBvld, 4, r.bvld);
    entry.set(ce + kCeBent, 64, r.bent);
    entry.set(ce + kCeIhit, 1, r.ihit);
    entry.set(ce + kCeIent, 34, r.ient);
    for (int s = 0; s < 2; s++) {
      const int base = ce + kCeSlot + s * kCsW;
      const SlotRec& slot = r.slot[s];
      entry.set(base + kCsValid, 1, slot.valid);
      entry.set(base + kCsReach, 1, slot.reach);
      entry.set(base + kCsTaken, 1, slot.taken);
      entry.set(base + kCsCmp, 1, slot.cmp);
      entry.set(base + kCsOff, 4, slot.off);
      entry.set(base + kCsType, 3, slot.type);
      entry.set(base + kCsStat, 2, slot.stat);
      entry.set(base + kCsSrc, 2, slot.src);
      entry.set(base + kCsSum, 13, static_cast<uint64_t>(slot.sum) & 0x1fff);
      entry.set(base + kCsLhit, 1, slot.lhit);
      entry.set(base + kCsLdir, 1, slot.ldir);
      entry.set(base + kCsLid, 6, slot.lid);
      entry.set(base + kCsScs, 1, slot.scs);
      entry.set(base + kCsScc, 1, slot.scc);
      entry.set(base + kCsScf, 1, slot.scf);
    }
    next.set(47 * l, 47, r.next_pc);
    outcome = static_cast<uint8_t>((outcome & ~(0xF << (4 * l))) |
                                   ((r.outcome[0] | (r.outcome[1] << 2)) << (4 * l)));
    disc_valid |= r.disc_valid << l;
    disc_off |= r.disc_off << (4 * l);
    disc_type |= r.disc_type << (3 * l);
    disc_cmp |= r.disc_cmp << l;
    disc_taken |= r.disc_taken << l;
  }
  dut_->ftq_rt_valid = static_cast<uint8_t>(t.valid[0] | (t.valid[1] << 1));
  dut_->ftq_rt_hart = t.hart;
  dut_->ftq_rt_idx = static_cast<uint16_t>(t.idx[0] | (t.idx[1] << 6));
  dut_->ftq_rt_role = static_cast<uint8_t>(t.role[0] | (t.role[1] << 2));
  dut_->ftq_rt_outcome = outcome;
  put(dut_->ftq_rt_entry, entry);
  put(dut_->ftq_rt_next_pc, next);
  dut_->ftq_rt_disc_valid = static_cast<uint8_t>(disc_valid);
  dut_->ftq_rt_disc_off = static_cast<uint8_t>(disc_off);
  dut_->ftq_rt_disc_type = static_cast<uint8_t>(disc_type);
  dut_->ftq_rt_disc_cmp = static_cast<uint8_t>(disc_cmp);
  dut_->ftq_rt_disc_taken = static_cast<uint8_t>(disc_taken);
  dut_->ftq_bdisc_rd = static_cast<uint8_t>(t.bdisc[0] | (t.bdisc[1] << 1));

  // Replica before the block on lane 0, loop counts of both lanes
  Hist h;
  for (int d = 0; d < RS_DEPTH; d++) {
    h.w1d_row[d] = rows_[rnd(rows_.size())];
    h.rs_valid[d] = pct(50);
    h.rs_out[d] = pct(50);
  }
  h.ghist = static_cast<int>(rnd(2048));
  h.path = static_cast<uint32_t>(rng_());
  if (t.valid[0]) h = t.r[0].hist;
  Bits rows(RS_DEPTH * 8);
  Bits valid(RS_DEPTH);
  Bits out(RS_DEPTH);
  for (int d = 0; d < RS_DEPTH; d++) {
    rows.set(8 * d, 8, h.w1d_row[d]);
    valid.set(d, 1, h.rs_valid[d]);
    out.set(d, 1, h.rs_out[d]);
  }
  put(dut_->hist_w1d_row_rt, rows);
  put(dut_->hist_rs_valid_rt, valid);
  put(dut_->hist_rs_out_rt, out);
  dut_->hist_ghist_rt = static_cast<uint16_t>(h.ghist);
  dut_->hist_path_rt = h.path;
  uint64_t counts = rng_() & ((1ULL << 40) - 1);
  for (int l = 0; l < 2; l++) {
    if (!t.valid[l]) continue;
    counts = with_field(counts, 20 * l, 10, t.r[l].loop_cnt[0]);
    counts = with_field(counts, 20 * l + 10, 10, t.r[l].loop_cnt[1]);
  }
  dut_->hist_loop_cnt_rt = counts;
  uint16_t sc_short = static_cast<uint16_t>(rng_());
  uint16_t sc_long = static_cast<uint16_t>(rng_());
  for (int l = 0; l < 2; l++) {
    if (!t.valid[l]) continue;
    sc_short = static_cast<uint16_t>(with_field(sc_short, 8 * l, 8, t.r[l].sc_short));
    sc_long = static_cast<uint16_t>(with_field(sc_long, 8 * l, 8, t.r[l].sc_long));
  }
  dut_->hist_sc_short_rt = sc_short;
  dut_->hist_sc_long_rt = sc_long;
}

// Read data of last cycle's grants, or another reader's data
void Bench::drive_reads() {
  Bits junk0(336);
  for (auto& w : junk0.word) w = static_cast<uint32_t>(rng_());
  Bits junk1(RS_DEPTH * 56);
  for (auto& w : junk1.word) w = static_cast<uint32_t>(rng_());
  dut_->bfn_bst_rdata_tr = rd0_next_ ? bst_next_ : rng_();
  put(dut_->bfn_w2d_rdata_tr, rd1_next_ ? w2d_next_ : junk0);
  put(dut_->bfn_w1d_rdata_tr, rd1_next_ ? w1d_next_ : junk1);
  dut_->bfn_theta = static_cast<uint8_t>(tab_.theta);
  dut_->bfn_tc = static_cast<uint8_t>(tab_.tc & 0x3f);
  dut_->sc_bias_rdata_tr = rd1_next_ ? sc_bias_next_ : (rng_() & ((1ULL << 48) - 1));
  dut_->sc_short_rdata_tr = static_cast<uint32_t>(rd1_next_ ? sc_short_next_ : (rng_() & 0xffffff));
  dut_->sc_long_rdata_tr = static_cast<uint32_t>(rd1_next_ ? sc_long_next_ : (rng_() & 0xffffff));
  dut_->sc_theta = static_cast<uint8_t>(tab_.sc_theta);
  dut_->sc_tc = static_cast<uint8_t>(tab_.sc_tc & 0x3f);
}

void Bench::reset(int cycles) {
  // Assertions wait for the reset, because the first evaluation samples the
  // random start state before rst_n is seen low
  Verilated::assertOn(false);
  dut_->rst_n = 0;
  dut_->clk = 0;
  drive_transfer(Transfer());
  dut_->bfn_rd0_grant = 0;
  dut_->bfn_rd1_grant = 0;
  dut_->btb_wr_ready = 0;
  dut_->ind_wr_ready = 0;
  dut_->ctl_sweep = 0;
  dut_->ctl_two_hart = two_hart_;
  for (int i = 0; i < cycles; i++) {
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    cycle_++;
  }
  Verilated::assertOn(true);
  dut_->rst_n = 1;
  dut_->eval();
  jobs_.clear();
  retired_.clear();
  latency_ = -1;
  rd0_next_ = rd1_next_ = false;
  tab_.theta = kThetaInit;
  tab_.tc = 0;
  tab_.sc_theta = kScThetaInit;
  tab_.sc_tc = 0;
  last_btb_valid_ = false;
  btb_wait_ = ind_wait_ = 0;
  // The FTQ starts empty, so no SECOND is open and no part is held
  for (int h = 0; h < 2; h++) {
    open_[h] = false;
    part_valid_[h] = false;
    orphan_[h] = false;
  }
  skid_valid_ = skid_valid_last_ = false;
  cnt_.resets++;
}

void Bench::step(const Knobs& k) {
  // Inputs that do not depend on the outputs
  Transfer t;
  if (forced_.empty()) {
    t = make_transfer(k);
  } else {
    t = forced_.front();
    forced_.pop_front();
    t.idx[0] = idx_[t.hart];
  }
  if (t.valid[1] && t.idx[1] == base_idx(t.hart)) cnt_.wrap_pair[two_hart_]++;
  if (t.valid[0] && !t.valid[1] && t.role[0] == kSecond && t.idx[0] == base_idx(t.hart) && part_valid_[t.hart]) {
    cnt_.wrap_second[two_hart_]++;
  }
  if (t.valid[0] && t.role[0] != kSecond) {
    last_retire_ = t.r[0];
    have_last_retire_ = true;
    have_last_pair_ = t.valid[1];
    if (t.valid[1]) last_pair_ = t.r[1];
  }
  drive_transfer(t);
  dut_->ctl_level = static_cast<uint8_t>(set_.level);
  dut_->ctl_key0 = set_.key[0];
  dut_->ctl_key1 = set_.key[1];
  dut_->ctl_sweep = k.sweep;
  dut_->ctl_two_hart = two_hart_;
  drive_reads();
  dut_->bfn_rd0_grant = 0;
  dut_->bfn_rd1_grant = 0;
  dut_->btb_wr_ready = !k.sweep && pct(k.btb_ready_pct);
  dut_->ind_wr_ready = pct(k.ind_ready_pct);
  dut_->eval();

  // Grants answer this cycle's requests
  const bool grant0 = dut_->trn_bfn_rd0_valid && !k.sweep && pct(k.grant0_pct);
  const bool grant1 = dut_->trn_bfn_rd1_valid && !k.sweep && pct(k.grant1_pct);
  dut_->bfn_rd0_grant = grant0;
  dut_->bfn_rd1_grant = grant1;
  dut_->eval();

  check_cycle(k, t);

  // Writes land at the edge, and a read of the same row returns the new data
  const uint64_t bst_wdata = dut_->trn_bfn_bst_wdata;
  const uint64_t bst_wmask = dut_->trn_bfn_bst_wmask;
  const Bits w2d_wdata = take(dut_->trn_bfn_w2d_wdata, 336);
  for (int l = 0; l < 2; l++) {
    const int wrow = static_cast<int>(field(dut_->trn_bfn_bst_wrow, 8 * l, 8));
    if ((dut_->trn_bfn_bst_we >> l) & 1) {
      const uint32_t mask = static_cast<uint32_t>(bst_wmask >> (32 * l));
      uint32_t& row = tab_.bst[wrow];
      row = (row & ~mask) | (static_cast<uint32_t>(bst_wdata >> (32 * l)) & mask);
    }
    if ((dut_->trn_bfn_w2d_we >> l) & 1) {
      Bits data(168);
      for (int b = 0; b < 168; b += 8) data.set(b, 8, w2d_wdata.get(168 * l + b, 8));
      tab_.w2d[field(dut_->trn_bfn_w2d_wrow, 8 * l, 8)] = data;
    }
  }
  const Bits w1d_we = take(dut_->trn_bfn_w1d_we, RS_DEPTH);
  const Bits w1d_wword = take(dut_->trn_bfn_w1d_wword, RS_DEPTH * 6);
  const Bits w1d_wdata = take(dut_->trn_bfn_w1d_wdata, RS_DEPTH * 56);
  const Bits w1d_wmask = take(dut_->trn_bfn_w1d_wmask, RS_DEPTH * 4);
  for (int d = 0; d < RS_DEPTH; d++) {
    if (!w1d_we.get(d, 1)) continue;
    const int word = static_cast<int>(w1d_wword.get(6 * d, 6));
    for (int r = 0; r < 4; r++) {
      if (w1d_wmask.get(4 * d + r, 1)) {
        tab_.w1d[d][word * 4 + r] = static_cast<uint16_t>(w1d_wdata.get(56 * d + 14 * r, 14));
      }
    }
  }
  if (dut_->trn_bfn_theta_we) {
    tab_.theta = dut_->trn_bfn_theta;
    tab_.tc = static_cast<int>(sext(dut_->trn_bfn_tc, 6));
  }
  for (int l = 0; l < 2; l++) {
    if (!((dut_->trn_sc_we >> l) & 1)) continue;
    const int bias_row = static_cast<int>(field(dut_->trn_sc_wbias_row, 8 * l, 8));
    const int short_row = static_cast<int>(field(dut_->trn_sc_wshort_row, 8 * l, 8));
    const int long_row = static_cast<int>(field(dut_->trn_sc_wlong_row, 8 * l, 8));
    for (int s = 0; s < 2; s++) {
      for (int d = 0; d < 2; d++) {
        tab_.sc_bias[bias_row][s][d] =
            static_cast<int>(sext(field(dut_->trn_sc_bias_wdata, 24 * l + 12 * s + 6 * d, 6), 6));
      }
      tab_.sc_short[short_row][s] = static_cast<int>(sext(field(dut_->trn_sc_short_wdata, 12 * l + 6 * s, 6), 6));
      tab_.sc_long[long_row][s] = static_cast<int>(sext(field(dut_->trn_sc_long_wdata, 12 * l + 6 * s, 6), 6));
    }
  }
  if (dut_->trn_sc_theta_we) {
    tab_.sc_theta = dut_->trn_sc_theta;
    tab_.sc_tc = static_cast<int>(sext(dut_->trn_sc_tc, 6));
  }

  rd0_next_ = grant0;
  rd1_next_ = grant1;
  if (grant0) {
    bst_next_ = rng_();
    for (int l = 0; l < 2; l++) {
      const int row = static_cast<int>(field(dut_->trn_bfn_bst_row, 8 * l, 8));
      if ((dut_->trn_bfn_bst_rvalid >> l) & 1) {
        bst_next_ = with_field(bst_next_, 32 * l, 32, tab_.bst[row]);
      }
      if (((dut_->trn_bfn_bst_we >> l) & 1) && field(dut_->trn_bfn_bst_wrow, 8 * l, 8) == uint64_t(row)) {
        cnt_.same_cycle_read++;
      }
    }
  }
  if (grant1) {
    for (auto& w : w2d_next_.word) w = static_cast<uint32_t>(rng_());
    for (int l = 0; l < 2; l++) {
      const int row = static_cast<int>(field(dut_->trn_bfn_w2d_row, 8 * l, 8));
      if ((dut_->trn_bfn_w2d_rvalid >> l) & 1) {
        for (int b = 0; b < 168; b += 8) w2d_next_.set(168 * l + b, 8, tab_.w2d[row].get(b, 8));
      }
      if (((dut_->trn_bfn_w2d_we >> l) & 1) && field(dut_->trn_bfn_w2d_wrow, 8 * l, 8) == uint64_t(row)) {
        cnt_.same_cycle_read++;
      }
    }
    const Bits words = take(dut_->trn_bfn_w1d_word, RS_DEPTH * 6);
    for (int d = 0; d < RS_DEPTH; d++) {
      const int word = static_cast<int>(words.get(6 * d, 6));
      for (int r = 0; r < 4; r++) w1d_next_.set(56 * d + 14 * r, 14, tab_.w1d[d][word * 4 + r]);
    }
    sc_bias_next_ = rng_() & ((1ULL << 48) - 1);
    sc_short_next_ = rng_() & 0xffffff;
    sc_long_next_ = rng_() & 0xffffff;
    for (int l = 0; l < 2; l++) {
      if (!((dut_->trn_sc_rvalid >> l) & 1)) continue;
      const int bias_row = static_cast<int>(field(dut_->trn_sc_bias_row, 8 * l, 8));
      const int short_row = static_cast<int>(field(dut_->trn_sc_short_row, 8 * l, 8));
      const int long_row = static_cast<int>(field(dut_->trn_sc_long_row, 8 * l, 8));
      sc_bias_next_ = with_field(sc_bias_next_, 24 * l, 24, sc_bias_image(tab_.sc_bias[bias_row]));
      sc_short_next_ = with_field(sc_short_next_, 12 * l, 12, sc_hist_image(tab_.sc_short[short_row]));
      sc_long_next_ = with_field(sc_long_next_, 12 * l, 12, sc_hist_image(tab_.sc_long[long_row]));
    }
  }

  dut_->clk = 1;
  dut_->eval();
  dut_->clk = 0;
  dut_->eval();
  cycle_++;
}
void Bench::check_cycle(const Knobs& k, const Transfer& t) {
  const int held_start = held();
  const bool commit = dut_->rootp->akb_train__DOT__trn_commit_valid;
  char text[256];

  // Work is decided with the threshold left by the commit of the creation
  // cycle, which is the threshold at the start of the next cycle
  for (auto& c : retired_) {
    if (!c.decided && c.cycle < cycle_) decide(c, tab_.theta);
  }

  // Read window: A and B are the two oldest uncommitted jobs
  Job* window[2] = {nullptr, nullptr};
  int in_window = 0;
  for (auto& j : jobs_) {
    if (!j.committed && in_window < 2) window[in_window++] = &j;
  }
  Job* oldest = window[0];
  auto wants0 = [](const Job* j) { return j && j->need_rd0 && !j->read0; };
  auto wants1 = [](const Job* j) { return j && j->need_rd1 && !j->read1; };
  Job* reader0 = wants0(window[0]) ? window[0] : (wants0(window[1]) ? window[1] : nullptr);
  Job* reader1 = wants1(window[0]) ? window[0] : (wants1(window[1]) ? window[1] : nullptr);

  // Level and empty. A read granted in an earlier cycle no longer counts, and
  // a BTB or indirect write refused in 8 cycles raises the level.
  const bool waiting = wants0(oldest) || wants1(oldest);
  const bool read_high = held_start >= kLevelHigh && waiting;
  const bool wait_high = btb_wait_ >= 8 || ind_wait_ >= 8;
  const bool level_high = read_high || wait_high;
  if (dut_->trn_level_high != level_high) {
    snprintf(text, sizeof text, "held %d job A %llu waiting for a read %d, write waits %d/%d, level_high %d",
             held_start, oldest ? static_cast<unsigned long long>(oldest->serial) : 0ULL, waiting,
             btb_wait_, ind_wait_, dut_->trn_level_high);
    fail("trn_level_high", text);
  }
  if (level_high) cnt_.level_high++;
  if (wait_high && !read_high) cnt_.wait_level++;
  if (held_start >= kLevelHigh && !waiting) cnt_.high_no_read++;
  if (held_start >= kLevelHigh && !waiting && k.no_read) cnt_.quiet_high++;
  bool outstanding = part_valid_[0] || part_valid_[1];
  for (const auto& c : retired_) outstanding |= c.create || !c.decided;
  if (dut_->trn_empty && (held_start != 0 || outstanding)) fail("trn_empty high with work held");
  if (held_start == kJobs) cnt_.full_cycles++;

  // Each port asks for A while A still needs it, else for B, with the rows of
  // the lanes that need them. No grant comes during the sweep, so a request
  // there is left open.
  auto lanes0 = [](const Job* j) { return (j->lane[1].need_rd0 << 1) | j->lane[0].need_rd0; };
  auto lanes1 = [](const Job* j) { return (j->lane[1].need_rd1 << 1) | j->lane[0].need_rd1; };
  if (dut_->trn_bfn_rd0_valid && !reader0) fail("status read request with no read waiting in the window");
  if (!dut_->trn_bfn_rd0_valid && reader0 && !k.sweep) {
    fail("no status read request", "job " + std::to_string(reader0->serial));
  }
  if (dut_->trn_bfn_rd0_valid && reader0) {
    bool same = dut_->trn_bfn_bst_rvalid == lanes0(reader0);
    for (int l = 0; l < 2; l++) {
      if (reader0->lane[l].need_rd0) {
        same &= field(dut_->trn_bfn_bst_row, 8 * l, 8) == uint64_t(reader0->lane[l].bst_row);
      }
    }
    if (!same) {
      snprintf(text, sizeof text, "job %llu lanes %d rows %04x want lanes %d rows %02x %02x",
               static_cast<unsigned long long>(reader0->serial), dut_->trn_bfn_bst_rvalid,
               dut_->trn_bfn_bst_row, lanes0(reader0), reader0->lane[1].bst_row, reader0->lane[0].bst_row);
      fail("status read rows", text);
    }
  }
  if (dut_->trn_bfn_rd1_valid && !reader1) fail("weight read request with no read waiting in the window");
  if (!dut_->trn_bfn_rd1_valid && reader1 && !k.sweep) {
    fail("no weight read request", "job " + std::to_string(reader1->serial));
  }
  if (dut_->trn_bfn_rd1_valid && reader1) {
    bool same = dut_->trn_bfn_w2d_rvalid == lanes1(reader1);
    for (int l = 0; l < 2; l++) {
      if (reader1->lane[l].need_rd1) {
        same &= field(dut_->trn_bfn_w2d_row, 8 * l, 8) == uint64_t(reader1->lane[l].w2d_row);
      }
    }
    const Bits words = take(dut_->trn_bfn_w1d_word, RS_DEPTH * 6);
    for (int d = 0; d < RS_DEPTH; d++) same &= words.get(6 * d, 6) == uint64_t(reader1->w1d_word[d]);
    if (!same) fail("weight read rows", "job " + std::to_string(reader1->serial));
    const int sc_lanes = (reader1->lane[1].need_sc << 1) | reader1->lane[0].need_sc;
    bool sc_same = dut_->trn_sc_rvalid == sc_lanes;
    for (int l = 0; l < 2; l++) {
      if (!reader1->lane[l].need_sc) continue;
      sc_same &= field(dut_->trn_sc_bias_row, 8 * l, 8) == uint64_t(reader1->lane[l].w2d_row);
      sc_same &= field(dut_->trn_sc_short_row, 8 * l, 8) == uint64_t(reader1->lane[l].sc_short);
      sc_same &= field(dut_->trn_sc_long_row, 8 * l, 8) == uint64_t(reader1->lane[l].sc_long);
    }
    if (!sc_same) fail("corrector read rows", "job " + std::to_string(reader1->serial));
  } else if (dut_->trn_sc_rvalid) {
    fail("corrector read lanes without a weight read");
  }

  // Job A commits in the first cycle in which it holds every read it needs,
  // with all of its writes in that cycle
  const Bits w1d_we = take(dut_->trn_bfn_w1d_we, RS_DEPTH);
  const bool any_w1d = w1d_we != Bits(RS_DEPTH);
  const bool ready = oldest && !waiting;
  if (ready && !commit) fail("no commit of job A holding its reads", "job " + std::to_string(oldest->serial));
  if (commit) {
    if (!oldest) {
      fail("commit with no uncommitted job");
    } else {
      Job& j = *oldest;
      const Expected x = commit_rule(j, tab_);
      const std::string name = "job " + std::to_string(j.serial);
      if (j.need_rd0 && !j.read0) fail("commit before the status read was granted");
      if (j.need_rd1 && !j.read1) fail("commit before the weight read was granted");
      const uint64_t bst_wdata = dut_->trn_bfn_bst_wdata;
      const uint64_t bst_wmask = dut_->trn_bfn_bst_wmask;
      const Bits w2d_wdata = take(dut_->trn_bfn_w2d_wdata, 336);
      for (int l = 0; l < 2; l++) {
        const Lane& n = j.lane[l];
        const std::string lane = name + " lane " + std::to_string(l);
        if (static_cast<bool>((dut_->trn_bfn_bst_we >> l) & 1) != x.bst_we[l]) fail("status write enable", lane);
        if (x.bst_we[l]) {
          const uint32_t got = static_cast<uint32_t>(bst_wdata >> (32 * l));
          const uint32_t mask = static_cast<uint32_t>(bst_wmask >> (32 * l));
          if (field(dut_->trn_bfn_bst_wrow, 8 * l, 8) != uint64_t(n.bst_row)) fail("status row", lane);
          if (mask != x.bst_mask[l]) fail("status mask", lane);
          if ((got & x.bst_mask[l]) != (x.bst_data[l] & x.bst_mask[l])) {
            snprintf(text, sizeof text, "%s row %d got %08x want %08x mask %08x", lane.c_str(), n.bst_row,
                     got, x.bst_data[l], x.bst_mask[l]);
            fail("status data", text);
          }
        }
        if (static_cast<bool>((dut_->trn_bfn_w2d_we >> l) & 1) != x.w2d_we[l]) fail("2D write enable", lane);
        if (x.w2d_we[l]) {
          cnt_.trained++;
          if (field(dut_->trn_bfn_w2d_wrow, 8 * l, 8) != uint64_t(n.w2d_row)) fail("2D row", lane);
          Bits got(168);
          for (int b = 0; b < 168; b += 8) got.set(b, 8, w2d_wdata.get(168 * l + b, 8));
          if (got != x.w2d_data[l]) {
            fail("2D data", lane + " got " + got.hex() + " want " + x.w2d_data[l].hex());
          }
        }
      }
      const Bits wword = take(dut_->trn_bfn_w1d_wword, RS_DEPTH * 6);
      const Bits wdata = take(dut_->trn_bfn_w1d_wdata, RS_DEPTH * 56);
      const Bits wmask = take(dut_->trn_bfn_w1d_wmask, RS_DEPTH * 4);
      for (int d = 0; d < RS_DEPTH; d++) {
        if (static_cast<bool>(w1d_we.get(d, 1)) != x.w1d_we[d]) {
          fail("1D write enable", "depth " + std::to_string(d + 1));
          continue;
        }
        if (!x.w1d_we[d]) continue;
        if (wword.get(6 * d, 6) != uint64_t(j.w1d_word[d])) fail("1D word", std::to_string(d + 1));
        if (wmask.get(4 * d, 4) != uint64_t(x.w1d_mask)) {
          snprintf(text, sizeof text, "%s depth %d got %llx want %x", name.c_str(), d + 1,
                   static_cast<unsigned long long>(wmask.get(4 * d, 4)), x.w1d_mask);
          fail("1D mask", text);
        }
        for (int r = 0; r < 4; r++) {
          if (!((x.w1d_mask >> r) & 1)) continue;
          if (wdata.get(56 * d + 14 * r, 14) != x.w1d_data[d][r]) {
            snprintf(text, sizeof text, "%s depth %d row %d got %04llx want %04x", name.c_str(), d + 1, r,
                     static_cast<unsigned long long>(wdata.get(56 * d + 14 * r, 14)), x.w1d_data[d][r]);
            fail("1D data", text);
          }
        }
      }
      if (dut_->trn_bfn_theta_we != x.theta_we) fail("threshold write enable");
      if (x.theta_we) {
        if (dut_->trn_bfn_theta != x.theta || sext(dut_->trn_bfn_tc, 6) != x.tc) {
          snprintf(text, sizeof text, "got %d/%d want %d/%d from %d/%d", dut_->trn_bfn_theta,
                   static_cast<int>(sext(dut_->trn_bfn_tc, 6)), x.theta, x.tc, tab_.theta, tab_.tc);
          fail("threshold", text);
        }
        if (x.theta != tab_.theta) cnt_.theta_moves++;
      }

      // Corrector rows and threshold
      for (int l = 0; l < 2; l++) {
        const Lane& n = j.lane[l];
        const std::string lane = name + " lane " + std::to_string(l);
        if (static_cast<bool>((dut_->trn_sc_we >> l) & 1) != x.sc_we[l]) fail("corrector write enable", lane);
        if (!x.sc_we[l]) continue;
        cnt_.sc_trained++;
        if (field(dut_->trn_sc_wbias_row, 8 * l, 8) != uint64_t(n.w2d_row) ||
            field(dut_->trn_sc_wshort_row, 8 * l, 8) != uint64_t(n.sc_short) ||
            field(dut_->trn_sc_wlong_row, 8 * l, 8) != uint64_t(n.sc_long)) {
          fail("corrector rows", lane);
        }
        const uint64_t want_bias = sc_bias_image(x.sc_bias[l]);
        const uint64_t want_short = sc_hist_image(x.sc_short[l]);
        const uint64_t want_long = sc_hist_image(x.sc_long[l]);
        const uint64_t got_bias = field(dut_->trn_sc_bias_wdata, 24 * l, 24);
        const uint64_t got_short = field(dut_->trn_sc_short_wdata, 12 * l, 12);
        const uint64_t got_long = field(dut_->trn_sc_long_wdata, 12 * l, 12);
        if (got_bias != want_bias || got_short != want_short || got_long != want_long) {
          snprintf(text, sizeof text, "%s got %06llx %03llx %03llx want %06llx %03llx %03llx", lane.c_str(),
                   static_cast<unsigned long long>(got_bias), static_cast<unsigned long long>(got_short),
                   static_cast<unsigned long long>(got_long), static_cast<unsigned long long>(want_bias),
                   static_cast<unsigned long long>(want_short), static_cast<unsigned long long>(want_long));
          fail("corrector data", text);
        }
        for (int s = 0; s < 2; s++) {
          if (!n.sc_train[s]) continue;
          const int d = n.sum[s] >= 0 ? 1 : 0;
          const int before = tab_.sc_bias[n.w2d_row][s][d];
          if (before == x.sc_bias[l][s][d]) cnt_.sc_saturated++;
        }
      }
      if (static_cast<bool>(dut_->trn_sc_theta_we) != x.sc_theta_we) fail("corrector threshold write enable");
      if (x.sc_theta_we) {
        if (dut_->trn_sc_theta != x.sc_theta || sext(dut_->trn_sc_tc, 6) != x.sc_tc) {
          snprintf(text, sizeof text, "got %d/%d want %d/%d from %d/%d", dut_->trn_sc_theta,
                   static_cast<int>(sext(dut_->trn_sc_tc, 6)), x.sc_theta, x.sc_tc, tab_.sc_theta, tab_.sc_tc);
          fail("corrector threshold", text);
        }
        if (x.sc_theta != tab_.sc_theta) cnt_.sc_theta_moves++;
        if (!x.w2d_we[0] && !x.w2d_we[1]) cnt_.sc_only++;
      }
      bool sc_stale = false;
      for (int l = 0; l < 2; l++) {
        const Lane& n = j.lane[l];
        if (!n.need_sc || j.read1_cycle >= last_commit_cycle_) continue;
        for (int m = 0; m < 2; m++) {
          sc_stale |= n.w2d_row == last_sc_bias_row_[m] || n.sc_short == last_sc_short_row_[m] ||
                      n.sc_long == last_sc_long_row_[m];
        }
      }
      if (sc_stale) cnt_.sc_stale_fixed++;
      for (int l = 0; l < 2; l++) {
        last_sc_bias_row_[l] = x.sc_we[l] ? j.lane[l].w2d_row : -1;
        last_sc_short_row_[l] = x.sc_we[l] ? j.lane[l].sc_short : -1;
        last_sc_long_row_[l] = x.sc_we[l] ? j.lane[l].sc_long : -1;
      }

      // Loop updates, A slot 0 to B slot 1
      int loop_slots = 0;
      for (int l = 0; l < 2; l++) {
        for (int s = 0; s < 2; s++) {
          if (j.lane[l].valid && j.lane[l].loop_slot[s]) loop_slots |= 1 << (2 * l + s);
        }
      }
      if (dut_->trn_loop_valid != (loop_slots != 0)) fail("loop valid");
      if (dut_->trn_loop_slot_valid != loop_slots) fail("loop slots");
      if (loop_slots && dut_->trn_loop_hart != j.hart) fail("loop hart");
      const Bits loop_pc = take(dut_->trn_loop_pc, 188);
      for (int l = 0; l < 2; l++) {
        for (int s = 0; s < 2; s++) {
          const Lane& n = j.lane[l];
          const int i = 2 * l + s;
          if (!((loop_slots >> i) & 1)) continue;
          const bool alloc = (n.sum[s] >= 0) != n.taken[s];
          if (loop_pc.get(47 * i, 47) != slot_pc(n.pc, n.off[s])) fail("loop slot PC");
          if (((dut_->trn_loop_taken >> i) & 1) != n.taken[s]) fail("loop taken");
          if (((dut_->trn_loop_hit >> i) & 1) != n.loop_hit[s]) fail("loop hit");
          if (static_cast<int>(field(dut_->trn_loop_id, 6 * i, 6)) != n.loop_id[s]) fail("loop id");
          if (static_cast<int>(field(dut_->trn_loop_cnt, 10 * i, 10)) != n.loop_cnt[s]) fail("loop count");
          if (((dut_->trn_loop_alloc >> i) & 1) != alloc) fail("loop allocation");
        }
      }

      // Counts of the cases reached
      const bool w2d_any = x.w2d_we[0] || x.w2d_we[1];
      const bool bst_any = x.bst_we[0] || x.bst_we[1];
      if (!j.need_rd0 && !j.need_rd1) cnt_.no_read++;
      if (w2d_any && !bst_any) cnt_.weight_only++;
      if (loop_slots && !j.need_rd0) cnt_.loop_only++;
      if (x.w2d_we[0] && x.w2d_we[1]) {
        cnt_.both_train++;
        if (j.lane[0].w1d_lane == j.lane[1].w1d_lane) cnt_.shared_rows++;
      }
      if (j.lane[1].valid) {
        const Lane& a = j.lane[0];
        const bool a_work = a.need_rd0 || a.need_rd1 || a.need_sc || a.loop_slot[0] || a.loop_slot[1] || a.btb_we || a.ind_we;
        if (!a_work) cnt_.b_only++;
      }
      cnt_.kinds[j.kind]++;
      for (const auto& n : j.lane) {
        if (!n.valid) continue;
        cnt_.retarget0 += n.retarget0;
        cnt_.unfit0 += n.unfit0;
        cnt_.retarget1 += n.retarget1;
        cnt_.disc_nt += n.src[2] && !n.taken[2];
      }
      for (const auto& n : j.lane) {
        if (!n.valid) continue;
        for (int s = 0; s < 2; s++) {
          const bool small_now = (n.sum[s] < 0 ? -n.sum[s] : n.sum[s]) <= tab_.theta;
          if (n.nb[s] && (n.wrong[s] || small_now) != n.train[s]) cnt_.late_theta++;
        }
      }

      bool back = false;
      bool stale = false;
      for (int l = 0; l < 2; l++) {
        const Lane& n = j.lane[l];
        for (int m = 0; m < 2; m++) {
          const bool hit0 = n.need_rd0 && n.bst_row == last_bst_row_[m];
          const bool hit1 = n.need_rd1 && n.w2d_row == last_w2d_row_[m];
          back |= hit0 || hit1;
          // A read granted before the last commit misses that commit's
          // writes, which the unit must apply to the held data
          stale |= (hit0 && j.read0_cycle < last_commit_cycle_) || (hit1 && j.read1_cycle < last_commit_cycle_);
        }
      }
      for (int d = 0; d < RS_DEPTH; d++) {
        stale |= j.need_rd1 && j.read1_cycle < last_commit_cycle_ && last_w1d_we_[d] &&
                 j.w1d_word[d] == last_w1d_word_[d];
      }
      if ((j.need_rd0 || j.need_rd1) && last_commit_cycle_ + 1 == cycle_ && back) cnt_.overlap++;
      if (stale) cnt_.stale_fixed++;
      if (j.need_rd0 && j.need_rd1) {
        if (j.read0_cycle < j.read1_cycle) cnt_.status_first++;
        if (j.read1_cycle < j.read0_cycle) cnt_.weights_first++;
        if (j.read0_cycle == j.read1_cycle) cnt_.same_cycle++;
      }
      last_commit_cycle_ = cycle_;
      for (int l = 0; l < 2; l++) {
        last_bst_row_[l] = x.bst_we[l] ? j.lane[l].bst_row : -1;
        last_w2d_row_[l] = x.w2d_we[l] ? j.lane[l].w2d_row : -1;
      }
      for (int d = 0; d < RS_DEPTH; d++) {
        last_w1d_we_[d] = x.w1d_we[d];
        last_w1d_word_[d] = j.w1d_word[d];
      }

      // A BTB write equal to the one committed before it is skipped, except
      // an allocation among four valid ways. B's write follows A's.
      for (auto& n : j.lane) {
        if (!n.valid || !n.btb_we) continue;
        const BtbWrite& w = n.btb;
        const BtbWrite& p = last_btb_;
        const bool lfsr = w.alloc && w.valid_ways == 0xF;
        const bool equal = last_btb_valid_ && w.set == p.set && w.way == p.way &&
                           w.alloc == p.alloc && w.valid_ways == p.valid_ways &&
                           w.entry == p.entry && w.pc == p.pc && w.s1_new == p.s1_new &&
                           w.s1_target == p.s1_target;
        if (equal && !lfsr) {
          n.btb_done = true;
          cnt_.btb_repeats++;
        }
        last_btb_ = w;
        last_btb_valid_ = true;
      }

      j.committed = true;
      j.commit_cycle = cycle_;
      cnt_.committed++;
    }
  } else if (dut_->trn_bfn_bst_we || dut_->trn_bfn_w2d_we || any_w1d || dut_->trn_bfn_theta_we ||
             dut_->trn_loop_valid || dut_->trn_sc_we || dut_->trn_sc_theta_we) {
    fail("table write outside a commit");
  }

  // A grant answers the request of this cycle
  if (dut_->bfn_rd0_grant && reader0) {
    reader0->read0 = true;
    reader0->read0_cycle = cycle_;
    if (reader0 != oldest) cnt_.read_ahead++;
  }
  if (dut_->bfn_rd1_grant && reader1) {
    reader1->read1 = true;
    reader1->read1_cycle = cycle_;
    if (reader1 != oldest) cnt_.read_ahead++;
  }
  if (dut_->bfn_rd0_grant) cnt_.read0_grants++;
  if (dut_->bfn_rd1_grant) cnt_.read1_grants++;

  // BTB and indirect writes, each kind in job order and lane order after the
  // commit
  Job* btb_job = nullptr;
  Lane* btb_next = nullptr;
  Job* ind_job = nullptr;
  Lane* ind_next = nullptr;
  for (auto& j : jobs_) {
    for (auto& n : j.lane) {
      if (!n.valid) continue;
      if (!btb_next && n.btb_we && !n.btb_done) {
        btb_job = &j;
        btb_next = &n;
      }
      if (!ind_next && n.ind_we && !n.ind_done) {
        ind_job = &j;
        ind_next = &n;
      }
    }
  }
  if (dut_->trn_btb_valid) {
    if (!btb_next || !btb_job->committed) {
      fail("BTB write of no committed job");
    } else {
      const BtbWrite& w = btb_next->btb;
      const bool same = dut_->trn_btb_set == w.set && dut_->trn_btb_alloc == w.alloc &&
                        (w.alloc ? dut_->trn_btb_valid_ways == w.valid_ways
                                 : dut_->trn_btb_way == w.way) &&
                        dut_->trn_btb_entry == w.entry && dut_->trn_btb_pc == w.pc &&
                        dut_->trn_btb_s1_new == w.s1_new &&
                        (!w.s1_new || dut_->trn_btb_s1_target == w.s1_target);
      // Near encode of a new slot 1 target, against its own slot PC
      bool near = false;
      uint64_t disp = 0;
      if (w.s1_new) {
        const uint64_t slot_pc = (w.pc & ~0xFULL) | field(w.entry, kBeS1off, 4);
        const int64_t diff = sext((w.s1_target - slot_pc) & kPcMask, 47);
        near = diff >= -(1 << 19) && diff < (1 << 19);
        disp = static_cast<uint64_t>(diff) & 0xFFFFF;
      }
      if (static_cast<bool>(dut_->trn_btb_s1_near) != near ||
          (near && dut_->trn_btb_s1_disp != disp) || (!w.s1_new && dut_->trn_btb_s1_disp != 0)) {
        snprintf(text, sizeof text, "job %llu near %d/%d displacement %05x want %05llx",
                 static_cast<unsigned long long>(btb_job->serial), dut_->trn_btb_s1_near, near,
                 dut_->trn_btb_s1_disp, static_cast<unsigned long long>(disp));
        fail("BTB slot 1 near encode", text);
      }
      if (!same) {
        snprintf(text, sizeof text, "job %llu lane %d entry got %016llx want %016llx new %d/%d",
                 static_cast<unsigned long long>(btb_job->serial), btb_next == &btb_job->lane[1],
                 static_cast<unsigned long long>(dut_->trn_btb_entry),
                 static_cast<unsigned long long>(w.entry), dut_->trn_btb_s1_new, w.s1_new);
        fail("BTB write", text);
      }
      if (dut_->btb_wr_ready) {
        if (dut_->trn_btb_pc == watch_pc_) {
          watch_seen_ = true;
          watch_entry_ = dut_->trn_btb_entry;
        }
        btb_next->btb_done = true;
        cnt_.btb_writes++;
        if (btb_next == &btb_job->lane[1] && btb_job->lane[0].btb_we) cnt_.two_btb++;
        if (w.s1_new) (near ? cnt_.s1_near : cnt_.s1_far)++;
      }
    }
  }
  if (dut_->trn_ind_valid) {
    if (!ind_next || !ind_job->committed) {
      fail("indirect write of no committed job");
    } else {
      if (dut_->trn_ind_idx != ind_next->ind.idx || dut_->trn_ind_entry != ind_next->ind.entry) {
        snprintf(text, sizeof text, "job %llu got %03x/%09llx want %03x/%09llx",
                 static_cast<unsigned long long>(ind_job->serial), dut_->trn_ind_idx,
                 static_cast<unsigned long long>(dut_->trn_ind_entry), ind_next->ind.idx,
                 static_cast<unsigned long long>(ind_next->ind.entry));
        fail("indirect write", text);
      }
      if (dut_->ind_wr_ready) {
        ind_next->ind_done = true;
        cnt_.ind_writes++;
        if (ind_next == &ind_job->lane[1] && ind_job->lane[0].ind_we) cnt_.two_ind++;
      }
    }
  }

  // Write waits of each port for the next cycle
  if (dut_->trn_btb_valid) btb_wait_ = dut_->btb_wr_ready ? 0 : std::min(8, btb_wait_ + 1);
  if (dut_->trn_ind_valid) ind_wait_ = dut_->ind_wr_ready ? 0 : std::min(8, ind_wait_ + 1);

  // Creation, matched to its retire at a fixed latency
  const bool created = (dut_->trn_events >> kEvJobCreated) & 1;
  const bool dropped = (dut_->trn_events >> kEvJobDropped) & 1;
  if (dropped != static_cast<bool>(dut_->trn_drop)) fail("drop event differs from trn_drop");
  if (dut_->trn_events & ~((1u << kEvJobCreated) | (1u << kEvJobDropped) | (1u << kEvScRight) | (1u << kEvScWrong)))
    fail("stray event");

  // A retired slot that the SC turned was right when its outcome is the SC's
  // direction, its recorded sign bit
  bool sc_right = false;
  bool sc_wrong = false;
  for (int l = 0; l < 2; l++) {
    if (!t.valid[l]) continue;
    for (int s = 0; s < 2; s++) {
      const SlotRec& slot = t.r[l].slot[s];
      if (!slot.valid || !slot.scf) continue;
      const int out = t.r[l].outcome[s];
      if (out == (slot.scs ? kTaken : kNotTaken)) sc_right = true;
      if (out == (slot.scs ? kNotTaken : kTaken)) sc_wrong = true;
    }
  }
  if (static_cast<bool>((dut_->trn_events >> kEvScRight) & 1) != sc_right) fail("SC_RIGHT event");
  if (static_cast<bool>((dut_->trn_events >> kEvScWrong) & 1) != sc_wrong) fail("SC_WRONG event");
  cnt_.sc_right += sc_right;
  cnt_.sc_wrong += sc_wrong;
  if (latency_ > 0) {
    while (!retired_.empty() && retired_.front().cycle + latency_ < cycle_) {
      if (retired_.front().create) fail("job expected from a retire was not created");
      retired_.pop_front();
    }
  }
  Job fresh;
  bool have_fresh = false;
  if (created) {
    while (!retired_.empty() && !retired_.front().create &&
           (latency_ < 0 || retired_.front().cycle + latency_ < cycle_)) {
      retired_.pop_front();
    }
    if (retired_.empty() || !retired_.front().create) {
      fail("job created without a retire that makes one");
    } else {
      const int64_t lat = static_cast<int64_t>(cycle_ - retired_.front().cycle);
      if (latency_ < 0) latency_ = lat;
      if (lat != latency_) fail("creation latency changed", std::to_string(lat));
      fresh = retired_.front().job;
      have_fresh = true;
      retired_.pop_front();
      cnt_.created++;
    }
  } else if (latency_ > 0 && !retired_.empty() && retired_.front().create &&
             retired_.front().cycle + latency_ == cycle_) {
    fail("job not created");
    retired_.pop_front();
  }

  // Drop rule: full at the start of the cycle, commit first
  const bool expect_drop = have_fresh && held_start == kJobs;
  if (static_cast<bool>(dut_->trn_drop) != expect_drop) {
    snprintf(text, sizeof text, "held %d created %d drop %d", held_start, created, dut_->trn_drop);
    fail("drop", text);
  }
  if (have_fresh) {
    if (expect_drop) {
      auto victim = jobs_.end();
      for (auto it = jobs_.begin(); it != jobs_.end(); ++it) {
        if (!it->committed) {
          victim = it;
          break;
        }
      }
      if (victim != jobs_.end()) {
        // A drop beside a commit takes the job behind the committed one. The
        // oldest job of the next cycle is then the one after the victim, or the
        // new job
        if (commit) {
          bool behind = false;
          for (auto it = victim + 1; it != jobs_.end(); ++it) behind |= !it->committed;
          behind ? cnt_.drop_commit_behind++ : cnt_.drop_commit_last++;
        }
        jobs_.erase(victim);
        jobs_.push_back(fresh);
        cnt_.dropped_old++;
      } else {
        cnt_.dropped_new++;
      }
    } else {
      jobs_.push_back(fresh);
    }
  }

  // Jobs leave once committed and written
  for (auto it = jobs_.begin(); it != jobs_.end();) {
    it = (it->committed && it->writes_done()) ? jobs_.erase(it) : it + 1;
  }

  // The sweep clears the BTB
  if (k.sweep) last_btb_valid_ = false;

  intake(k, t);
}

// Jobs formed by this cycle's retire and discards, and the held parts
void Bench::intake(const Knobs& k, const Transfer& t) {
  const int h = t.hart;
  const bool live = t.valid[0] && !t.r[0].blank;
  if (k.sweep) {
    if (live) cnt_.sweep_retires++;
    for (int i = 0; i < 2; i++) part_valid_[i] = orphan_[i] = false;
    skid_valid_ = false;
  } else {
    const bool second = live && t.role[0] == kSecond && part_valid_[h] && !orphan_[h];
    const bool hold = live && t.role[0] == kFirst && !t.valid[1] && !t.bdisc[h];
    const bool form = live && (t.role[0] != kSecond || second) && !hold;

    // A part whose SECOND is discarded creates its job at once, hart 0 first.
    // Else the retire waiting in the skid register creates its job. A retire
    // job that finds the cycle taken waits in the skid register.
    for (int i = 0; i < 2; i++) {
      if (t.bdisc[i] && part_valid_[i]) {
        if (!orphan_[i]) orphan_since_[i] = cycle_;
        orphan_[i] = true;
      }
    }
    bool taken = false;
    if (orphan_[0] || orphan_[1]) {
      const int i = orphan_[0] ? 0 : 1;
      if (hold && h != i && orphan_[h]) fail("FIRST retired alone over its hart's waiting part");
      retired_.push_back(build_job(part_[i], nullptr, set_, kKindOrphan, ++serial_, cycle_));
      if (orphan_since_[i] != cycle_) cnt_.late_orphans++;
      part_valid_[i] = false;
      orphan_[i] = false;
      taken = true;
    } else if (skid_valid_) {
      retired_.push_back(build_job(skid_.a, skid_.pair ? &skid_.b : nullptr, set_, skid_.kind, ++serial_, cycle_));
      skid_valid_ = false;
      taken = true;
    }

    Skid job;
    if (second) {
      job = Skid{part_[h], t.r[0], true, kKindSplit};
      part_valid_[h] = false;
    } else if (hold) {
      part_[h] = t.r[0];
      part_valid_[h] = true;
    } else if (form) {
      const bool pair = t.valid[1];
      const int kind = pair ? kKindPair : (t.role[0] == kFirst ? kKindFirstDisc : kKindAlone);
      job = Skid{t.r[0], pair ? t.r[1] : Retire(), pair, kind};
    }
    if (second || form) {
      if (!taken) {
        retired_.push_back(build_job(job.a, job.pair ? &job.b : nullptr, set_, job.kind, ++serial_, cycle_));
      } else {
        if (skid_valid_) fail("retire lost at a full skid register");
        if (skid_valid_last_) cnt_.skid_chain++;
        cnt_.skid_waits++;
        skid_ = job;
        skid_valid_ = true;
      }
    }
  }
  skid_valid_last_ = skid_valid_;

  // Retire protocol and FTQ indices
  for (int i = 0; i < 2; i++) {
    if (t.bdisc[i]) open_[i] = false;
  }
  if (t.valid[0]) {
    if (t.role[0] == kSecond) open_[h] = false;
    if (t.role[0] == kFirst && !t.valid[1] && !t.bdisc[h]) open_[h] = true;
    idx_[h] = next_idx(h, t.valid[1] ? t.idx[1] : t.idx[0]);
  }
}

// A conditional branch found by execute on its first, not-taken instance and
// taken on every later one: block X with the branch at offset 2, the
// fall-through at X+8 and the target at X+0x20
void Bench::directed_disc_cond(int level) {
  drain(2000);
  const int saved_level = set_.level;
  set_.level = level;
  const char* name = level == kLoop ? "disc-cond-loop" : "disc-cond-neural";
  phase_ = name;
  const uint64_t before = errors_;
  char text[160];

  Knobs idle;
  idle.retire_pct = 0;
  const uint64_t x = pcs_[0] & ~0xFULL;
  const int row = bst_row(x, set_.key[0], 0);
  tab_.bst[row] &= ~(3u << 4);

  // First instance: no slot at offset 2, not taken
  Retire r = make_retire(idle, 0, -1);
  r.blank = false;
  r.pc = x;
  r.next_pc = x + 4;
  r.bhit = false;
  r.bent = 0;
  r.bway = 0;
  r.bvld = 0;
  r.ihit = false;
  r.ient = 0;
  for (int s = 0; s < 2; s++) {
    r.slot[s] = SlotRec();
    r.outcome[s] = kUnreached;
  }
  r.disc_valid = true;
  r.disc_off = 2;
  r.disc_type = kCond;
  r.disc_cmp = false;
  r.disc_taken = false;

  Transfer t;
  t.valid[0] = true;
  t.hart = 0;
  t.role[0] = kAlone;
  t.r[0] = r;
  watch_pc_ = x;
  watch_seen_ = false;
  forced_.push_back(t);
  drain(200);
  phase_ = name;
  Entry e = decode(watch_entry_);
  int status = static_cast<int>((tab_.bst[row] >> 4) & 3);
  if (!watch_seen_ || !e.v0 || e.off0 != 2 || e.tgt0 != 2 || e.ctr0 != 1 || e.typ1 != kNone) {
    snprintf(text, sizeof text, "seen %d entry %016llx, want slot 0 at offset 2, target 2, counter 1",
             watch_seen_, static_cast<unsigned long long>(watch_entry_));
    fail("BTB entry after the not-taken discovery", text);
  }
  if (status != kBiasedNt) fail("status after the not-taken discovery", std::to_string(status));

  // Second instance: slot 0 predicted not taken, taken to X+0x20
  r.next_pc = x + 16;
  r.bhit = true;
  r.bent = watch_entry_;
  r.bvld = 1;
  r.disc_valid = false;
  r.slot[0].valid = true;
  r.slot[0].reach = true;
  r.slot[0].type = kCond;
  r.slot[0].off = 2;
  r.slot[0].stat = status;
  r.outcome[0] = kTaken;
  t.r[0] = r;
  watch_seen_ = false;
  forced_.push_back(t);
  drain(200);
  phase_ = name;
  e = decode(watch_entry_);
  status = static_cast<int>((tab_.bst[row] >> 4) & 3);
  if (!watch_seen_ || !e.v0 || e.off0 != 2 || e.tgt0 != 14 || e.ctr0 != 2) {
    snprintf(text, sizeof text, "seen %d entry %016llx, want slot 0 at offset 2, target 14, counter 2",
             watch_seen_, static_cast<unsigned long long>(watch_entry_));
    fail("BTB entry after the first taken instance", text);
  }
  if (status != kNonBiased) fail("status after the first taken instance", std::to_string(status));

  watch_pc_ = ~0ULL;
  set_.level = saved_level;
  const bool ok = errors_ == before;
  printf("  phase %-16s %s\n", name, ok ? "ok  " : "FAIL");
  ok ? passed_phases_++ : failed_phases_++;
}

// A new hart mode applies with the FTQ empty, so both harts restart at the
// bases of their ranges
void Bench::set_hart_mode(bool two_hart) {
  if (parts_held()) fail("hart mode changed with a part held");
  two_hart_ = two_hart;
  for (int h = 0; h < 2; h++) idx_[h] = base_idx(h);
}

void Bench::phase(const char* name, const Knobs& k, int cycles) {
  phase_ = name;
  const uint64_t before = errors_;
  for (int i = 0; i < cycles && errors_ < 20; i++) {
    // The unit keeps no copy of the count, so it can be moved at any cycle
    if (k.brink_every && i % k.brink_every == 0) tab_.tc = (i / k.brink_every) % 2 ? -31 : 30;
    step(k);
  }
  const bool ok = errors_ == before;
  printf("  phase %-16s %s  created %llu committed %llu dropped %llu/%llu btb %llu ind %llu\n", name,
         ok ? "ok  " : "FAIL", static_cast<unsigned long long>(cnt_.created),
         static_cast<unsigned long long>(cnt_.committed),
         static_cast<unsigned long long>(cnt_.dropped_old),
         static_cast<unsigned long long>(cnt_.dropped_new),
         static_cast<unsigned long long>(cnt_.btb_writes),
         static_cast<unsigned long long>(cnt_.ind_writes));
  ok ? passed_phases_++ : failed_phases_++;
}

// Cycle watchdog: the open SECONDs retire or are discarded, and then the
// buffer must empty with every port free
bool Bench::drain(int limit) {
  Knobs k;
  k.close_only = true;
  k.grant0_pct = k.grant1_pct = 100;
  k.btb_ready_pct = k.ind_ready_pct = 100;
  phase_ = "drain";
  for (int i = 0; i < limit; i++) {
    step(k);
    bool outstanding = parts_held();
    for (const auto& c : retired_) outstanding |= c.create || !c.decided;
    if (jobs_.empty() && !outstanding && dut_->trn_empty) return true;
  }
  fail("watchdog: buffer did not empty");
  return false;
}

int Bench::run() {
  // Pools small enough that jobs share rows
  for (int i = 0; i < 6; i++) pcs_.push_back(rng_() & kPcMask);
  for (int i = 0; i < 5; i++) rows_.push_back(static_cast<int>(rnd(kRows)));
  fill_tables();
  reset(4);

  // Directed cases first, so that their messages are not cut off
  directed_disc_cond(kNeural);
  directed_disc_cond(kLoop);

  // Each round starts from a threshold near one of its limits
  struct Round {
    int level;
    int theta;
    int tc;
    int agree;
  } rounds[] = {{kLoop, kThetaInit, 0, 0}, {kNeural, 254, 29, 0}, {kLoop, 200, -30, 90},
                {kNeural, 0, -31, 95}, {kBase, kThetaInit, 0, 0}};
  for (const auto& round : rounds) {
    // Settings change only with the buffer empty and no part held
    drain(2000);
    set_.level = round.level;
    set_.key[0] = pct(50) ? 0 : static_cast<uint32_t>(rng_());
    set_.key[1] = pct(50) ? 0 : static_cast<uint32_t>(rng_());
    tab_.theta = round.theta;
    tab_.tc = round.tc;

    Knobs normal;
    normal.agree_pct = round.agree;
    phase("random", normal, 3000);

    Knobs starve = normal;
    starve.retire_pct = 100;
    starve.neural_pct = 95;
    starve.grant0_pct = 0;
    starve.grant1_pct = 0;
    phase("starved-reads", starve, 400);

    // BTB and indirect writes refused long enough to raise the level
    Knobs post = normal;
    post.retire_pct = 100;
    post.disc_pct = 90;
    post.grant0_pct = post.grant1_pct = 100;
    post.btb_ready_pct = 0;
    post.ind_ready_pct = 0;
    phase("starved-writes", post, 300);
    Knobs slow = normal;
    slow.disc_pct = 90;
    slow.grant0_pct = slow.grant1_pct = 100;
    slow.btb_ready_pct = 12;
    slow.ind_ready_pct = 12;
    phase("write-wait", slow, 1000);

    // The same retire again, so that BTB writes repeat
    Knobs again = normal;
    again.repeat_pct = 70;
    again.btb_ready_pct = 40;
    phase("repeated-writes", again, 1000);

    // FIRSTs retired alone, their SECONDs later or discarded
    Knobs split = normal;
    split.pair_pct = 10;
    split.split_pct = 70;
    split.bdisc_pct = 15;
    split.own_bdisc_pct = 15;
    split.retire_pct = 80;
    phase("split-pairs", split, 1500);

    Knobs sparse = normal;
    sparse.grant0_pct = 15;
    sparse.grant1_pct = 15;
    sparse.retire_pct = 40;
    phase("sparse-reads", sparse, 1500);

    // Weight reads held back for cycles after the status read of their
    // job, and the other way round
    Knobs late = normal;
    late.neural_pct = 95;
    late.retire_pct = 50;
    late.grant0_pct = 100;
    late.grant1_pct = 10;
    phase("split-reads", late, 1000);
    late.grant0_pct = 10;
    late.grant1_pct = 100;
    phase("split-reads-2", late, 1000);

    // A buffer full of jobs that need no read, waiting for their BTB and
    // indirect writes, takes no block slot until a write has waited long
    drain(2000);
    Knobs quiet = normal;
    quiet.retire_pct = 100;
    quiet.no_read = true;
    quiet.btb_ready_pct = 0;
    quiet.ind_ready_pct = 0;
    phase("no-read-full", quiet, 300);
    drain(2000);

    // Threshold moves under held jobs whose sums sit on it
    Knobs edge = normal;
    edge.edge_pct = 60;
    edge.neural_pct = 95;
    edge.grant0_pct = edge.grant1_pct = 30;
    edge.brink_every = 100;
    phase("threshold-edge", edge, 2000);

    // One transfer per cycle with free ports must never drop
    Knobs full = normal;
    full.retire_pct = 100;
    full.pair_pct = 0;
    full.split_pct = 0;
    full.grant0_pct = full.grant1_pct = 100;
    full.btb_ready_pct = full.ind_ready_pct = 100;
    drain(2000);
    const uint64_t drops = cnt_.dropped_old + cnt_.dropped_new;
    phase("full-rate", full, 1000);
    if (cnt_.dropped_old + cnt_.dropped_new != drops) {
      fail("drop at full rate with free ports");
      failed_phases_++;
    }
    drain(2000);

    Knobs sweep = normal;
    sweep.sweep = true;
    sweep.retire_pct = 80;
    phase("sweep", sweep, 200);
  }

  // One hart with the whole FTQ, its pairs and split pairs retired across
  // the last entry
  {
    drain(2000);
    set_hart_mode(false);
    set_.level = kLoop;
    Knobs one;
    phase("one-hart", one, 1500);
    Knobs split = one;
    split.pair_pct = 30;
    split.split_pct = 60;
    split.bdisc_pct = 10;
    split.retire_pct = 80;
    phase("one-hart-split", split, 1000);
    drain(2000);
    set_hart_mode(true);
    set_.level = kBase;
  }

  // Reset in mid-traffic, then a retire in the first cycle after it
  {
    drain(2000);
    Knobs busy;
    busy.retire_pct = 100;
    busy.grant0_pct = busy.grant1_pct = 30;
    phase("before-reset", busy, 300);
    reset(3);
    phase_ = "after-reset";
    if (!dut_->trn_empty) fail("not empty after reset");
    Knobs first;
    first.retire_pct = 100;
    first.blank_pct = 0;
    first.neural_pct = 100;
    phase("after-reset", first, 1);
    phase("after-reset2", busy, 500);
  }
  drain(4000);

  printf("  created %llu committed %llu dropped %llu oldest (%llu and %llu beside a commit, with and "
         "without a job behind), %llu new, btb %llu (%llu repeats skipped, %llu second writes of a job) "
         "ind %llu (%llu second writes of a job)\n",
         static_cast<unsigned long long>(cnt_.created),
         static_cast<unsigned long long>(cnt_.committed),
         static_cast<unsigned long long>(cnt_.dropped_old),
         static_cast<unsigned long long>(cnt_.drop_commit_behind),
         static_cast<unsigned long long>(cnt_.drop_commit_last),
         static_cast<unsigned long long>(cnt_.dropped_new),
         static_cast<unsigned long long>(cnt_.btb_writes),
         static_cast<unsigned long long>(cnt_.btb_repeats),
         static_cast<unsigned long long>(cnt_.two_btb),
         static_cast<unsigned long long>(cnt_.ind_writes),
         static_cast<unsigned long long>(cnt_.two_ind));
  printf("  committed jobs: alone %llu, pair %llu, split pair %llu, A after a discarded SECOND %llu, "
         "FIRST with its SECOND discarded at once %llu; parts that waited after the discard %llu; retire jobs "
         "delayed in the skid register %llu (%llu behind another); pairs with work in B only %llu\n",
         static_cast<unsigned long long>(cnt_.kinds[kKindAlone]),
         static_cast<unsigned long long>(cnt_.kinds[kKindPair]),
         static_cast<unsigned long long>(cnt_.kinds[kKindSplit]),
         static_cast<unsigned long long>(cnt_.kinds[kKindOrphan]),
         static_cast<unsigned long long>(cnt_.kinds[kKindFirstDisc]),
         static_cast<unsigned long long>(cnt_.late_orphans),
         static_cast<unsigned long long>(cnt_.skid_waits),
         static_cast<unsigned long long>(cnt_.skid_chain),
         static_cast<unsigned long long>(cnt_.b_only));
  printf("  commits without reads %llu, weight writes without a status write %llu, loop updates "
         "without reads %llu, decisions the commit threshold would change %llu\n",
         static_cast<unsigned long long>(cnt_.no_read),
         static_cast<unsigned long long>(cnt_.weight_only),
         static_cast<unsigned long long>(cnt_.loop_only),
         static_cast<unsigned long long>(cnt_.late_theta));
  printf("  trained %llu, both blocks trained %llu (one 1D row %llu), threshold moves %llu, "
         "back-to-back commits on one row %llu, reads beside a commit of their row %llu, full cycles "
         "%llu, retires in the sweep %llu\n",
         static_cast<unsigned long long>(cnt_.trained),
         static_cast<unsigned long long>(cnt_.both_train),
         static_cast<unsigned long long>(cnt_.shared_rows),
         static_cast<unsigned long long>(cnt_.theta_moves),
         static_cast<unsigned long long>(cnt_.overlap),
         static_cast<unsigned long long>(cnt_.same_cycle_read),
         static_cast<unsigned long long>(cnt_.full_cycles),
         static_cast<unsigned long long>(cnt_.sweep_retires));
  printf("  status reads %llu, weight reads %llu, status read first %llu, weight read first %llu, "
         "both in one cycle %llu, reads of job B %llu, reads older than the last commit to their row "
         "%llu\n",
         static_cast<unsigned long long>(cnt_.read0_grants),
         static_cast<unsigned long long>(cnt_.read1_grants),
         static_cast<unsigned long long>(cnt_.status_first),
         static_cast<unsigned long long>(cnt_.weights_first),
         static_cast<unsigned long long>(cnt_.same_cycle),
         static_cast<unsigned long long>(cnt_.read_ahead),
         static_cast<unsigned long long>(cnt_.stale_fixed));
  printf("  level high %llu cycles (%llu for a write wait alone), 12 or more jobs with job A "
         "waiting for no read %llu cycles, %llu of them with jobs that need no read\n",
         static_cast<unsigned long long>(cnt_.level_high),
         static_cast<unsigned long long>(cnt_.wait_level),
         static_cast<unsigned long long>(cnt_.high_no_read),
         static_cast<unsigned long long>(cnt_.quiet_high));

  printf("  corrector row writes %llu, without weight work %llu, threshold moves %llu, counters at a "
         "limit %llu, reads older than the last commit to their row %llu, SC_RIGHT %llu, SC_WRONG %llu\n",
         static_cast<unsigned long long>(cnt_.sc_trained),
         static_cast<unsigned long long>(cnt_.sc_only),
         static_cast<unsigned long long>(cnt_.sc_theta_moves),
         static_cast<unsigned long long>(cnt_.sc_saturated),
         static_cast<unsigned long long>(cnt_.sc_stale_fixed),
         static_cast<unsigned long long>(cnt_.sc_right),
         static_cast<unsigned long long>(cnt_.sc_wrong));

  // The stimulus must have reached the cases it is for
  struct Goal {
    const char* name;
    uint64_t value;
  } goals[] = {{"drops of the oldest uncommitted job", cnt_.dropped_old},
               {"drops of the new job", cnt_.dropped_new},
               {"drops beside a commit with a job behind the victim", cnt_.drop_commit_behind},
               {"drops beside a commit of the last uncommitted job", cnt_.drop_commit_last},
               {"back-to-back commits on one row", cnt_.overlap},
               {"reads beside a commit of their row", cnt_.same_cycle_read},
               {"weight reads after the status read of their job", cnt_.status_first},
               {"status reads after the weight read of their job", cnt_.weights_first},
               {"status and weight reads of a job in one cycle", cnt_.same_cycle},
               {"reads of job B", cnt_.read_ahead},
               {"reads older than the last commit to their row", cnt_.stale_fixed},
               {"cycles with the level high", cnt_.level_high},
               {"cycles with the level high for a write wait alone", cnt_.wait_level},
               {"12 or more jobs with job A waiting for no read", cnt_.high_no_read},
               {"12 or more jobs that need no read", cnt_.quiet_high},
               {"threshold moves", cnt_.theta_moves},
               {"commits without reads", cnt_.no_read},
               {"weight writes without a status write", cnt_.weight_only},
               {"loop updates without reads", cnt_.loop_only},
               {"decisions the commit threshold would change", cnt_.late_theta},
               {"indirect writes", cnt_.ind_writes},
               {"repeated BTB writes skipped", cnt_.btb_repeats},
               {"second BTB writes of a job", cnt_.two_btb},
               {"second indirect writes of a job", cnt_.two_ind},
               {"new slot 1 targets in the near range", cnt_.s1_near},
               {"new slot 1 targets out of the near range", cnt_.s1_far},
               {"taken slot 0 branches given a new target", cnt_.retarget0},
               {"taken slot 0 branches whose new target does not fit", cnt_.unfit0},
               {"taken slot 1 conditional branches given a new target", cnt_.retarget1},
               {"discovered conditional branches that were not taken", cnt_.disc_nt},
               {"pairs retired across the end of the FTQ, one hart", cnt_.wrap_pair[0]},
               {"pairs retired across the end of a half, two harts", cnt_.wrap_pair[1]},
               {"SECONDs retired alone across the end of the FTQ, one hart", cnt_.wrap_second[0]},
               {"SECONDs retired alone across the end of a half, two harts", cnt_.wrap_second[1]},
               {"pair jobs", cnt_.kinds[kKindPair]},
               {"split pairs, B retired later", cnt_.kinds[kKindSplit]},
               {"jobs of A after its SECOND was discarded", cnt_.kinds[kKindOrphan]},
               {"FIRSTs whose SECOND was discarded in their retire cycle", cnt_.kinds[kKindFirstDisc]},
               {"parts discarded together with the other hart's part", cnt_.late_orphans},
               {"retire jobs that waited in the skid register", cnt_.skid_waits},
               {"retire jobs that waited behind another in the skid register", cnt_.skid_chain},
               {"pairs with work in B only", cnt_.b_only},
               {"commits with both blocks training", cnt_.both_train},
               {"commits with both blocks on one 1D row", cnt_.shared_rows},
               {"retires in the sweep", cnt_.sweep_retires},
               {"corrector row writes", cnt_.sc_trained},
               {"corrector work without weight work", cnt_.sc_only},
               {"corrector threshold moves", cnt_.sc_theta_moves},
               {"corrector counters held at a limit", cnt_.sc_saturated},
               {"corrector reads older than the last commit to their row", cnt_.sc_stale_fixed},
               {"SC_RIGHT events", cnt_.sc_right},
               {"SC_WRONG events", cnt_.sc_wrong}};
  for (const auto& g : goals) {
    if (g.value == 0) {
      printf("  stimulus never reached: %s\n", g.name);
      failed_phases_++;
    }
  }
  if (errors_) printf("  %llu errors\n", static_cast<unsigned long long>(errors_));
  if (errors_ && failed_phases_ == 0) failed_phases_ = 1;
  printf("tb_train seed %llu: %d passed, %d failed\n", static_cast<unsigned long long>(seed_),
         passed_phases_, failed_phases_);
  return failed_phases_ ? 1 : 0;
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = 1;
  const char* arg = context->commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = strtoull(arg + 6, nullptr, 10);
  Bench bench(seed, context.get());
  const int status = bench.run();
#if VM_COVERAGE
  context->coveragep()->write();
#endif
  return status;
}
