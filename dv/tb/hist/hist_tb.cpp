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
constexpr int kCeW = 336;
constexpr int kCeBlank = 0;
constexpr int kCePc = 6;
constexpr int kCeSlot = 264;
constexpr int kCsW = 36;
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
constexpr uint64_t kPcMask = (uint64_t(1) << 47) - 1;

// ============================================================================
// Bit access on Verilator values
// ============================================================================

inline uint32_t word_of(uint8_t value, int index) { return index == 0 ? value : 0; }
inline uint32_t word_of(uint16_t value, int index) { return index == 0 ? value : 0; }
inline uint32_t word_of(uint32_t value, int index) { return index == 0 ? value : 0; }
inline uint32_t word_of(uint64_t value, int index) {
  return index < 2 ? uint32_t(value >> (32 * index)) : 0;
}
template <std::size_t N>
inline uint32_t word_of(const VlWide<N>& value, int index) {
  return index < int(N) ? value[size_t(index)] : 0;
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

template <std::size_t N>
void set_bits(VlWide<N>& target, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    const int pos = lsb + bit;
    const uint32_t mask = uint32_t(1) << (pos % 32);
    if ((value >> bit) & 1) {
      target[size_t(pos / 32)] |= mask;
    } else {
      target[size_t(pos / 32)] &= ~mask;
    }
  }
}

// ============================================================================
// Testbench
// ============================================================================

struct Flight {
  Block final_blk;
  Block p1_blk;
  bool override_p3 = false;
};

struct FtqEntry {
  Block blk;
  int end = 15;
};

struct Region {
  uint64_t pc = 0;
  Slot slot[2];
  int bias[2] = {50, 50};
};

struct Coverage {
  long repairs = 0;
  long base_snapshot = 0;
  long base_replica = 0;
  long base_replica_wrapped = 0;
  long base_head_moved = 0;
  long retire_at_base = 0;
  long replay_max = 0;
  long full_redirect = 0;
  long restarts = 0;
  long flush_alls = 0;
  long flush_with_retire = 0;
  long evicted_restored = 0;
  long stack_full = 0;
  long parks = 0;
  long overrides = 0;
  long killed_p1 = 0;
  long resets = 0;
};

class HistTb {
 public:
  HistTb(uint64_t seed, int hart, long cycles)
      : rng_(seed), hart_(hart), cycles_(cycles), spec_(RS_DEPTH), final_(RS_DEPTH), rep_(RS_DEPTH),
        target_(RS_DEPTH), ftq_(FTQ_DEPTH) {
    top_ = std::make_unique<Vakb_hist>();
    key_[0] = uint32_t(rng_());
    key_[1] = uint32_t(rng_());
    make_regions();
  }

  bool run();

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
  Flight make_block();
  void reset_model();
  void drive_idle();
  void drive_ce(VlWide<11>& port, const Block& blk);
  bool cycle(long now);

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  void fail(long now, const char* what);
  void check_state(long now, const char* name, const VlWide<(2 * kHstW + 31) / 32>& dut, const State& model);
  void check_counts(long now, const char* name, const VlWide<40>& dut, const State& model);
  void check_other_hart(long now);
  void check_p1(long now, const Flight& flight);
  void check_rt(long now, const Block& blk);

  std::mt19937_64 rng_;
  int hart_;
  long cycles_;
  std::unique_ptr<Vakb_hist> top_;
  uint32_t key_[2];
  std::vector<Region> regions_;

  // Reference state
  State spec_;
  State final_;
  State rep_;
  bool spec_known_ = true;
  bool final_known_ = true;

  // Repair in progress, counted in cycles that the hart still repairs
  int steps_left_ = 0;
  bool base_next_ = false;
  State target_;

  // FTQ of the hart
  std::vector<FtqEntry> ftq_;
  int head_ = 0;
  int count_ = 0;
  long wraps_ = 0;

  // Pipeline of the hart
  std::optional<Flight> p1_;
  std::optional<Flight> p2_;
  std::optional<Flight> p3_;
  std::optional<Flight> park_;
  bool pc_valid_ = false;
  bool first_after_redirect_ = false;
  long stall_until_ = 0;

  Coverage cov_;
  long errors_ = 0;

 public:
  bool trace_ = false;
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
    regions_.push_back(region);
  }
}

Flight HistTb::make_block() {
  const Region& region = regions_[size_t(pick(0, int(regions_.size()) - 1))];
  Flight flight;
  Block& blk = flight.final_blk;
  blk.pc = region.pc;
  blk.blank = chance(4);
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
      flight.override_p3 = true;
  }
  return flight;
}

void HistTb::reset_model() {
  spec_ = State(RS_DEPTH);
  final_ = State(RS_DEPTH);
  rep_ = State(RS_DEPTH);
  spec_known_ = true;
  final_known_ = true;
  steps_left_ = 0;
  base_next_ = false;
  head_ = 0;
  count_ = 0;
  p1_.reset();
  p2_.reset();
  p3_.reset();
  park_.reset();
  pc_valid_ = false;
  first_after_redirect_ = false;
}

void HistTb::drive_ce(VlWide<11>& port, const Block& blk) {
  for (int word = 0; word < 11; word++) port[size_t(word)] = uint32_t(rng_());
  set_bits(port, kCeBlank, 1, blk.blank);
  set_bits(port, kCePc, 47, blk.pc);
  for (int slot = 0; slot < 2; slot++) {
    const Slot& s = blk.slot[slot];
    const int lsb = kCeSlot + slot * kCsW;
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
  d.ctl_two_hart = 0;
  d.pipe_valid_p1 = 0;
  d.pipe_hart_p1 = uint8_t(rng_() & 1);
  d.pipe_pc_p1 = rng_() & kPcMask;
  d.pipe_blank_p1 = 0;
  d.pipe_slot_valid_p1 = uint8_t(rng_() & 3);
  d.pipe_slot_off_p1 = uint8_t(rng_());
  d.pipe_slot_type_p1 = uint8_t(rng_() & 0x3f);
  d.pipe_reach_p1 = uint8_t(rng_() & 3);
  d.pipe_taken_p1 = uint8_t(rng_() & 3);
  d.bfn_status_p1 = uint8_t(rng_() & 15);
  d.pipe_hart_p3 = uint8_t(rng_() & 1);
  d.loop_id_p3 = uint16_t(rng_() & 0xfff);
  d.pipe_p3_override = 0;
  for (int word = 0; word < 11; word++) {
    d.pipe_blk_p3[size_t(word)] = uint32_t(rng_());
    d.pipe_cmt_entry[size_t(word)] = uint32_t(rng_());
    d.ftq_rt_entry[size_t(word)] = uint32_t(rng_());
  }
  d.pipe_cmt_valid = 0;
  d.pipe_cmt_hart = uint8_t(rng_() & 1);
  d.pipe_cmt_idx = uint8_t(rng_() % FTQ_DEPTH);
  d.ftq_head_idx = uint16_t((hart_ ? head_ << 6 : head_) & 0xfff);
  d.ftq_rd_valid_rd = 0;
  d.ftq_rd_all_rd = uint8_t(rng_() & 3);
  d.ftq_rd_idx_rd = uint16_t(rng_() & 0xfff);
  d.ftq_rd_off_rd = uint8_t(rng_());
  d.ftq_rd_taken_rd = uint8_t(rng_() & 3);
  d.ftq_rd_type_rd = uint8_t(rng_() & 0x3f);
  d.ftq_rt_valid = 0;
  d.ftq_rt_hart = uint8_t(rng_() & 1);
  d.ftq_rt_idx = uint8_t(rng_() % FTQ_DEPTH);
  d.ftq_rt_outcome = uint8_t(rng_() & 15);
}

// ============================================================================
// Checks
// ============================================================================

void HistTb::fail(long now, const char* what) {
  errors_++;
  if (errors_ <= 10) std::printf("ERROR cycle %ld: %s\n", now, what);
}

void HistTb::check_state(long now, const char* name, const VlWide<(2 * kHstW + 31) / 32>& dut,
                         const State& model) {
  const int base = hart_ * kHstW;
  char text[256];
  const uint64_t ghist = get_bits(dut, base, kGhistBits);
  const uint64_t path = get_bits(dut, base + kGhistBits, kPathBits);
  if (ghist != model.ghist || path != model.path) {
    std::snprintf(text, sizeof(text), "%s global %04" PRIx64 " path %08" PRIx64 ", expected %04x %08x", name,
                  ghist, path, model.ghist, model.path);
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
      std::snprintf(text, sizeof(text), "%s depth %d entry %06" PRIx64 ", expected %06" PRIx64, name, depth + 1,
                    got, packed);
      fail(now, text);
      return;
    }
  }
}

void HistTb::check_counts(long now, const char* name, const VlWide<40>& dut, const State& model) {
  for (int entry = 0; entry < kLoopEntries; entry++) {
    const uint64_t got = get_bits(dut, (hart_ * kLoopEntries + entry) * kCntW, kCntW);
    if (got != model.count[size_t(entry)]) {
      char text[160];
      std::snprintf(text, sizeof(text), "%s count %d is %" PRIu64 ", expected %u", name, entry, got,
                    model.count[size_t(entry)]);
      fail(now, text);
      return;
    }
  }
}

void HistTb::check_other_hart(long now) {
  auto* root = top_->rootp;
  const int other = 1 - hart_;
  for (int bit = 0; bit < kHstW; bit += 32) {
    const int width = std::min(32, kHstW - bit);
    if (get_bits(root->akb_hist__DOT__hist_spec_q, other * kHstW + bit, width) ||
        get_bits(root->akb_hist__DOT__hist_final_q, other * kHstW + bit, width) ||
        get_bits(root->akb_hist__DOT__hist_rep_q, other * kHstW + bit, width)) {
      fail(now, "state of the idle hart changed");
      return;
    }
  }
  if (top_->hist_repairing & (1 << other)) fail(now, "idle hart repairing");
}

void HistTb::check_p1(long now, const Flight& flight) {
  Vakb_hist& d = *top_;
  const uint8_t w2d = w2d_row(flight.p1_blk.pc, key_[hart_], hart_);
  if (d.hist_ghist_p1 != (spec_.ghist & 0x7ff)) fail(now, "hist_ghist_p1");
  if (d.hist_path_p1 != spec_.path) fail(now, "hist_path_p1");
  for (int depth = 0; depth < RS_DEPTH; depth++) {
    const Entry& entry = spec_.stack[size_t(depth)];
    if (get_bits(d.hist_rs_valid_p1, depth, 1) != entry.valid) fail(now, "hist_rs_valid_p1");
    if (get_bits(d.hist_rs_out_p1, depth, 1) != entry.out) fail(now, "hist_rs_out_p1");
    if (get_bits(d.hist_w1d_row_p1, depth * 8, 8) != w1d_row(w2d, entry, depth + 1, spec_.path))
      fail(now, "hist_w1d_row_p1");
  }
}

void HistTb::check_rt(long now, const Block& blk) {
  Vakb_hist& d = *top_;
  const uint8_t w2d = w2d_row(blk.pc, key_[hart_], hart_);
  if (d.hist_ghist_rt != (rep_.ghist & 0x7ff)) fail(now, "hist_ghist_rt");
  if (d.hist_path_rt != rep_.path) fail(now, "hist_path_rt");
  for (int depth = 0; depth < RS_DEPTH; depth++) {
    const Entry& entry = rep_.stack[size_t(depth)];
    if (get_bits(d.hist_rs_valid_rt, depth, 1) != entry.valid) fail(now, "hist_rs_valid_rt");
    if (get_bits(d.hist_rs_out_rt, depth, 1) != entry.out) fail(now, "hist_rs_out_rt");
    if (get_bits(d.hist_w1d_row_rt, depth * 8, 8) != w1d_row(w2d, entry, depth + 1, rep_.path))
      fail(now, "hist_w1d_row_rt");
  }
  for (int slot = 0; slot < 2; slot++) {
    if (get_bits(d.hist_loop_cnt_rt, slot * kCntW, kCntW) != rep_.count[size_t(blk.slot[slot].lid)])
      fail(now, "hist_loop_cnt_rt");
  }
}

// ============================================================================
// One clock cycle
// ============================================================================

bool HistTb::cycle(long now) {
  Vakb_hist& d = *top_;
  auto* root = d.rootp;
  char text[200];
  drive_idle();

  const bool busy = steps_left_ > 0;
  // The hart may issue in the cycle of its last replay step
  const bool waiting = steps_left_ > 1;
  const bool stalled = now < stall_until_;
  if (!stalled && chance(1)) stall_until_ = now + pick(20, 400);

  // --------------------------------------------------------------------------
  // Redirect
  // --------------------------------------------------------------------------

  bool redirect = false;
  bool flush_all = false;
  int rd_idx = 0;
  int rd_off = 0;
  int rd_type = BR_NONE;
  bool rd_taken = false;
  if (!pc_valid_) {
    redirect = true;
    flush_all = true;
  } else if (chance(1)) {
    redirect = true;
    flush_all = true;
  } else if (count_ > 0 && chance(stalled ? 6 : 4)) {
    redirect = true;
    const int roll = pick(0, 99);
    const int age = roll < 30 ? count_ - 1 : (roll < 45 ? 0 : pick(0, count_ - 1));
    rd_idx = (head_ + age) % FTQ_DEPTH;
    FtqEntry& entry = ftq_[size_t(rd_idx)];
    const int start = int(entry.blk.pc & 15);
    rd_off = pick(start, std::max(start, entry.end));
    int at = -1;
    for (int slot = 0; slot < 2; slot++) {
      if (entry.blk.slot[slot].valid && entry.blk.slot[slot].off == rd_off) at = slot;
    }
    if (at >= 0 && entry.blk.slot[at].not_branch) {
      // An instruction found to be no branch stays no branch
      rd_type = BR_NONE;
    } else if (at >= 0) {
      rd_type = chance(15) ? BR_NONE : entry.blk.slot[at].type;
    } else {
      rd_type = chance(50) ? BR_NONE : pick(BR_COND, BR_ICALL);
    }
    rd_taken = (rd_type == BR_COND) ? chance(50) : (rd_type != BR_NONE);
  }

  // --------------------------------------------------------------------------
  // Retire of the head
  // --------------------------------------------------------------------------

  bool retire = false;
  if (count_ > 0 && chance(stalled ? 2 : 55)) {
    retire = !(redirect && !flush_all && rd_idx == head_);
  }
  int outcome[2] = {OUT_UNREACHED, OUT_UNREACHED};
  Block retired;
  if (retire) {
    retired = ftq_[size_t(head_)].blk;
    for (int slot = 0; slot < 2; slot++) {
      const Slot& s = retired.slot[slot];
      if (retired.blank || !s.valid) {
        outcome[slot] = OUT_UNREACHED;
      } else if (s.not_branch) {
        outcome[slot] = OUT_NOT_BRANCH;
      } else if (s.reach) {
        outcome[slot] = s.taken ? OUT_TAKEN : OUT_NOT_TAKEN;
      } else {
        outcome[slot] = OUT_UNREACHED;
      }
    }
    d.ftq_rt_valid = 1;
    d.ftq_rt_hart = uint8_t(hart_);
    d.ftq_rt_idx = uint8_t(head_);
    d.ftq_rt_outcome = uint8_t(outcome[0] | (outcome[1] << 2));
    drive_ce(d.ftq_rt_entry, retired);
  }

  // --------------------------------------------------------------------------
  // P3, park register and commit
  // --------------------------------------------------------------------------

  bool override_p3 = false;
  std::optional<Flight> commit;
  if (!redirect) {
    if (park_ && count_ < FTQ_DEPTH) {
      commit = park_;
      park_.reset();
    } else if (p3_) {
      override_p3 = p3_->override_p3 && !p3_->final_blk.blank;
      if (count_ < FTQ_DEPTH) {
        commit = p3_;
      } else {
        park_ = p3_;
        cov_.parks++;
      }
    }
  }
  if (p3_) {
    d.pipe_hart_p3 = uint8_t(hart_);
    drive_ce(d.pipe_blk_p3, p3_->final_blk);
    // A redirect kills the P3 block, and the unit must ignore its override
    d.pipe_p3_override = (p3_->override_p3 && !p3_->final_blk.blank && (redirect ? chance(50) : true)) ? 1 : 0;
  }
  if (override_p3) cov_.overrides++;
  const int tail = (head_ + count_) % FTQ_DEPTH;
  if (commit) {
    d.pipe_cmt_valid = 1;
    d.pipe_cmt_hart = uint8_t(hart_);
    d.pipe_cmt_idx = uint8_t(tail);
    drive_ce(d.pipe_cmt_entry, commit->final_blk);
  }

  // --------------------------------------------------------------------------
  // P1 block, driven even when this cycle kills it
  // --------------------------------------------------------------------------

  const bool p1_killed = redirect || override_p3;
  if (p1_) {
    const Block& blk = p1_->p1_blk;
    d.pipe_valid_p1 = 1;
    d.pipe_hart_p1 = uint8_t(hart_);
    d.pipe_pc_p1 = blk.pc;
    d.pipe_blank_p1 = blk.blank;
    uint8_t valid = 0, reach = 0, taken = 0, status = 0;
    uint8_t offsets = 0, types = 0;
    for (int slot = 0; slot < 2; slot++) {
      const Slot& s = blk.slot[slot];
      valid |= uint8_t(s.valid << slot);
      reach |= uint8_t(s.reach << slot);
      taken |= uint8_t(s.taken << slot);
      status |= uint8_t(s.stat << (2 * slot));
      offsets |= uint8_t(s.off << (4 * slot));
      types |= uint8_t(s.type << (3 * slot));
    }
    d.pipe_slot_valid_p1 = valid;
    d.pipe_reach_p1 = reach;
    d.pipe_taken_p1 = taken;
    d.bfn_status_p1 = status;
    d.pipe_slot_off_p1 = offsets;
    d.pipe_slot_type_p1 = types;
    if (p1_killed) cov_.killed_p1++;
  }

  // --------------------------------------------------------------------------
  // Redirect port
  // --------------------------------------------------------------------------

  if (redirect) {
    d.ftq_rd_valid_rd = uint8_t(1 << hart_);
    d.ftq_rd_all_rd = uint8_t((flush_all ? 1 : 0) << hart_);
    if (!flush_all) {
      d.ftq_rd_idx_rd = uint16_t((d.ftq_rd_idx_rd & ~(0x3f << (6 * hart_))) | (rd_idx << (6 * hart_)));
      d.ftq_rd_off_rd = uint8_t((d.ftq_rd_off_rd & ~(0xf << (4 * hart_))) | (rd_off << (4 * hart_)));
      d.ftq_rd_taken_rd = uint8_t((d.ftq_rd_taken_rd & ~(1 << hart_)) | (int(rd_taken) << hart_));
      d.ftq_rd_type_rd = uint8_t((d.ftq_rd_type_rd & ~(7 << (3 * hart_))) | (rd_type << (3 * hart_)));
    }
  }

  // --------------------------------------------------------------------------
  // Outputs before the edge
  // --------------------------------------------------------------------------

  d.clk = 0;
  d.eval();

  const bool repairing = (d.hist_repairing >> hart_) & 1;
  if (repairing != waiting) {
    std::snprintf(text, sizeof(text), "hist_repairing %d, expected %d", repairing, waiting);
    fail(now, text);
  }
  if (((d.hist_events >> kEvRepairCycle) & 1) != ((d.hist_repairing != 0) ? 1u : 0u) ||
      (d.hist_events & ~(1u << kEvRepairCycle)) != 0)
    fail(now, "hist_events");
  if (p1_ && spec_known_) check_p1(now, *p1_);
  if (retire) check_rt(now, retired);
  if (final_known_) {
    for (int slot = 0; slot < 2; slot++) {
      const int id = (d.loop_id_p3 >> (6 * slot)) & 0x3f;
      const uint64_t expect = (d.pipe_hart_p3 == hart_) ? final_.count[size_t(id)] : 0;
      if (get_bits(d.hist_loop_cnt_p3, slot * kCntW, kCntW) != expect) fail(now, "hist_loop_cnt_p3");
    }
  }

  // --------------------------------------------------------------------------
  // Reference update
  // --------------------------------------------------------------------------

  const State rep_before = rep_;
  const State final_before = final_;
  bool complete = false;

  const bool base_cycle = base_next_;
  base_next_ = false;
  if (base_cycle && retire) cov_.retire_at_base++;

  if (redirect && !flush_all) {
    cov_.repairs++;
    if (busy) cov_.restarts++;
    if (count_ == FTQ_DEPTH) cov_.full_redirect++;

    // Correct entry k and drop the younger entries
    FtqEntry& entry = ftq_[size_t(rd_idx)];
    for (int slot = 0; slot < 2; slot++) {
      Slot& s = entry.blk.slot[slot];
      if (!s.valid) continue;
      if (s.off > rd_off) {
        s.reach = false;
      } else if (s.off == rd_off) {
        if (rd_type == BR_NONE) {
          s.reach = false;
          s.not_branch = true;
        } else {
          s.reach = true;
          s.taken = rd_taken;
        }
      }
    }
    entry.end = rd_off;
    count_ = (rd_idx - head_ + FTQ_DEPTH) % FTQ_DEPTH + 1;

    // Expected result: the replica before this retire and every held entry up to k
    target_ = rep_before;
    for (int age = 0; age < count_; age++) update_block(target_, ftq_[size_t((head_ + age) % FTQ_DEPTH)].blk, true);

    // An evicted entry that the repair must bring back
    if (spec_known_) {
      bool full = true;
      for (const auto& e : spec_.stack) full = full && e.valid;
      if (full) {
        for (const auto& e : target_.stack) {
          bool present = false;
          for (const auto& s : spec_.stack) present = present || (s.tag == e.tag);
          if (e.valid && !present) {
            cov_.evicted_restored++;
            break;
          }
        }
      }
    }

    if (trace_) {
      for (int age = 0; age < count_; age++) {
        const Block& b = ftq_[size_t((head_ + age) % FTQ_DEPTH)].blk;
        std::printf("  replay idx %d pc %012" PRIx64 " blank %d", (head_ + age) % FTQ_DEPTH, b.pc, b.blank);
        for (int slot = 0; slot < 2; slot++) {
          const Slot& x = b.slot[slot];
          std::printf(" | s%d v%d r%d t%d nb%d off %d type %d stat %d tag %03x", slot, x.valid, x.reach, x.taken,
                      x.not_branch, x.off, x.type, x.stat, rs_tag(slot_pc(b, slot)));
        }
        std::printf("\n");
      }
    }
  }

  const int head_before = head_;
  if (retire) {
    update_retired(rep_, retired, outcome);
    head_ = (head_ + 1) % FTQ_DEPTH;
    count_--;
  }

  if (redirect && !flush_all) {
    // Replay length by the snapshot rule on the head of the next cycle, in
    // which the base is loaded
    const int group = rd_idx & ~(SNAP_INTERVAL - 1);
    const bool from_replica = group < head_ && head_ <= rd_idx;
    const bool from_replica_before = group < head_before && head_before <= rd_idx;
    const int replayed = rd_idx - (from_replica ? head_ : group) + 1;
    if (from_replica) {
      cov_.base_replica++;
      if (wraps_ > 0) cov_.base_replica_wrapped++;
    } else {
      cov_.base_snapshot++;
    }
    if (from_replica != from_replica_before) cov_.base_head_moved++;
    if (replayed == SNAP_INTERVAL) cov_.replay_max++;

    steps_left_ = (replayed + 1) / 2;
    base_next_ = true;
    spec_known_ = false;
    final_known_ = false;
  }

  if (redirect && flush_all) {
    cov_.flush_alls++;
    if (retire) cov_.flush_with_retire++;
    target_ = rep_;
    count_ = 0;
    steps_left_ = 1;
    base_next_ = true;
    spec_known_ = false;
    final_known_ = false;
    pc_valid_ = true;
  }

  if (redirect) {
    p1_.reset();
    p2_.reset();
    p3_.reset();
    park_.reset();
    first_after_redirect_ = true;
  }

  if (!redirect && busy) {
    steps_left_--;
    complete = (steps_left_ == 0);
  }

  if (commit) {
    ftq_[size_t(tail)].blk = commit->final_blk;
    int end = 15;
    for (int slot = 1; slot >= 0; slot--) {
      const Slot& s = commit->final_blk.slot[slot];
      if (s.valid && s.reach && s.taken) end = s.off;
    }
    ftq_[size_t(tail)].end = end;
    count_++;
    if ((tail + 1) % FTQ_DEPTH == 0) wraps_++;
    update_block(final_, commit->final_blk, true);
  }

  if (!redirect && override_p3) {
    State loaded = final_before;
    update_block(loaded, p3_->final_blk, false);
    spec_.ghist = loaded.ghist;
    spec_.path = loaded.path;
    spec_.stack = loaded.stack;
  } else if (!p1_killed && p1_ && !p1_->p1_blk.blank) {
    update_block(spec_, p1_->p1_blk, false);
  }

  if (complete) {
    final_ = target_;
    spec_ = target_;
    spec_known_ = true;
    final_known_ = true;
  }

  bool full_stack = true;
  for (const auto& e : final_.stack) full_stack = full_stack && e.valid;
  if (full_stack && final_known_) cov_.stack_full++;

  if (trace_) {
    std::printf("cycle %ld: rd %d all %d k %d off %d type %d taken %d | rt %d | cmt %d idx %d | ovr %d | p1 %d killed %d | "
                "head %d count %d busy %d steps %d complete %d\n",
                now, redirect, flush_all, rd_idx, rd_off, rd_type, rd_taken, retire, bool(commit), tail, override_p3,
                bool(p1_), p1_killed, head_, count_, busy, steps_left_, complete);
  }

  // --------------------------------------------------------------------------
  // Edge and state checks
  // --------------------------------------------------------------------------

  d.clk = 1;
  d.eval();

  check_state(now, "replica", root->akb_hist__DOT__hist_rep_q, rep_);
  check_counts(now, "replica", root->akb_hist__DOT__hist_rep_cnt_q, rep_);
  if (final_known_) {
    check_state(now, "H_final", root->akb_hist__DOT__hist_final_q, final_);
    check_counts(now, "H_final", root->akb_hist__DOT__hist_final_cnt_q, final_);
  }
  if (spec_known_) check_state(now, "H_spec", root->akb_hist__DOT__hist_spec_q, spec_);
  check_other_hart(now);

  // --------------------------------------------------------------------------
  // Pipeline advance and P0 issue
  // --------------------------------------------------------------------------

  if (override_p3) {
    p1_.reset();
    p2_.reset();
  }
  p3_ = p2_;
  p2_ = p1_;
  p1_.reset();

  const int in_flight = (p2_ ? 1 : 0) + (p3_ ? 1 : 0) + (park_ ? 1 : 0);
  const int free_entries = FTQ_DEPTH - count_;
  const bool credit = first_after_redirect_ || (free_entries > in_flight + 1);
  const bool eligible = pc_valid_ && !redirect && !waiting && !override_p3 && !park_ && credit;
  if (eligible && chance(85)) {
    p1_ = make_block();
    first_after_redirect_ = false;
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
    drive_idle();
    d.rst_n = 0;
    for (int tick = 0; tick < 3; tick++) {
      d.clk = 0;
      d.eval();
      d.clk = 1;
      d.eval();
    }
    d.rst_n = 1;
    reset_model();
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
  std::printf("base rule changed by a retire in the accepting cycle %ld, retires in the base cycle %ld\n",
              cov_.base_head_moved, cov_.retire_at_base);
  std::printf("full-FTQ redirects %ld, restarts %ld, flush-alls %ld (with retire %ld), parks %ld\n",
              cov_.full_redirect, cov_.restarts, cov_.flush_alls, cov_.flush_with_retire, cov_.parks);
  std::printf("P3 overrides %ld, killed P1 blocks %ld, full-stack cycles %ld, evicted entries restored %ld\n",
              cov_.overrides, cov_.killed_p1, cov_.stack_full, cov_.evicted_restored);

  // Every listed case must have been reached
  struct Need {
    const char* name;
    long value;
  };
  const Need needs[] = {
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
      {"P3 override", cov_.overrides},
      {"killed P1 block", cov_.killed_p1},
      {"full recency stack", cov_.stack_full},
      {"evicted entry restored", cov_.evicted_restored},
  };
  for (const auto& need : needs) {
    if (need.value == 0) {
      std::printf("ERROR case not reached: %s\n", need.name);
      errors_++;
    }
  }
  return errors_ == 0;
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  int hart = 0;
  long cycles = 100000;
  for (int arg = 1; arg < argc; arg++) {
    if (!std::strncmp(argv[arg], "+seed=", 6)) seed = std::strtoull(argv[arg] + 6, nullptr, 10);
    if (!std::strncmp(argv[arg], "+hart=", 6)) hart = std::atoi(argv[arg] + 6) & 1;
    if (!std::strncmp(argv[arg], "+cycles=", 8)) cycles = std::atol(argv[arg] + 8);
  }
  std::printf("test-hist FTQ %d RS %d SNAP %d seed %" PRIu64 " hart %d cycles %ld\n", FTQ_DEPTH, RS_DEPTH,
              SNAP_INTERVAL, seed, hart, cycles);
  HistTb tb(seed, hart, cycles);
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
