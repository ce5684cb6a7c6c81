// =============================================================================
// hist_tb.cpp
// Self-checking random testbench of akb_hist
// =============================================================================

#include <algorithm>
#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <optional>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vakb_hist.h"
#include "Vakb_hist___024root.h"
#include "hist_model.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

using namespace hist_model;

#ifndef TB_FTQ_DEPTH
#define TB_FTQ_DEPTH 48
#endif
#ifndef TB_RS_DEPTH
#define TB_RS_DEPTH 36
#endif
#ifndef TB_SNAP_INTERVAL
#define TB_SNAP_INTERVAL 8
#endif

constexpr int FTQ_DEPTH = TB_FTQ_DEPTH;
constexpr int RS_DEPTH = TB_RS_DEPTH;
constexpr int SNAP_INTERVAL = TB_SNAP_INTERVAL;

// ============================================================================
// Layout constants of the commit entry and the state vector
// ============================================================================

constexpr int kHstW = kGhistBits + kPathBits + RS_DEPTH * kEntryBits;
constexpr int kCntW = 10;
constexpr int kPcW = 47;
constexpr int kIdxW = 6;
constexpr int kCeW = 342;
constexpr int kCeBlank = 0;
constexpr int kCePc = 6;
constexpr int kCeSlot = 264;
constexpr int kCsW = 39;
constexpr int kCsValid = 0;
constexpr int kCsReach = 1;
constexpr int kCsTaken = 2;
constexpr int kCsCmp = 3;
constexpr int kCsOff = 4;
constexpr int kCsType = 8;
constexpr int kCsStat = 11;
constexpr int kCsLhit = 28;
constexpr int kCsLdir = 29;
constexpr int kCsLid = 30;
constexpr int kEvRepairCycle = 5;
constexpr uint64_t kPcMask = (uint64_t(1) << kPcW) - 1;

// ============================================================================
// Bit access on Verilator values
// ============================================================================

template <typename T>
inline uint32_t word_of(const T& value, int index) {
  if constexpr (std::is_integral_v<T>) {
    return index < int(sizeof(T) + 3) / 4 ? uint32_t(uint64_t(value) >> (32 * index)) : 0;
  } else {
    return index < int(value.Words) ? value[size_t(index)] : 0;
  }
}

template <typename T>
uint64_t get_bits(const T& value, int lsb, int width) {
  uint64_t result = 0;
  for (int bit = 0; bit < width; bit++) {
    const int pos = lsb + bit;
    if ((word_of(value, pos / 32) >> (pos % 32)) & 1) result |= uint64_t(1) << bit;
  }
  return result;
}

template <typename T>
void set_bits(T& target, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    const int pos = lsb + bit;
    const bool one = (value >> bit) & 1;
    if constexpr (std::is_integral_v<T>) {
      const T mask = T(T(1) << pos);
      target = one ? T(target | mask) : T(target & ~mask);
    } else {
      const uint32_t mask = uint32_t(1) << (pos % 32);
      if (one) {
        target[size_t(pos / 32)] |= mask;
      } else {
        target[size_t(pos / 32)] &= ~mask;
      }
    }
  }
}

template <std::size_t N>
void randomize(VlWide<N>& target, std::mt19937_64& rng) {
  for (std::size_t word = 0; word < N; word++) target[word] = uint32_t(rng());
}

// ============================================================================
// Testbench state
// ============================================================================

// One block with its P1 and final forms
struct Flight {
  Block final_blk;
  Block p1_blk;
  bool fails = false;  // final reach or taken bits differ from P1
};

// One pair in a prediction stage
struct Pair {
  int hart = 0;
  bool blank = false;
  bool has_b = false;
  bool disc_b = false;   // P1 override at A discards B
  bool restart = false;  // restart block, A alone
  Flight lane[2];
};

enum Role { ROLE_ALONE = 0, ROLE_FIRST = 1, ROLE_SECOND = 2 };

struct FtqEntry {
  Block blk;
  int end = 15;
  int role = ROLE_ALONE;
  int lane = 0;  // commit lane
};

struct Region {
  uint64_t pc = 0;
  Slot slot[2];
  int bias[2] = {50, 50};
};

struct HartCtx {
  bool active = false;
  int base = 0;  // first FTQ index of the hart
  int size = 0;

  // Reference state
  State spec{RS_DEPTH};
  State fin{RS_DEPTH};
  State rep{RS_DEPTH};
  State target{RS_DEPTH};
  bool spec_known = true;
  bool final_known = true;

  // Repair in progress, counted in cycles that the hart still repairs
  int steps_left = 0;
  bool base_next = false;

  // FTQ of the hart, local indices
  std::vector<FtqEntry> ftq;
  int head = 0;
  int count = 0;
  long wraps = 0;

  std::optional<Pair> park;
  bool pc_valid = false;
  bool after_redirect = false;
  bool after_override = false;
  long stall_until = 0;

  int global(int local) const { return base + (local % size); }
};

struct Redirect {
  bool valid = false;
  bool all = false;
  int local = 0;
  int off = 0;
  int type = BR_NONE;
  bool taken = false;
};

struct Coverage {
  long repairs = 0;
  long base_snapshot = 0;
  long base_replica = 0;
  long base_replica_wrapped = 0;
  long base_head_moved = 0;
  long base_head_moved_pair = 0;
  long retire_at_base = 0;
  long replay_max = 0;
  long full_redirect = 0;
  long restarts = 0;
  long flush_alls = 0;
  long flush_with_retire = 0;
  long evicted_restored = 0;
  long stack_full = 0;
  long parks = 0;
  long park_overrides = 0;
  long pairs_p1 = 0;
  long pairs_committed = 0;
  long disc_b_p1 = 0;
  long override_a = 0;
  long override_a_disc_b = 0;
  long override_b = 0;
  long killed_p1 = 0;
  long snap_lane1_used = 0;
  long retire_pairs = 0;
  long retire_pair_wrap = 0;
  long second_alone = 0;
  long both_redirect = 0;
  long both_repairing = 0;
  long resets = 0;
  long sc_rows_b_p1 = 0;
  long sc_rows_b_rt_shifted = 0;
  std::vector<long> pos_snapshot = std::vector<long>(size_t(SNAP_INTERVAL));
  std::vector<long> pos_replica = std::vector<long>(size_t(SNAP_INTERVAL));
};

class HistTb {
 public:
  HistTb(uint64_t seed, int harts, long cycles) : rng_(seed), harts_(harts), cycles_(cycles) {
    top_ = std::make_unique<Vakb_hist>();
    key_[0] = uint32_t(rng_());
    key_[1] = uint32_t(rng_());
    make_regions();
  }

  bool run();
  bool trace_ = false;

 private:
  // --------------------------------------------------------------------------
  // Random helpers
  // --------------------------------------------------------------------------

  int pick(int lo, int hi) { return lo + int(rng_() % uint64_t(hi - lo + 1)); }
  bool chance(int percent) { return int(rng_() % 100) < percent; }

  // --------------------------------------------------------------------------
  // Traffic
  // --------------------------------------------------------------------------

  void make_regions();
  Flight make_block(const Region& region, bool blank);
  Pair make_pair(int hart, bool restart);
  void reset_model();
  void drive_idle();
  void drive_ce(VlWide<22>& port, int lane, const Block& blk);
  Redirect pick_redirect(HartCtx& hc, bool stalled);
  bool cycle(long now);

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  void fail(long now, const std::string& what);
  template <typename T>
  void check_state(long now, const char* name, int hart, const T& dut, const State& model);
  template <typename T>
  void check_counts(long now, const char* name, int hart, const T& dut, const State& model);
  void check_p1(long now, const Pair& pair);
  void check_rt(long now, int hart, const Block blk[2], const int outcome0[2], int lanes);

  std::mt19937_64 rng_;
  int harts_;
  long cycles_;
  std::unique_ptr<Vakb_hist> top_;
  uint32_t key_[2];
  std::vector<Region> regions_;

  HartCtx hc_[2];
  std::optional<Pair> p1_;
  std::optional<Pair> p2_;
  std::optional<Pair> p3_;
  int hart_p2_ = 0;  // pipe_hart_p1 of the last edge, as the unit keeps it

  Coverage cov_;
  long errors_ = 0;
};

// ============================================================================
// Traffic generation
// ============================================================================

void HistTb::make_regions() {
  const int count = 40;
  for (int index = 0; index < count; index++) {
    Region region;
    const int start = pick(0, 7);
    region.pc = ((rng_() & kPcMask) & ~uint64_t(15)) | uint64_t(start);
    int next_off = start;
    if (chance(75)) {
      Slot& s = region.slot[0];
      s.valid = true;
      s.off = pick(start, 12);
      s.type = BR_COND;
      s.cmp = chance(40);
      next_off = s.off + 1;
    }
    if (chance(75)) {
      Slot& s = region.slot[1];
      static const int types[] = {BR_COND, BR_COND, BR_COND, BR_JUMP, BR_CALL, BR_RET, BR_IJUMP, BR_ICALL};
      s.valid = true;
      s.off = pick(next_off, 15);
      s.type = types[pick(0, 7)];
      s.cmp = chance(40);
    }
    for (int slot = 0; slot < 2; slot++) {
      Slot& s = region.slot[slot];
      s.stat = chance(70) ? ST_NON_BIASED : pick(0, 2);
      s.lhit = (s.type == BR_COND) && chance(40);
      s.ldir = chance(50);
      s.lid = pick(0, 15);
      region.bias[slot] = chance(50) ? pick(0, 100) : 50;
    }
    // Slot 1 ignores a loop entry that slot 0 hit, as the P2 lookup does
    if (region.slot[0].lhit && region.slot[1].lhit && region.slot[0].lid == region.slot[1].lid) {
      region.slot[1].lhit = false;
    }
    regions_.push_back(region);
  }
}

Flight HistTb::make_block(const Region& region, bool blank) {
  Flight flight;
  Block& blk = flight.final_blk;
  blk.pc = region.pc;
  blk.blank = blank;
  if (!blk.blank) {
    for (int slot = 0; slot < 2; slot++) {
      blk.slot[slot] = region.slot[slot];
      // A status read may differ from the region's usual one
      if (chance(5)) blk.slot[slot].stat = pick(0, 3);
      blk.slot[slot].taken = (blk.slot[slot].type != BR_COND) || chance(region.bias[slot]);
    }
  }

  // P1 reach and directions, then final directions that may differ
  auto set_reach = [](Block& block) {
    block.slot[0].reach = block.slot[0].valid;
    block.slot[1].reach = block.slot[1].valid && !(block.slot[0].valid && block.slot[0].taken);
  };
  set_reach(blk);
  flight.p1_blk = blk;
  if (!blk.blank && chance(12)) {
    const int slot = pick(0, 1);
    if (blk.slot[slot].valid && blk.slot[slot].reach && blk.slot[slot].type == BR_COND) {
      blk.slot[slot].taken = !blk.slot[slot].taken;
      set_reach(blk);
    }
  }
  for (int slot = 0; slot < 2; slot++) {
    if (blk.slot[slot].reach != flight.p1_blk.slot[slot].reach ||
        (blk.slot[slot].reach && blk.slot[slot].taken != flight.p1_blk.slot[slot].taken))
      flight.fails = true;
  }
  return flight;
}

Pair HistTb::make_pair(int hart, bool restart) {
  Pair pair;
  pair.hart = hart;
  pair.restart = restart;
  pair.blank = chance(4);
  const size_t first = size_t(pick(0, int(regions_.size()) - 1));
  pair.lane[0] = make_block(regions_[first], pair.blank);
  if (restart) return pair;

  // B is often A's own region, a loop of one block
  pair.has_b = true;
  const size_t second = chance(35) ? first : size_t(pick(0, int(regions_.size()) - 1));
  pair.lane[1] = make_block(regions_[second], pair.blank);

  // A slot of B ignores a loop entry that a slot of A hit
  for (Block* blk : {&pair.lane[1].final_blk, &pair.lane[1].p1_blk}) {
    for (auto& s : blk->slot) {
      for (const auto& a : pair.lane[0].final_blk.slot) {
        if (s.lhit && a.valid && a.lhit && a.lid == s.lid) s.lhit = false;
      }
    }
  }
  pair.disc_b = !pair.blank && chance(8);
  return pair;
}

void HistTb::reset_model() {
  for (int hart = 0; hart < 2; hart++) {
    HartCtx& hc = hc_[hart];
    hc = HartCtx();
    hc.active = hart < harts_;
    hc.size = harts_ == 2 ? FTQ_DEPTH / 2 : FTQ_DEPTH;
    hc.base = hart * hc.size;
    hc.ftq.assign(size_t(hc.size), FtqEntry());
  }
  p1_.reset();
  hart_p2_ = 0;
  p2_.reset();
  p3_.reset();
}

void HistTb::drive_ce(VlWide<22>& port, int lane, const Block& blk) {
  const int base = lane * kCeW;
  for (int bit = 0; bit < kCeW; bit += 32) set_bits(port, base + bit, std::min(32, kCeW - bit), rng_());
  set_bits(port, base + kCeBlank, 1, blk.blank);
  set_bits(port, base + kCePc, kPcW, blk.pc);
  for (int slot = 0; slot < 2; slot++) {
    const Slot& s = blk.slot[slot];
    const int lsb = base + kCeSlot + slot * kCsW;
    set_bits(port, lsb + kCsValid, 1, s.valid);
    set_bits(port, lsb + kCsReach, 1, s.reach);
    set_bits(port, lsb + kCsTaken, 1, s.taken);
    set_bits(port, lsb + kCsCmp, 1, s.cmp);
    set_bits(port, lsb + kCsOff, 4, uint64_t(s.off));
    set_bits(port, lsb + kCsType, 3, uint64_t(s.type));
    set_bits(port, lsb + kCsStat, 2, uint64_t(s.stat));
    set_bits(port, lsb + kCsLhit, 1, s.lhit);
    set_bits(port, lsb + kCsLdir, 1, s.ldir);
    set_bits(port, lsb + kCsLid, 6, uint64_t(s.lid));
  }
}

void HistTb::drive_idle() {
  Vakb_hist& d = *top_;
  d.ctl_key0 = key_[0];
  d.ctl_key1 = key_[1];
  d.pipe_valid_p1 = 0;
  d.pipe_hart_p1 = uint8_t(rng_() & 1);
  randomize(d.pipe_pc_p1, rng_);
  d.pipe_blank_p1 = 0;
  d.pipe_slot_valid_p1 = uint8_t(rng_() & 15);
  d.pipe_slot_off_p1 = uint16_t(rng_());
  d.pipe_slot_type_p1 = uint16_t(rng_() & 0xfff);
  d.pipe_reach_p1 = uint8_t(rng_() & 15);
  d.pipe_taken_p1 = uint8_t(rng_() & 15);
  d.pipe_p1_disc_b = uint8_t(rng_() & 1);
  d.bfn_status_p1 = uint8_t(rng_());
  d.pipe_hart_p3 = uint8_t(rng_() & 1);
  d.loop_id_p2 = uint32_t(rng_() & 0xffffff);
  d.pipe_p3_override = 0;
  randomize(d.pipe_blk_p3, rng_);
  randomize(d.pipe_cmt_entry, rng_);
  randomize(d.ftq_rt_entry, rng_);
  d.pipe_park_valid = 0;
  d.pipe_park_load = 0;
  d.pipe_cmt_valid = 0;
  d.pipe_cmt_hart = uint8_t(rng_() & 1);
  d.pipe_cmt_idx = uint16_t(rng_() & 0xfff);
  uint16_t heads = 0;
  for (int hart = 0; hart < 2; hart++) {
    const int head = hc_[hart].active ? hc_[hart].global(hc_[hart].head) : 0;
    heads = uint16_t(heads | (head << (kIdxW * hart)));
  }
  d.ftq_head_idx = heads;
  d.ftq_rd_valid_rd = 0;
  d.ftq_rd_all_rd = uint8_t(rng_() & 3);
  d.ftq_rd_idx_rd = uint16_t(rng_() & 0xfff);
  d.ftq_rd_off_rd = uint8_t(rng_());
  d.ftq_rd_taken_rd = uint8_t(rng_() & 3);
  d.ftq_rd_type_rd = uint8_t(rng_() & 0x3f);
  d.ftq_rt_valid = 0;
  d.ftq_rt_hart = uint8_t(rng_() & 1);
  d.ftq_rt_idx = uint16_t(rng_() & 0xfff);
  d.ftq_rt_outcome = uint8_t(rng_());
}

Redirect HistTb::pick_redirect(HartCtx& hc, bool stalled) {
  Redirect rd;
  if (!hc.pc_valid || chance(1)) {
    rd.valid = true;
    rd.all = true;
    return rd;
  }
  if (hc.count == 0 || !chance(stalled ? 6 : 4)) return rd;
  rd.valid = true;
  const int roll = pick(0, 99);
  const int age = roll < 30 ? hc.count - 1 : (roll < 45 ? 0 : pick(0, hc.count - 1));
  rd.local = (hc.head + age) % hc.size;
  const FtqEntry& entry = hc.ftq[size_t(rd.local)];
  const int start = int(entry.blk.pc & 15);
  rd.off = pick(start, std::max(start, entry.end));
  int at = -1;
  for (int slot = 0; slot < 2; slot++) {
    if (entry.blk.slot[slot].valid && entry.blk.slot[slot].off == rd.off) at = slot;
  }
  if (at >= 0 && entry.blk.slot[at].not_branch) {
    // An instruction found to be no branch stays no branch
    rd.type = BR_NONE;
  } else if (at >= 0) {
    rd.type = chance(15) ? BR_NONE : entry.blk.slot[at].type;
  } else {
    rd.type = chance(50) ? BR_NONE : pick(BR_COND, BR_ICALL);
  }
  rd.taken = (rd.type == BR_COND) ? chance(50) : (rd.type != BR_NONE);
  return rd;
}

// ============================================================================
// Checks
// ============================================================================

void HistTb::fail(long now, const std::string& what) {
  errors_++;
  if (errors_ <= 10) std::printf("ERROR cycle %ld: %s\n", now, what.c_str());
}

template <typename T>
void HistTb::check_state(long now, const char* name, int hart, const T& dut, const State& model) {
  const int base = hart * kHstW;
  char text[256];
  const uint64_t ghist = get_bits(dut, base, kGhistBits);
  const uint64_t path = get_bits(dut, base + kGhistBits, kPathBits);
  if (ghist != model.ghist || path != model.path) {
    std::snprintf(text, sizeof(text), "hart %d %s global %04" PRIx64 " path %08" PRIx64 ", expected %04x %08x", hart,
                  name, ghist, path, model.ghist, model.path);
    fail(now, text);
    return;
  }
  for (int depth = 0; depth < RS_DEPTH; depth++) {
    const int lsb = base + kGhistBits + kPathBits + depth * kEntryBits;
    const Entry& entry = model.stack[size_t(depth)];
    const uint64_t packed = (uint64_t(entry.valid) << 21) | (uint64_t(entry.tag) << 9) |
                            (uint64_t(entry.out) << 8) | entry.pos;
    const uint64_t got = get_bits(dut, lsb, kEntryBits);
    if (got != packed) {
      std::snprintf(text, sizeof(text), "hart %d %s depth %d entry %06" PRIx64 ", expected %06" PRIx64, hart, name,
                    depth + 1, got, packed);
      fail(now, text);
      return;
    }
  }
}

template <typename T>
void HistTb::check_counts(long now, const char* name, int hart, const T& dut, const State& model) {
  for (int entry = 0; entry < kLoopEntries; entry++) {
    const uint64_t got = get_bits(dut, (hart * kLoopEntries + entry) * kCntW, kCntW);
    if (got != model.count[size_t(entry)]) {
      char text[160];
      std::snprintf(text, sizeof(text), "hart %d %s count %d is %" PRIu64 ", expected %u", hart, name, entry, got,
                    model.count[size_t(entry)]);
      fail(now, text);
      return;
    }
  }
}

// The P1 outputs give the history before the pair, hashed with A's PC
void HistTb::check_p1(long now, const Pair& pair) {
  Vakb_hist& d = *top_;
  const State& spec = hc_[pair.hart].spec;
  const uint8_t w2d = w2d_row(pair.lane[0].p1_blk.pc, key_[pair.hart], pair.hart);
  if (d.hist_ghist_p1 != (spec.ghist & 0x7ff)) fail(now, "hist_ghist_p1");
  if (d.hist_path_p1 != spec.path) fail(now, "hist_path_p1");
  for (int depth = 0; depth < RS_DEPTH; depth++) {
    const Entry& entry = spec.stack[size_t(depth)];
    if (get_bits(d.hist_rs_valid_p1, depth, 1) != entry.valid) fail(now, "hist_rs_valid_p1");
    if (get_bits(d.hist_rs_out_p1, depth, 1) != entry.out) fail(now, "hist_rs_out_p1");
    if (get_bits(d.hist_w1d_row_p1, depth * 8, 8) != w1d_row(w2d, entry, depth + 1, spec.path))
      fail(now, "hist_w1d_row_p1");
  }

  // Corrector rows, B's after A's P1 update
  if (get_bits(d.hist_sc_short_p1, 0, 8) != sc_short_row(w2d, spec.ghist)) fail(now, "hist_sc_short_p1 lane 0");
  if (get_bits(d.hist_sc_long_p1, 0, 8) != sc_long_row(w2d, spec.ghist, spec.path))
    fail(now, "hist_sc_long_p1 lane 0");
  if (pair.has_b && !pair.blank) {
    State after = spec;
    update_block(after, pair.lane[0].p1_blk, false);
    const uint8_t w2d_b = w2d_row(pair.lane[1].p1_blk.pc, key_[pair.hart], pair.hart);
    if (get_bits(d.hist_sc_short_p1, 8, 8) != sc_short_row(w2d_b, after.ghist))
      fail(now, "hist_sc_short_p1 lane 1");
    if (get_bits(d.hist_sc_long_p1, 8, 8) != sc_long_row(w2d_b, after.ghist, after.path))
      fail(now, "hist_sc_long_p1 lane 1");
    cov_.sc_rows_b_p1++;
  }
}

// The retire outputs give the replica before the lane 0 block
void HistTb::check_rt(long now, int hart, const Block blk[2], const int outcome0[2], int lanes) {
  Vakb_hist& d = *top_;
  const State& rep = hc_[hart].rep;
  const uint8_t w2d = w2d_row(blk[0].pc, key_[hart], hart);
  if (d.hist_ghist_rt != (rep.ghist & 0x7ff)) fail(now, "hist_ghist_rt");
  if (d.hist_path_rt != rep.path) fail(now, "hist_path_rt");
  for (int depth = 0; depth < RS_DEPTH; depth++) {
    const Entry& entry = rep.stack[size_t(depth)];
    if (get_bits(d.hist_rs_valid_rt, depth, 1) != entry.valid) fail(now, "hist_rs_valid_rt");
    if (get_bits(d.hist_rs_out_rt, depth, 1) != entry.out) fail(now, "hist_rs_out_rt");
    if (get_bits(d.hist_w1d_row_rt, depth * 8, 8) != w1d_row(w2d, entry, depth + 1, rep.path))
      fail(now, "hist_w1d_row_rt");
  }
  for (int lane = 0; lane < lanes; lane++) {
    for (int slot = 0; slot < 2; slot++) {
      const int index = lane * 2 + slot;
      if (get_bits(d.hist_loop_cnt_rt, index * kCntW, kCntW) != rep.count[size_t(blk[lane].slot[slot].lid)])
        fail(now, "hist_loop_cnt_rt slot " + std::to_string(index));
    }
  }

  // Corrector rows, lane 1 after lane 0's retire update
  if (get_bits(d.hist_sc_short_rt, 0, 8) != sc_short_row(w2d, rep.ghist)) fail(now, "hist_sc_short_rt lane 0");
  if (get_bits(d.hist_sc_long_rt, 0, 8) != sc_long_row(w2d, rep.ghist, rep.path)) fail(now, "hist_sc_long_rt lane 0");
  if (lanes == 2) {
    State after = rep;
    update_retired(after, blk[0], outcome0);
    const uint8_t w2d_b = w2d_row(blk[1].pc, key_[hart], hart);
    if (get_bits(d.hist_sc_short_rt, 8, 8) != sc_short_row(w2d_b, after.ghist)) fail(now, "hist_sc_short_rt lane 1");
    if (get_bits(d.hist_sc_long_rt, 8, 8) != sc_long_row(w2d_b, after.ghist, after.path))
      fail(now, "hist_sc_long_rt lane 1");
    if (after.ghist != rep.ghist) cov_.sc_rows_b_rt_shifted++;
  }
}

// ============================================================================
// One clock cycle
// ============================================================================

bool HistTb::cycle(long now) {
  Vakb_hist& d = *top_;
  auto* root = d.rootp;
  drive_idle();

  bool busy[2];
  bool waiting[2];
  bool stalled[2];
  for (int hart = 0; hart < 2; hart++) {
    HartCtx& hc = hc_[hart];
    busy[hart] = hc.steps_left > 0;
    // The hart may issue in the cycle of its last replay step
    waiting[hart] = hc.steps_left > 1;
    stalled[hart] = now < hc.stall_until;
    if (hc.active && !stalled[hart] && chance(1)) hc.stall_until = now + pick(20, 400);
  }
  if (busy[0] && busy[1]) cov_.both_repairing++;

  // --------------------------------------------------------------------------
  // Redirects
  // --------------------------------------------------------------------------

  Redirect rd[2];
  for (int hart = 0; hart < 2; hart++) {
    if (hc_[hart].active) rd[hart] = pick_redirect(hc_[hart], stalled[hart]);
  }
  if (rd[0].valid && rd[1].valid) cov_.both_redirect++;

  // --------------------------------------------------------------------------
  // Retire of the head, one or two lanes of one hart
  // --------------------------------------------------------------------------

  int rt_hart = -1;
  int rt_lanes = 0;
  Block retired[2];
  int outcome[2][2] = {{OUT_UNREACHED, OUT_UNREACHED}, {OUT_UNREACHED, OUT_UNREACHED}};
  {
    const int first = pick(0, 1);
    for (int turn = 0; turn < 2 && rt_hart < 0; turn++) {
      const int hart = (first + turn) & 1;
      HartCtx& hc = hc_[hart];
      if (!hc.active || hc.count == 0 || !chance(stalled[hart] ? 2 : 55)) continue;
      const Redirect& r = rd[hart];
      const bool names = r.valid && !r.all;
      if (names && r.local == hc.head) continue;
      rt_hart = hart;
      rt_lanes = 1;
      const int next = (hc.head + 1) % hc.size;
      if (hc.count >= 2 && hc.ftq[size_t(hc.head)].role == ROLE_FIRST && hc.ftq[size_t(next)].role == ROLE_SECOND &&
          !(names && r.local == next) && chance(75))
        rt_lanes = 2;
    }
  }
  if (rt_hart >= 0) {
    HartCtx& hc = hc_[rt_hart];
    uint16_t indices = 0;
    uint8_t outcomes = 0;
    for (int lane = 0; lane < rt_lanes; lane++) {
      const int local = (hc.head + lane) % hc.size;
      retired[lane] = hc.ftq[size_t(local)].blk;
      for (int slot = 0; slot < 2; slot++) {
        const Slot& s = retired[lane].slot[slot];
        int& out = outcome[lane][slot];
        if (retired[lane].blank || !s.valid) {
          out = OUT_UNREACHED;
        } else if (s.not_branch) {
          out = OUT_NOT_BRANCH;
        } else if (s.reach) {
          out = s.taken ? OUT_TAKEN : OUT_NOT_TAKEN;
        } else {
          out = OUT_UNREACHED;
        }
        outcomes = uint8_t(outcomes | (out << (2 * (lane * 2 + slot))));
      }
      indices = uint16_t(indices | (hc.global(local) << (kIdxW * lane)));
      drive_ce(d.ftq_rt_entry, lane, retired[lane]);
    }
    if (rt_lanes == 1) {
      indices = uint16_t(indices | (d.ftq_rt_idx & 0xfc0));
      outcomes = uint8_t(outcomes | (d.ftq_rt_outcome & 0xf0));
    }
    d.ftq_rt_valid = uint8_t(rt_lanes == 2 ? 3 : 1);
    d.ftq_rt_hart = uint8_t(rt_hart);
    d.ftq_rt_idx = indices;
    d.ftq_rt_outcome = outcomes;
    if (rt_lanes == 2) {
      cov_.retire_pairs++;
      if (hc.head == hc.size - 1) cov_.retire_pair_wrap++;
    } else if (hc.ftq[size_t(hc.head)].role == ROLE_SECOND) {
      cov_.second_alone++;
    }
  }

  // --------------------------------------------------------------------------
  // P3, park registers and commit
  // --------------------------------------------------------------------------

  int cmt_hart = -1;
  int cmt_lanes = 0;
  bool cmt_pair = false;  // both lanes come from one pair
  Block cmt_blk[2];
  bool override_p3 = false;  // applied, so the P3 pair was not killed
  int h3 = -1;
  bool a_fails = false;
  bool b_fails = false;
  // Park registers as they stand at the start of the cycle
  d.pipe_park_valid = uint8_t((hc_[0].park ? 1 : 0) | (hc_[1].park ? 2 : 0));
  if (p3_) {
    h3 = p3_->hart;
    HartCtx& hc = hc_[h3];
    const bool killed = rd[h3].valid;
    a_fails = p3_->lane[0].fails && !p3_->blank;
    b_fails = p3_->has_b && p3_->lane[1].fails && !p3_->blank;
    const bool overrides = a_fails || b_fails;
    const int lanes = (a_fails || !p3_->has_b) ? 1 : 2;
    d.pipe_hart_p3 = uint8_t(h3);
    drive_ce(d.pipe_blk_p3, 0, p3_->lane[0].final_blk);
    if (p3_->has_b) drive_ce(d.pipe_blk_p3, 1, p3_->lane[1].final_blk);
    // A redirect kills the P3 pair, and the unit must ignore its override
    d.pipe_p3_override = (overrides && (killed ? chance(50) : true)) ? 1 : 0;
    if (!killed) {
      override_p3 = overrides;
      if (overrides) {
        if (a_fails) {
          cov_.override_a++;
          if (p3_->has_b) cov_.override_a_disc_b++;
        } else {
          cov_.override_b++;
        }
      }
      const int free_entries = hc.size - hc.count;
      if (free_entries >= lanes) {
        cmt_hart = h3;
        cmt_lanes = lanes;
        cmt_pair = lanes == 2;
        cmt_blk[0] = p3_->lane[0].final_blk;
        cmt_blk[1] = p3_->lane[1].final_blk;
      } else if (p3_->restart && lanes == 1) {
        hc.park = p3_;
        d.pipe_park_load = uint8_t(1 << h3);
        cov_.parks++;
        if (overrides) cov_.park_overrides++;
      } else {
        fail(now, "testbench credit let a pair reach P3 without free entries");
      }
    }
  }
  if (cmt_hart < 0) {
    for (int hart = 0; hart < 2 && cmt_hart < 0; hart++) {
      HartCtx& hc = hc_[hart];
      if (hc.park && !rd[hart].valid && hc.count < hc.size && hart != h3) {
        cmt_hart = hart;
        cmt_lanes = 1;
        cmt_blk[0] = hc.park->lane[0].final_blk;
        hc.park.reset();
      }
    }
  }
  int cmt_local = 0;
  if (cmt_hart >= 0) {
    HartCtx& hc = hc_[cmt_hart];
    cmt_local = (hc.head + hc.count) % hc.size;
    uint16_t indices = uint16_t(hc.global(cmt_local));
    indices = uint16_t(indices | ((cmt_lanes == 2 ? hc.global(cmt_local + 1) : (d.pipe_cmt_idx >> kIdxW) & 0x3f)
                                  << kIdxW));
    d.pipe_cmt_valid = uint8_t(cmt_lanes == 2 ? 3 : 1);
    d.pipe_cmt_hart = uint8_t(cmt_hart);
    d.pipe_cmt_idx = indices;
    for (int lane = 0; lane < cmt_lanes; lane++) drive_ce(d.pipe_cmt_entry, lane, cmt_blk[lane]);
    if (cmt_lanes == 2) cov_.pairs_committed++;
  }
  // The commit bus zeroes lane 1 whenever lane 1 does not commit
  if (cmt_lanes != 2) {
    for (int bit = 0; bit < kCeW; bit += 32) set_bits(d.pipe_cmt_entry, kCeW + bit, std::min(32, kCeW - bit), 0);
  }

  // --------------------------------------------------------------------------
  // P1 pair, driven even when this cycle kills it
  // --------------------------------------------------------------------------

  bool p1_killed = false;
  if (p1_) {
    const int h1 = p1_->hart;
    p1_killed = rd[h1].valid || (override_p3 && h3 == h1);
    d.pipe_valid_p1 = uint8_t(p1_->has_b ? 3 : 1);
    d.pipe_hart_p1 = uint8_t(h1);
    d.pipe_blank_p1 = p1_->blank;
    d.pipe_p1_disc_b = p1_->has_b ? p1_->disc_b : uint8_t(rng_() & 1);
    uint8_t valid = 0, reach = 0, taken = 0, status = 0;
    uint16_t offsets = 0, types = 0;
    for (int lane = 0; lane < (p1_->has_b ? 2 : 1); lane++) {
      const Block& blk = p1_->lane[lane].p1_blk;
      set_bits(d.pipe_pc_p1, lane * kPcW, kPcW, blk.pc);
      for (int slot = 0; slot < 2; slot++) {
        const Slot& s = blk.slot[slot];
        const int index = lane * 2 + slot;
        valid = uint8_t(valid | (s.valid << index));
        reach = uint8_t(reach | (s.reach << index));
        taken = uint8_t(taken | (s.taken << index));
        status = uint8_t(status | (s.stat << (2 * index)));
        offsets = uint16_t(offsets | (s.off << (4 * index)));
        types = uint16_t(types | (s.type << (3 * index)));
      }
    }
    if (!p1_->has_b) {
      // Lane 1 carries noise that the unit must ignore
      valid = uint8_t(valid | (d.pipe_slot_valid_p1 & 0xc));
      reach = uint8_t(reach | (d.pipe_reach_p1 & 0xc));
      taken = uint8_t(taken | (d.pipe_taken_p1 & 0xc));
      status = uint8_t(status | (d.bfn_status_p1 & 0xf0));
      offsets = uint16_t(offsets | (d.pipe_slot_off_p1 & 0xff00));
      types = uint16_t(types | (d.pipe_slot_type_p1 & 0xfc0));
    }
    d.pipe_slot_valid_p1 = valid;
    d.pipe_reach_p1 = reach;
    d.pipe_taken_p1 = taken;
    d.bfn_status_p1 = status;
    d.pipe_slot_off_p1 = offsets;
    d.pipe_slot_type_p1 = types;
    if (p1_killed) cov_.killed_p1++;
    if (p1_->has_b) cov_.pairs_p1++;
    if (p1_->has_b && p1_->disc_b && !p1_killed) cov_.disc_b_p1++;
  }

  // --------------------------------------------------------------------------
  // Redirect ports
  // --------------------------------------------------------------------------

  for (int hart = 0; hart < 2; hart++) {
    const Redirect& r = rd[hart];
    if (!r.valid) continue;
    d.ftq_rd_valid_rd = uint8_t(d.ftq_rd_valid_rd | (1 << hart));
    d.ftq_rd_all_rd = uint8_t((d.ftq_rd_all_rd & ~(1 << hart)) | ((r.all ? 1 : 0) << hart));
    if (!r.all) {
      const int global = hc_[hart].global(r.local);
      d.ftq_rd_idx_rd = uint16_t((d.ftq_rd_idx_rd & ~(0x3f << (6 * hart))) | (global << (6 * hart)));
      d.ftq_rd_off_rd = uint8_t((d.ftq_rd_off_rd & ~(0xf << (4 * hart))) | (r.off << (4 * hart)));
      d.ftq_rd_taken_rd = uint8_t((d.ftq_rd_taken_rd & ~(1 << hart)) | (int(r.taken) << hart));
      d.ftq_rd_type_rd = uint8_t((d.ftq_rd_type_rd & ~(7 << (3 * hart))) | (r.type << (3 * hart)));
    }
  }

  // --------------------------------------------------------------------------
  // Outputs before the edge
  // --------------------------------------------------------------------------

  d.clk = 0;
  d.eval();

  for (int hart = 0; hart < 2; hart++) {
    const bool repairing = (d.hist_repairing >> hart) & 1;
    if (repairing != waiting[hart])
      fail(now, "hart " + std::to_string(hart) + " hist_repairing " + std::to_string(repairing));
  }
  if (((d.hist_events >> kEvRepairCycle) & 1) != ((d.hist_repairing != 0) ? 1u : 0u) ||
      (d.hist_events & ~(1u << kEvRepairCycle)) != 0)
    fail(now, "hist_events");
  if (p1_ && hc_[p1_->hart].spec_known) check_p1(now, *p1_);
  if (rt_hart >= 0) check_rt(now, rt_hart, retired, outcome[0], rt_lanes);
  {
    const int hart = hart_p2_;
    if (hc_[hart].final_known) {
      for (int slot = 0; slot < 4; slot++) {
        const int id = int((d.loop_id_p2 >> (6 * slot)) & 0x3f);
        if (get_bits(d.hist_loop_cnt_p2, slot * kCntW, kCntW) != hc_[hart].fin.count[size_t(id)])
          fail(now, "hist_loop_cnt_p2 slot " + std::to_string(slot));
      }
    }
  }

  // --------------------------------------------------------------------------
  // Reference update
  // --------------------------------------------------------------------------

  bool complete[2] = {false, false};
  State final_before[2] = {hc_[0].fin, hc_[1].fin};

  for (int hart = 0; hart < 2; hart++) {
    HartCtx& hc = hc_[hart];
    if (!hc.active) continue;
    const Redirect& r = rd[hart];
    const bool retire = rt_hart == hart;
    const State rep_before = hc.rep;

    const bool base_cycle = hc.base_next;
    hc.base_next = false;
    if (base_cycle && retire) cov_.retire_at_base++;

    if (r.valid && !r.all) {
      cov_.repairs++;
      if (busy[hart]) cov_.restarts++;
      if (hc.count == hc.size) cov_.full_redirect++;

      // Correct entry k and drop the younger entries
      FtqEntry& entry = hc.ftq[size_t(r.local)];
      for (int slot = 0; slot < 2; slot++) {
        Slot& s = entry.blk.slot[slot];
        if (!s.valid) continue;
        if (s.off > r.off) {
          s.reach = false;
        } else if (s.off == r.off) {
          if (r.type == BR_NONE) {
            s.reach = false;
            s.not_branch = true;
          } else {
            s.reach = true;
            s.taken = r.taken;
          }
        }
      }
      entry.end = r.off;
      if (entry.role == ROLE_FIRST) entry.role = ROLE_ALONE;
      hc.count = (r.local - hc.head + hc.size) % hc.size + 1;

      // Expected result: the replica before this retire and every held entry up to k
      hc.target = rep_before;
      for (int age = 0; age < hc.count; age++)
        update_block(hc.target, hc.ftq[size_t((hc.head + age) % hc.size)].blk, true);

      // An evicted entry that the repair must bring back
      if (hc.spec_known) {
        bool full = true;
        for (const auto& e : hc.spec.stack) full = full && e.valid;
        if (full) {
          for (const auto& e : hc.target.stack) {
            bool present = false;
            for (const auto& s : hc.spec.stack) present = present || (s.tag == e.tag);
            if (e.valid && !present) {
              cov_.evicted_restored++;
              break;
            }
          }
        }
      }
    }

    const int head_before = hc.head;
    if (retire) {
      for (int lane = 0; lane < rt_lanes; lane++) update_retired(hc.rep, retired[lane], outcome[lane]);
      hc.head = (hc.head + rt_lanes) % hc.size;
      hc.count -= rt_lanes;
    }

    if (r.valid && !r.all) {
      // Replay length by the snapshot rule on the head of the next cycle, in
      // which the base is loaded
      const int k = hc.global(r.local);
      const int group = k & ~(SNAP_INTERVAL - 1);
      const int head = hc.global(hc.head);
      const int head_old = hc.global(head_before);
      const bool from_replica = group < head && head <= k;
      const bool from_replica_before = group < head_old && head_old <= k;
      const int replayed = k - (from_replica ? head : group) + 1;
      const int pos = k - group;
      if (from_replica) {
        cov_.base_replica++;
        cov_.pos_replica[size_t(pos)]++;
        if (hc.wraps > 0) cov_.base_replica_wrapped++;
      } else {
        cov_.base_snapshot++;
        cov_.pos_snapshot[size_t(pos)]++;
        if (hc.ftq[size_t(group - hc.base)].lane == 1) cov_.snap_lane1_used++;
      }
      if (from_replica != from_replica_before) {
        cov_.base_head_moved++;
        if (rt_lanes == 2) cov_.base_head_moved_pair++;
      }
      if (replayed == SNAP_INTERVAL) cov_.replay_max++;

      hc.steps_left = (replayed + 1) / 2;
      hc.base_next = true;
      hc.spec_known = false;
      hc.final_known = false;
    }

    if (r.valid && r.all) {
      cov_.flush_alls++;
      if (retire) cov_.flush_with_retire++;
      hc.target = hc.rep;
      hc.count = 0;
      hc.steps_left = 1;
      hc.base_next = true;
      hc.spec_known = false;
      hc.final_known = false;
      hc.pc_valid = true;
    }

    if (r.valid) {
      if (p1_ && p1_->hart == hart) p1_.reset();
      if (p2_ && p2_->hart == hart) p2_.reset();
      if (p3_ && p3_->hart == hart) p3_.reset();
      hc.park.reset();
      hc.after_redirect = true;
      hc.after_override = false;
    }

    if (!r.valid && busy[hart]) {
      hc.steps_left--;
      complete[hart] = (hc.steps_left == 0);
    }
  }

  if (cmt_hart >= 0) {
    HartCtx& hc = hc_[cmt_hart];
    for (int lane = 0; lane < cmt_lanes; lane++) {
      const int local = (cmt_local + lane) % hc.size;
      FtqEntry& entry = hc.ftq[size_t(local)];
      entry.blk = cmt_blk[lane];
      entry.role = cmt_pair ? (lane == 0 ? ROLE_FIRST : ROLE_SECOND) : ROLE_ALONE;
      entry.lane = lane;
      int end = 15;
      for (int slot = 1; slot >= 0; slot--) {
        const Slot& s = cmt_blk[lane].slot[slot];
        if (s.valid && s.reach && s.taken) end = s.off;
      }
      entry.end = end;
      hc.count++;
      if (local == hc.size - 1) hc.wraps++;
      update_block(hc.fin, cmt_blk[lane], true);
    }
  }

  if (override_p3) {
    // H_final before the pair, updated by every lane the pair commits
    HartCtx& hc = hc_[h3];
    State loaded = final_before[h3];
    update_block(loaded, p3_->lane[0].final_blk, false);
    if (!a_fails && b_fails) update_block(loaded, p3_->lane[1].final_blk, false);
    hc.spec.ghist = loaded.ghist;
    hc.spec.path = loaded.path;
    hc.spec.stack = loaded.stack;
  }
  if (p1_ && !p1_killed && !p1_->blank) {
    HartCtx& hc = hc_[p1_->hart];
    update_block(hc.spec, p1_->lane[0].p1_blk, false);
    if (p1_->has_b && !p1_->disc_b) update_block(hc.spec, p1_->lane[1].p1_blk, false);
  }

  for (int hart = 0; hart < 2; hart++) {
    HartCtx& hc = hc_[hart];
    if (complete[hart]) {
      hc.fin = hc.target;
      hc.spec = hc.target;
      hc.spec_known = true;
      hc.final_known = true;
    }
    bool full_stack = true;
    for (const auto& e : hc.fin.stack) full_stack = full_stack && e.valid;
    if (full_stack && hc.final_known) cov_.stack_full++;
  }

  if (trace_) {
    std::printf("cycle %ld: rd %d/%d all %d/%d k %d/%d | rt h%d x%d | cmt h%d x%d idx %d | p3 h%d ovr %d a%d b%d"
                " | p1 %d killed %d\n",
                now, rd[0].valid, rd[1].valid, rd[0].all, rd[1].all, hc_[0].global(rd[0].local),
                hc_[1].active ? hc_[1].global(rd[1].local) : 0, rt_hart, rt_lanes, cmt_hart, cmt_lanes,
                cmt_hart >= 0 ? hc_[cmt_hart].global(cmt_local) : -1, h3, override_p3, a_fails, b_fails, bool(p1_),
                p1_killed);
  }

  // --------------------------------------------------------------------------
  // Edge and state checks
  // --------------------------------------------------------------------------

  hart_p2_ = d.pipe_hart_p1;
  d.clk = 1;
  d.eval();

  for (int hart = 0; hart < 2; hart++) {
    HartCtx& hc = hc_[hart];
    check_state(now, "replica", hart, root->akb_hist__DOT__hist_rep_q, hc.rep);
    check_counts(now, "replica", hart, root->akb_hist__DOT__hist_rep_cnt_q, hc.rep);
    if (hc.final_known) {
      check_state(now, "H_final", hart, root->akb_hist__DOT__hist_final_q, hc.fin);
      check_counts(now, "H_final", hart, root->akb_hist__DOT__hist_final_cnt_q, hc.fin);
    }
    if (hc.spec_known) check_state(now, "H_spec", hart, root->akb_hist__DOT__hist_spec_q, hc.spec);
  }

  // --------------------------------------------------------------------------
  // Pipeline advance and P0 issue
  // --------------------------------------------------------------------------

  bool p1_override[2] = {false, false};
  if (override_p3) {
    if (p1_ && p1_->hart == h3) p1_.reset();
    if (p2_ && p2_->hart == h3) p2_.reset();
    hc_[h3].after_override = true;
  }
  if (p1_ && !p1_killed && p1_->has_b && p1_->disc_b) {
    // P1 overrides at A, so B leaves and P0 of the hart is killed
    p1_->has_b = false;
    p1_override[p1_->hart] = true;
    hc_[p1_->hart].after_override = true;
  }
  p3_ = p2_;
  p2_ = p1_;
  p1_.reset();

  int order[2] = {0, 1};
  if (chance(50)) std::swap(order[0], order[1]);
  for (int turn = 0; turn < 2 && !p1_; turn++) {
    const int hart = order[turn];
    HartCtx& hc = hc_[hart];
    const HartCtx& other = hc_[1 - hart];
    if (!hc.active || !hc.pc_valid || rd[hart].valid || waiting[hart] || (override_p3 && h3 == hart) ||
        p1_override[hart] || hc.park)
      continue;
    if (other.active && other.park && other.count < other.size) continue;
    int in_flight = hc.park ? 1 : 0;
    for (const auto* stage : {&p2_, &p3_}) {
      if (*stage && (*stage)->hart == hart) in_flight += (*stage)->has_b ? 2 : 1;
    }
    const int free_entries = hc.size - hc.count;
    // The testbench only needs room at commit, so it allows B one entry
    // earlier than the pair credit rule does, to give small FTQs pairs.
    const bool restart = hc.after_redirect || hc.after_override;
    const bool credit = hc.after_redirect || free_entries > in_flight;
    if (!credit || !chance(85)) continue;
    const bool pair_credit = !restart && free_entries >= in_flight + 2;
    p1_ = make_pair(hart, restart || !pair_credit || chance(35));
    p1_->restart = hc.after_redirect;
    hc.after_redirect = false;
    hc.after_override = false;
  }

  return errors_ == 0;
}

// ============================================================================
// Run
// ============================================================================

bool HistTb::run() {
  Vakb_hist& d = *top_;
  const long reset_at = cycles_ / 2;

  for (int phase = 0; phase < 2; phase++) {
    // Reset, released with traffic in its first cycle
    reset_model();
    drive_idle();
    d.rst_n = 0;
    for (int tick = 0; tick < 3; tick++) {
      d.clk = 0;
      d.eval();
      d.clk = 1;
      d.eval();
    }
    d.rst_n = 1;
    cov_.resets++;

    const long first = phase == 0 ? 0 : reset_at;
    const long last = phase == 0 ? reset_at : cycles_;
    for (long now = first; now < last; now++) {
      if (!cycle(now)) break;
    }
    if (errors_) break;
  }

  std::printf("repairs %ld (snapshot %ld, replica %ld, replica after wrap %ld, whole group %ld)\n", cov_.repairs,
              cov_.base_snapshot, cov_.base_replica, cov_.base_replica_wrapped, cov_.replay_max);
  std::printf("base rule changed by a retire in the accepting cycle %ld (two lanes %ld), "
              "retires in the base cycle %ld\n",
              cov_.base_head_moved, cov_.base_head_moved_pair, cov_.retire_at_base);
  std::printf("full-FTQ redirects %ld, restarts %ld, flush-alls %ld (with retire %ld), parks %ld (overriding %ld)\n",
              cov_.full_redirect, cov_.restarts, cov_.flush_alls, cov_.flush_with_retire, cov_.parks,
              cov_.park_overrides);
  std::printf("pairs in P1 %ld, B discarded in P1 %ld, pairs committed %ld, P3 overrides at A %ld (B discarded %ld), "
              "at B %ld\n",
              cov_.pairs_p1, cov_.disc_b_p1, cov_.pairs_committed, cov_.override_a, cov_.override_a_disc_b,
              cov_.override_b);
  std::printf("two-lane retires %ld (across the wrap %ld), SECOND retired alone %ld, lane 1 snapshots used %ld\n",
              cov_.retire_pairs, cov_.retire_pair_wrap, cov_.second_alone, cov_.snap_lane1_used);
  std::printf("killed P1 pairs %ld, full-stack cycles %ld, evicted entries restored %ld, redirects of both harts %ld, "
              "both harts repairing %ld\n",
              cov_.killed_p1, cov_.stack_full, cov_.evicted_restored, cov_.both_redirect, cov_.both_repairing);

  // Every listed case must have been reached
  struct Need {
    std::string name;
    long value;
  };
  std::vector<Need> needs = {
      {"repair from a snapshot", cov_.base_snapshot},
      {"repair from the replica", cov_.base_replica},
      {"repair from the replica after a wrap", cov_.base_replica_wrapped},
      {"base rule changed by a retire in the accepting cycle", cov_.base_head_moved},
      {"retire in the cycle the base is loaded", cov_.retire_at_base},
      {"replay of a whole snapshot group", cov_.replay_max},
      {"redirect with a full FTQ", cov_.full_redirect},
      {"repair restarted", cov_.restarts},
      {"flush-all with a retire", cov_.flush_with_retire},
      {"park register", cov_.parks},
      {"P3 override of a parked block", cov_.park_overrides},
      {"pair in P1", cov_.pairs_p1},
      {"B discarded in P1", cov_.disc_b_p1},
      {"pair committed", cov_.pairs_committed},
      {"P3 override at A", cov_.override_a},
      {"P3 override at A discarding B", cov_.override_a_disc_b},
      {"P3 override at B", cov_.override_b},
      {"two-lane retire", cov_.retire_pairs},
      {"two-lane retire across the wrap", cov_.retire_pair_wrap},
      {"SECOND retired alone", cov_.second_alone},
      {"repair from a snapshot taken at lane 1", cov_.snap_lane1_used},
      {"killed P1 pair", cov_.killed_p1},
      {"full recency stack", cov_.stack_full},
      {"evicted entry restored", cov_.evicted_restored},
      {"corrector rows of B in P1", cov_.sc_rows_b_p1},
      {"corrector rows of lane 1 after lane 0 shifted the history", cov_.sc_rows_b_rt_shifted},
  };
  // A two-lane retire moves the head past a group start with entry k still
  // held only when the hart owns more than one group
  if (hc_[0].size > SNAP_INTERVAL)
    needs.push_back({"base rule changed by a two-lane retire", cov_.base_head_moved_pair});
  if (harts_ == 2) {
    needs.push_back({"redirects of both harts in one cycle", cov_.both_redirect});
    needs.push_back({"both harts repairing", cov_.both_repairing});
  }
  for (int pos = 0; pos < SNAP_INTERVAL; pos++) {
    const std::string at = " at group position " + std::to_string(pos);
    needs.push_back({"repair from a snapshot" + at, cov_.pos_snapshot[size_t(pos)]});
    if (pos > 0) needs.push_back({"repair from the replica" + at, cov_.pos_replica[size_t(pos)]});
  }
  for (const auto& need : needs) {
    if (need.value == 0) {
      std::printf("ERROR case not reached: %s\n", need.name.c_str());
      errors_++;
    }
  }
  return errors_ == 0;
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  int harts = 1;
  long cycles = 100000;
  for (int arg = 1; arg < argc; arg++) {
    if (!std::strncmp(argv[arg], "+seed=", 6)) seed = std::strtoull(argv[arg] + 6, nullptr, 10);
    if (!std::strncmp(argv[arg], "+harts=", 7)) harts = std::atoi(argv[arg] + 7) == 2 ? 2 : 1;
    if (!std::strncmp(argv[arg], "+cycles=", 8)) cycles = std::atol(argv[arg] + 8);
  }
  std::printf("test-hist FTQ %d RS %d SNAP %d seed %" PRIu64 " harts %d cycles %ld\n", FTQ_DEPTH, RS_DEPTH,
              SNAP_INTERVAL, seed, harts, cycles);
  HistTb tb(seed, harts, cycles);
  for (int arg = 1; arg < argc; arg++) {
    if (!std::strcmp(argv[arg], "+trace")) tb.trace_ = true;
  }
  const bool ok = tb.run();
#if VM_COVERAGE
  Verilated::threadContextp()->coveragep()->write();
#endif
  std::printf("test-hist seed %" PRIu64 ": %d passed, %d failed\n", seed, ok ? 1 : 0, ok ? 0 : 1);
  return ok ? 0 : 1;
}
