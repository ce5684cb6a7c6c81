// =============================================================================
// akb_model.h
// Fetch-block reference model of the prediction unit
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <optional>
#include <string>
#include <vector>

#include "akb_model_defs.h"

namespace akb {

// -----------------------------------------------------------------------------
// Histories
// -----------------------------------------------------------------------------
struct StackEntry {
    bool     valid = false;
    uint32_t tag   = 0;
    bool     out   = false;
    uint32_t pos   = 0;
    bool operator==(const StackEntry& o) const {
        return valid == o.valid && tag == o.tag && out == o.out && pos == o.pos;
    }
};

struct Hist {
    uint32_t ghist = 0;
    uint32_t path  = 0;
    std::array<StackEntry, RS_DEPTH> stack{};   // index 0 is depth 1

    bool operator==(const Hist& o) const { return ghist == o.ghist && path == o.path && stack == o.stack; }
    void pack(Bits& v, int lsb) const;
    void unpack(const Bits& v, int lsb);
    std::string describe() const;
};

using LoopCounts = std::array<uint32_t, LOOP_ENTRIES>;

// Inputs of the update function for one slot
struct UpdateSlot {
    bool     reach = false;
    bool     cond  = false;
    bool     taken = false;
    int      stat  = ST_UNSEEN;
    uint64_t q     = 0;
    bool     lhit  = false;
    bool     ldir  = false;
    int      lid   = 0;
};

void hist_update(Hist& h, LoopCounts* counts, const UpdateSlot& s);

// -----------------------------------------------------------------------------
// Table entries
// -----------------------------------------------------------------------------
struct L0Entry {
    bool     valid = false;
    int      hart  = 0;
    uint32_t keyf  = 0;
    uint64_t pc    = 0;
    bool     end   = false;
    bool     s0v   = false;
    int      s0off = 0;
    bool     s0cmp = false;
    int      s0ctr = 0;
    uint64_t s0tgt = 0;
    int      s1typ = BR_NONE;
    int      s1off = 0;
    bool     s1cmp = false;
    int      s1ctr = 0;
    uint64_t s1tgt = 0;
    bool     an_valid = false;   // after-next PC
    uint64_t an_pc = 0;
};

struct LoopEntry {
    bool     valid = false;
    uint32_t tag   = 0;
    bool     dir   = false;
    uint32_t trip  = 0;
    uint32_t conf  = 0;
};

// Discovered branch of an FTQ entry
struct Discovered {
    bool     valid = false;
    int      off   = 0;
    int      type  = BR_NONE;
    bool     cmp   = false;
    bool     taken = false;
};

// -----------------------------------------------------------------------------
// Predicted block
// -----------------------------------------------------------------------------
struct SlotPred {
    bool     valid = false;   // usable slot of the BTB entry
    int      off   = 0;
    int      type  = BR_NONE;
    bool     cmp   = false;
    int      ctr   = 0;
    bool     l0same = false;
    int      l0ctr = 0;
    uint64_t l0tgt = 0;
    uint64_t btb_target = 0;
    // P1
    bool     p1_reach = false;
    bool     p1_taken = false;
    uint64_t p1_target = 0;
    // P3
    int      stat  = ST_UNSEEN;
    int      src   = SRC_COUNTER;
    int      sum   = 0;
    bool     lhit  = false;
    bool     ldir  = false;
    int      lid   = 0;
    bool     lconf = false;
    uint32_t ltrip = 0;
    bool     sc_sign = false;   // recorded SC bits of the neural direction
    bool     sc_conf = false;
    bool     sc_flip = false;   // the SC changed the direction
    bool     sc_used = false;   // the SC row of the P3 decision applied
    bool     reach = false;
    bool     taken = false;
    uint64_t target = 0;
};

struct Block {
    uint64_t serial = 0;
    int      lane   = 0;
    int      hart   = 0;
    uint64_t pc     = 0;
    bool     blank  = false;
    bool     first_after_redirect = false;
    bool     killed = false;
    uint64_t epoch = 0;          // settings in force when the block was issued
    uint64_t issue_cycle = 0;

    // P0 reads
    bool     bhit = false;
    int      bway = 0;
    int      bvld = 0;
    uint64_t bent = 0;
    uint32_t bst  = 0;
    bool     l0hit = false;
    int      l0idx = 0;
    L0Entry  l0e;
    uint64_t p0_next = 0;

    // P1, with the history before the pair
    Hist     hist_before;
    uint32_t ghist_unfiltered = 0;   // B: shifted by A's P1 outcomes
    bool     wread = false;          // own status row holds NON_BIASED from the start offset
    bool     ind_read = false;       // P2 read of an IJUMP or ICALL block
    std::array<std::array<int, W2D_TERMS>, SLOTS> w2d{};
    std::array<std::array<int, SLOTS>, RS_DEPTH> w1d{};
    uint32_t ind_index = 0;
    uint64_t ient = 0;
    bool     ihit = false;
    uint32_t rptr = 0;
    uint64_t rtop = 0;
    uint64_t ras_top = 0;
    uint64_t p1_next = 0;
    bool     loop_read = false;

    // SC rows and counters read in P1, sign and confidence bits of P2
    uint32_t sc_bias_row = 0, sc_short_row = 0, sc_long_row = 0;
    std::array<std::array<int, 2>, SLOTS> sc_bias{};   // slot, neural direction
    std::array<int, SLOTS> sc_short{}, sc_long{};
    int      sc_sign_bits = 0;                         // bit 2s+d
    int      sc_conf_bits = 0;

    std::array<SlotPred, SLOTS> slot{};

    // P3
    uint64_t next  = 0;
    int      end   = 15;
    bool     cross = false;
};

// FTQ entry: block as committed, then corrected by redirects
struct FtqEntry {
    bool       held    = false;
    bool       fetched = false;
    int        role    = ROLE_ALONE;
    uint64_t   alone_cycle = 0;        // cycle in which a redirect turned a FIRST ALONE
    uint64_t   shown_cycle = 0;        // first cycle on a fetch lane
    Block      blk;
    Discovered disc;
    uint64_t   next = 0;
    std::array<bool, SLOTS> reach{};
    std::array<bool, SLOTS> taken{};
    uint64_t   commit_serial = 0;
};

// One or two consecutive blocks of one hart in one stage slot
struct Pair {
    uint64_t serial = 0;
    int      hart = 0;
    bool     blank = false;
    bool     killed = false;
    bool     first_after_redirect = false;
    std::array<bool, LANES>  valid{};
    std::array<Block, LANES> blk{};
    uint64_t loaded_a = 0;       // A PC that P0 loaded into the PC register after this pair
    bool     wread = false;
    int      lanes() const { return (int)valid[0] + (int)valid[1]; }
    int      last() const { return valid[1] ? 1 : 0; }
};

// PC register of a hart
struct Candidate {
    uint64_t a = 0;
    uint64_t b = 0;
    bool     b_valid = false;
    int      cause = BOUT_RESTART;
};

// -----------------------------------------------------------------------------
// Training job
// -----------------------------------------------------------------------------
// One block of a job, job lane 0 for A and 1 for B
struct JobLane {
    FtqEntry e;
    int      outcome[SLOTS] = {0, 0};
    bool     status_work = false;
    bool     weight_work = false;
    bool     status_slot[SLOTS] = {false, false};
    bool     disc_status = false;
    bool     train[SLOTS] = {false, false};
    bool     loop_slot[SLOTS] = {false, false};
    bool     sc_train[SLOTS] = {false, false};
    bool     sc_work = false;
    uint32_t ghist = 0;                // 11 unfiltered outcomes of this block
    uint32_t sc_ghist = 0;             // replica before this block, for its SC rows
    uint32_t sc_path = 0;
    uint32_t ind_index = 0;
    uint32_t loop_count[SLOTS] = {0, 0};
    bool     btb_write = false;
    bool     btb_done  = false;
    bool     ind_write = false;
    bool     ind_done  = false;
    // Built entries
    struct Slot1 {
        int      typ = BR_NONE;
        int      off = 0;
        bool     cmp = false;
        int      ctr = 0;
        uint64_t target = 0;
        bool     keep_raw = false;
        uint32_t raw = 0;
        bool     far = false;
    };
    bool     new_end = false;
    bool     s0v = false;
    int      s0off = 0;
    bool     s0cmp = false;
    int      s0ctr = 0;
    uint64_t s0target = 0;
    Slot1    s1;
    uint32_t btb_tag = 0;
    uint32_t btb_set = 0;
    bool     btb_hit = false;
    int      btb_way = 0;
    int      btb_vld = 0;
    uint64_t ind_entry = 0;
};

struct Job {
    uint64_t serial = 0;
    int      hart = 0;
    uint32_t key  = 0;
    int      level = LVL_LOOP;
    int      lanes = 1;
    uint32_t path = 0;                         // path before the pair
    std::array<JobLane, LANES> lane{};
    bool     status_work = false;
    bool     weight_work = false;
    bool     loop_work = false;
    bool     sc_work = false;
    std::array<uint32_t, RS_DEPTH> rows{};     // single-block 1D rows of A, which give the word
    std::array<bool, RS_DEPTH> rs_valid{};
    std::array<bool, RS_DEPTH> rs_out{};
    bool     rd0_granted = false;      // status rows, P0 read port
    bool     rd1_granted = false;      // 2D, 1D and SC rows, P1 read port
    uint64_t rd0_cycle = 0;
    uint64_t rd1_cycle = 0;
    bool     committed = false;
    uint64_t commit_cycle = 0;
    bool     writes_pending() const {
        for (int l = 0; l < lanes; l++)
            if ((lane[l].btb_write && !lane[l].btb_done) || (lane[l].ind_write && !lane[l].ind_done)) return true;
        return false;
    }
};

// -----------------------------------------------------------------------------
// Ports and probes of one cycle
// -----------------------------------------------------------------------------
struct PortIn {
    bool     rst_n = false;
    int      fetch_stall = 0;              // bit l stalls lane l
    bool     dec_valid = false;
    int      dec_hart = 0;
    int      dec_idx = 0;
    int      dec_off = 0;
    int      dec_kind = 0;
    uint64_t dec_next = 0;
    bool     dec_call = false;
    bool     dec_cmp = false;
    bool     exe_valid = false;
    int      exe_hart = 0;
    int      exe_idx = 0;
    int      exe_off = 0;
    bool     exe_taken = false;
    uint64_t exe_next = 0;
    int      exe_type = 0;
    bool     exe_cmp = false;
    int      ret_valid = 0;                // bit l for lane l
    int      ret_hart = 0;
    std::array<int, 2> ret_idx{};
    int      ret_outcome = 0;              // lane l slot s at bits 4l+2s+1:4l+2s
    bool     psel = false;
    bool     penable = false;
    bool     pwrite = false;
    uint32_t paddr = 0;
    uint32_t pwdata = 0;
    uint32_t pstrb = 0;
    uint32_t pprot = 0;
};

// Lane l of a two-lane field is element l; packed per-slot fields keep the
// port layout (lane l slot s at bit 2l+s, offsets at 8l+4s)
struct Probe {
    bool     ready = false;
    int      fetch_valid = 0;
    int      fetch_hart = 0;
    std::array<int, 2>      fetch_idx{};
    std::array<int, 2>      fetch_role{};
    std::array<uint64_t, 2> fetch_pc{};
    std::array<int, 2>      fetch_end{};
    std::array<bool, 2>     fetch_cross{};
    int      fetch_slot_valid = 0;
    int      fetch_slot_offset = 0;
    int      fetch_slot_taken = 0;
    std::array<uint64_t, 2> fetch_next{};
    uint32_t prdata = 0;
    bool     pready = false;
    bool     pslverr = false;
    uint32_t pmu = 0;

    int      p0_valid = 0;
    int      p0_hart = 0;
    std::array<uint64_t, 2> p0_pc{};
    bool     p0_blank = false;
    bool     p1_override = false;
    bool     p1_disc_b = false;
    bool     p3_override = false;
    int      cmt_valid = 0;
    int      cmt_hart = 0;
    std::array<int, 2> cmt_idx{};
    std::array<int, 2> cmt_role{};
    Bits     cmt_entry{2 * CE_W};
    Bits     cmt_target{4 * PC_W};
    Bits     hist_spec{2 * HST_W};
    Bits     hist_final{2 * HST_W};
    Bits     hist_rep{2 * HST_W};
    Bits     final_cnt{2 * LOOP_ENTRIES * 10};
    Bits     rep_cnt{2 * LOOP_ENTRIES * 10};
    Bits     ras_ptr{2 * 5};
    Bits     ras_stack{2 * RAS_DEPTH * PC_W};
    bool     trn_commit = false;
    bool     trn_btb_write = false;
    bool     trn_ind_write = false;
    bool     trn_drop = false;
    int      trn_bdisc = 0;                // held part's SECOND discarded, bit h for hart h
    bool     trn_build_valid = false;      // a job candidate enters the build
    int      trn_build_hart = 0;

    // Weight read of the P1 pair and training read grants
    bool     have_grants = false;
    bool     wread_p1 = false;
    bool     rd0_grant = false;
    bool     rd1_grant = false;

    // Write ports of the training unit, job lane j (A 0, B 1)
    bool     have_writes = false;
    int      bst_we = 0;
    uint32_t bst_wrow = 0;                 // lane j at bits 8j+7:8j
    uint64_t bst_wdata = 0, bst_wmask = 0; // lane j at bits 32j+31:32j
    int      w2d_we = 0;
    uint32_t w2d_wrow = 0;
    Bits     w2d_wdata{2 * 168};
    uint64_t w1d_we = 0;
    Bits     w1d_wword{36 * 6};
    Bits     w1d_wdata{36 * 56};
    Bits     w1d_wmask{36 * 4};
    bool     theta_we = false;
    uint32_t theta = 0, tc = 0;
    uint32_t btb_set = 0, btb_way = 0, btb_valid_ways = 0;
    bool     btb_alloc = false, btb_s1_new = false;
    uint64_t btb_entry = 0, btb_s1_target = 0, btb_pc = 0;
    uint32_t ind_idx = 0;
    uint64_t ind_entry = 0;
    bool     loop_valid = false;
    uint32_t loop_hart = 0, loop_slot_valid = 0, loop_hit = 0, loop_alloc = 0, loop_taken = 0;
    uint32_t loop_id = 0;                  // slot i (A0, A1, B0, B1) at bits 6i+5:6i
    uint64_t loop_cnt = 0;                 // slot i at bits 10i+9:10i
    Bits     loop_pc{4 * 47};

    // SC read and write ports of the training unit
    bool     have_sc = false;
    int      sc_rvalid = 0;
    uint32_t sc_bias_row = 0, sc_short_row = 0, sc_long_row = 0;      // lane j at bits 8j+7:8j
    int      sc_we = 0;
    uint32_t sc_wbias_row = 0, sc_wshort_row = 0, sc_wlong_row = 0;
    uint64_t sc_bias_wdata = 0;                                        // lane j at bits 24j+23:24j
    uint64_t sc_short_wdata = 0, sc_long_wdata = 0;                    // lane j at bits 12j+11:12j
    bool     sc_theta_we = false;
    uint32_t sc_theta = 0, sc_tc = 0;
};

// -----------------------------------------------------------------------------
// Events for the testbench
// -----------------------------------------------------------------------------
struct RedirectEvent {
    bool     accepted = false;
    bool     from_exe = false;
    int      hart = 0;
    int      idx = 0;
    int      off = 0;
    int      type = 0;
    bool     flush_all = false;
    uint64_t next = 0;
    uint64_t cycle = 0;
    std::vector<int> discarded;
};

// A job that times the builder cycle of a discarded part: the part's own job,
// or when the part has no work, the retire job that it moved into the skid
// register (behind 1). Ordinal counts every job that reaches the buffer since
// the start of the run, as JOB_CREATED does at the port.
struct OrphanJob {
    int      hart = 0;
    uint64_t ordinal = 0;
    int      behind = 0;
};

struct Stats {
    uint64_t p1_overrides = 0;
    uint64_t p3_overrides = 0;
    uint64_t commits = 0;
    uint64_t blank_commits = 0;
    uint64_t jobs_created = 0;
    uint64_t jobs_dropped = 0;
    uint64_t jobs_committed = 0;
    uint64_t btb_writes = 0;
    uint64_t ind_writes = 0;
    uint64_t btb_skips = 0;
    uint64_t train_slots = 0;
    uint64_t weight_reads = 0;
    uint64_t rd0_grants = 0;
    uint64_t rd1_grants = 0;
    uint64_t repairs = 0;
    uint64_t hart_apply_delays = 0;    // bit n set by a hart-mode change seen n cycles after its condition
    uint64_t mode_sweeps = 0;          // sweeps of a re-initialize written with a hart-mode change
    uint64_t fetches = 0;
    uint64_t retires = 0;
    uint64_t checks = 0;

    // Corner cases
    uint64_t nb_turn = 0;              // status row turns a biased offset NON_BIASED
    uint64_t nb_turn_inflight = 0;     // ... with two or more held entries of the old status
    uint64_t nb_wrong_path = 0;        // NON_BIASED slot 1 removed by a redirect at NON_BIASED slot 0
    uint64_t ind_swept_zero = 0;       // indirect slot 1 with tag hash zero reading a zero-tag entry
    std::vector<uint64_t> ind_swept_zero_sweep;   // the same, counted after each sweep
    uint64_t park_wait = 0;            // parked restart block held while the other hart commits at P3
    uint64_t park_p3 = 0;              // restart block parked in the cycle of a P3 override at it

    // Pairs
    uint64_t issue_cycles = 0;         // cycles in which P0 issued
    uint64_t issued_blocks = 0;        // blocks issued by P0, both lanes
    uint64_t two_block_pairs = 0;
    uint64_t b_out_half = 0;
    uint64_t b_out_l0 = 0;
    uint64_t b_out_credit = 0;
    uint64_t b_out_restart = 0;
    uint64_t b_disc_p1 = 0;
    uint64_t b_disc_p3 = 0;
    uint64_t held_firsts = 0;          // FIRST retired alone and held for its SECOND
    uint64_t shared_w1d_rows = 0;      // P1 pairs whose blocks pick one row of the 1D word

    // Requests that meet on one entry, row or hart
    uint64_t orphan_same = 0;          // flush-all in the cycle of its FIRST's lone retire
    uint64_t orphan_held = 0;          // flush-all with a FIRST's part held from an earlier retire
    uint64_t orphan_wait = 0;          // retires placed in the skid register by an A-alone job
    uint64_t orphan_both = 0;          // cycles in which A-alone jobs of both harts wait
    uint64_t skid_jobs = 0;            // jobs created from the skid register
    uint64_t restart_both = 0;         // restart blocks of both harts eligible in one cycle
    uint64_t meet_bst_row = 0;         // status row written and read by a two-block P0 pair
    uint64_t meet_w2d_row = 0;         // 2D row written and read by a two-block P1 pair
    uint64_t meet_loop_entry = 0;      // loop entry written and looked up in one cycle
    uint64_t meet_loop_ab = 0;         // slot of B hitting the loop entry that A hit
    uint64_t meet_loop_slot = 0;       // slot 1 hitting the loop entry that slot 0 of its block hit
    uint64_t meet_btb_half = 0;        // BTB write beside a P0 read of the other half
    uint64_t meet_ind_half = 0;        // indirect write beside a P2 read of the other RAM

    // Statistical corrector, counted per slot
    uint64_t sc_changes = 0;           // committed slots whose direction the SC changed
    uint64_t sc_right = 0;             // retired changed slots whose outcome was the SC direction
    uint64_t sc_wrong = 0;             // ... the neural direction
    uint64_t sc_slots = 0;             // committed slots that took the SC row of the P3 decision
    uint64_t sc_trained = 0;           // slots that trained the SC at a commit
    uint64_t sc_jobs = 0;              // committed jobs with SC work
    uint64_t sc_only_jobs = 0;         // ... with no status, weight or loop work
    uint64_t sc_theta_up = 0;
    uint64_t sc_theta_down = 0;
    uint64_t sc_saturate = 0;          // counter at a limit trained past it
    uint64_t meet_sc_row = 0;          // SC row written by a commit and read by P1 in one cycle
    uint64_t sc_en_changes = 0;        // applied SC enable changes
};

// -----------------------------------------------------------------------------
// Model
// -----------------------------------------------------------------------------
class Model {
public:
    Model();

    // Advance one cycle: in holds the port inputs sampled at the edge that
    // ends the cycle, pr the outputs and probes seen during it.
    bool cycle(const PortIn& in, const Probe& pr);

    bool               failed() const { return failed_; }
    const std::string& failure() const { return failure_; }
    uint64_t           cycle_count() const { return cyc_; }

    // Testbench queries
    std::vector<RedirectEvent> redirect_events;       // filled each cycle
    std::vector<OrphanJob>     orphan_jobs;           // A-alone jobs of discarded parts created this cycle
    bool     ready() const { return ready_; }
    bool     entry_held(int hart, int idx) const;
    int      head(int hart) const { return head_[hart]; }
    int      held_count(int hart) const { return count_[hart]; }
    bool     pc_valid(int hart) const { return pc_valid_[hart]; }
    uint64_t redirect_cycle(int hart) const { return last_redirect_cycle_[hart]; }
    int      level() const { return level_; }
    bool     two_hart() const { return two_hart_; }
    uint32_t threshold() const { return theta_; }
    bool     theta_change_queued() const;
    bool     theta_commit_in_two() const;
    uint32_t sc_threshold() const { return sc_theta_; }
    int      sc_count() const { return sc_tcount_; }
    bool     sc_enabled() const { return sc_en_; }
    uint64_t dropped() const { return dropped_; }
    const Stats& stats() const { return stats_; }
    int      half_size() const { return two_hart_ ? FTQ_DEPTH / 2 : FTQ_DEPTH; }
    int      half_base(int hart) const { return two_hart_ && hart ? FTQ_DEPTH / 2 : 0; }
    bool     in_sweep() const { return sweep_; }
    bool     in_drain() const { return drain_; }
    bool     drain_ready() const { return drain_condition(); }
    bool     hart_change_pending() const { return hart_change_pending_; }
    bool     repairing(int hart) const { return cyc_ + 1 < repair_until_[hart]; }
    uint64_t settings_epoch() const { return epoch_; }
    bool     parked(int hart) const { return park_[hart].has_value(); }
    bool     p1_live(int hart) const { return p1_ && p1_->hart == hart && !p1_->killed && !p1_->blank; }
    int      role(int idx) const { return ftq_[idx].role; }

    // Direct table access for unit tests
    uint64_t btb_raw(int set, int way) const { return btb_[set][way]; }
    void     set_btb_raw(int set, int way, uint64_t v) { btb_[set][way] = v; }
    uint64_t far_entry(int i) const { return far_[i]; }
    uint32_t lfsr() const { return lfsr_; }
    uint32_t plru() const { return plru_; }
    const L0Entry& l0(int i) const { return l0_[i]; }
    uint32_t bst(int row) const { return bst_[row]; }
    int      w2d(int row, int slot, int term) const { return w2d_[row][slot][term]; }
    int      w1d(int bank, int row, int slot) const { return w1d_[bank][row][slot]; }
    const LoopEntry& loop(int i) const { return loop_[i]; }
    uint64_t ind(int i) const { return ind_[i]; }
    int      tcount() const { return tcount_; }
    int      sc_bias(int row, int slot, int dir) const { return sc_bias_[row][slot][dir]; }
    int      sc_short(int row, int slot) const { return sc_short_[row][slot]; }
    int      sc_long(int row, int slot) const { return sc_long_[row][slot]; }
    void     set_sc_bias(int row, int slot, int dir, int v) { sc_bias_[row][slot][dir] = v; }
    void     set_sc_short(int row, int slot, int v) { sc_short_[row][slot] = v; }
    void     set_sc_long(int row, int slot, int v) { sc_long_[row][slot] = v; }
    void     set_sc_threshold(uint32_t t, int count) { sc_theta_ = t; sc_tcount_ = count; }

    // Pure rules, public for the unit tests
    static void     plru_touch(uint32_t& tree, int entry);
    static int      plru_victim(uint32_t tree);
    static uint32_t lfsr_step(uint32_t v);
    static uint64_t btb_s0_target(uint64_t bent, uint64_t p);
    uint64_t        btb_s1_target(uint64_t bent, uint64_t p) const;
    uint64_t        l0_next(const L0Entry& e) const;
    uint64_t        encode_btb(JobLane& j);
    bool            skip_btb_write(JobLane& j);
    void            build_btb(Job& j, int lane = 0);
    void            build_ind(Job& j, int lane = 0);
    void            decide_work(Job& j) const;
    void            train_bfn(Job& j);
    void            train_loop(Job& j);
    void            train_sc(Job& j);
    void            sc_rows(const Job& j, int lane, uint32_t& bias, uint32_t& shrt, uint32_t& lng) const;
    void            count_status_turns(uint32_t row, uint32_t before, uint32_t after);

    // Settings for unit tests
    void force_settings(int level, bool two_hart, bool keyed, uint32_t key0, uint32_t key1);
    void force_sc(bool enable) { sc_en_ = req_sc_en_ = enable; }

    // Options
    bool ras_fix_on_p3 = true;     // restore the RAS of a P3 override from its checkpoint
    int  loop_read_stage = 1;
    int  job_delay = 2;            // cycles from retire processing to the job's arrival in the buffer
    int  hart_apply_min = 1;       // cycles from an empty FTQ, pipeline and buffer to the new hart mode
    int  hart_apply_max = 4;
    bool verbose = false;
    void log(const std::string& s) const;

private:
    // State
    uint64_t cyc_ = 0;
    bool     failed_ = false;
    std::string failure_;
    Stats    stats_;

    bool     in_reset_ = true;
    int      reset_cycles_ = 0;
    int      reset_release_ = 0;
    bool     ready_ = false;
    uint64_t ready_cycle_ = 0;
    bool     sweep_ = false;
    uint64_t sweep_end_min_ = 0;       // earliest cycle of the first non-blank issue after the sweep
    bool     drain_ = false;
    uint64_t drain_start_ = 0;
    bool     reinit_pending_ = false;

    // Settings
    int      level_ = LVL_LOOP;
    bool     two_hart_ = false;
    bool     keyed_ = false;
    uint32_t key_[HARTS] = {0, 0};
    bool     sc_en_ = true;
    bool     req_sc_en_ = true;
    int      req_level_ = LVL_LOOP;
    bool     req_two_hart_ = false;
    bool     req_keyed_ = false;
    uint32_t req_key_[HARTS] = {0, 0};
    uint64_t epoch_ = 0;
    uint64_t hart_apply_cycle_ = 0;
    uint64_t hart_cond_cycle_ = 0;

    // Tables
    std::array<std::array<uint64_t, BTB_WAYS>, BTB_SETS> btb_{};
    std::array<uint64_t, FAR_ENTRIES> far_{};
    int      far_ptr_ = 0;
    uint32_t lfsr_ = 0xACE1;
    std::array<L0Entry, L0_ENTRIES> l0_{};
    std::array<L0Entry, L0_ENTRIES> l0_start_{};
    std::vector<Block> l0_pending_;
    struct L0Record {
        bool valid = false;
        int  entry = 0;
    };
    std::array<L0Record, HARTS> l0_record_{};
    uint32_t plru_ = 0;
    std::array<uint32_t, BST_ROWS> bst_{};
    std::array<std::array<std::array<int, W2D_TERMS>, SLOTS>, W2D_ROWS> w2d_{};
    std::vector<std::array<std::array<int, SLOTS>, W1D_ROWS>> w1d_;
    uint32_t theta_ = THETA_INIT;
    int      tcount_ = 0;
    std::array<std::array<std::array<int, 2>, SLOTS>, SC_ROWS> sc_bias_{};
    std::array<std::array<int, SLOTS>, SC_ROWS> sc_short_{}, sc_long_{};
    uint32_t sc_theta_ = SC_THETA_INIT;
    int      sc_tcount_ = 0;
    uint32_t sc_theta_start_ = SC_THETA_INIT;
    std::array<LoopEntry, LOOP_ENTRIES> loop_{};
    std::array<uint64_t, IND_ENTRIES> ind_{};
    std::array<std::array<uint64_t, RAS_DEPTH>, HARTS> ras_{};
    std::array<uint32_t, HARTS> ras_ptr_{};
    bool     ras_seeded_ = false;

    // Histories
    std::array<Hist, HARTS> spec_{}, final_{}, rep_{};
    std::array<LoopCounts, HARTS> final_cnt_{}, rep_cnt_{};
    std::array<Hist, FTQ_DEPTH / SNAP_INTERVAL> snap_{};
    std::array<LoopCounts, FTQ_DEPTH / SNAP_INTERVAL> snap_cnt_{};

    // Pipeline
    uint64_t serial_ = 0;
    std::array<Candidate, HARTS> pcreg_{};
    std::array<bool, HARTS> pc_valid_{};
    std::optional<Pair> p1_, p2_, p3_;
    std::array<std::optional<Block>, HARTS> park_;
    std::array<bool, HARTS> first_after_redirect_{};
    int      last_pick_ = 1;
    std::array<uint64_t, HARTS> repair_until_{};     // first cycle with the repaired histories
    struct PendingRepair {
        bool     valid = false;
        bool     flush_all = false;
        int      k = 0;
        uint64_t accept_cycle = 0;
    };
    std::array<PendingRepair, HARTS> pending_repair_{};
    void     start_repair(int hart);
    std::array<bool, HARTS> repairing_{};
    std::array<uint64_t, HARTS> last_redirect_cycle_{};
    std::array<bool, HARTS> last_redirect_exe_{};

    // FTQ
    std::array<FtqEntry, FTQ_DEPTH> ftq_{};
    std::array<int, HARTS> head_{}, tail_{}, count_{}, fetch_ptr_{};

    // Redirect windows and registered port inputs
    struct Window {
        bool open = false;
        bool flush_all = false;
        int  idx = 0;
        int  off = 0;
        uint64_t accept_cycle = 0;
    };
    std::array<Window, HARTS> window_{};
    PortIn   prev_in_;

    // Training
    struct BtbWriteRecord {
        bool     valid = false;
        uint32_t set = 0, way = 0, valid_ways = 0;
        bool     alloc = false, s1_new = false;
        uint64_t entry = 0, pc = 0, s1_target = 0;
        bool same(const BtbWriteRecord& o) const {
            return valid && o.valid && set == o.set && way == o.way && valid_ways == o.valid_ways &&
                   alloc == o.alloc && s1_new == o.s1_new && entry == o.entry && pc == o.pc &&
                   s1_target == o.s1_target;
        }
    };
    BtbWriteRecord last_btb_write_;
    std::array<int, 2> write_wait_{};      // refused cycles of the BTB and indirect ports, up to 8
    void     count_write_waits(const Probe& pr);
    std::deque<Job> jobs_;
    // FIRST retired without its SECOND, held per hart
    struct HeldPart {
        bool     valid = false;
        int      second_idx = 0;
        uint64_t cycle = 0;
        Job      job;
    };
    std::array<HeldPart, HARTS> held_part_{};
    // A alone after its SECOND was discarded, the retire job of this cycle
    // and the one retire job that waits a cycle for the builder
    std::array<std::optional<Job>, HARTS> orphan_{};
    std::array<uint64_t, HARTS> orphan_cycle_{};
    std::optional<Job> retire_job_;
    std::optional<Job> skid_;
    int      skid_behind_part_ = -1;   // hart of a part without work that moved the skid job

    // Table writes of the cycle, for the counts of same-row reads
    std::vector<uint32_t> wrote_bst_, wrote_w2d_;
    std::vector<uint32_t> wrote_sc_;       // table t, row r as 256 t + r
    std::vector<int>      wrote_loop_;
    int      wrote_btb_set_ = -1, wrote_ind_idx_ = -1;
    bool     job_work(Job& j);
    std::deque<std::pair<uint64_t, Job>> arrivals_;
    uint64_t job_serial_ = 0;
    uint64_t dropped_ = 0;
    int      train_phase_ = -1;
    uint64_t reset_end_cycle_ = 0;

    // APB
    bool     apb_setup_ = false;

    // Expected PMU bits, checked one cycle later
    uint32_t pmu_expect_ = 0;
    uint32_t pmu_mask_   = 0;
    uint32_t pmu_prev_   = 0;
    uint32_t pmu_checked_mask_ = (1u << EV_P1_OVERRIDE) | (1u << EV_P3_OVERRIDE) | (1u << EV_DEC_REDIRECT) |
                                 (1u << EV_EXE_REDIRECT) | (1u << EV_FLUSH) | (1u << EV_FETCH) |
                                 (1u << EV_RETIRE) | (1u << EV_JOB_CREATED) | (1u << EV_JOB_DROPPED) |
                                 (1u << EV_REPAIR_CYCLE) | (1u << EV_PAIR) | (1u << EV_B_OUT_HALF) |
                                 (1u << EV_B_OUT_L0) | (1u << EV_B_OUT_CREDIT) | (1u << EV_B_OUT_RESTART) |
                                 (1u << EV_B_DISC_P1) | (1u << EV_B_DISC_P3) | (1u << EV_SC_CHANGE) |
                                 (1u << EV_SC_RIGHT) | (1u << EV_SC_WRONG);

    // Per-cycle scratch
    std::array<bool, HARTS> accepted_{};
    std::array<int, HARTS>  count_start_{};
    std::array<int, HARTS>  inflight_start_{};
    std::array<bool, HARTS> park_start_{};
    bool     train_blocked_ = false;
    bool     drop_expected_ = false;
    size_t   jobs_start_ = 0;
    bool     hart_change_pending_ = false;
    uint64_t drain_end_cycle_ = 0;
    uint64_t drain_cond_cycle_ = 0;
    bool     drain_cond_seen_ = false;

public:
    // Prediction steps, public for the unit tests
    void     read_p0(Block& b);
    void     read_p1(Pair& pair);
    void     read_p2(Pair& pair);
    void     read_loop(Pair& pair);
    void     read_loop(Block& b, const Block* a = nullptr);
    void     decide_p1(Block& b);
    void     decide_p3(Block& b, int theta = -1);
    void     read_sc(Block& b, const Hist& h);
    void     sc_p2(Pair& pair, uint32_t sc_theta);
    bool     weight_read(const Block& b) const;
    bool     pair_weight_read(const Pair& pair) const;
    static bool p3_fails(const Block& b);
    static void p1_checks(const Pair& pair, bool& disc_b, int& at);
    static uint32_t shift_p1_outcomes(uint32_t ghist, const Block& a);
    Candidate next_candidate(const Pair& pair) const;
    void     set_l0(int i, const L0Entry& e) { l0_[i] = e; }
    void     set_loop(int i, const LoopEntry& e) { loop_[i] = e; }
    void     set_ind(int i, uint64_t v) { ind_[i] = v; }
    void     set_bst(int row, uint32_t v) { bst_[row] = v; }
    void     set_w2d(int row, int slot, int term, int v) { w2d_[row][slot][term] = v; }
    void     set_w1d(int bank, int row, int slot, int v) { w1d_[bank][row][slot] = v; }
    void     set_final_count(int hart, int entry, uint32_t c) { final_cnt_[hart][entry] = c; }
    void     set_spec(int hart, const Hist& h) { spec_[hart] = h; }
    void     set_far(int i, uint64_t v) { far_[i] = v; }
    uint32_t ras_top(int hart) const { return (uint32_t)ras_ptr_[hart]; }
    void     l0_apply(const Block& b) { l0_commit(b); }
    void     l0_redirect(int hart) { l0_record_[hart] = L0Record{}; }
    bool     l0_record(int hart, int& entry) const { entry = l0_record_[hart].entry; return l0_record_[hart].valid; }
    void     set_credit_state(int hart, int held, int inflight) { count_start_[hart] = held; inflight_start_[hart] = inflight; }
    void     set_pc(int hart, uint64_t pc) { pcreg_[hart] = Candidate{pc, 0, false, BOUT_RESTART}; pc_valid_[hart] = true; }
    void     request_hart_mode(bool two_hart) { req_two_hart_ = two_hart; hart_change_pending_ = true; }
    void     set_accepted(int hart, bool v) { accepted_[hart] = v; }
    void     apply_hart_mode(bool p0_issue, bool status_new = false);
    bool     eligible(int hart, bool ignore_train) const;
    bool     credit_a(int hart, bool restart) const;
    bool     credit_b(int hart) const;
    void     job_order(Job& j, std::vector<int>& slots) const;
    bool     theta_steps(const Job& j, uint32_t& theta, int& count) const;
    int      far_pointer() const { return far_ptr_; }

    // Job builder, public for the unit tests
    void     create_jobs();
    void     hold_orphan(int hart, const Job& j) { orphan_[hart] = j; orphan_cycle_[hart] = cyc_; }
    void     offer_retire_job(const Job& j) { retire_job_ = j; }
    bool     skid_full() const { return skid_.has_value(); }
    void     next_cycle() { cyc_++; }
    std::vector<std::pair<uint64_t, int>> arrivals() const {
        std::vector<std::pair<uint64_t, int>> v;
        for (const auto& a : arrivals_) v.emplace_back(a.first, a.second.hart);
        return v;
    }

private:
    // Helpers
    uint32_t key(int hart) const { return keyed_ ? key_[hart] : 0u; }
    int      pos_in_ftq(int hart, int idx) const;
    int      next_idx(int hart, int idx) const;
    void     fail(const std::string& event, const std::string& fld, const std::string& exp, const std::string& seen);
    void     do_reset();
    void     clear_tables_for_sweep();

    void     block_update_slots(const Block& b, bool final_dirs, std::array<UpdateSlot, SLOTS>& s) const;
    void     ras_p1_op(int hart, const Block& b);
    void     ras_final_op(int hart, const Block& b);
    void     build_job_lane(Job& j, int lane, const FtqEntry& e, int outcome, const Hist& before,
                            const LoopCounts& cnt);
    bool     finish_job(Job& j);
    void     discard_held_part(int hart, const std::vector<int>& discarded);
    void     entry_update_slots(const FtqEntry& e, std::array<UpdateSlot, SLOTS>& s) const;
    void     commit_block(Block& b, int lane, int role, const Probe& pr);
    void     check_commit_bus(const Block& b, int idx, int lane, int role, const Probe& pr);
    void     l0_commit(const Block& b);
    void     ras_op(int hart, int type, bool taken, uint64_t ret_addr);
    void     ras_restore(int hart, uint32_t ptr, uint64_t top);

    void     process_redirects(const PortIn& in);
    bool     redirect_older(int hart, int idx_a, int off_a, int idx_b, int off_b) const;
    void     accept_redirect(int hart, bool from_exe, const PortIn& in, RedirectEvent& ev);
    void     kill_hart(int hart);
    void     process_retire(const PortIn& in);
    void     retire_block(int hart, int idx, int outcome);
    void     job_arrivals();

    void     apply_job_commit(const Probe& pr);
    void     apply_btb_write(const Probe& pr);
    void     apply_ind_write(const Probe& pr);
    void     check_state(const Probe& pr);
    void     check_fetch(const PortIn& in, const Probe& pr);
    void     process_apb(const PortIn& in, const Probe& pr, uint32_t theta_start, uint64_t dropped_start);
    void     check_pmu(const Probe& pr);
    bool     drain_condition() const;
    void     apply_settings();
    void     end_drain_in_hold();
    int      held_inflight(int hart) const;
    bool     level_high() const;
    bool     holds_reads(const Job& j) const;
    void     grant_reads(const Probe& pr);
};

}  // namespace akb
