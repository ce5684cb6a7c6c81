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
// Hashes, written from the specification's table
// -----------------------------------------------------------------------------

static uint32_t key_fold8(uint32_t key) {
  return (key ^ (key >> 8) ^ (key >> 16) ^ (key >> 24)) & 0xff;
}

static uint32_t bst_row(uint64_t pc, uint32_t key, int hart) {
  const uint64_t region = pc >> 4;
  uint32_t row = 0;
  for (int chunk = 0; chunk < 43; chunk += 8) {
    row ^= static_cast<uint32_t>(region >> chunk) & 0xff;
  }
  return (row ^ key_fold8(key) ^ (static_cast<uint32_t>(hart) << 7)) & 0xff;
}

static uint32_t w2d_row(uint64_t pc, uint32_t key, int hart) {
  uint32_t fold = 0;
  for (int chunk = 0; chunk < 47; chunk += 8) {
    fold ^= static_cast<uint32_t>(pc >> chunk) & 0xff;
  }
  return (fold ^ key_fold8(key) ^ (static_cast<uint32_t>(hart) << 7)) & 0xff;
}

// -----------------------------------------------------------------------------
// Reference tables
// -----------------------------------------------------------------------------

struct Tables {
  uint32_t status[kRows];
  int w2d[kRows][2][kTerms2d];
  int w1d[RS_DEPTH][kRows][2];

  void clear_row(int row) {
    status[row] = 0;
    for (int slot = 0; slot < 2; slot++) {
      for (int term = 0; term < kTerms2d; term++) w2d[row][slot][term] = 0;
      for (int bank = 0; bank < RS_DEPTH; bank++) w1d[bank][row][slot] = 0;
    }
  }
};

// Everything one cycle drives into the unit
struct Drive {
  int level = kNeural;
  uint32_t key[2] = {0, 0};
  bool sweep = false;
  int sweep_row = 0;

  bool valid_p0 = false;
  int hart_p0 = 0;
  uint64_t pc_p0 = 0;
  bool blank_p0 = false;

  bool valid_p1 = false;
  bool blank_p1 = false;
  int off_p1[2] = {0, 0};
  int w1d_row_p1[RS_DEPTH] = {};
  bool rs_valid_p1[RS_DEPTH] = {};
  bool rs_out_p1[RS_DEPTH] = {};
  bool ghist_p1[11] = {};

  int btb_dir_p3[2] = {0, 0};
  int loop_use_p3[2] = {0, 0};
  int loop_pred_p3[2] = {0, 0};

  bool rd0_valid = false;
  int rd0_bst_row = 0;
  bool rd1_valid = false;
  int rd1_w2d_row = 0;
  int rd1_row[RS_DEPTH] = {};

  bool bst_we = false;
  int bst_wrow = 0;
  uint32_t bst_wdata = 0;
  uint32_t bst_wmask = 0;
  bool w2d_we = false;
  int w2d_wrow = 0;
  int w2d_wdata[2][kTerms2d] = {};
  bool w1d_we[RS_DEPTH] = {};
  int w1d_wrow[RS_DEPTH] = {};
  int w1d_wdata[RS_DEPTH][2] = {};
  bool theta_we = false;
  int theta = 0;
  int tc = 0;
};

// The P0 status read of the block now in P1
struct ReadP0 {
  bool read = false;
  uint32_t status = 0;
  int start = 0;
  int w2d_row = 0;
};

// Expected P3 outputs of one cycle
struct ExpectP3 {
  int status[2] = {0, 0};
  int sum[2] = {0, 0};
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

  // Probe of the weight read, public through bfn.vlt
  bool wread_probe() const { return dut_->rootp->akb_bfn__DOT__bfn_wread_p1; }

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
  bool weight_read(const Drive& drive) const;
  bool grant0(const Drive& drive) const;
  bool grant1(const Drive& drive) const;

  // Phases
  void sweep(int level);
  void random_phase(int level, int cycles, int write_percent, int hist_mode);
  void fill(int level, int mode);
  void drain(int level);
  void directed(int level);
  void issue_with_row(int level, int hart, uint64_t pc, uint32_t nb_mask);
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
  ReadP0 read_p1_;                 // P0 read, seen in P1
  std::deque<ExpectP3> expect_;    // front is the block now in P3
  bool rd0_pending_ = false;
  uint32_t rd0_status_ = 0;
  bool rd1_pending_ = false;
  int rd1_w2d_[2][kTerms2d] = {};
  int rd1_w1d_[RS_DEPTH][2] = {};

  // Counts
  long long checks_ = 0;
  long long errors_ = 0;
  long long cycles_ = 0;
  long long neural_sums_ = 0;
  long long sources_[4] = {0, 0, 0, 0};
  long long rd0_grants_ = 0;
  long long rd1_grants_ = 0;
  long long both_grants_ = 0;     // status and weight grants in one cycle
  long long alone_grants_ = 0;    // one port granted while the other request waits
  long long skipped_reads_ = 0;   // valid non-blank neural P1 blocks without a weight read
  long long below_start_ = 0;     // of those, NON_BIASED only below the start offset
  long long only_last_ = 0;       // weight reads on NON_BIASED at offset 15 alone
  long long taken_port_ = 0;      // weight grants while a P1 block could have read
  long long status_collisions_ = 0;
  long long w2d_collisions_ = 0;
  long long w1d_collisions_ = 0;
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
// Drive and check one cycle
// -----------------------------------------------------------------------------

void Bench::apply(const Drive& drive) {
  Vakb_bfn& dut = *dut_;

  dut.ctl_level = drive.level;
  dut.ctl_key0 = drive.key[0];
  dut.ctl_key1 = drive.key[1];
  dut.ctl_sweep = drive.sweep;
  dut.ctl_sweep_row = drive.sweep_row;

  dut.pipe_valid_p0 = drive.valid_p0;
  dut.pipe_hart_p0 = drive.hart_p0;
  dut.pipe_pc_p0 = drive.pc_p0;
  dut.pipe_blank_p0 = drive.blank_p0;

  dut.pipe_valid_p1 = drive.valid_p1;
  dut.pipe_blank_p1 = drive.blank_p1;
  dut.btb_s0_off_p1 = drive.off_p1[0];
  dut.btb_s1_off_p1 = drive.off_p1[1];
  for (int bank = 0; bank < RS_DEPTH; bank++) {
    put(dut.hist_w1d_row_p1, 8 * bank, 8, drive.w1d_row_p1[bank]);
    put(dut.hist_rs_valid_p1, bank, 1, drive.rs_valid_p1[bank]);
    put(dut.hist_rs_out_p1, bank, 1, drive.rs_out_p1[bank]);
  }
  for (int i = 0; i < 11; i++) put(dut.hist_ghist_p1, i, 1, drive.ghist_p1[i]);

  dut.pipe_btb_dir_p3 = drive.btb_dir_p3[0] | (drive.btb_dir_p3[1] << 1);
  dut.loop_use_p3 = drive.loop_use_p3[0] | (drive.loop_use_p3[1] << 1);
  dut.loop_pred_p3 = drive.loop_pred_p3[0] | (drive.loop_pred_p3[1] << 1);

  dut.trn_bfn_rd0_valid = drive.rd0_valid;
  dut.trn_bfn_bst_row = drive.rd0_bst_row;
  dut.trn_bfn_w2d_row = drive.rd1_w2d_row;
  dut.trn_bfn_rd1_valid = drive.rd1_valid;
  for (int bank = 0; bank < RS_DEPTH; bank++) put(dut.trn_bfn_w1d_row, 8 * bank, 8, drive.rd1_row[bank]);

  dut.trn_bfn_bst_we = drive.bst_we;
  dut.trn_bfn_bst_wrow = drive.bst_wrow;
  dut.trn_bfn_bst_wdata = drive.bst_wdata;
  dut.trn_bfn_bst_wmask = drive.bst_wmask;
  dut.trn_bfn_w2d_we = drive.w2d_we;
  dut.trn_bfn_w2d_wrow = drive.w2d_wrow;
  for (int slot = 0; slot < 2; slot++) {
    for (int term = 0; term < kTerms2d; term++) {
      put(dut.trn_bfn_w2d_wdata, 84 * slot + 7 * term, 7, drive.w2d_wdata[slot][term] & 0x7f);
    }
  }
  for (int bank = 0; bank < RS_DEPTH; bank++) {
    put(dut.trn_bfn_w1d_we, bank, 1, drive.w1d_we[bank]);
    put(dut.trn_bfn_w1d_wrow, 8 * bank, 8, drive.w1d_wrow[bank]);
    for (int slot = 0; slot < 2; slot++) {
      put(dut.trn_bfn_w1d_wdata, 14 * bank + 7 * slot, 7, drive.w1d_wdata[bank][slot] & 0x7f);
    }
  }
  dut.trn_bfn_theta_we = drive.theta_we;
  dut.trn_bfn_theta = drive.theta & 0xff;
  dut.trn_bfn_tc = drive.tc & 0x3f;
}

// The P1 block reads its 2D and 1D rows when the status row of its P0 read
// holds NON_BIASED at its start offset or above
bool Bench::weight_read(const Drive& drive) const {
  const bool neural_level = drive.level == kNeural || drive.level == kLoop;
  if (!drive.valid_p1 || drive.blank_p1 || !neural_level || !read_p1_.read) return false;
  for (int offset = read_p1_.start; offset < 16; offset++) {
    if (((read_p1_.status >> (2 * offset)) & 3) == kNonBiased) return true;
  }
  return false;
}

bool Bench::grant0(const Drive& drive) const {
  const bool neural_level = drive.level == kNeural || drive.level == kLoop;
  const bool read_p0 = drive.valid_p0 && !drive.blank_p0 && neural_level;
  return drive.rd0_valid && !read_p0 && !drive.sweep;
}

bool Bench::grant1(const Drive& drive) const {
  return drive.rd1_valid && !weight_read(drive) && !drive.sweep;
}

void Bench::check(const Drive& drive) {
  Vakb_bfn& dut = *dut_;
  const bool neural_level = drive.level == kNeural || drive.level == kLoop;
  const bool read_p1 = drive.valid_p1 && !drive.blank_p1 && neural_level;

  // Weight read and grants
  const bool wread = weight_read(drive);
  const bool want0 = grant0(drive);
  const bool want1 = grant1(drive);
  checks_ += 3;
  if (wread_probe() != wread) fail("bfn_wread_p1", wread, wread_probe());
  if (dut.bfn_rd0_grant != want0) fail("bfn_rd0_grant", want0, dut.bfn_rd0_grant);
  if (dut.bfn_rd1_grant != want1) fail("bfn_rd1_grant", want1, dut.bfn_rd1_grant);

  // Training read data of the last cycle's grants
  if (rd0_pending_) {
    checks_++;
    if (dut.bfn_bst_rdata_tr != rd0_status_) fail("bfn_bst_rdata_tr", rd0_status_, dut.bfn_bst_rdata_tr);
  }
  if (rd1_pending_) {
    for (int slot = 0; slot < 2; slot++) {
      for (int term = 0; term < kTerms2d; term++) {
        checks_++;
        const int actual = sext7(get(dut.bfn_w2d_rdata_tr, 84 * slot + 7 * term, 7));
        if (actual != rd1_w2d_[slot][term]) fail("bfn_w2d_rdata_tr", rd1_w2d_[slot][term], actual);
      }
    }
    for (int bank = 0; bank < RS_DEPTH; bank++) {
      for (int slot = 0; slot < 2; slot++) {
        checks_++;
        const int actual = sext7(get(dut.bfn_w1d_rdata_tr, 14 * bank + 7 * slot, 7));
        if (actual != rd1_w1d_[bank][slot]) fail("bfn_w1d_rdata_tr", rd1_w1d_[bank][slot], actual);
      }
    }
  }

  // P1 statuses
  for (int slot = 0; slot < 2; slot++) {
    const int expected = read_p1 ? static_cast<int>((read_p1_.status >> (2 * drive.off_p1[slot])) & 3) : kUnseen;
    const int actual = static_cast<int>((dut.bfn_status_p1 >> (2 * slot)) & 3);
    checks_++;
    if (actual != expected) fail("bfn_status_p1", expected, actual);
  }

  // P3 outputs
  if (expect_.size() >= 2) {
    const ExpectP3& expect = expect_.front();
    for (int slot = 0; slot < 2; slot++) {
      const int status = static_cast<int>((dut.bfn_status_p3 >> (2 * slot)) & 3);
      const int sum = sext13(dut.bfn_sum_p3 >> (13 * slot));
      const int dir = (dut.bfn_dir_p3 >> slot) & 1;
      const int src = (dut.bfn_src_p3 >> (2 * slot)) & 3;

      int want_dir;
      int want_src;
      if (drive.level == kBase || expect.status[slot] == kUnseen) {
        want_dir = drive.btb_dir_p3[slot];
        want_src = kCounter;
      } else if (expect.status[slot] != kNonBiased) {
        want_dir = expect.status[slot] == kBiasedT;
        want_src = kBiased;
      } else if (drive.level == kLoop && drive.loop_use_p3[slot]) {
        want_dir = drive.loop_pred_p3[slot];
        want_src = kLoopSrc;
      } else {
        want_dir = expect.sum[slot] >= 0;
        want_src = kNeuralSrc;
      }

      checks_ += 4;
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
  const bool neural_level = drive.level == kNeural || drive.level == kLoop;
  const bool read_p0 = drive.valid_p0 && !drive.blank_p0 && neural_level;
  const bool read_p1 = drive.valid_p1 && !drive.blank_p1 && neural_level;
  const bool wread = weight_read(drive);
  const bool want0 = grant0(drive);
  const bool want1 = grant1(drive);

  // Writes
  if (drive.sweep) {
    const int word = drive.sweep_row >> 1;
    tables_.status[2 * word] = 0;
    tables_.status[2 * word + 1] = 0;
    for (int slot = 0; slot < 2; slot++) {
      for (int term = 0; term < kTerms2d; term++) tables_.w2d[drive.sweep_row][slot][term] = 0;
      for (int bank = 0; bank < RS_DEPTH; bank++) tables_.w1d[bank][drive.sweep_row][slot] = 0;
    }
  } else {
    if (drive.bst_we) {
      uint32_t& row = tables_.status[drive.bst_wrow];
      row = (row & ~drive.bst_wmask) | (drive.bst_wdata & drive.bst_wmask);
    }
    if (drive.w2d_we) {
      for (int slot = 0; slot < 2; slot++) {
        for (int term = 0; term < kTerms2d; term++) {
          tables_.w2d[drive.w2d_wrow][slot][term] = drive.w2d_wdata[slot][term];
        }
      }
    }
    for (int bank = 0; bank < RS_DEPTH; bank++) {
      if (drive.w1d_we[bank]) {
        for (int slot = 0; slot < 2; slot++) {
          tables_.w1d[bank][drive.w1d_wrow[bank]][slot] = drive.w1d_wdata[bank][slot];
        }
      }
    }
  }

  // P1 sum from the 2D and 1D rows read now, zero without a weight read
  ExpectP3 expect;
  if (read_p1) {
    for (int slot = 0; slot < 2; slot++) {
      expect.status[slot] = static_cast<int>((read_p1_.status >> (2 * drive.off_p1[slot])) & 3);
    }
  }
  if (wread) {
    const int (*w2d)[kTerms2d] = tables_.w2d[read_p1_.w2d_row];
    for (int slot = 0; slot < 2; slot++) {
      int sum = w2d[slot][0];
      for (int i = 1; i < kTerms2d; i++) {
        const int x = drive.ghist_p1[i - 1] ? 1 : -1;
        sum += x * w2d[slot][i];
      }
      for (int depth = 0; depth < RS_DEPTH; depth++) {
        if (!drive.rs_valid_p1[depth]) continue;
        const int y = drive.rs_out_p1[depth] ? 1 : -1;
        sum += y * tables_.w1d[depth][drive.w1d_row_p1[depth]][slot];
      }
      expect.sum[slot] = sum;
      if (sum < sum_seen_min_) sum_seen_min_ = sum;
      if (sum > sum_seen_max_) sum_seen_max_ = sum;
    }
    neural_sums_++;
    if (drive.w2d_we && drive.w2d_wrow == read_p1_.w2d_row) w2d_collisions_++;
    for (int bank = 0; bank < RS_DEPTH; bank++) {
      if (drive.w1d_we[bank] && drive.w1d_wrow[bank] == drive.w1d_row_p1[bank]) w1d_collisions_++;
    }
    int first = 16;
    for (int offset = 15; offset >= read_p1_.start; offset--) {
      if (((read_p1_.status >> (2 * offset)) & 3) == kNonBiased) first = offset;
    }
    if (first == 15) only_last_++;
  } else if (read_p1) {
    skipped_reads_++;
    for (int offset = 0; offset < read_p1_.start; offset++) {
      if (((read_p1_.status >> (2 * offset)) & 3) == kNonBiased) {
        below_start_++;
        break;
      }
    }
  }
  expect_.push_back(expect);
  while (expect_.size() > 2) expect_.pop_front();

  // P0 status read
  ReadP0 next;
  if (read_p0) {
    const uint32_t key = drive.key[drive.hart_p0];
    const int srow = static_cast<int>(bst_row(drive.pc_p0, key, drive.hart_p0));
    next.read = true;
    next.status = tables_.status[srow];
    next.start = static_cast<int>(drive.pc_p0 & 0xf);
    next.w2d_row = static_cast<int>(w2d_row(drive.pc_p0, key, drive.hart_p0));
    if (drive.bst_we && drive.bst_wrow == srow) status_collisions_++;
  }
  read_p1_ = next;

  // Training reads
  rd0_pending_ = want0;
  if (want0) {
    rd0_grants_++;
    rd0_status_ = tables_.status[drive.rd0_bst_row];
  }
  rd1_pending_ = want1;
  if (want1) {
    rd1_grants_++;
    std::memcpy(rd1_w2d_, tables_.w2d[drive.rd1_w2d_row], sizeof(rd1_w2d_));
    for (int bank = 0; bank < RS_DEPTH; bank++) {
      for (int slot = 0; slot < 2; slot++) rd1_w1d_[bank][slot] = tables_.w1d[bank][drive.rd1_row[bank]][slot];
    }
    if (read_p1 && !wread) taken_port_++;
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
  read_p1_ = ReadP0();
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
  if (have_last_) {
    drive.valid_p1 = last_.valid_p0;
    drive.blank_p1 = last_.blank_p0;
  }
  for (int bank = 0; bank < RS_DEPTH; bank++) drive.w1d_row_p1[bank] = static_cast<int>(bits(8));
  for (int slot = 0; slot < 2; slot++) {
    drive.off_p1[slot] = static_cast<int>(bits(4));
    drive.btb_dir_p3[slot] = static_cast<int>(bits(1));
    drive.loop_use_p3[slot] = static_cast<int>(bits(1));
    drive.loop_pred_p3[slot] = static_cast<int>(bits(1));
  }
  return drive;
}

// hist_mode 0 random, 1 all taken and valid, 2 all not taken and valid,
// 3 stack empty
Drive Bench::random_drive(int level, int write_percent, int hist_mode) {
  Drive drive = idle(level);
  const bool neural_level = level == kNeural || level == kLoop;

  drive.valid_p0 = chance(85);
  drive.blank_p0 = chance(8);
  drive.hart_p0 = static_cast<int>(bits(1));
  drive.pc_p0 = bits(47);
  if (drive.valid_p1 && chance(5)) drive.valid_p1 = false;

  for (int i = 0; i < 11; i++) {
    drive.ghist_p1[i] = hist_mode == 0 ? chance(50) : hist_mode == 1;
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

  if (!neural_level) return drive;

  // Training reads
  drive.rd0_valid = chance(30);
  drive.rd0_bst_row = static_cast<int>(bits(8));
  drive.rd1_w2d_row = static_cast<int>(bits(8));
  drive.rd1_valid = chance(30);
  for (int bank = 0; bank < RS_DEPTH; bank++) drive.rd1_row[bank] = static_cast<int>(bits(8));

  // Training writes, often on a row that P0 or P1 reads for prediction
  const uint32_t key = key_[drive.hart_p0];
  if (chance(write_percent)) {
    drive.bst_we = true;
    drive.bst_wrow = chance(30) ? static_cast<int>(bst_row(drive.pc_p0, key, drive.hart_p0))
                                : static_cast<int>(bits(8));
    drive.bst_wdata = static_cast<uint32_t>(bits(32));
    drive.bst_wmask = chance(30) ? 0xffffffffu : static_cast<uint32_t>(bits(32));
  }
  if (chance(write_percent)) {
    drive.w2d_we = true;
    drive.w2d_wrow = chance(30) && read_p1_.read ? read_p1_.w2d_row : static_cast<int>(bits(8));
    for (int slot = 0; slot < 2; slot++) {
      for (int term = 0; term < kTerms2d; term++) drive.w2d_wdata[slot][term] = weight();
    }
  }
  for (int bank = 0; bank < RS_DEPTH; bank++) {
    if (chance(write_percent)) {
      drive.w1d_we[bank] = true;
      drive.w1d_wrow[bank] = chance(30) ? drive.w1d_row_p1[bank] : static_cast<int>(bits(8));
      for (int slot = 0; slot < 2; slot++) drive.w1d_wdata[bank][slot] = weight();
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

// Blank blocks only, until no weight read is left in the pipeline
void Bench::drain(int level) {
  for (int i = 0; i < 4; i++) {
    Drive drive = idle(level);
    drive.valid_p0 = chance(50);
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
    drive.valid_p0 = chance(50);
    drive.blank_p0 = true;
    drive.rd0_valid = level != kBase && chance(30);
    drive.rd1_valid = level != kBase && chance(30);
    cycle(drive);
  }
}

// Writes every row of every table while blocks are predicted. Mode 0 is
// random, mode 1 all +63, mode 2 all -64, mode 3 bias +63 and the rest -64.
void Bench::fill(int level, int mode) {
  for (int row = 0; row < kRows; row++) {
    Drive drive = random_drive(level, 0, 0);
    drive.bst_we = true;
    drive.bst_wrow = row;
    if (mode != 0) {
      drive.bst_wdata = 0xffffffffu;
    } else if (chance(50)) {
      drive.bst_wdata = static_cast<uint32_t>(bits(32));
    } else {
      uint32_t nb_mask = 0;
      for (int offset = 0; offset < 16; offset++) nb_mask |= static_cast<uint32_t>(chance(8)) << offset;
      drive.bst_wdata = status_row(nb_mask);
    }
    drive.bst_wmask = 0xffffffffu;
    drive.w2d_we = true;
    drive.w2d_wrow = row;
    for (int slot = 0; slot < 2; slot++) {
      for (int term = 0; term < kTerms2d; term++) {
        int value = weight();
        if (mode == 1) value = kWeightMax;
        if (mode == 2) value = kWeightMin;
        if (mode == 3) value = term == 0 ? kWeightMax : kWeightMin;
        drive.w2d_wdata[slot][term] = value;
      }
    }
    for (int bank = 0; bank < RS_DEPTH; bank++) {
      drive.w1d_we[bank] = true;
      drive.w1d_wrow[bank] = row;
      for (int slot = 0; slot < 2; slot++) {
        int value = weight();
        if (mode == 1) value = kWeightMax;
        if (mode >= 2) value = kWeightMin;
        drive.w1d_wdata[bank][slot] = value;
      }
    }
    drive.rd0_valid = false;
    drive.rd1_valid = false;
    cycle(drive);
  }
}

// Status row, 2D row and 1D rows of one training job
static void ask(Drive& drive, const Drive& job, bool status, bool weights) {
  drive.rd0_valid = status;
  drive.rd0_bst_row = job.rd0_bst_row;
  drive.rd1_valid = weights;
  drive.rd1_w2d_row = job.rd1_w2d_row;
  for (int bank = 0; bank < RS_DEPTH; bank++) drive.rd1_row[bank] = job.rd1_row[bank];
}

// Directed cases of the weight read, the grants and same-row writes
// Status row written with NON_BIASED at the offsets of the mask, then a P0
// block of that row
void Bench::issue_with_row(int level, int hart, uint64_t pc, uint32_t nb_mask) {
  Drive write = idle(level);
  write.bst_we = true;
  write.bst_wrow = static_cast<int>(bst_row(pc, key_[hart], hart));
  write.bst_wdata = status_row(nb_mask);
  write.bst_wmask = 0xffffffffu;
  cycle(write);

  Drive p0 = idle(level);
  p0.valid_p0 = true;
  p0.hart_p0 = hart;
  p0.pc_p0 = pc;
  cycle(p0);
}

void Bench::directed(int level) {
  drain(level);

  // NON_BIASED only below the start offset, only at offset 15, at the start
  // offset, and nowhere
  struct Case {
    int start;
    uint32_t nb_mask;
    bool read;
  } cases[] = {{8, 0x00ff, false}, {15, 0x7fff, false}, {1, 0x0001, false}, {0, 0x8000, true},
               {9, 0x8000, true},  {15, 0x8000, true},  {5, 0x0020, true},  {0, 0x0000, false}};
  for (const Case& test : cases) {
    for (int trial = 0; trial < 8; trial++) {
      const int hart = static_cast<int>(bits(1));
      const uint64_t pc = (bits(47) & ~uint64_t(0xf)) | static_cast<uint64_t>(test.start);
      issue_with_row(level, hart, pc, test.nb_mask);

      Drive p1 = idle(level);
      p1.rd1_valid = true;
      p1.rd1_w2d_row = static_cast<int>(bits(8));
      for (int bank = 0; bank < RS_DEPTH; bank++) p1.rd1_row[bank] = static_cast<int>(bits(8));
      if (weight_read(p1) != test.read) fail("directed weight read", test.read, !test.read);
      cycle(p1);
      cycle(idle(level));
      cycle(idle(level));
    }
  }

  // One job's two reads granted in one cycle, status first and weights first
  for (int trial = 0; trial < 16; trial++) {
    Drive job;
    job.rd0_bst_row = static_cast<int>(bits(8));
    job.rd1_w2d_row = static_cast<int>(bits(8));
    for (int bank = 0; bank < RS_DEPTH; bank++) job.rd1_row[bank] = static_cast<int>(bits(8));

    Drive both = idle(level);
    ask(both, job, true, true);
    if (!grant0(both) || !grant1(both)) fail("directed grants in one cycle", 1, 0);
    cycle(both);
    cycle(idle(level));

    const int hart = static_cast<int>(bits(1));
    const uint64_t pc = bits(47);
    issue_with_row(level, hart, pc, 0xffff);
    Drive status_first = idle(level);
    ask(status_first, job, true, true);
    if (!grant0(status_first) || grant1(status_first)) fail("directed status grant first", 1, 0);
    cycle(status_first);
    Drive weights_later = idle(level);
    ask(weights_later, job, false, true);
    if (!grant1(weights_later)) fail("directed weight grant later", 1, 0);
    cycle(weights_later);
    cycle(idle(level));

    Drive weights_first = idle(level);
    weights_first.valid_p0 = true;
    weights_first.hart_p0 = static_cast<int>(bits(1));
    weights_first.pc_p0 = bits(47);
    ask(weights_first, job, true, true);
    if (grant0(weights_first) || !grant1(weights_first)) fail("directed weight grant first", 1, 0);
    cycle(weights_first);
    Drive status_later = idle(level);
    ask(status_later, job, true, false);
    if (!grant0(status_later)) fail("directed status grant later", 1, 0);
    cycle(status_later);
    cycle(idle(level));
    cycle(idle(level));
  }

  // Training writes to the rows that a block reads in the same cycle
  for (int trial = 0; trial < 16; trial++) {
    const int hart = static_cast<int>(bits(1));
    const uint64_t pc = bits(47);
    Drive p0 = idle(level);
    p0.valid_p0 = true;
    p0.hart_p0 = hart;
    p0.pc_p0 = pc;
    p0.bst_we = true;
    p0.bst_wrow = static_cast<int>(bst_row(pc, key_[hart], hart));
    p0.bst_wdata = status_row(0x8000 | static_cast<uint32_t>(bits(16)));
    p0.bst_wmask = chance(50) ? 0xffffffffu : 0xc0000000u | static_cast<uint32_t>(bits(30));
    cycle(p0);

    Drive p1 = idle(level);
    for (int i = 0; i < 11; i++) p1.ghist_p1[i] = chance(50);
    for (int depth = 0; depth < RS_DEPTH; depth++) {
      p1.rs_valid_p1[depth] = chance(80);
      p1.rs_out_p1[depth] = chance(50);
      p1.w1d_we[depth] = true;
      p1.w1d_wrow[depth] = p1.w1d_row_p1[depth];
      for (int slot = 0; slot < 2; slot++) p1.w1d_wdata[depth][slot] = weight();
    }
    p1.w2d_we = true;
    p1.w2d_wrow = read_p1_.w2d_row;
    for (int slot = 0; slot < 2; slot++) {
      for (int term = 0; term < kTerms2d; term++) p1.w2d_wdata[slot][term] = weight();
    }
    if (!weight_read(p1)) fail("directed same-row weight read", 1, 0);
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
      {"weight grant beside a P1 block", taken_port_, 100},
      {"blocks without weight read", skipped_reads_, 1000},
      {"NON_BIASED below start only", below_start_, 40},
      {"NON_BIASED at offset 15 only", only_last_, 40},
      {"status write beside its read", status_collisions_, 100},
      {"2D write beside its read", w2d_collisions_, 100},
      {"1D write beside its read", w1d_collisions_, 1000},
      {"resets in mid-traffic", resets_ - 1, 3},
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
