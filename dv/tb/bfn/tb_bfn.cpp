// =============================================================================
// tb_bfn.cpp
// Self-checking testbench for the neural sum and direction
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <type_traits>

#include "Vakb_bfn.h"
#include "Vakb_bfn___024root.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#ifndef RS_DEPTH
#define RS_DEPTH 36
#endif

// -----------------------------------------------------------------------------
// Constants from the specification
// -----------------------------------------------------------------------------

static const int kRows = 256;
static const int kW1dWords = 64;
static const int kW1dLanes = 4;
static const int kLanes = 2;
static const int kSlots = 4;    // lane-major, lane l slot s at 2l+s
static const int kTerms2d = 12;
static const int kTerms = kTerms2d + RS_DEPTH;
static const int kWeightMin = -64;
static const int kWeightMax = 63;
static const int kSumMin = kWeightMin * kTerms;
static const int kSumMax = kWeightMax + (kWeightMax + 1) * (kTerms - 1);
static const int kThetaInit = 105;

enum Level { kBase = 0, kNeural = 1, kLoop = 2 };
enum Status { kUnseen = 0, kBiasedNt = 1, kBiasedT = 2, kNonBiased = 3 };
enum Source { kCounter = 0, kBiased = 1, kLoopSrc = 2, kNeuralSrc = 3 };
enum Branch { kNone = 0, kCond = 1 };

// -----------------------------------------------------------------------------
// Port access for scalar and wide signals
// -----------------------------------------------------------------------------

template <typename T>
static void put(T& port, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    const bool one = (value >> i) & 1;
    if constexpr (std::is_integral_v<T>) {
      const T mask = static_cast<T>(T(1) << bit);
      port = one ? static_cast<T>(port | mask) : static_cast<T>(port & ~mask);
    } else {
      const uint32_t mask = 1u << (bit % 32);
      port[bit / 32] = one ? (port[bit / 32] | mask) : (port[bit / 32] & ~mask);
    }
  }
}

template <typename T>
static uint64_t get(const T& port, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; i++) {
    const int bit = lsb + i;
    uint64_t one;
    if constexpr (std::is_integral_v<T>) {
      one = (static_cast<uint64_t>(port) >> bit) & 1;
    } else {
      one = (port[bit / 32] >> (bit % 32)) & 1;
    }
    value |= one << i;
  }
  return value;
}

static int sext7(uint64_t bits) {
  const int value = static_cast<int>(bits & 0x7f);
  return value >= 64 ? value - 128 : value;
}

static int sext13(uint64_t bits) {
  const int value = static_cast<int>(bits & 0x1fff);
  return value >= 4096 ? value - 8192 : value;
}

// -----------------------------------------------------------------------------
// Hashes, written from the specification's tables
// -----------------------------------------------------------------------------

static uint32_t key_fold8(uint32_t key) {
  return (key ^ (key >> 8) ^ (key >> 16) ^ (key >> 24)) & 0xff;
}

// Single-block row r to the pair form {r[7:1]^{6'b0,r[0]}, P[4]}
static uint32_t half_form(uint32_t row, uint64_t pc) {
  const uint32_t p4 = static_cast<uint32_t>((pc >> 4) & 1);
  const uint32_t upper = ((row >> 5) << 4) | (((row >> 1) & 7) << 1) | ((row ^ (row >> 4) ^ p4) & 1);
  return ((upper << 1) | p4) & 0xff;
}

static uint32_t bst_row(uint64_t pc, uint32_t key, int hart) {
  const uint64_t region = pc >> 4;
  uint32_t row = 0;
  for (int chunk = 0; chunk < 43; chunk += 8) {
    row ^= static_cast<uint32_t>(region >> chunk) & 0xff;
  }
  return half_form((row ^ key_fold8(key) ^ (static_cast<uint32_t>(hart) << 7)) & 0xff, pc);
}

static uint32_t w2d_row(uint64_t pc, uint32_t key, int hart) {
  uint32_t fold = 0;
  for (int chunk = 0; chunk < 47; chunk += 8) {
    fold ^= static_cast<uint32_t>(pc >> chunk) & 0xff;
  }
  return half_form((fold ^ key_fold8(key) ^ (static_cast<uint32_t>(hart) << 7)) & 0xff, pc);
}

static int w1d_word(int row) { return ((row >> 2) ^ (row & 3)) & 0x3f; }

static int w1d_lane(uint64_t pc) { return static_cast<int>((pc ^ (pc >> 2) ^ (pc >> 4) ^ (pc >> 6) ^ (pc >> 8)) & 3); }

static int half_of(uint64_t pc) { return static_cast<int>((pc >> 4) & 1); }

// -----------------------------------------------------------------------------
// Reference tables
// -----------------------------------------------------------------------------

struct Tables {
  uint32_t status[kRows];
  int w2d[kRows][2][kTerms2d];
  int w1d[RS_DEPTH][kW1dWords][kW1dLanes][2];
};

// Everything one cycle drives into the unit
struct Drive {
  int level = kNeural;
  uint32_t key[2] = {0, 0};
  bool sweep = false;
  int sweep_row = 0;

  bool valid_p0[kLanes] = {};
  int hart_p0 = 0;
  uint64_t pc_p0[kLanes] = {};
  bool blank_p0 = false;

  bool valid_p1[kLanes] = {};
  uint64_t pc_p1[kLanes] = {};
  bool blank_p1 = false;
  int off_p1[kSlots] = {};
  bool slot_valid_p1[kSlots] = {};
  int slot_type_p1[kSlots] = {};
  bool reach_p1[kSlots] = {};
  bool taken_p1[kSlots] = {};
  int w1d_row_p1[RS_DEPTH] = {};
  bool rs_valid_p1[RS_DEPTH] = {};
  bool rs_out_p1[RS_DEPTH] = {};
  bool ghist_p1[11] = {};

  int btb_dir_p3[kSlots] = {};
  int loop_use_p3[kSlots] = {};
  int loop_pred_p3[kSlots] = {};
  bool sc_en = true;
  int sc_sign_p3[2 * kSlots] = {};   // slot k, neural direction d at 2k+d
  int sc_conf_p3[2 * kSlots] = {};

  bool rd0_valid = false;
  bool bst_rvalid[kLanes] = {};
  int bst_row[kLanes] = {};
  bool rd1_valid = false;
  bool w2d_rvalid[kLanes] = {};
  int w2d_row[kLanes] = {};
  int w1d_word[RS_DEPTH] = {};

  bool bst_we[kLanes] = {};
  int bst_wrow[kLanes] = {};
  uint32_t bst_wdata[kLanes] = {};
  uint32_t bst_wmask[kLanes] = {};
  bool w2d_we[kLanes] = {};
  int w2d_wrow[kLanes] = {};
  int w2d_wdata[kLanes][2][kTerms2d] = {};
  bool w1d_we[RS_DEPTH] = {};
  int w1d_wword[RS_DEPTH] = {};
  int w1d_wdata[RS_DEPTH][kW1dLanes][2] = {};
  int w1d_wmask[RS_DEPTH] = {};
  bool theta_we = false;
  int theta = 0;
  int tc = 0;
};

// The P0 status read of one block now in P1
struct ReadP0 {
  bool read = false;
  uint32_t status = 0;
  int start = 0;
  int w2d_row = 0;
};

// Expected P3 outputs of one cycle
struct ExpectP3 {
  int status[kSlots] = {};
  int sum[kSlots] = {};
};

// -----------------------------------------------------------------------------
// Testbench
// -----------------------------------------------------------------------------

class Bench {
 public:
  Bench(uint64_t seed, bool verbose, int argc, char** argv)
      : rng_(seed), verbose_(verbose), ctx_(make_context(argc, argv)), dut_(new Vakb_bfn(ctx_.get())) {
    std::memset(&tables_, 0x55, sizeof(tables_));
  }

  ~Bench() { dut_->final(); }

  // The random start state and seed options must reach the bench's own
  // context before the model is built.
  static VerilatedContext* make_context(int argc, char** argv) {
    VerilatedContext* context = new VerilatedContext;
    context->commandArgs(argc, argv);
    return context;
  }

  int run();

#if VM_COVERAGE
  // The points belong to the bench's own context, which goes with the bench.
  // The file name is parsed into the default context.
  void write_coverage(const std::string& file) { ctx_->coveragep()->write(file); }
#endif

 private:
  // Random helpers
  uint64_t bits(int width) { return width >= 64 ? rng_() : (rng_() & ((uint64_t(1) << width) - 1)); }
  bool chance(int percent) { return static_cast<int>(rng_() % 100) < percent; }
  int weight() {
    const int pick = static_cast<int>(rng_() % 10);
    if (pick < 2) return kWeightMin;
    if (pick < 4) return kWeightMax;
    return sext7(bits(7));
  }
  int row_in_half(int half) { return static_cast<int>(bits(8) & ~1u) | half; }

  // B of a pair lies in the other half from A
  uint64_t pair_b(uint64_t pc_a) {
    const uint64_t pc = bits(47);
    return (pc & ~uint64_t(0x10)) | ((pc_a & 0x10) ^ 0x10);
  }

  // B moved onto A's row of the 1D words through its PC bits 9:8, which
  // keeps its start offset and half
  static uint64_t share_row(uint64_t pc_b, uint64_t pc_a) {
    const uint64_t rest = (pc_b ^ (pc_b >> 2) ^ (pc_b >> 4) ^ (pc_b >> 6)) & 3;
    return (pc_b & ~uint64_t(0x300)) | (((static_cast<uint64_t>(w1d_lane(pc_a)) ^ rest) & 3) << 8);
  }

  // Per-block weight use, public through bfn.vlt
  int neural_probe() const { return dut_->rootp->akb_bfn__DOT__bfn_neural_p1; }

  // Status row with NON_BIASED at the offsets of the mask and a random
  // other status elsewhere
  uint32_t status_row(uint32_t nb_mask) {
    uint32_t row = 0;
    for (int offset = 0; offset < 16; offset++) {
      const uint32_t status = ((nb_mask >> offset) & 1) ? kNonBiased : static_cast<uint32_t>(rng_() % 3);
      row |= status << (2 * offset);
    }
    return row;
  }

  // Cycle pieces
  void reset(int level);
  void cycle(const Drive& drive);
  void apply(const Drive& drive);
  void check(const Drive& drive);
  void advance_model(const Drive& drive);
  void fail(const char* what, long long expected, long long actual);
  static bool neural_level(const Drive& drive) { return drive.level == kNeural || drive.level == kLoop; }
  bool read_p0(const Drive& drive, int lane) const {
    return drive.valid_p0[lane] && !drive.blank_p0 && neural_level(drive);
  }
  bool read_p1(const Drive& drive, int lane) const {
    return drive.valid_p1[lane] && !drive.blank_p1 && neural_level(drive);
  }
  bool block_neural(const Drive& drive, int lane) const;
  bool weight_read(const Drive& drive) const { return block_neural(drive, 0) || block_neural(drive, 1); }
  int half_read_p0(const Drive& drive) const;
  int job_halves(const Drive& drive) const;
  bool grant0(const Drive& drive) const;
  bool grant1(const Drive& drive) const;
  void unfiltered(const Drive& drive, int lane, bool* ghist) const;
  int shift_count(const Drive& drive) const;

  // Phases
  void sweep(int level);
  void random_phase(int level, int cycles, int write_percent, int hist_mode);
  void fill(int level, int mode);
  void drain(int level);
  void directed(int level);
  void issue_pair(int level, int hart, const uint64_t* pc, bool pair, const uint32_t* nb_mask);
  Drive idle(int level);
  Drive random_drive(int level, int write_percent, int hist_mode);

  std::mt19937_64 rng_;
  bool verbose_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vakb_bfn> dut_;

  Tables tables_;
  uint32_t key_[2] = {0, 0};
  Drive last_;
  bool have_last_ = false;
  int theta_ = kThetaInit;
  int tc_ = 0;
  ReadP0 read_p1_[kLanes];         // P0 reads, seen in P1
  std::deque<ExpectP3> expect_;    // front is the pair now in P3
  bool rd0_pending_ = false;
  bool rd0_lanes_[kLanes] = {};
  uint32_t rd0_status_[kLanes] = {};
  bool rd1_pending_ = false;
  bool rd1_lanes_[kLanes] = {};
  int rd1_w2d_[kLanes][2][kTerms2d] = {};
  int rd1_w1d_[RS_DEPTH][kW1dLanes][2] = {};

  // Counts
  long long checks_ = 0;
  long long errors_ = 0;
  long long cycles_ = 0;
  long long neural_sums_ = 0;
  long long sources_[4] = {0, 0, 0, 0};
  long long low_sums_ = 0;        // neural-row sums of low confidence
  long long low_at_bound_ = 0;    // |sum| equal to the threshold
  long long low_past_bound_ = 0;  // |sum| one above the threshold
  long long sc_rows_ = 0;         // directions taken from the SC sign
  long long sc_flips_ = 0;        // of those, against the neural sign
  long long sc_off_kept_ = 0;     // SC disabled, would have changed the direction
  long long loop_over_sc_ = 0;    // confident loop ahead of an SC change
  long long rd0_grants_ = 0;
  long long rd1_grants_ = 0;
  long long both_grants_ = 0;     // status and weight grants in one cycle
  long long alone_grants_ = 0;    // one port granted while the other request waits
  long long half_grants_ = 0;     // status grant beside a P0 read of the other half
  long long half_refusals_ = 0;   // status grant refused on one half only
  long long skipped_reads_ = 0;   // valid non-blank neural P1 blocks without a weight use
  long long below_start_ = 0;     // of those, NON_BIASED only below the start offset
  long long only_last_ = 0;       // weight uses on NON_BIASED at offset 15 alone
  long long taken_port_ = 0;      // weight grants while a P1 block could have read
  long long both_neural_ = 0;     // pairs with two blocks that use weights
  long long only_b_ = 0;          // pairs whose B alone uses weights
  long long shared_rows_ = 0;     // both blocks take the same row of the 1D words
  long long shifted_[3] = {0, 0, 0};   // B sums by A's reached conditional slots
  long long status_collisions_ = 0;
  long long w2d_collisions_ = 0;
  long long w1d_collisions_ = 0;
  long long w1d_neighbours_ = 0;  // 1D write to another row of a word being read
  long long resets_ = 0;
  int sum_seen_min_ = 0;
  int sum_seen_max_ = 0;
};

void Bench::fail(const char* what, long long expected, long long actual) {
  errors_++;
  if (errors_ <= 20) {
    std::printf("ERROR cycle %lld: %s expected %lld got %lld\n", cycles_, what, expected, actual);
  }
}

// -----------------------------------------------------------------------------
// Reference rules
// -----------------------------------------------------------------------------

// A P1 block uses weights when the status row of its P0 read holds
// NON_BIASED at its start offset or above
bool Bench::block_neural(const Drive& drive, int lane) const {
  if (!read_p1(drive, lane) || !read_p1_[lane].read) return false;
  for (int offset = read_p1_[lane].start; offset < 16; offset++) {
    if (((read_p1_[lane].status >> (2 * offset)) & 3) == kNonBiased) return true;
  }
  return false;
}

int Bench::half_read_p0(const Drive& drive) const {
  int halves = 0;
  for (int lane = 0; lane < kLanes; lane++) {
    if (read_p0(drive, lane)) halves |= 1 << half_of(drive.pc_p0[lane]);
  }
  return halves;
}

int Bench::job_halves(const Drive& drive) const {
  int halves = 0;
  for (int lane = 0; lane < kLanes; lane++) {
    if (drive.bst_rvalid[lane]) halves |= 1 << (drive.bst_row[lane] & 1);
  }
  return halves;
}

// Prediction wins every RAM it reads
bool Bench::grant0(const Drive& drive) const {
  return drive.rd0_valid && !drive.sweep && (job_halves(drive) & half_read_p0(drive)) == 0;
}

bool Bench::grant1(const Drive& drive) const { return drive.rd1_valid && !drive.sweep && !weight_read(drive); }

int Bench::shift_count(const Drive& drive) const {
  int count = 0;
  for (int slot = 0; slot < 2; slot++) {
    if (drive.slot_valid_p1[slot] && drive.reach_p1[slot] && drive.slot_type_p1[slot] == kCond) count++;
  }
  return count;
}

// A's history is the one before the pair. B's is shifted by A's reached
// conditional slots with their P1 directions, slot 0 first.
void Bench::unfiltered(const Drive& drive, int lane, bool* ghist) const {
  for (int i = 0; i < 11; i++) ghist[i] = drive.ghist_p1[i];
  if (lane == 0) return;
  for (int slot = 0; slot < 2; slot++) {
    if (drive.slot_valid_p1[slot] && drive.reach_p1[slot] && drive.slot_type_p1[slot] == kCond) {
      for (int i = 10; i > 0; i--) ghist[i] = ghist[i - 1];
      ghist[0] = drive.taken_p1[slot];
    }
  }
}

// -----------------------------------------------------------------------------
// Drive and check one cycle
// -----------------------------------------------------------------------------

void Bench::apply(const Drive& drive) {
  Vakb_bfn& dut = *dut_;

  dut.ctl_level = drive.level;
  dut.ctl_key0 = drive.key[0];
  dut.ctl_key1 = drive.key[1];
  dut.ctl_sweep = drive.sweep;
  dut.ctl_sweep_row = drive.sweep_row;

  dut.pipe_hart_p0 = drive.hart_p0;
  dut.pipe_blank_p0 = drive.blank_p0;
  dut.pipe_blank_p1 = drive.blank_p1;
  for (int lane = 0; lane < kLanes; lane++) {
    put(dut.pipe_valid_p0, lane, 1, drive.valid_p0[lane]);
    put(dut.pipe_pc_p0, 47 * lane, 47, drive.pc_p0[lane]);
    put(dut.pipe_valid_p1, lane, 1, drive.valid_p1[lane]);
    put(dut.pipe_pc_p1, 47 * lane, 47, drive.pc_p1[lane]);
    put(dut.btb_s0_off_p1, 4 * lane, 4, drive.off_p1[2 * lane]);
    put(dut.btb_s1_off_p1, 4 * lane, 4, drive.off_p1[2 * lane + 1]);
  }
  for (int slot = 0; slot < kSlots; slot++) {
    put(dut.pipe_slot_valid_p1, slot, 1, drive.slot_valid_p1[slot]);
    put(dut.pipe_slot_type_p1, 3 * slot, 3, drive.slot_type_p1[slot]);
    put(dut.pipe_reach_p1, slot, 1, drive.reach_p1[slot]);
    put(dut.pipe_taken_p1, slot, 1, drive.taken_p1[slot]);
    put(dut.pipe_btb_dir_p3, slot, 1, drive.btb_dir_p3[slot]);
    put(dut.loop_use_p3, slot, 1, drive.loop_use_p3[slot]);
    put(dut.loop_pred_p3, slot, 1, drive.loop_pred_p3[slot]);
  }
  dut.ctl_sc_en = drive.sc_en;
  for (int bit = 0; bit < 2 * kSlots; bit++) {
    put(dut.sc_sign_p3, bit, 1, drive.sc_sign_p3[bit]);
    put(dut.sc_conf_p3, bit, 1, drive.sc_conf_p3[bit]);
  }
  for (int bank = 0; bank < RS_DEPTH; bank++) {
    put(dut.hist_w1d_row_p1, 8 * bank, 8, drive.w1d_row_p1[bank]);
    put(dut.hist_rs_valid_p1, bank, 1, drive.rs_valid_p1[bank]);
    put(dut.hist_rs_out_p1, bank, 1, drive.rs_out_p1[bank]);
  }
  for (int i = 0; i < 11; i++) put(dut.hist_ghist_p1, i, 1, drive.ghist_p1[i]);

  dut.trn_bfn_rd0_valid = drive.rd0_valid;
  dut.trn_bfn_rd1_valid = drive.rd1_valid;
  for (int lane = 0; lane < kLanes; lane++) {
    put(dut.trn_bfn_bst_rvalid, lane, 1, drive.bst_rvalid[lane]);
    put(dut.trn_bfn_bst_row, 8 * lane, 8, drive.bst_row[lane]);
    put(dut.trn_bfn_w2d_rvalid, lane, 1, drive.w2d_rvalid[lane]);
    put(dut.trn_bfn_w2d_row, 8 * lane, 8, drive.w2d_row[lane]);

    put(dut.trn_bfn_bst_we, lane, 1, drive.bst_we[lane]);
    put(dut.trn_bfn_bst_wrow, 8 * lane, 8, drive.bst_wrow[lane]);
    put(dut.trn_bfn_bst_wdata, 32 * lane, 32, drive.bst_wdata[lane]);
    put(dut.trn_bfn_bst_wmask, 32 * lane, 32, drive.bst_wmask[lane]);
    put(dut.trn_bfn_w2d_we, lane, 1, drive.w2d_we[lane]);
    put(dut.trn_bfn_w2d_wrow, 8 * lane, 8, drive.w2d_wrow[lane]);
    for (int slot = 0; slot < 2; slot++) {
      for (int term = 0; term < kTerms2d; term++) {
        put(dut.trn_bfn_w2d_wdata, 168 * lane + 84 * slot + 7 * term, 7, drive.w2d_wdata[lane][slot][term] & 0x7f);
      }
    }
  }
  for (int bank = 0; bank < RS_DEPTH; bank++) {
    put(dut.trn_bfn_w1d_word, 6 * bank, 6, drive.w1d_word[bank]);
    put(dut.trn_bfn_w1d_we, bank, 1, drive.w1d_we[bank]);
    put(dut.trn_bfn_w1d_wword, 6 * bank, 6, drive.w1d_wword[bank]);
    put(dut.trn_bfn_w1d_wmask, 4 * bank, 4, drive.w1d_wmask[bank]);
    for (int row = 0; row < kW1dLanes; row++) {
      for (int slot = 0; slot < 2; slot++) {
        put(dut.trn_bfn_w1d_wdata, 56 * bank + 14 * row + 7 * slot, 7, drive.w1d_wdata[bank][row][slot] & 0x7f);
      }
    }
  }
  dut.trn_bfn_theta_we = drive.theta_we;
  dut.trn_bfn_theta = drive.theta & 0xff;
  dut.trn_bfn_tc = drive.tc & 0x3f;
}

void Bench::check(const Drive& drive) {
  Vakb_bfn& dut = *dut_;

  // Weight use, weight read and grants
  int neural = 0;
  for (int lane = 0; lane < kLanes; lane++) neural |= block_neural(drive, lane) << lane;
  const bool wread = weight_read(drive);
  const bool want0 = grant0(drive);
  const bool want1 = grant1(drive);
  checks_ += 4;
  if (neural_probe() != neural) fail("bfn_neural_p1", neural, neural_probe());
  if (dut.bfn_wread_p1 != wread) fail("bfn_wread_p1", wread, dut.bfn_wread_p1);
  if (dut.bfn_rd0_grant != want0) fail("bfn_rd0_grant", want0, dut.bfn_rd0_grant);
  if (dut.bfn_rd1_grant != want1) fail("bfn_rd1_grant", want1, dut.bfn_rd1_grant);

  // Training read data of the last cycle's grants, named job lanes only
  if (rd0_pending_) {
    for (int lane = 0; lane < kLanes; lane++) {
      if (!rd0_lanes_[lane]) continue;
      checks_++;
      const uint32_t actual = static_cast<uint32_t>(get(dut.bfn_bst_rdata_tr, 32 * lane, 32));
      if (actual != rd0_status_[lane]) fail("bfn_bst_rdata_tr", rd0_status_[lane], actual);
    }
  }
  if (rd1_pending_) {
    for (int lane = 0; lane < kLanes; lane++) {
      if (!rd1_lanes_[lane]) continue;
      for (int slot = 0; slot < 2; slot++) {
        for (int term = 0; term < kTerms2d; term++) {
          checks_++;
          const int actual = sext7(get(dut.bfn_w2d_rdata_tr, 168 * lane + 84 * slot + 7 * term, 7));
          if (actual != rd1_w2d_[lane][slot][term]) fail("bfn_w2d_rdata_tr", rd1_w2d_[lane][slot][term], actual);
        }
      }
    }
    for (int bank = 0; bank < RS_DEPTH; bank++) {
      for (int row = 0; row < kW1dLanes; row++) {
        for (int slot = 0; slot < 2; slot++) {
          checks_++;
          const int actual = sext7(get(dut.bfn_w1d_rdata_tr, 56 * bank + 14 * row + 7 * slot, 7));
          if (actual != rd1_w1d_[bank][row][slot]) fail("bfn_w1d_rdata_tr", rd1_w1d_[bank][row][slot], actual);
        }
      }
    }
  }

  // P1 statuses
  for (int slot = 0; slot < kSlots; slot++) {
    const int lane = slot / 2;
    const bool read = read_p1(drive, lane) && read_p1_[lane].read;
    const int expected = read ? static_cast<int>((read_p1_[lane].status >> (2 * drive.off_p1[slot])) & 3) : kUnseen;
    const int actual = static_cast<int>((dut.bfn_status_p1 >> (2 * slot)) & 3);
    checks_++;
    if (actual != expected) fail("bfn_status_p1", expected, actual);
  }

  // P3 outputs
  if (expect_.size() >= 2) {
    const ExpectP3& expect = expect_.front();
    for (int slot = 0; slot < kSlots; slot++) {
      const int status = static_cast<int>((dut.bfn_status_p3 >> (2 * slot)) & 3);
      const int sum = sext13(dut.bfn_sum_p3 >> (13 * slot));
      const int dir = (dut.bfn_dir_p3 >> slot) & 1;
      const int src = (dut.bfn_src_p3 >> (2 * slot)) & 3;
      const int scs = (dut.bfn_scs_p3 >> slot) & 1;
      const int scc = (dut.bfn_scc_p3 >> slot) & 1;
      const int scf = (dut.bfn_scf_p3 >> slot) & 1;

      // SC bits of the neural direction d, and the low-confidence test
      // against the threshold of this cycle
      const int d = expect.sum[slot] >= 0;
      const bool low = std::abs(expect.sum[slot]) <= theta_;
      const int sign_d = drive.sc_sign_p3[2 * slot + d];
      const int conf_d = drive.sc_conf_p3[2 * slot + d];
      const bool non_biased = drive.level != kBase && expect.status[slot] == kNonBiased;

      int want_dir;
      int want_src;
      int want_scf = 0;
      if (drive.level == kBase || expect.status[slot] == kUnseen) {
        want_dir = drive.btb_dir_p3[slot];
        want_src = kCounter;
      } else if (expect.status[slot] != kNonBiased) {
        want_dir = expect.status[slot] == kBiasedT;
        want_src = kBiased;
      } else if (drive.level == kLoop && drive.loop_use_p3[slot]) {
        want_dir = drive.loop_pred_p3[slot];
        want_src = kLoopSrc;
      } else if (drive.sc_en && low && conf_d) {
        want_dir = sign_d;
        want_src = kNeuralSrc;
        want_scf = sign_d != d;
        sc_rows_++;
      } else {
        want_dir = d;
        want_src = kNeuralSrc;
      }
      const int want_scs = non_biased ? sign_d : 0;
      const int want_scc = non_biased ? conf_d : 0;
      if (non_biased && std::abs(expect.sum[slot]) == theta_) low_at_bound_++;
      if (non_biased && std::abs(expect.sum[slot]) == theta_ + 1) low_past_bound_++;
      if (want_src == kNeuralSrc && low) low_sums_++;
      if (want_src == kNeuralSrc && low && !drive.sc_en && conf_d && sign_d != d) sc_off_kept_++;
      if (want_scf) sc_flips_++;
      if (non_biased && want_src == kLoopSrc && low && drive.sc_en && conf_d && sign_d != d) loop_over_sc_++;

      checks_ += 7;
      if (scs != want_scs) fail("bfn_scs_p3", want_scs, scs);
      if (scc != want_scc) fail("bfn_scc_p3", want_scc, scc);
      if (scf != want_scf) fail("bfn_scf_p3", want_scf, scf);
      if (status != expect.status[slot]) fail("bfn_status_p3", expect.status[slot], status);
      if (sum != expect.sum[slot]) fail("bfn_sum_p3", expect.sum[slot], sum);
      if (dir != want_dir) fail("bfn_dir_p3", want_dir, dir);
      if (src != want_src) fail("bfn_src_p3", want_src, src);
      sources_[want_src]++;
    }
  }

  // Threshold
  checks_ += 2;
  if (dut.bfn_theta != theta_) fail("bfn_theta", theta_, dut.bfn_theta);
  if (static_cast<int>(dut.bfn_tc) != (tc_ & 0x3f)) fail("bfn_tc", tc_ & 0x3f, dut.bfn_tc);
}

// Writes of a cycle land before its reads, as a same-row read returns new data
void Bench::advance_model(const Drive& drive) {
  bool neural[kLanes];
  for (int lane = 0; lane < kLanes; lane++) neural[lane] = block_neural(drive, lane);
  const bool wread = neural[0] || neural[1];
  const bool want0 = grant0(drive);
  const bool want1 = grant1(drive);
  const int p0_halves = half_read_p0(drive);

  // Writes. The sweep clears one word of every RAM: a status word holds two
  // rows of its half, a 1D word four bank rows.
  if (drive.sweep) {
    for (int half = 0; half < 2; half++) {
      for (int row = 0; row < 2; row++) tables_.status[((drive.sweep_row & 0x3f) << 2) | (row << 1) | half] = 0;
      for (int slot = 0; slot < 2; slot++) {
        for (int term = 0; term < kTerms2d; term++) {
          tables_.w2d[((drive.sweep_row & 0x7f) << 1) | half][slot][term] = 0;
        }
      }
    }
    for (int bank = 0; bank < RS_DEPTH; bank++) {
      for (int row = 0; row < kW1dLanes; row++) {
        for (int slot = 0; slot < 2; slot++) tables_.w1d[bank][drive.sweep_row & 0x3f][row][slot] = 0;
      }
    }
  } else {
    for (int lane = 0; lane < kLanes; lane++) {
      if (drive.bst_we[lane]) {
        uint32_t& row = tables_.status[drive.bst_wrow[lane]];
        row = (row & ~drive.bst_wmask[lane]) | (drive.bst_wdata[lane] & drive.bst_wmask[lane]);
      }
      if (drive.w2d_we[lane]) {
        std::memcpy(tables_.w2d[drive.w2d_wrow[lane]], drive.w2d_wdata[lane], sizeof(drive.w2d_wdata[lane]));
      }
    }
    for (int bank = 0; bank < RS_DEPTH; bank++) {
      if (!drive.w1d_we[bank]) continue;
      for (int row = 0; row < kW1dLanes; row++) {
        if (!((drive.w1d_wmask[bank] >> row) & 1)) continue;
        for (int slot = 0; slot < 2; slot++) {
          tables_.w1d[bank][drive.w1d_wword[bank]][row][slot] = drive.w1d_wdata[bank][row][slot];
        }
      }
    }
  }

  // P1 sums from the 2D rows and 1D words read now, zero without a weight use
  ExpectP3 expect;
  for (int lane = 0; lane < kLanes; lane++) {
    const ReadP0& read = read_p1_[lane];
    if (read_p1(drive, lane) && read.read) {
      for (int slot = 0; slot < 2; slot++) {
        expect.status[2 * lane + slot] = static_cast<int>((read.status >> (2 * drive.off_p1[2 * lane + slot])) & 3);
      }
    }
    if (neural[lane]) {
      bool ghist[11];
      unfiltered(drive, lane, ghist);
      const int row_lane = w1d_lane(drive.pc_p1[lane]);
      const int (*w2d)[kTerms2d] = tables_.w2d[read.w2d_row];
      for (int slot = 0; slot < 2; slot++) {
        int sum = w2d[slot][0];
        for (int i = 1; i < kTerms2d; i++) sum += (ghist[i - 1] ? 1 : -1) * w2d[slot][i];
        for (int depth = 0; depth < RS_DEPTH; depth++) {
          if (!drive.rs_valid_p1[depth]) continue;
          const int y = drive.rs_out_p1[depth] ? 1 : -1;
          sum += y * tables_.w1d[depth][w1d_word(drive.w1d_row_p1[depth])][row_lane][slot];
        }
        expect.sum[2 * lane + slot] = sum;
        if (sum < sum_seen_min_) sum_seen_min_ = sum;
        if (sum > sum_seen_max_) sum_seen_max_ = sum;
      }
      neural_sums_++;
      if (lane == 1) shifted_[shift_count(drive)]++;
      for (int write = 0; write < kLanes; write++) {
        if (drive.w2d_we[write] && drive.w2d_wrow[write] == read.w2d_row) w2d_collisions_++;
      }
      for (int bank = 0; bank < RS_DEPTH; bank++) {
        if (!drive.w1d_we[bank] || drive.w1d_wword[bank] != w1d_word(drive.w1d_row_p1[bank])) continue;
        if ((drive.w1d_wmask[bank] >> row_lane) & 1) {
          w1d_collisions_++;
        } else {
          w1d_neighbours_++;
        }
      }
      int first = 16;
      for (int offset = 15; offset >= read.start; offset--) {
        if (((read.status >> (2 * offset)) & 3) == kNonBiased) first = offset;
      }
      if (first == 15) only_last_++;
    } else if (read_p1(drive, lane)) {
      skipped_reads_++;
      for (int offset = 0; offset < read.start; offset++) {
        if (((read.status >> (2 * offset)) & 3) == kNonBiased) {
          below_start_++;
          break;
        }
      }
    }
  }
  if (neural[0] && neural[1]) {
    both_neural_++;
    if (w1d_lane(drive.pc_p1[0]) == w1d_lane(drive.pc_p1[1])) shared_rows_++;
  }
  if (!neural[0] && neural[1]) only_b_++;
  expect_.push_back(expect);
  while (expect_.size() > 2) expect_.pop_front();

  // P0 status reads
  for (int lane = 0; lane < kLanes; lane++) {
    ReadP0 next;
    if (read_p0(drive, lane)) {
      const uint32_t key = drive.key[drive.hart_p0];
      const int srow = static_cast<int>(bst_row(drive.pc_p0[lane], key, drive.hart_p0));
      next.read = true;
      next.status = tables_.status[srow];
      next.start = static_cast<int>(drive.pc_p0[lane] & 0xf);
      next.w2d_row = static_cast<int>(w2d_row(drive.pc_p0[lane], key, drive.hart_p0));
      for (int write = 0; write < kLanes; write++) {
        if (drive.bst_we[write] && drive.bst_wrow[write] == srow) status_collisions_++;
      }
    }
    read_p1_[lane] = next;
  }

  // Training reads
  rd0_pending_ = want0;
  if (want0) {
    rd0_grants_++;
    if (p0_halves != 0) half_grants_++;
    for (int lane = 0; lane < kLanes; lane++) {
      rd0_lanes_[lane] = drive.bst_rvalid[lane];
      rd0_status_[lane] = tables_.status[drive.bst_row[lane]];
    }
  } else if (drive.rd0_valid && !drive.sweep && p0_halves != 3) {
    half_refusals_++;
  }
  rd1_pending_ = want1;
  if (want1) {
    rd1_grants_++;
    for (int lane = 0; lane < kLanes; lane++) {
      rd1_lanes_[lane] = drive.w2d_rvalid[lane];
      std::memcpy(rd1_w2d_[lane], tables_.w2d[drive.w2d_row[lane]], sizeof(rd1_w2d_[lane]));
    }
    for (int bank = 0; bank < RS_DEPTH; bank++) {
      std::memcpy(rd1_w1d_[bank], tables_.w1d[bank][drive.w1d_word[bank]], sizeof(rd1_w1d_[bank]));
    }
    if (!wread && (read_p1(drive, 0) || read_p1(drive, 1))) taken_port_++;
  }
  if (want0 && want1) both_grants_++;
  if ((want0 && drive.rd1_valid && !want1) || (want1 && drive.rd0_valid && !want0)) alone_grants_++;

  // Threshold
  if (drive.sweep) {
    theta_ = kThetaInit;
    tc_ = 0;
  } else if (drive.theta_we) {
    theta_ = drive.theta;
    tc_ = drive.tc;
  }
}

void Bench::cycle(const Drive& drive) {
  apply(drive);
  dut_->clk = 0;
  dut_->clk_tables = 0;
  dut_->eval();
  ctx_->timeInc(1);
  check(drive);
  advance_model(drive);
  dut_->clk = 1;
  dut_->clk_tables = 1;
  dut_->eval();
  ctx_->timeInc(1);
  last_ = drive;
  have_last_ = true;
  cycles_++;
  if (ctx_->gotFinish() || ctx_->gotError()) {
    std::printf("ERROR cycle %lld: simulation stopped by an assertion\n", cycles_);
    errors_++;
  }
}

// Reset with the clocks running. The other units are in reset as well, so
// no block and no training request reaches the unit meanwhile. Table
// contents survive and the model keeps them.
void Bench::reset(int level) {
  Drive drive;
  drive.level = level;
  drive.key[0] = key_[0];
  drive.key[1] = key_[1];
  apply(drive);
  dut_->rst_n = 0;
  for (int i = 0; i < 4; i++) {
    dut_->clk = 0;
    dut_->clk_tables = 0;
    dut_->eval();
    ctx_->timeInc(1);
    dut_->clk = 1;
    dut_->clk_tables = 1;
    dut_->eval();
    ctx_->timeInc(1);
  }
  dut_->clk = 0;
  dut_->clk_tables = 0;
  dut_->eval();
  dut_->rst_n = 1;
  dut_->eval();
  resets_++;
  theta_ = kThetaInit;
  tc_ = 0;
  expect_.clear();
  for (int i = 0; i < 2; i++) expect_.push_back(ExpectP3());
  for (int lane = 0; lane < kLanes; lane++) read_p1_[lane] = ReadP0();
  rd0_pending_ = false;
  rd1_pending_ = false;
  have_last_ = false;
}

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------

// A cycle with the P1 and P3 inputs that follow from the last cycle's P0
Drive Bench::idle(int level) {
  Drive drive;
  drive.level = level;
  drive.key[0] = key_[0];
  drive.key[1] = key_[1];
  drive.pc_p0[0] = bits(47);
  drive.pc_p0[1] = pair_b(drive.pc_p0[0]);
  if (have_last_) {
    for (int lane = 0; lane < kLanes; lane++) {
      drive.valid_p1[lane] = last_.valid_p0[lane];
      drive.pc_p1[lane] = last_.pc_p0[lane];
    }
    drive.blank_p1 = last_.blank_p0;
  }
  for (int bank = 0; bank < RS_DEPTH; bank++) drive.w1d_row_p1[bank] = static_cast<int>(bits(8));
  for (int slot = 0; slot < kSlots; slot++) {
    drive.off_p1[slot] = static_cast<int>(bits(4));
    drive.btb_dir_p3[slot] = static_cast<int>(bits(1));
    drive.loop_use_p3[slot] = static_cast<int>(bits(1));
    drive.loop_pred_p3[slot] = static_cast<int>(bits(1));
  }
  drive.sc_en = chance(80);
  for (int bit = 0; bit < 2 * kSlots; bit++) {
    drive.sc_sign_p3[bit] = static_cast<int>(bits(1));
    drive.sc_conf_p3[bit] = chance(60);
  }

  // P1 slots of both blocks: slot 1 is reached only past a not-taken slot 0
  for (int lane = 0; lane < kLanes; lane++) {
    const int s0 = 2 * lane;
    const int s1 = s0 + 1;
    drive.slot_valid_p1[s0] = chance(70);
    drive.slot_valid_p1[s1] = chance(70);
    drive.slot_type_p1[s0] = kCond;
    drive.slot_type_p1[s1] = chance(70) ? kCond : static_cast<int>(rng_() % 7);
    drive.taken_p1[s0] = drive.slot_valid_p1[s0] && chance(50);
    drive.taken_p1[s1] = drive.slot_valid_p1[s1] && chance(50);
    drive.reach_p1[s0] = drive.slot_valid_p1[s0];
    drive.reach_p1[s1] = drive.slot_valid_p1[s1] && !drive.taken_p1[s0];
  }
  return drive;
}

// hist_mode 0 random, 1 all taken and valid, 2 all not taken and valid,
// 3 stack empty
Drive Bench::random_drive(int level, int write_percent, int hist_mode) {
  Drive drive = idle(level);

  drive.valid_p0[0] = chance(85);
  drive.valid_p0[1] = drive.valid_p0[0] && chance(70);
  drive.blank_p0 = chance(8);
  drive.hart_p0 = static_cast<int>(bits(1));
  if (chance(5)) {
    drive.valid_p1[0] = false;
    drive.valid_p1[1] = false;
  } else if (chance(3)) {
    drive.valid_p1[1] = false;
  }

  for (int i = 0; i < 11; i++) {
    drive.ghist_p1[i] = hist_mode == 0 ? chance(50) : hist_mode == 1;
  }
  if (hist_mode == 1 || hist_mode == 2) {
    for (int slot = 0; slot < 2; slot++) drive.taken_p1[slot] = hist_mode == 1;
    drive.reach_p1[1] = drive.slot_valid_p1[1] && !(drive.reach_p1[0] && drive.taken_p1[0]);
  }
  const int fill = static_cast<int>(rng_() % (RS_DEPTH + 1));
  for (int depth = 0; depth < RS_DEPTH; depth++) {
    switch (hist_mode) {
      case 0:
        drive.rs_valid_p1[depth] = chance(20) ? chance(50) : depth < fill;
        drive.rs_out_p1[depth] = chance(50);
        break;
      case 1:
        drive.rs_valid_p1[depth] = true;
        drive.rs_out_p1[depth] = true;
        break;
      case 2:
        drive.rs_valid_p1[depth] = true;
        drive.rs_out_p1[depth] = false;
        break;
      default:
        drive.rs_valid_p1[depth] = false;
        drive.rs_out_p1[depth] = chance(50);
        break;
    }
  }

  if (!neural_level(drive)) return drive;

  // Training reads, the two job lanes in different halves
  const int job_half = static_cast<int>(bits(1));
  drive.rd0_valid = chance(30);
  const int bst_lanes = 1 + static_cast<int>(rng_() % 3);
  for (int lane = 0; lane < kLanes; lane++) {
    drive.bst_rvalid[lane] = (bst_lanes >> lane) & 1;
    drive.bst_row[lane] = row_in_half(job_half ^ lane);
  }
  drive.rd1_valid = chance(30);
  const int w2d_lanes = 1 + static_cast<int>(rng_() % 3);
  for (int lane = 0; lane < kLanes; lane++) {
    drive.w2d_rvalid[lane] = (w2d_lanes >> lane) & 1;
    drive.w2d_row[lane] = row_in_half(job_half ^ lane);
  }
  for (int bank = 0; bank < RS_DEPTH; bank++) drive.w1d_word[bank] = static_cast<int>(bits(6));

  // Training writes, often on a row that P0 or P1 reads for prediction
  const uint32_t key = key_[drive.hart_p0];
  const int write_half = static_cast<int>(bits(1));
  for (int lane = 0; lane < kLanes; lane++) {
    const int half = write_half ^ lane;
    int p0_row = -1;
    int p1_row = -1;
    for (int block = 0; block < kLanes; block++) {
      if (half_of(drive.pc_p0[block]) == half) {
        p0_row = static_cast<int>(bst_row(drive.pc_p0[block], key, drive.hart_p0));
      }
      if (read_p1_[block].read && (read_p1_[block].w2d_row & 1) == half) p1_row = read_p1_[block].w2d_row;
    }
    if (chance(write_percent)) {
      drive.bst_we[lane] = true;
      drive.bst_wrow[lane] = p0_row >= 0 && chance(30) ? p0_row : row_in_half(half);
      drive.bst_wdata[lane] = static_cast<uint32_t>(bits(32));
      drive.bst_wmask[lane] = chance(30) ? 0xffffffffu : static_cast<uint32_t>(bits(32));
    }
    if (chance(write_percent)) {
      drive.w2d_we[lane] = true;
      drive.w2d_wrow[lane] = p1_row >= 0 && chance(30) ? p1_row : row_in_half(half);
      for (int slot = 0; slot < 2; slot++) {
        for (int term = 0; term < kTerms2d; term++) drive.w2d_wdata[lane][slot][term] = weight();
      }
    }
  }
  for (int bank = 0; bank < RS_DEPTH; bank++) {
    if (chance(write_percent)) {
      drive.w1d_we[bank] = true;
      drive.w1d_wword[bank] = chance(30) ? w1d_word(drive.w1d_row_p1[bank]) : static_cast<int>(bits(6));
      drive.w1d_wmask[bank] = chance(30) ? 0xf : 1 + static_cast<int>(rng_() % 15);
      for (int row = 0; row < kW1dLanes; row++) {
        for (int slot = 0; slot < 2; slot++) drive.w1d_wdata[bank][row][slot] = weight();
      }
    }
  }
  if (chance(3)) {
    drive.theta_we = true;
    drive.theta = theta_ + static_cast<int>(rng_() % 3) - 1;
    if (drive.theta < 0) drive.theta = 0;
    if (drive.theta > 255) drive.theta = 255;
    drive.tc = static_cast<int>(rng_() % 62) - 31;
  }
  return drive;
}

// Blank pairs only, until no weight read is left in the pipeline
void Bench::drain(int level) {
  for (int i = 0; i < 4; i++) {
    Drive drive = idle(level);
    drive.valid_p0[0] = chance(50);
    drive.valid_p0[1] = drive.valid_p0[0] && chance(50);
    drive.blank_p0 = true;
    cycle(drive);
  }
}

void Bench::sweep(int level) {
  drain(level);
  for (int row = 0; row < kRows; row++) {
    Drive drive = idle(level);
    drive.sweep = true;
    drive.sweep_row = row;
    drive.valid_p0[0] = chance(50);
    drive.valid_p0[1] = drive.valid_p0[0] && chance(50);
    drive.blank_p0 = true;
    drive.rd0_valid = level != kBase && chance(30);
    drive.bst_rvalid[0] = true;
    drive.rd1_valid = level != kBase && chance(30);
    drive.w2d_rvalid[0] = true;
    cycle(drive);
  }
}

// Writes every row of every table while pairs are predicted. Mode 0 is
// random, mode 1 all +63, mode 2 all -64, mode 3 bias +63 and the rest -64.
void Bench::fill(int level, int mode) {
  for (int index = 0; index < kRows / 2; index++) {
    Drive drive = random_drive(level, 0, 0);
    for (int lane = 0; lane < kLanes; lane++) {
      const int row = 2 * index + lane;
      drive.bst_we[lane] = true;
      drive.bst_wrow[lane] = row;
      if (mode != 0) {
        drive.bst_wdata[lane] = 0xffffffffu;
      } else if (chance(50)) {
        drive.bst_wdata[lane] = static_cast<uint32_t>(bits(32));
      } else {
        uint32_t nb_mask = 0;
        for (int offset = 0; offset < 16; offset++) nb_mask |= static_cast<uint32_t>(chance(8)) << offset;
        drive.bst_wdata[lane] = status_row(nb_mask);
      }
      drive.bst_wmask[lane] = 0xffffffffu;
      drive.w2d_we[lane] = true;
      drive.w2d_wrow[lane] = row;
      for (int slot = 0; slot < 2; slot++) {
        for (int term = 0; term < kTerms2d; term++) {
          int value = weight();
          if (mode == 1) value = kWeightMax;
          if (mode == 2) value = kWeightMin;
          if (mode == 3) value = term == 0 ? kWeightMax : kWeightMin;
          drive.w2d_wdata[lane][slot][term] = value;
        }
      }
    }
    for (int bank = 0; bank < RS_DEPTH; bank++) {
      drive.w1d_we[bank] = true;
      drive.w1d_wword[bank] = index % kW1dWords;
      drive.w1d_wmask[bank] = 0xf;
      for (int row = 0; row < kW1dLanes; row++) {
        for (int slot = 0; slot < 2; slot++) {
          int value = weight();
          if (mode == 1) value = kWeightMax;
          if (mode >= 2) value = kWeightMin;
          drive.w1d_wdata[bank][row][slot] = value;
        }
      }
    }
    drive.rd0_valid = false;
    drive.rd1_valid = false;
    cycle(drive);
  }
}

// Status rows of a pair written with NON_BIASED at the offsets of the masks,
// then the pair issued in P0
void Bench::issue_pair(int level, int hart, const uint64_t* pc, bool pair, const uint32_t* nb_mask) {
  Drive write = idle(level);
  for (int lane = 0; lane < kLanes; lane++) {
    write.bst_we[lane] = true;
    write.bst_wrow[lane] = static_cast<int>(bst_row(pc[lane], key_[hart], hart));
    write.bst_wdata[lane] = status_row(nb_mask[lane]);
    write.bst_wmask[lane] = 0xffffffffu;
  }
  cycle(write);

  Drive p0 = idle(level);
  p0.valid_p0[0] = true;
  p0.valid_p0[1] = pair;
  p0.hart_p0 = hart;
  p0.pc_p0[0] = pc[0];
  p0.pc_p0[1] = pc[1];
  cycle(p0);
}

// Directed cases of the weight use, the grants and same-row writes
void Bench::directed(int level) {
  drain(level);

  // NON_BIASED only below the start offset, only at offset 15, at the start
  // offset and nowhere, for A and B, with and without B in the pair
  struct Case {
    int start;
    uint32_t nb_mask;
    bool read;
  } cases[] = {{8, 0x00ff, false}, {15, 0x7fff, false}, {1, 0x0001, false}, {0, 0x8000, true},
               {9, 0x8000, true},  {15, 0x8000, true},  {5, 0x0020, true},  {0, 0x0000, false}};
  const int count = static_cast<int>(sizeof(cases) / sizeof(cases[0]));
  for (int first = 0; first < count; first++) {
    for (int trial = 0; trial < 8; trial++) {
      const Case& a = cases[first];
      const Case& b = cases[rng_() % count];
      const bool pair = trial != 0;
      const int hart = static_cast<int>(bits(1));
      uint64_t pc[kLanes];
      pc[0] = (bits(47) & ~uint64_t(0xf)) | static_cast<uint64_t>(a.start);
      pc[1] = (pair_b(pc[0]) & ~uint64_t(0xf)) | static_cast<uint64_t>(b.start);
      if (chance(50)) pc[1] = share_row(pc[1], pc[0]);
      const uint32_t masks[kLanes] = {a.nb_mask, b.nb_mask};
      issue_pair(level, hart, pc, pair, masks);

      Drive p1 = idle(level);
      p1.rd1_valid = true;
      p1.w2d_rvalid[0] = true;
      p1.w2d_row[0] = static_cast<int>(bits(8));
      for (int bank = 0; bank < RS_DEPTH; bank++) p1.w1d_word[bank] = static_cast<int>(bits(6));
      if (block_neural(p1, 0) != a.read) fail("directed weight use of A", a.read, !a.read);
      if (block_neural(p1, 1) != (pair && b.read)) fail("directed weight use of B", pair && b.read, !b.read);
      cycle(p1);
      cycle(idle(level));
      cycle(idle(level));
    }
  }

  // A status read granted beside a P0 read of the other half and refused on
  // its own half, and one job's two reads granted in one cycle
  for (int trial = 0; trial < 16; trial++) {
    const int hart = static_cast<int>(bits(1));
    Drive p0 = idle(level);
    p0.valid_p0[0] = true;
    p0.hart_p0 = hart;
    const int busy = half_of(p0.pc_p0[0]);
    p0.rd0_valid = true;
    p0.bst_rvalid[0] = true;
    p0.bst_row[0] = row_in_half(busy ^ 1);
    if (!grant0(p0)) fail("directed status grant beside P0", 1, 0);
    cycle(p0);

    Drive refused = idle(level);
    refused.valid_p0[0] = true;
    refused.hart_p0 = hart;
    refused.rd0_valid = true;
    refused.bst_rvalid[1] = true;
    refused.bst_row[1] = row_in_half(half_of(refused.pc_p0[0]));
    if (grant0(refused)) fail("directed status grant refused", 0, 1);
    cycle(refused);
    cycle(idle(level));

    Drive both = idle(level);
    both.rd0_valid = true;
    both.rd1_valid = true;
    for (int lane = 0; lane < kLanes; lane++) {
      both.bst_rvalid[lane] = true;
      both.bst_row[lane] = row_in_half(busy ^ lane);
      both.w2d_rvalid[lane] = true;
      both.w2d_row[lane] = row_in_half(busy ^ lane);
    }
    if (!grant0(both) || !grant1(both)) fail("directed grants in one cycle", 1, 0);
    cycle(both);
    cycle(idle(level));
  }

  // Training writes to the rows and words that a pair reads in the same
  // cycle, with the two blocks often on one row of the 1D words
  for (int trial = 0; trial < 32; trial++) {
    const int hart = static_cast<int>(bits(1));
    Drive p0 = idle(level);
    p0.valid_p0[0] = true;
    p0.valid_p0[1] = true;
    p0.hart_p0 = hart;
    if (chance(50)) p0.pc_p0[1] = share_row(p0.pc_p0[1], p0.pc_p0[0]);
    for (int lane = 0; lane < kLanes; lane++) {
      p0.bst_we[lane] = true;
      p0.bst_wrow[lane] = static_cast<int>(bst_row(p0.pc_p0[lane], key_[hart], hart));
      p0.bst_wdata[lane] = status_row(0x8000 | static_cast<uint32_t>(bits(16)));
      p0.bst_wmask[lane] = chance(50) ? 0xffffffffu : 0xc0000000u | static_cast<uint32_t>(bits(30));
    }
    cycle(p0);

    Drive p1 = idle(level);
    for (int i = 0; i < 11; i++) p1.ghist_p1[i] = chance(50);
    for (int depth = 0; depth < RS_DEPTH; depth++) {
      p1.rs_valid_p1[depth] = chance(80);
      p1.rs_out_p1[depth] = chance(50);
      p1.w1d_we[depth] = true;
      p1.w1d_wword[depth] = w1d_word(p1.w1d_row_p1[depth]);
      p1.w1d_wmask[depth] = chance(40) ? 0xf : 1 + static_cast<int>(rng_() % 15);
      for (int row = 0; row < kW1dLanes; row++) {
        for (int slot = 0; slot < 2; slot++) p1.w1d_wdata[depth][row][slot] = weight();
      }
    }
    for (int lane = 0; lane < kLanes; lane++) {
      p1.w2d_we[lane] = chance(80);
      p1.w2d_wrow[lane] = read_p1_[lane].w2d_row;
      for (int slot = 0; slot < 2; slot++) {
        for (int term = 0; term < kTerms2d; term++) p1.w2d_wdata[lane][slot][term] = weight();
      }
    }
    if (!block_neural(p1, 0) || !block_neural(p1, 1)) fail("directed same-row weight use", 1, 0);
    cycle(p1);
    cycle(idle(level));
    cycle(idle(level));
  }
  drain(level);
}

void Bench::random_phase(int level, int cycles, int write_percent, int hist_mode) {
  for (int i = 0; i < cycles; i++) cycle(random_drive(level, write_percent, hist_mode));
  drain(level);
}

int Bench::run() {
  reset(kNeural);

  // Start-up sweep, then predictions on empty tables
  sweep(kNeural);
  random_phase(kNeural, 300, 0, 0);

  // Saturated rows give the extreme sums: +63 everywhere with every factor
  // +1, -64 everywhere with every factor +1, and bias +63 with -64 elsewhere
  // and every factor -1.
  fill(kNeural, 1);
  random_phase(kNeural, 200, 0, 1);
  fill(kNeural, 2);
  random_phase(kNeural, 200, 0, 1);
  random_phase(kNeural, 200, 0, 2);
  fill(kNeural, 3);
  random_phase(kNeural, 200, 0, 2);
  random_phase(kNeural, 200, 0, 3);

  // Random tables and traffic in every level, keys changed between phases
  fill(kNeural, 0);
  directed(kNeural);
  static const int kLevels[] = {kNeural, kLoop, kBase, kLoop, kNeural, kBase, kLoop};
  for (int round = 0; round < 3; round++) {
    for (int level : kLevels) {
      drain(level);
      key_[0] = chance(50) ? 0 : static_cast<uint32_t>(bits(32));
      key_[1] = chance(50) ? 0 : static_cast<uint32_t>(bits(32));
      random_phase(level, 3000, 20, 0);
      random_phase(level, 500, 60, static_cast<int>(rng_() % 4));
    }

    // Reset in mid-traffic, then traffic from the first cycle after it
    for (int i = 0; i < 500; i++) cycle(random_drive(kLoop, 20, 0));
    reset(kLoop);
    random_phase(kLoop, 300, 20, 0);
    sweep(round == 1 ? kBase : kLoop);
    random_phase(kNeural, 300, 0, 0);
    fill(kLoop, 0);
    directed(kLoop);
  }

  // Coverage of what the test claims to exercise
  struct Goal {
    const char* name;
    long long seen;
    long long need;
  } goals[] = {
      {"neural sums", neural_sums_, 20000},
      {"source counter", sources_[kCounter], 1000},
      {"source biased", sources_[kBiased], 1000},
      {"source loop", sources_[kLoopSrc], 1000},
      {"source neural", sources_[kNeuralSrc], 1000},
      {"status grants", rd0_grants_, 1000},
      {"weight grants", rd1_grants_, 1000},
      {"grants of both ports at once", both_grants_, 100},
      {"one grant, other port busy", alone_grants_, 100},
      {"status grant beside a P0 read", half_grants_, 100},
      {"status grant refused, one half", half_refusals_, 100},
      {"weight grant beside a P1 block", taken_port_, 100},
      {"blocks without weight use", skipped_reads_, 1000},
      {"NON_BIASED below start only", below_start_, 40},
      {"NON_BIASED at offset 15 only", only_last_, 40},
      {"pairs with two weight uses", both_neural_, 1000},
      {"pairs with B's weight use only", only_b_, 100},
      {"pairs sharing 1D rows", shared_rows_, 100},
      {"B sums, A no conditional", shifted_[0], 100},
      {"B sums shifted by one", shifted_[1], 100},
      {"B sums shifted by two", shifted_[2], 100},
      {"status write beside its read", status_collisions_, 100},
      {"2D write beside its read", w2d_collisions_, 100},
      {"1D write beside its read", w1d_collisions_, 1000},
      {"1D write beside, other row", w1d_neighbours_, 1000},
      {"resets in mid-traffic", resets_ - 1, 3},
      {"low-confidence neural sums", low_sums_, 1000},
      {"|sum| at the threshold", low_at_bound_, 5},
      {"|sum| one above the threshold", low_past_bound_, 5},
      {"directions from the SC sign", sc_rows_, 1000},
      {"SC changes of the direction", sc_flips_, 500},
      {"SC changes left out, disabled", sc_off_kept_, 100},
      {"confident loop ahead of the SC", loop_over_sc_, 100},
      {"sum at its minimum", sum_seen_min_ == kSumMin, 1},
      {"sum at its maximum", sum_seen_max_ == kSumMax, 1},
  };
  int missed = 0;
  for (const Goal& goal : goals) {
    if (verbose_ || goal.seen < goal.need) {
      std::printf("%-32s %lld (need %lld)\n", goal.name, goal.seen, goal.need);
    }
    if (goal.seen < goal.need) missed++;
  }
  if (missed) {
    std::printf("ERROR: %d coverage goals missed\n", missed);
    errors_ += missed;
  }
  std::printf("cycles %lld, checks %lld, sum range %d to %d\n", cycles_, checks_, sum_seen_min_,
              sum_seen_max_);
  return errors_ == 0 ? 0 : 1;
}

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------

int main(int argc, char** argv) {
  uint64_t seed = 1;
  bool verbose = false;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 0);
    if (arg == "+verbose") verbose = true;
  }
  Verilated::commandArgs(argc, argv);

  int status;
  {
    Bench bench(seed, verbose, argc, argv);
    status = bench.run();
#if VM_COVERAGE
    bench.write_coverage(Verilated::defaultContextp()->coverageFilename());
#endif
  }
  std::printf("bfn seed %llu, RS_DEPTH %d: %d passed, %d failed\n",
              static_cast<unsigned long long>(seed), RS_DEPTH, status == 0 ? 1 : 0, status == 0 ? 0 : 1);
  return status;
}
