// =============================================================================
// tb_env.h
// Program image, decode, fetch and back-end models
// =============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "akb_model.h"

namespace tb {

// -----------------------------------------------------------------------------
// Program image and committed path
// -----------------------------------------------------------------------------
struct TraceInsn {
    uint64_t pc;
    uint32_t bits;
    int      len;
};

class Program {
public:
    bool load(const std::string& stem, std::string& err);
    uint16_t half(uint64_t addr) const;
    bool label(const std::string& name, uint64_t& pc) const;

    std::string            name;
    uint64_t               base = 0;
    std::vector<uint8_t>   image;
    std::vector<TraceInsn> trace;
    std::map<std::string, uint64_t> labels;   // optional STEM.labels
};

// Roles of an FTQ entry in its pair
constexpr int kRoleAlone     = 0;
constexpr int kRoleFirst     = 1;
constexpr int kRoleSecond    = 2;

// PMU events of pairs
constexpr int kEvPair        = 16;
constexpr int kEvOutHalf     = 17;
constexpr int kEvOutL0       = 18;
constexpr int kEvOutCredit   = 19;
constexpr int kEvOutRestart  = 20;
constexpr int kEvDiscP1      = 21;
constexpr int kEvDiscP3      = 22;
constexpr int kPairEvents    = 7;

// One decoded instruction
struct DecInsn {
    uint64_t pc     = 0;
    int      len    = 4;
    int      type   = akb::BR_NONE;
    bool     direct = false;
    uint64_t target = 0;
};

DecInsn decode_at(const Program& prog, uint64_t pc);

// -----------------------------------------------------------------------------
// Fetched block as seen by decode and the back end
// -----------------------------------------------------------------------------
struct ExecInsn {
    int    off;
    int    type;
    bool   taken;
    size_t tpos;          // trace line of the instruction
};

struct FetchedBlock {
    bool     valid = false;
    int      hart = 0;
    int      idx = 0;
    int      role = kRoleAlone;
    int      lane = 0;
    uint64_t pc = 0;
    int      end = 15;
    bool     cross = false;
    int      slot_valid = 0;
    int      slot_off[2] = {0, 0};
    int      slot_taken = 0;
    uint64_t next = 0;
    uint64_t fetch_cycle = 0;
    uint64_t serial = 0;

    std::vector<DecInsn> insns;
    bool     carry_in = false;

    // Corrections applied by accepted redirects
    bool     corrected = false;
    int      cut_off = 15;
    int      cut_kind = 0;        // 0 branch, 1 no branch
    uint64_t last_redirect_cycle = 0;

    // Decode and back end
    int      pending = 0;         // redirects scheduled or in flight for this block
    bool     walked = false;
    bool     wrong_path = false;
    bool     final_block = false;
    int      final_off = 15;
    std::vector<ExecInsn> exec;
    uint64_t resolve_cycle = 0;
    int      trace_insns = 0;
    size_t   tpos_end = 0;        // trace line after the block

    // Redirect at a FIRST before its retire: 0 none, 1 waits for the
    // restart block at the next entry, 2 free to retire
    int      first_redirect = 0;
    bool     first_redirect_exe = false;
    uint64_t first_redirect_cycle = 0;
    bool     restart_written = false;
};

// Scheduled redirect
struct Redirect {
    bool     exe = true;
    int      hart = 0;
    int      idx = 0;
    int      off = 0;
    bool     taken = false;
    uint64_t next = 0;
    int      type = 0;            // execute type, or decode kind
    bool     call = false;
    bool     cmp = false;
    uint64_t due = 0;
    uint64_t serial = 0;          // block serial, to drop stale ones
    bool     correct_path = false;
    bool     stale = false;           // wrong-path redirect already in flight, driven at due or never
    bool     forced = false;
    bool     deep = false;            // forced flush at full replay depth
    size_t   rewind_tpos = 0;         // trace line after the flushed instruction
    int      keep_insns = 0;          // instructions of the block up to it
    bool     late = false;
    bool     deferred = false;        // held to meet the other hart's execute redirect
    bool     meet = false;            // sent to meet a fetch take or a redirect at the other block of its pair
};

// APB transaction
struct ApbOp {
    bool     write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    uint32_t strb = 0xf;
    uint32_t prot = 1;
    bool     expect_error = false;
    std::string what;
};

// -----------------------------------------------------------------------------
// Run options and results
// -----------------------------------------------------------------------------
struct Options {
    std::string name;
    int         level = akb::LVL_LOOP;
    uint32_t    seed = 1;
    int         stall_percent = 10;      // fetch takes no lane
    int         single_percent = 10;     // fetch takes lane 0 only
    int         split_percent = 5;       // a ready FIRST retires without its SECOND
    int         resolve_min[akb::HARTS] = {3, 3};
    int         resolve_max[akb::HARTS] = {30, 30};
    int         decode_min = 2;
    int         decode_max = 4;
    uint64_t    reset_at = 0;           // mid-traffic reset cycle, 0 for none
    uint64_t    max_cycles = 20000000;
    uint64_t    watchdog = 10000;
    bool        late_wrong_path = true; // drive some stale decode redirects into the window
    std::vector<ApbOp> apb_writes;      // extra register writes, queued at apb_cycles
    std::vector<uint64_t> apb_cycles;
    bool        sc_off = false;         // the configuration writes clear the SC enable
    std::vector<std::string> count_branches;   // labels of branches whose mispredictions are counted
    uint64_t    mark_insns = 0;         // figures also taken over the first instructions, 0 for none
    std::vector<std::string> flush_first;      // labels of branches redirected at their first execution
    std::vector<std::pair<std::string, uint64_t>> quiet_branches;   // no misprediction after the instructions
    std::vector<std::pair<std::string, uint64_t>> never_taken;      // no taken prediction after the instructions
    int64_t     quiet_p1 = -1;          // no P1_OVERRIDE after these instructions, -1 for no check

    // Two harts
    bool        two_hart = false;       // start both harts in two-hart mode
    std::vector<uint64_t> interrupts[akb::HARTS];   // flush-all of a hart at these cycles
    std::vector<uint64_t> mode_changes;             // hart-mode toggles requested at these cycles
    std::vector<bool> mode_reinit;                  // the toggle's CTRL write also sets re-initialize
    bool        drain_edge = false;     // APB access, redirect and retire in the first cycle after a drain
    bool        mode_retire = false;    // no flush-all in the hart-mode hold, the back end retires every block
    uint64_t    mode_wait = 0;          // cycles from the STATUS read of the new mode to the flush-alls

    // Directed cases
    uint64_t    hold_start = 0;         // retire held from this cycle, 0 for none
    uint64_t    hold_length = 0;
    int         force_redirects = 0;    // execute redirects at the youngest entry of a full FTQ
    int         force_hart = 0;
    bool        force_apb = false;      // register write with the first forced redirect
    ApbOp       force_apb_op;
    bool        late_decode = false;    // stale decode redirects one and two cycles after each repair
    uint64_t    repair_limit = 0;       // fails a forced redirect repaired later, 0 for none
    bool        park_wait = false;      // free the parked restart block's entry as the other hart reaches P3
    bool        pair_redirects = false; // hold a decode redirect to meet the other hart's execute redirect

    // Pair cases
    int         split_flush = 0;        // flush-alls with a FIRST retired and its SECOND held
    int         deep_redirects = 0;     // flushes at full replay depth with a busy update buffer
    int         deep_jobs = 12;         // uncommitted jobs needed for a deep redirect
    bool        deep_both = false;      // deep redirects of both harts in consecutive port cycles
    double      min_bpc = 0.0;          // blocks per prediction cycle required
    std::vector<std::pair<std::string, std::string>> watch_pairs;   // pairs of labels that must issue

    // Meeting requests
    bool        meet_retire = false;    // a FIRST retires alone in the cycle of a redirect at its SECOND
    bool        meet_ab = false;        // redirects at A and at B of a pair in one cycle
    int         fetch_redirects = 0;    // flushes at lane 0's entry in the cycle that fetch takes both lanes
    bool        split_meet = false;     // directed flush-alls meet a FIRST's or a SECOND's retire, or a pair's
    int         fetch_redirects1 = 0;   // flushes at lane 1's entry in the cycle that fetch takes both lanes
    bool        meet_tie = false;       // an execute redirect at the instruction of every decode redirect
    bool        poll_counts = false;    // THRESHOLD and DROPPED read whenever the APB port is idle
    int         held_flush = 0;         // flush-alls of harts that hold a FIRST's part
    int         busy_discards = 0;      // held parts discarded while the other hart retires in every cycle
    int64_t     orphan_bound = -1;      // cycles from a held part's discard to its job, -1 for no check
    int         first_redirects = 0;    // retires of a FIRST after a redirect at it, restart block written
    int         first_redirect_port = 1;    // port of those redirects: 0 decode, 1 execute

    // Committed path cut to its first lines, 0 for the whole trace
    size_t      trace_lines = 0;

    // Reset cases
    uint64_t    idle_start = 0;         // no APB access or hart start before this cycle
    bool        first_apb = false;      // register write that waits through reset
    ApbOp       first_apb_op;
};

struct Results {
    uint64_t instructions = 0;
    uint64_t cycles = 0;
    uint64_t exe_redirects = 0;
    uint64_t dec_redirects = 0;
    uint64_t worst_repair = 0;
    uint64_t repairs_measured = 0;
    uint64_t train_slots = 0;
    uint64_t dropped = 0;
    uint64_t blocks = 0;
    uint64_t forced = 0;
    uint64_t forced_occupancy = 0;
    uint64_t forced_worst_repair = 0;
    uint64_t late_sent = 0;
    uint64_t late_dropped = 0;
    uint64_t cross_blocks = 0;
    uint64_t alias_slots = 0;       // taken slots at no instruction or inside one

    // Pairs
    uint64_t pmu_pair[kPairEvents] = {};            // events 16 to 22 at the port
    uint64_t issue_cycles = 0;                      // non-blank pairs issued in P0
    uint64_t issue_blocks = 0;
    uint64_t fetch_pairs = 0;                       // cycles in which fetch took both lanes
    uint64_t retire_pairs = 0;                      // transfers with both lanes
    uint64_t retire_split = 0;                      // FIRST retired without its SECOND
    uint64_t lone_firsts = 0;                       // FIRST retired with no SECOND fetched after 64 cycles
    uint64_t rd_first = 0, rd_second = 0;           // accepted redirects at A and at B of a pair
    uint64_t split_flushes = 0;                     // flush-alls with a FIRST retired and its SECOND held
    uint64_t deep = 0, deep_both = 0;               // full-depth flushes sent, both harts within a cycle
    uint64_t deep_worst_repair = 0;
    uint64_t same_next_p3 = 0;                      // P3 override at A that kept A's next PC
    uint64_t ind_pairs = 0;                         // committed pairs with a taken indirect slot 1 in both
    uint64_t call_ret_pairs = 0;                    // committed pairs with a call in A and a return in B
    uint64_t pairs_at_force = 0;                    // pairs held when a forced settings write went out
    uint64_t pairs_at_reset = 0;                    // pairs in flight when rst_n fell
    uint64_t jobs_peak = 0;                         // most uncommitted jobs seen

    // Meeting requests, each counted when the model took the redirect
    uint64_t meet_ret_a_rd_b = 0;                   // FIRST retired alone, redirect at its SECOND
    uint64_t meet_ret_pair_rd_other = 0;            // pair retired, redirect of the other hart
    uint64_t meet_rd_ab_exe = 0;                    // execute at A, decode at B, one cycle
    uint64_t meet_rd_ab_dec = 0;                    // decode at A, execute at B, one cycle
    uint64_t meet_fetch_lane0 = 0;                  // lane 1 taken, redirect at lane 0's entry, one port cycle
    uint64_t meet_fetch_second = 0;                 // the same with a SECOND on lane 1
    uint64_t meet_fetch_other = 0;                  // fetch take of one hart, redirect of the other taken
    uint64_t meet_fetch_withdrawn = 0;              // unfetched entries discarded, hart not offered in that cycle
    uint64_t meet_fa_first = 0;                     // flush-all with its hart's FIRST retired alone
    uint64_t meet_fa_second = 0;                    // flush-all with its hart's SECOND retired alone
    uint64_t meet_fa_pair = 0;                      // flush-all with a pair of its hart retired
    uint64_t meet_fetch_lane1 = 0;                  // both lanes taken, redirect at lane 1's entry, one port cycle
    uint64_t meet_fetch_fa = 0;                     // fetch take of a hart and its flush-all, one port cycle
    uint64_t meet_fa_alone = 0;                     // flush-all with an ALONE block of its hart retired
    uint64_t meet_rd_fa_dec = 0;                    // flush-all and a decode redirect of one hart, one cycle
    uint64_t meet_rd_tie = 0;                       // decode and execute at one instruction, one cycle
    uint64_t meet_rd_repair = 0;                    // redirect taken while its own hart repairs
    uint64_t meet_rd_ret = 0;                       // redirect and retire of one hart, other entries
    uint64_t meet_rd_ret_other = 0;                 // redirect of one hart, retire of the other
    uint64_t meet_apb_drain = 0;                    // APB write during a drain
    uint64_t meet_apb_sweep = 0;                    // APB write during a sweep
    uint64_t meet_reinit_busy = 0;                  // re-initialize written during a drain or sweep
    uint64_t meet_apb_count = 0;                    // THRESHOLD or DROPPED read in a cycle that changes it
    uint64_t fetch_redirects = 0;                   // directed flushes that met their fetch take
    uint64_t fetch_redirects1 = 0;                  // the same at lane 1's entry
    uint64_t meet_reinit_drain = 0;                 // re-initialize written during a drain
    uint64_t meet_reinit_sweep = 0;                 // re-initialize written during a sweep
    uint64_t meet_apb_threshold = 0;                // THRESHOLD read in a cycle that changes it
    uint64_t meet_apb_dropped = 0;                  // DROPPED read in a cycle that changes it
    uint64_t held_flush_same = 0;                   // flush-all with the FIRST's lone retire
    uint64_t held_flush_next = 0;                   // flush-all one cycle after the FIRST's lone retire
    uint64_t held_flush_both = 0;                   // flush-alls of both harts one cycle apart, each part held
    uint64_t busy_discard = 0;                      // held part discarded, other hart retiring in every cycle
    uint64_t orphan_worst_wait = 0;                 // most cycles from a held part's discard to its job
    uint64_t orphan_timed = 0;                      // discarded parts timed at the probes
    uint64_t orphan_unbuilt = 0;                    // discards that no job build of their hart followed
    uint64_t first_rd_exe = 0;                      // FIRST retired after an execute redirect at it, restart written
    uint64_t first_rd_dec = 0;                      // the same after a decode redirect
    uint64_t first_rd_early = 0;                    // FIRST retired before its restart block was written
    uint64_t theta_changes = 0, dropped_changes = 0;
    uint64_t theta_placed = 0;                      // THRESHOLD reads placed on an expected change
    uint64_t theta_placed_met = 0;                  // ... whose access met the change
    uint64_t fa_pairs_sent = 0;
    uint64_t restart_fetch_min = 0;                 // fewest cycles from a redirect at the port to its restart request
    std::vector<uint64_t> watch_counts;
    std::vector<uint64_t> quiet_mispredicts;        // mispredictions of each quiet branch after its warm-up
    std::vector<uint64_t> taken_predictions;        // taken predictions of each never-taken branch after its warm-up
    uint64_t p1_late = 0;                           // P1_OVERRIDE events after the warm-up of quiet_p1
    uint64_t mode_quiet_requests = 0;               // requests of a hart between a hart-mode change and its restart

    // Watched branches and the figures at the instruction mark
    std::vector<uint64_t> branch_pcs;
    std::vector<uint64_t> branch_execs, branch_mispredicts;
    bool     marked = false;
    uint64_t mark_instructions = 0, mark_mispredicts = 0;
    uint64_t mark_sc_changes = 0, mark_sc_right = 0, mark_sc_wrong = 0;

    // Per hart and per hart mode
    uint64_t hart_insns[akb::HARTS] = {0, 0};
    uint64_t hart_mispredicts[akb::HARTS] = {0, 0};
    uint64_t hart_passes[akb::HARTS] = {0, 0};
    uint64_t worst_repair_mode[2] = {0, 0};         // one-hart, two-hart
    uint64_t repairs_mode[2] = {0, 0};
    uint64_t occupancy_seen = 0;                    // two-hart repairs, bit n for n held entries
    uint64_t two_hart_cycles = 0;
    uint64_t two_hart_lost = 0;
    uint64_t two_hart_dropped = 0;
    uint64_t dual_redirects = 0;                    // redirects of both harts valid in one cycle
    uint64_t cross_repairs = 0;                     // redirect of a hart while the other repairs
    uint64_t interrupts = 0;
    uint64_t mode_changes = 0;
    uint64_t mode_reinits = 0;                      // hart-mode writes that also set re-initialize
    uint64_t drain_edges = 0;
    bool     passed = false;
    std::string failure;
};

// -----------------------------------------------------------------------------
// Per-hart stimulus state
// -----------------------------------------------------------------------------
struct HartState {
    const Program* prog = nullptr;
    bool     active = false;          // the hart runs a trace in the current mode
    bool     start_pending = false;   // flush-all that starts the hart not yet sent
    int      end_state = 0;           // 0 running, 1 final block retired
    uint64_t last_retire_cycle = 0;
    std::mt19937 rng;

    // Fetched blocks in FTQ order
    std::map<int, FetchedBlock> blocks;
    std::deque<int> order;
    bool     carry = false;           // last fetched block ends inside a 4-byte instruction
    uint64_t carry_pc = 0;

    // Back end
    size_t   tpos = 0;                // next trace line to walk
    size_t   retired_tpos = 0;        // trace line after the last retired block
    bool     wrong_path = false;
    int      pending_block = -1;
    uint64_t pending_serial = 0;
    size_t   interrupt_next = 0;
    bool     mode_flushed = false;
    uint64_t start_due = 0;           // earliest cycle of the flush-all that starts the hart
    bool     mode_quiet = false;      // no request from the STATUS read of a new mode until the restart
    uint64_t mode_restart = 0;        // port cycle of that flush-all, 0 until sent
    bool     flush_inflight = false;  // flush-all driven, not yet seen accepted

    // Repair timing
    bool     repair_timing = false;
    uint64_t repair_start = 0;
    bool     repair_forced = false;
    bool     repair_two_hart = false;
    bool     repair_deep = false;
    int      port_occupancy = 0;      // held entries when the redirect was at the port

    // Pairs
    int      last_fetch_idx = -1;     // last fetched entry and its role
    int      last_fetch_role = kRoleAlone;
    int      alone_idx = -1;          // entry turned ALONE by a redirect, until a later entry is fetched
    int      split_second = -1;       // SECOND held for a directed flush-all, by serial
    uint64_t split_serial = 0;
    uint64_t split_due = 0;
    bool     split_flush_sent = false;
    int      split_mode = 0;              // 0 SECOND held, 1 retired with the flush-all, 2 held for a job of the other hart
    bool     split_second_retired = false;
    bool     fetched_since_redirect = false;
    uint64_t restart_port_cycle = 0;      // port cycle of the last accepted redirect, 0 once timed

    // Held parts for directed flush-alls
    int      held_state = 0;              // 1 part held, 2 flush-all due at held_due
    uint64_t held_retire_cycle = 0;
    uint64_t held_due = 0;
    int      held_gap = 0;                // flush-all cycles after the FIRST's retire
    uint64_t held_accept_cycle = 0;       // cycle in which its flush-all found the part held
};

// P0 issue of one cycle, for the P3 check of reach and taken bits
struct IssueRecord {
    int      valid = 0;
    int      hart = 0;
    bool     blank = false;
    uint64_t pc[2] = {0, 0};
};

// -----------------------------------------------------------------------------
// Environment
// -----------------------------------------------------------------------------
class Env {
public:
    Env(const Program& prog0, const Program* prog1, const Options& opt);

    // Inputs for the coming edge
    void drive(akb::PortIn& in, bool ready);
    // Observation of the cycle, after the model has checked it
    void observe(const akb::PortIn& in, const akb::Probe& pr, const akb::Model& model);
    void restart();
    void finish();
    void note_reset(const akb::Probe& pr);

    bool done() const { return done_; }
    bool error() const { return !error_.empty(); }
    const std::string& error_text() const { return error_; }
    Results& results() { return res_; }

private:
    Options        opt_;
    std::mt19937   rng_;
    uint64_t       cyc_ = 0;
    Results        res_;
    std::string    error_;
    bool           done_ = false;
    HartState      hart_[akb::HARTS];
    uint64_t       serial_ = 0;

    // Start and end of the run
    bool     first_ready_seen_ = false;
    uint64_t end_cycle_ = 0;
    bool     two_hart_now_ = false;   // applied hart mode seen in the last cycle
    bool     in_drain_ = false;
    int      last_retire_hart_ = 1;

    // Hart-mode change: 0 idle, 1 write queued, 2 flush-alls sent, 3 polling
    // STATUS, then the harts of the new mode are started
    int      mode_phase_ = 0;
    bool     mode_target_ = false;
    bool     mode_counted_ = false;   // a requested change, not the two-hart start
    size_t   mode_next_ = 0;

    // Redirect queues and port state
    std::vector<Redirect> dec_queue_, exe_queue_;
    bool     exe_driven_ = false, dec_driven_ = false;
    Redirect exe_last_, dec_last_;
    bool     prev_exe_valid_ = false, prev_dec_valid_ = false;
    Redirect prev_exe_, prev_dec_;
    uint64_t prev_exe_cycle_ = 0;
    uint64_t exe_port_cycle_ = 0;

    // Pair bookkeeping
    IssueRecord issues_[4];           // P0 issues of this and the last three cycles
    int      p3_watch_hart_ = -1;     // hart restarting after a P3 override at A
    uint64_t p3_watch_pc_ = 0;        // B's PC of that pair
    uint64_t p3_watch_until_ = 0;
    int64_t  jobs_held_ = 0;          // created less committed and dropped, by port and probes
    bool     deep_inflight_ = false;
    uint64_t deep_cycle_ = 0;
    int      deep_next_hart_ = -1;    // other hart of a deep redirect due in the next cycle
    int      deep_last_hart_ = 0;

    // Meeting requests: port inputs and retired roles of the last cycle
    akb::PortIn last_in_;
    int      ret_role_[2] = {-1, -1}, last_ret_role_[2] = {-1, -1};
    bool     last_take_[2] = {false, false};
    int      last_take_hart_ = 0, last_take_idx_[2] = {0, 0}, last_take_role_[2] = {0, 0};
    bool     drain_prev_ = false, sweep_prev_ = false, repairing_prev_[2] = {false, false};
    uint32_t theta_prev_ = 0;
    uint64_t dropped_prev_ = 0;
    int      fr_state_ = 0;                 // 1 armed, 2 flush driven with the take
    int      fr_lane_ = 0;
    int      fr_hart_ = 0, fr_idx_[2] = {0, 0};
    Redirect fr_redirect_;
    uint64_t fa_pair_next_ = 3000;
    int      split_meets_ = 0;

    // Directed held parts and polls
    bool     theta_in_two_ = false;       // the model expects a threshold change two cycles on
    bool     theta_queued_ = false;       // one of the two oldest jobs changes the threshold
    int      held_flushes_ = 0;           // directed flush-alls of held parts sent
    int      held_first_hart_ = 0;        // hart whose flush-all goes first in two-hart mode
    int      busy_phase_ = 0;             // 0 idle, 1 backlog, 2 other hart retiring, 3 window checked
    uint64_t busy_flush_cycle_ = 0;       // port cycle of the held part's flush-all
    bool     busy_sweep_prev_ = false;
    uint64_t busy_start_ = 0;
    uint64_t busy_retired_ = 0;           // other hart's retires, bit n for n cycles ago
    uint64_t busy_wait_start_ = 0;
    struct OrphanTiming {
        int      hart;
        uint64_t discard;                 // cycle of ftq_bdisc_rd at akb_train
        uint64_t behind;                  // 1 for hart 1 discarded with hart 0, which goes first
    };
    std::deque<OrphanTiming> orphan_timings_;

    // Branches redirected at their first execution, quiet and never-taken branches
    std::vector<uint64_t> flush_first_pcs_;
    std::vector<bool>     flush_first_done_;
    std::vector<uint64_t> quiet_pcs_, never_pcs_;

    // Directed cases
    uint64_t force_serial_ = 0;
    bool     force_inflight_ = false;
    bool     forced_mode_ = false;     // the forced CTRL write changed the hart mode
    bool     step_retire_ = false;
    bool     parked_step_ = false;   // the one retire given to a parked restart block
    bool     park_step_now_ = false; // that retire must go out in the coming cycle
    bool     park_done_ = false;     // that retire went out
    int      refill_ = 0;            // retires of the forced hart let through to refill its half
    uint64_t force_done_cycle_ = 0;
    bool     drain_edge_armed_ = false;
    bool     drain_edge_now_ = false;

    // APB
    std::deque<ApbOp> apb_queue_;
    int      apb_phase_ = 0;
    ApbOp    apb_cur_;

    void     fail(const std::string& s);
    void     decode_block(HartState& hs, FetchedBlock& b);
    void     walk(HartState& hs, FetchedBlock& b);
    void     schedule(Redirect r);
    void     on_redirect(const akb::RedirectEvent& ev, const akb::Model& model);
    bool     holding() const;
    void     try_force(const akb::Probe& pr, const akb::Model& model);
    int      outcome(const FetchedBlock& b) const;
    FetchedBlock* find(int hart, int idx);
    void     drive_exe(akb::PortIn& in, const Redirect& r);
    bool     try_retire(akb::PortIn& in, int h);
    bool     retire_ready(const FetchedBlock& b, const akb::PortIn& in, int h) const;
    void     retire_block(akb::PortIn& in, int h, int lane, FetchedBlock& b);
    void     on_fetch(const akb::Probe& pr, int lane);
    void     try_deep(const akb::PortIn& in, const akb::Model& model);
    bool     deep_candidate(int h, const akb::Model& model, FetchedBlock*& y, const DecInsn*& d) const;
    void     send_deep(akb::PortIn& in, int h, const akb::Model& model);
    void     watch_issue(const akb::Probe& pr);
    int      next_idx(int h, int idx) const;
    void     start_hart(int h, uint64_t due);
    void     send_interrupt(akb::PortIn& in, int h);
    bool     redirect_names(const akb::PortIn& in, int hart, int idx) const;
    void     check_port_rules(const akb::PortIn& in);
    void     check_mode_quiet(const akb::Probe& pr);
    void     drive_dec(akb::PortIn& in, const Redirect& r);
    void     count_meetings(const akb::PortIn& in, const akb::Probe& pr, const akb::Model& model, bool take0,
                            bool take1);
    void     arm_fetch_redirect(const akb::PortIn& in, const akb::Probe& pr, const akb::Model& model, int lane);
    bool     lane0_on_path(const HartState& hs, const akb::Probe& pr, size_t& pos) const;
    void     drive_tie(akb::PortIn& in);
    bool     held_retire(akb::PortIn& in, int h, FetchedBlock& b, FetchedBlock* s);
    void     drive_held_flush(akb::PortIn& in);
    void     watch_busy(const akb::Model& model);
    void     time_orphans(const akb::Probe& pr);
    void     watch_first_redirects(const akb::Model& model);
    int      rnd(int lo, int hi) { return lo + (int)(rng_() % (uint32_t)(hi - lo + 1)); }
    int      hrnd(int h, int lo, int hi) { return lo + (int)(hart_[h].rng() % (uint32_t)(hi - lo + 1)); }
};

}  // namespace tb
