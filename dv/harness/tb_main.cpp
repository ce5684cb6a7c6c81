// =============================================================================
// tb_main.cpp
// Top-level harness of akb_top under Verilator
// =============================================================================
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "Vakb_top.h"
#ifndef AKB_PORT_ONLY
#include "Vakb_top___024root.h"
#endif
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#include "akb_model.h"
#include "tb_env.h"
#include "tb_probe_log.h"

using namespace akb;

// -----------------------------------------------------------------------------
// Probe loading, whatever width Verilator chose
// -----------------------------------------------------------------------------
#ifndef AKB_PORT_ONLY
static void load(Bits& b, uint64_t v) {
    std::fill(b.words.begin(), b.words.end(), 0u);
    b.set(0, std::min(64, b.width), v);
}

template <std::size_t N>
static void load(Bits& b, const VlWide<N>& v) {
    for (std::size_t i = 0; i < b.words.size(); i++) b.words[i] = i < N ? v[i] : 0u;
}

template <class T, std::size_t N>
static void load_array(Bits& b, const VlUnpacked<T, N>& v, int elem_width) {
    for (std::size_t i = 0; i < N; i++) b.set((int)i * elem_width, elem_width, (uint64_t)v[i]);
}

#define SIG(name) (top->rootp->akb_top__DOT__##name)

// The return-stack entries have no reset. A recorded run sets the bits that
// the netlist powers up at one (a bit index a line), so that a return
// predicted from an entry that was never written agrees between the runs.
static bool preset_ras(Vakb_top* top, const std::string& path, std::string& err) {
    std::FILE* f = std::fopen(path.c_str(), "r");
    if (!f) return err = "cannot open " + path, false;
    auto& stack = SIG(u_ras__DOT__ras_stack_q);
    const long bits = 32L * (long)(sizeof stack / sizeof stack[0]);
    long bit = 0;
    int got = 0;
    while ((got = std::fscanf(f, "%ld", &bit)) == 1 && bit >= 0 && bit < bits) stack[bit / 32] |= 1u << (bit % 32);
    bool clean = got == EOF && std::feof(f);
    std::fclose(f);
    if (!clean) return err = path + " holds a line that is no bit index of the return stack", false;
    return true;
}
#endif

// Lane fields of a port or probe vector
static uint64_t part(uint64_t v, int lsb, int n) { return field(v, lsb, n); }
template <std::size_t N>
static uint64_t part(const VlWide<N>& v, int lsb, int n) {
    uint64_t r = 0;
    for (int i = 0; i < n; i++) {
        int b = lsb + i;
        if (b / 32 < (int)N && ((v[b / 32] >> (b % 32)) & 1u)) r |= 1ull << i;
    }
    return r;
}

static void read_probes(Vakb_top* top, Probe& pr) {
    pr.ready = top->ready_o;
    pr.fetch_valid = top->fetch_valid_o;
    pr.fetch_hart = top->fetch_hart_o;
    for (int l = 0; l < 2; l++) {
        pr.fetch_idx[l] = (int)part(top->fetch_ftq_idx_o, 6 * l, 6);
        pr.fetch_role[l] = (int)part(top->fetch_role_o, 2 * l, 2);
        pr.fetch_pc[l] = part(top->fetch_pc_o, 48 * l, 48);
        pr.fetch_end[l] = (int)part(top->fetch_end_o, 4 * l, 4);
        pr.fetch_cross[l] = part(top->fetch_cross_o, l, 1);
        pr.fetch_next[l] = part(top->fetch_next_pc_o, 48 * l, 48);
    }
    pr.fetch_slot_valid = top->fetch_slot_valid_o;
    pr.fetch_slot_offset = top->fetch_slot_offset_o;
    pr.fetch_slot_taken = top->fetch_slot_taken_o;
    pr.prdata = top->prdata_o;
    pr.pready = top->pready_o;
    pr.pslverr = top->pslverr_o;
    pr.pmu = top->pmu_event_o;

    // A netlist has no probes, so its runs replay those of a recorded run
#ifndef AKB_PORT_ONLY
    pr.p0_valid = SIG(u_pipe__DOT__pipe_valid_p0);
    pr.p0_hart = SIG(u_pipe__DOT__pipe_hart_p0);
    pr.p0_blank = SIG(u_pipe__DOT__pipe_blank_p0);
    pr.p1_override = SIG(u_pipe__DOT__pipe_p1_override);
    pr.p1_disc_b = SIG(u_pipe__DOT__pipe_p1_disc_b);
    pr.p3_override = SIG(u_pipe__DOT__pipe_p3_override);
    pr.cmt_valid = SIG(u_pipe__DOT__pipe_cmt_valid);
    pr.cmt_hart = SIG(u_pipe__DOT__pipe_cmt_hart);
    for (int l = 0; l < 2; l++) {
        pr.p0_pc[l] = part(SIG(u_pipe__DOT__pipe_pc_p0), PC_W * l, PC_W);
        pr.cmt_idx[l] = (int)part(SIG(u_pipe__DOT__pipe_cmt_idx), 6 * l, 6);
        pr.cmt_role[l] = (int)part(SIG(u_pipe__DOT__pipe_cmt_role), 2 * l, 2);
    }
    load(pr.cmt_entry, SIG(u_pipe__DOT__pipe_cmt_entry));
    load(pr.cmt_target, SIG(u_pipe__DOT__pipe_cmt_target));
    load(pr.hist_spec, SIG(u_hist__DOT__hist_spec_q));
    load(pr.hist_final, SIG(u_hist__DOT__hist_final_q));
    load(pr.hist_rep, SIG(u_hist__DOT__hist_rep_q));
    load(pr.final_cnt, SIG(u_hist__DOT__hist_final_cnt_q));
    load(pr.rep_cnt, SIG(u_hist__DOT__hist_rep_cnt_q));
    load(pr.ras_ptr, SIG(u_ras__DOT__ras_ptr_q));
    load(pr.ras_stack, SIG(u_ras__DOT__ras_stack_q));
    pr.trn_commit = SIG(u_train__DOT__trn_commit_valid);
    pr.trn_btb_write = SIG(u_train__DOT__trn_btb_valid) && SIG(u_train__DOT__btb_wr_ready);
    pr.trn_ind_write = SIG(u_train__DOT__trn_ind_valid) && SIG(u_train__DOT__ind_wr_ready);
    pr.trn_drop = SIG(u_train__DOT__trn_drop);
    pr.trn_bdisc = SIG(u_train__DOT__ftq_bdisc_rd);
    pr.trn_build_valid = SIG(u_train__DOT__u_build__DOT__trn_valid_rt);
    pr.trn_build_hart = SIG(u_train__DOT__u_build__DOT__trn_hart_rt);
    pr.have_grants = true;
    pr.wread_p1 = SIG(u_bfn__DOT__bfn_wread_p1);
    pr.rd0_grant = SIG(u_bfn__DOT__bfn_rd0_grant);
    pr.rd1_grant = SIG(u_bfn__DOT__bfn_rd1_grant);

    pr.have_writes = true;
    pr.bst_we = SIG(u_train__DOT__trn_bfn_bst_we);
    pr.bst_wrow = SIG(u_train__DOT__trn_bfn_bst_wrow);
    pr.bst_wdata = part(SIG(u_train__DOT__trn_bfn_bst_wdata), 0, 64);
    pr.bst_wmask = part(SIG(u_train__DOT__trn_bfn_bst_wmask), 0, 64);
    pr.w2d_we = SIG(u_train__DOT__trn_bfn_w2d_we);
    pr.w2d_wrow = SIG(u_train__DOT__trn_bfn_w2d_wrow);
    load(pr.w2d_wdata, SIG(u_train__DOT__trn_bfn_w2d_wdata));
    pr.w1d_we = part(SIG(u_train__DOT__trn_bfn_w1d_we), 0, RS_DEPTH);
    load(pr.w1d_wword, SIG(u_train__DOT__trn_bfn_w1d_wword));
    load(pr.w1d_wdata, SIG(u_train__DOT__trn_bfn_w1d_wdata));
    load(pr.w1d_wmask, SIG(u_train__DOT__trn_bfn_w1d_wmask));
    pr.theta_we = SIG(u_train__DOT__trn_bfn_theta_we);
    pr.theta = SIG(u_train__DOT__trn_bfn_theta);
    pr.tc = SIG(u_train__DOT__trn_bfn_tc);
    pr.btb_set = SIG(u_train__DOT__trn_btb_set);
    pr.btb_way = SIG(u_train__DOT__trn_btb_way);
    pr.btb_valid_ways = SIG(u_train__DOT__trn_btb_valid_ways);
    pr.btb_alloc = SIG(u_train__DOT__trn_btb_alloc);
    pr.btb_s1_new = SIG(u_train__DOT__trn_btb_s1_new);
    pr.btb_entry = SIG(u_train__DOT__trn_btb_entry);
    pr.btb_s1_target = SIG(u_train__DOT__trn_btb_s1_target);
    pr.btb_pc = SIG(u_train__DOT__trn_btb_pc);
    pr.ind_idx = SIG(u_train__DOT__trn_ind_idx);
    pr.ind_entry = SIG(u_train__DOT__trn_ind_entry);
    pr.loop_valid = SIG(u_train__DOT__trn_loop_valid);
    pr.loop_hart = SIG(u_train__DOT__trn_loop_hart);
    pr.loop_slot_valid = SIG(u_train__DOT__trn_loop_slot_valid);
    pr.loop_hit = SIG(u_train__DOT__trn_loop_hit);
    pr.loop_alloc = SIG(u_train__DOT__trn_loop_alloc);
    pr.loop_taken = SIG(u_train__DOT__trn_loop_taken);
    pr.loop_id = SIG(u_train__DOT__trn_loop_id);
    pr.loop_cnt = part(SIG(u_train__DOT__trn_loop_cnt), 0, 40);
    load(pr.loop_pc, SIG(u_train__DOT__trn_loop_pc));

    pr.have_sc = true;
    pr.sc_rvalid = SIG(u_train__DOT__trn_sc_rvalid);
    pr.sc_bias_row = SIG(u_train__DOT__trn_sc_bias_row);
    pr.sc_short_row = SIG(u_train__DOT__trn_sc_short_row);
    pr.sc_long_row = SIG(u_train__DOT__trn_sc_long_row);
    pr.sc_we = SIG(u_train__DOT__trn_sc_we);
    pr.sc_wbias_row = SIG(u_train__DOT__trn_sc_wbias_row);
    pr.sc_wshort_row = SIG(u_train__DOT__trn_sc_wshort_row);
    pr.sc_wlong_row = SIG(u_train__DOT__trn_sc_wlong_row);
    pr.sc_bias_wdata = part(SIG(u_train__DOT__trn_sc_bias_wdata), 0, 48);
    pr.sc_short_wdata = part(SIG(u_train__DOT__trn_sc_short_wdata), 0, 24);
    pr.sc_long_wdata = part(SIG(u_train__DOT__trn_sc_long_wdata), 0, 24);
    pr.sc_theta_we = SIG(u_train__DOT__trn_sc_theta_we);
    pr.sc_theta = SIG(u_train__DOT__trn_sc_theta);
    pr.sc_tc = SIG(u_train__DOT__trn_sc_tc);
#endif
}

static void apply_inputs(Vakb_top* top, const PortIn& in) {
    top->rst_n = in.rst_n;
    top->fetch_stall_i = in.fetch_stall & 3;
    top->dec_valid_i = in.dec_valid;
    top->dec_hart_i = in.dec_hart;
    top->dec_ftq_idx_i = in.dec_idx;
    top->dec_offset_i = in.dec_off;
    top->dec_kind_i = in.dec_kind;
    top->dec_next_pc_i = in.dec_next;
    top->dec_call_i = in.dec_call;
    top->dec_compressed_i = in.dec_cmp;
    top->exe_valid_i = in.exe_valid;
    top->exe_hart_i = in.exe_hart;
    top->exe_ftq_idx_i = in.exe_idx;
    top->exe_offset_i = in.exe_off;
    top->exe_taken_i = in.exe_taken;
    top->exe_next_pc_i = in.exe_next;
    top->exe_type_i = in.exe_type;
    top->exe_compressed_i = in.exe_cmp;
    top->ret_valid_i = in.ret_valid & 3;
    top->ret_hart_i = in.ret_hart;
    top->ret_ftq_idx_i = (in.ret_idx[0] & 0x3f) | ((in.ret_idx[1] & 0x3f) << 6);
    top->ret_outcome_i = in.ret_outcome & 0xff;
    top->psel_i = in.psel;
    top->penable_i = in.penable;
    top->pwrite_i = in.pwrite;
    top->paddr_i = in.paddr;
    top->pwdata_i = in.pwdata;
    top->pstrb_i = in.pstrb;
    top->pprot_i = in.pprot;
}

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
static void usage() {
    std::fprintf(stderr,
                 "usage: akb_tb --program STEM [--name NAME] [--level 0|1|2] [--seed N] [--stall PERCENT]\n"
                 "              [--reset-at CYCLE] [--max-cycles N] [--apb CYCLE:ADDR:DATA]... [--verbose CYCLE]\n"
                 "              [--hold-retire START:LENGTH] [--force-redirect N] [--force-apb ADDR:DATA]\n"
                 "              [--late-decode] [--repair-limit CYCLES] [--force-hart H] [--park-wait]\n"
                 "              [--two-hart] [--program1 STEM] [--resolve H:MIN:MAX] [--interrupt H:CYCLE]...\n"
                 "              [--mode-change CYCLE[:reinit]]... [--drain-edge] [--pair-redirects] [--require COUNTER[:N]]...\n"
                 "              [--idle-start CYCLES] [--first-apb ADDR:DATA]\n"
                 "              [--single PERCENT] [--split PERCENT] [--split-flush N] [--min-bpc BLOCKS]\n"
                 "              [--deep-redirect N] [--deep-jobs N] [--deep-both] [--watch-pair LABEL:LABEL]...\n"
                 "              [--meet-retire] [--meet-ab] [--fetch-redirect N] [--split-meet]\n"
                 "              [--fetch-redirect-lane1 N] [--meet-tie] [--poll-counts] [--held-flush N]\n"
                 "              [--busy-discard N] [--orphan-bound CYCLES] [--first-redirect exe|dec:N]\n"
                 "              [--trace-lines N] [--sc-off] [--count-branch LABEL]... [--mark-insns N]\n"
                 "              [--flush-first LABEL]... [--quiet-branch LABEL:INSNS]... [--never-taken LABEL:INSNS]...\n"
                 "              [--quiet-p1 INSNS] [--mode-retire] [--mode-wait CYCLES]\n"
                 "              [--record-probes FILE [--ras-power-up FILE] | --replay-probes FILE\n"
                 "              [--compare-ports all|valid]]\n"
                 "              [+verilator+rand+reset+2]\n");
}

int main(int argc, char** argv) {
    tb::Options opt;
    std::string stem, stem1;
    std::vector<std::string> required;
    std::string record_path, replay_path, ras_power_up, compare_ports;
    uint64_t verbose_from = ~0ull;
    for (int i = 1; i < argc; i++) {
        std::string a = argv[i];
        auto next = [&]() -> std::string {
            if (i + 1 >= argc) {
                usage();
                std::exit(2);
            }
            return argv[++i];
        };
        if (a == "--program") stem = next();
        else if (a == "--name") opt.name = next();
        else if (a == "--level") opt.level = std::stoi(next());
        else if (a == "--seed") opt.seed = (uint32_t)std::stoul(next());
        else if (a == "--stall") opt.stall_percent = std::stoi(next());
        else if (a == "--single") opt.single_percent = std::stoi(next());
        else if (a == "--split") opt.split_percent = std::stoi(next());
        else if (a == "--split-flush") opt.split_flush = std::stoi(next());
        else if (a == "--min-bpc") opt.min_bpc = std::stod(next());
        else if (a == "--deep-redirect") opt.deep_redirects = std::stoi(next());
        else if (a == "--deep-jobs") opt.deep_jobs = std::stoi(next());
        else if (a == "--deep-both") opt.deep_both = true;
        else if (a == "--meet-retire") opt.meet_retire = true;
        else if (a == "--meet-ab") opt.meet_ab = true;
        else if (a == "--fetch-redirect") opt.fetch_redirects = std::stoi(next());
        else if (a == "--split-meet") opt.split_meet = true;
        else if (a == "--fetch-redirect-lane1") opt.fetch_redirects1 = std::stoi(next());
        else if (a == "--meet-tie") opt.meet_tie = true;
        else if (a == "--poll-counts") opt.poll_counts = true;
        else if (a == "--held-flush") opt.held_flush = std::stoi(next());
        else if (a == "--busy-discard") opt.busy_discards = std::stoi(next());
        else if (a == "--orphan-bound") opt.orphan_bound = std::stoll(next());
        else if (a == "--trace-lines") opt.trace_lines = std::stoull(next());
        else if (a == "--sc-off") opt.sc_off = true;
        else if (a == "--count-branch") opt.count_branches.push_back(next());
        else if (a == "--mark-insns") opt.mark_insns = std::stoull(next());
        else if (a == "--flush-first") opt.flush_first.push_back(next());
        else if (a == "--quiet-p1") opt.quiet_p1 = std::stoll(next());
        else if (a == "--mode-retire") opt.mode_retire = true;
        else if (a == "--mode-wait") opt.mode_wait = std::stoull(next());
        else if (a == "--quiet-branch" || a == "--never-taken") {
            // LABEL:INSNS, checked once INSNS instructions have retired
            std::string v = next();
            size_t c = v.find(':');
            if (c == std::string::npos) {
                usage();
                return 2;
            }
            auto item = std::make_pair(v.substr(0, c), std::stoull(v.substr(c + 1)));
            (a == "--quiet-branch" ? opt.quiet_branches : opt.never_taken).push_back(item);
        }
        else if (a == "--first-redirect") {
            // exe:N or dec:N
            std::string v = next();
            size_t c = v.find(':');
            if (c == std::string::npos || (v.substr(0, c) != "exe" && v.substr(0, c) != "dec")) {
                usage();
                return 2;
            }
            opt.first_redirect_port = v.substr(0, c) == "exe" ? 1 : 0;
            opt.first_redirects = std::stoi(v.substr(c + 1));
        }
        else if (a == "--watch-pair") {
            // LABEL:LABEL, A and B of a pair that must issue
            std::string v = next();
            size_t c = v.find(':');
            if (c == std::string::npos) {
                usage();
                return 2;
            }
            opt.watch_pairs.emplace_back(v.substr(0, c), v.substr(c + 1));
        }
        else if (a == "--reset-at") opt.reset_at = std::stoull(next());
        else if (a == "--max-cycles") opt.max_cycles = std::stoull(next());
        else if (a == "--verbose") verbose_from = std::stoull(next());
        else if (a == "--hold-retire") {
            // START:LENGTH
            std::string v = next();
            size_t c = v.find(':');
            if (c == std::string::npos) {
                usage();
                return 2;
            }
            opt.hold_start = std::stoull(v.substr(0, c));
            opt.hold_length = std::stoull(v.substr(c + 1));
        }
        else if (a == "--force-redirect") opt.force_redirects = std::stoi(next());
        else if (a == "--force-apb") {
            // ADDR:DATA, written with the first forced redirect
            std::string v = next();
            size_t c = v.find(':');
            if (c == std::string::npos) {
                usage();
                return 2;
            }
            opt.force_apb = true;
            opt.force_apb_op = tb::ApbOp{true, (uint32_t)std::stoul(v.substr(0, c), nullptr, 0),
                                         (uint32_t)std::stoul(v.substr(c + 1), nullptr, 0), 0xf, 1, false, "forced"};
        }
        else if (a == "--late-decode") opt.late_decode = true;
        else if (a == "--park-wait") opt.park_wait = true;
        else if (a == "--pair-redirects") opt.pair_redirects = true;
        else if (a == "--force-hart") opt.force_hart = std::stoi(next()) & 1;
        else if (a == "--two-hart") opt.two_hart = true;
        else if (a == "--program1") stem1 = next();
        else if (a == "--drain-edge") opt.drain_edge = true;
        else if (a == "--mode-change") {
            std::string v = next();
            size_t colon = v.find(':');
            if (colon != std::string::npos && v.substr(colon + 1) != "reinit") usage();
            opt.mode_changes.push_back(std::stoull(v.substr(0, colon)));
            opt.mode_reinit.push_back(colon != std::string::npos);
        }
        else if (a == "--interrupt" || a == "--resolve") {
            // H:CYCLE or H:MIN:MAX
            std::string v = next();
            size_t c1 = v.find(':'), c2 = v.find(':', c1 + 1);
            if (c1 == std::string::npos || (a == "--resolve") != (c2 != std::string::npos)) {
                usage();
                return 2;
            }
            int h = std::stoi(v.substr(0, c1)) & 1;
            if (a == "--interrupt") {
                opt.interrupts[h].push_back(std::stoull(v.substr(c1 + 1)));
            } else {
                opt.resolve_min[h] = std::stoi(v.substr(c1 + 1, c2 - c1 - 1));
                opt.resolve_max[h] = std::stoi(v.substr(c2 + 1));
            }
        }
        else if (a == "--require") required.push_back(next());
        else if (a == "--idle-start") opt.idle_start = std::stoull(next());
        else if (a == "--first-apb") {
            // ADDR:DATA, a register write in place of the ID read that waits through reset
            std::string v = next();
            size_t c = v.find(':');
            if (c == std::string::npos) {
                usage();
                return 2;
            }
            opt.first_apb = true;
            opt.first_apb_op = tb::ApbOp{true, (uint32_t)std::stoul(v.substr(0, c), nullptr, 0),
                                         (uint32_t)std::stoul(v.substr(c + 1), nullptr, 0), 0xf, 1, false, "first"};
        }
        else if (a == "--repair-limit") opt.repair_limit = std::stoull(next());
        else if (a == "--record-probes") record_path = next();
        else if (a == "--replay-probes") replay_path = next();
        else if (a == "--compare-ports") {
            compare_ports = next();
            if (compare_ports != "all" && compare_ports != "valid") {
                usage();
                return 2;
            }
        }
        else if (a == "--ras-power-up") ras_power_up = next();
        else if (a == "--apb") {
            // CYCLE:ADDR:DATA, a register write queued at that cycle
            std::string v = next();
            size_t c1 = v.find(':'), c2 = v.find(':', c1 + 1);
            if (c1 == std::string::npos || c2 == std::string::npos) {
                usage();
                return 2;
            }
            tb::ApbOp op{true, (uint32_t)std::stoul(v.substr(c1 + 1, c2 - c1 - 1), nullptr, 0),
                         (uint32_t)std::stoul(v.substr(c2 + 1), nullptr, 0), 0xf, 1, false, "option"};
            opt.apb_writes.push_back(op);
            opt.apb_cycles.push_back(std::stoull(v.substr(0, c1)));
        }
        else if (a.rfind("+", 0) == 0) continue;
        else {
            usage();
            return 2;
        }
    }
    if (stem.empty()) {
        usage();
        return 2;
    }

    tb::Program prog, prog1;
    std::string err;
    if (!prog.load(stem, err) || (!stem1.empty() && !prog1.load(stem1, err))) {
        std::printf("RESULT %s FAIL setup: %s\n", opt.name.c_str(), err.c_str());
        return 1;
    }
    if (opt.name.empty()) opt.name = prog.name;
    for (tb::Program* p : {&prog, &prog1})
        if (opt.trace_lines && p->trace.size() > opt.trace_lines) p->trace.resize(opt.trace_lines);
    if ((opt.two_hart || !opt.mode_changes.empty()) && stem1.empty()) {
        std::printf("RESULT %s FAIL setup: two-hart operation needs --program1\n", opt.name.c_str());
        return 1;
    }

    // Port-only runs
#ifdef AKB_PORT_ONLY
    const bool port_only = true;
#else
    const bool port_only = false;
#endif
    if (port_only != !replay_path.empty() || (port_only && !record_path.empty())) {
        std::printf("RESULT %s FAIL setup: %s\n", opt.name.c_str(),
                    port_only ? "a port-only build runs with --replay-probes alone"
                              : "--replay-probes needs a port-only build");
        return 1;
    }
    if (!ras_power_up.empty() && record_path.empty()) {
        std::printf("RESULT %s FAIL setup: --ras-power-up needs --record-probes\n", opt.name.c_str());
        return 1;
    }
    if (!compare_ports.empty() && replay_path.empty()) {
        std::printf("RESULT %s FAIL setup: --compare-ports needs --replay-probes\n", opt.name.c_str());
        return 1;
    }
    tb::ProbeLog probe_log;
    if (!record_path.empty() || !replay_path.empty()) {
        bool write = !record_path.empty();
        if (!probe_log.open(write ? record_path : replay_path, write, opt.name, err)) {
            std::printf("RESULT %s FAIL setup: %s\n", opt.name.c_str(), err.c_str());
            return 1;
        }
    }
    if (!compare_ports.empty())
        probe_log.compare_ports(compare_ports == "all" ? tb::ProbeLog::Ports::all : tb::ProbeLog::Ports::valid);
    if (port_only)
        std::printf("PORT-ONLY %s: the design is checked at its ports alone (fetch requests with slots, directions "
                    "and next PC, APB, ready and PMU events). Internal probes, and the model's checks of them, "
                    "come from the recorded run %s\n",
                    opt.name.c_str(), replay_path.c_str());
    if (!compare_ports.empty())
        std::printf("PORT-COMPARE %s: %s compared with the recorded run in every cycle\n", opt.name.c_str(),
                    compare_ports == "all" ? "every output bit is"
                                           : "the outputs that the record shows valid are");

    auto ctx = std::make_unique<VerilatedContext>();
    ctx->commandArgs(argc, argv);
    ctx->fatalOnError(false);
    auto top = std::make_unique<Vakb_top>(ctx.get(), "TOP");
#ifndef AKB_PORT_ONLY
    if (!ras_power_up.empty() && !preset_ras(top.get(), ras_power_up, err)) {
        std::printf("RESULT %s FAIL setup: %s\n", opt.name.c_str(), err.c_str());
        return 1;
    }
#endif

    Model model;
    tb::Env env(prog, stem1.empty() ? nullptr : &prog1, opt);
    std::string failure;
    Probe pr;
    uint64_t cyc = 0;
    const uint64_t reset_cycles = 4;

    // Power-up clock edge, then reset with the clock low. The simulator
    // samples the values that concurrent assertions read at each clock edge,
    // so before that first edge they hold power-up values. The edge is given
    // before rst_n falls, with assertions off, and everything is checked from
    // the assertion of rst_n on. The build counts power-up values as edges,
    // so a reset net behind the synchronizer that powers up low still resets
    // its flops.
    ctx->assertOn(false);
    top->clk = 0;
    top->rst_n = 1;
    top->eval();
    ctx->timeInc(1);
    top->clk = 1;
    top->eval();
    ctx->timeInc(1);
    top->clk = 0;
    top->eval();
    ctx->timeInc(1);
    top->rst_n = 0;
    top->eval();
    ctx->assertOn(true);
    bool quiet = true;
    uint64_t reset_checks = 0;
    auto check_quiet = [&](const std::string& when) {
        reset_checks++;
        const char* out = top->ready_o ? "ready_o" : top->fetch_valid_o ? "fetch_valid_o" : top->pready_o ? "pready_o"
                          : top->pslverr_o ? "pslverr_o" : top->pmu_event_o ? "pmu_event_o" : nullptr;
        if (out && failure.empty()) failure = std::string(out) + " high " + when + " (expected low from the assertion "
                                              "of rst_n until ready_o rises)";
    };
    check_quiet("after rst_n fell, before the first clock edge");

    for (cyc = 0; cyc < opt.max_cycles && failure.empty(); cyc++) {
        PortIn in;
        bool in_reset = cyc < reset_cycles || (opt.reset_at && cyc >= opt.reset_at && cyc < opt.reset_at + reset_cycles);
        in.rst_n = !in_reset;
        if (opt.reset_at && cyc == opt.reset_at) {
            env.note_reset(pr);
            env.restart();
        }

        // Registered outputs of the cycle decide the stimulus
        bool ready = top->ready_o && in.rst_n;
        env.drive(in, ready);
        apply_inputs(top.get(), in);
        top->clk = 0;
        top->eval();
        read_probes(top.get(), pr);
        if (probe_log.active() && !probe_log.step(cyc, in, pr, err)) {
            failure = err;
            break;
        }

        // Outputs stay low from the assertion of reset until ready_o rises
        if (in_reset) quiet = true;
        else if (quiet && top->ready_o) quiet = false;
        if (quiet) {
            check_quiet("in cycle " + std::to_string(cyc) + (in_reset ? " with rst_n low" : " after rst_n rose"));
            if (!failure.empty()) break;
        }

        model.verbose = cyc + 1 >= verbose_from;
        if (!model.cycle(in, pr)) {
            failure = model.failure();
            break;
        }
        env.observe(in, pr, model);
        if (env.error()) {
            failure = "harness: " + env.error_text();
            break;
        }
        if (ctx->gotError()) {
            failure = "simulation error (assertion)";
            break;
        }
        if (env.done()) break;

        top->clk = 1;
        top->eval();
        ctx->timeInc(1);
        if (ctx->gotError() || ctx->gotFinish()) {
            failure = "simulation error or $finish (assertion) after cycle " + std::to_string(cyc);
            break;
        }
    }
    if (failure.empty() && probe_log.replaying() && !probe_log.at_end())
        failure = "the recorded run went on past cycle " + std::to_string(cyc);
    probe_log.close();
    if (failure.empty() && !env.done()) failure = "cycle limit " + std::to_string(opt.max_cycles) + " reached";
    if (failure.empty() && opt.reset_at && cyc < opt.reset_at + reset_cycles)
        failure = "run ended before the reset at cycle " + std::to_string(opt.reset_at);
    if (failure.empty()) {
        env.finish();
        if (env.error()) failure = "harness: " + env.error_text();
    }
    top->final();
#if VM_COVERAGE
    ctx->coveragep()->write();
#endif

    // Corner-case counts, printed for every run and required by some
    // ind_swept_zero_each is the smallest count after any one sweep
    const Stats& ms = model.stats();
    const std::vector<uint64_t>& by_sweep = ms.ind_swept_zero_sweep;
    uint64_t each = by_sweep.empty() ? 0 : *std::min_element(by_sweep.begin(), by_sweep.end());
    std::string sweep_list;
    for (uint64_t n : by_sweep) sweep_list += (sweep_list.empty() ? "" : ",") + std::to_string(n);
    tb::Results& rr = env.results();
    const std::pair<const char*, uint64_t> corners[] = {
        {"rd_first", rr.rd_first},
        {"rd_second", rr.rd_second},
        {"retire_pairs", rr.retire_pairs},
        {"retire_split", rr.retire_split},
        {"lone_firsts", rr.lone_firsts},
        {"fetch_pairs", rr.fetch_pairs},
        {"same_next_p3", rr.same_next_p3},
        {"ind_pairs", rr.ind_pairs},
        {"call_ret_pairs", rr.call_ret_pairs},
        {"pairs_at_reset", rr.pairs_at_reset},
        {"pairs_at_force", rr.pairs_at_force},
        {"ev_pair", rr.pmu_pair[0]},
        {"ev_half", rr.pmu_pair[1]},
        {"ev_l0", rr.pmu_pair[2]},
        {"ev_credit", rr.pmu_pair[3]},
        {"ev_restart", rr.pmu_pair[4]},
        {"ev_disc_p1", rr.pmu_pair[5]},
        {"ev_disc_p3", rr.pmu_pair[6]},
        {"nb_turn", ms.nb_turn},
        {"nb_turn_inflight", ms.nb_turn_inflight},
        {"nb_wrong_path", ms.nb_wrong_path},
        {"ind_swept_zero", ms.ind_swept_zero},
        {"ind_swept_zero_each", each},
        {"park_wait", ms.park_wait},
        {"park_p3", ms.park_p3},
        {"p1_late", rr.p1_late},
        {"mode_quiet_requests", rr.mode_quiet_requests},
        {"reset_checks", reset_checks},
        {"meet_ret_a_rd_b", rr.meet_ret_a_rd_b},
        {"meet_ret_pair_rd_other", rr.meet_ret_pair_rd_other},
        {"meet_rd_ab_exe", rr.meet_rd_ab_exe},
        {"meet_rd_ab_dec", rr.meet_rd_ab_dec},
        {"meet_fetch_lane0", rr.meet_fetch_lane0},
        {"meet_fetch_second", rr.meet_fetch_second},
        {"meet_fetch_other", rr.meet_fetch_other},
        {"meet_fetch_withdrawn", rr.meet_fetch_withdrawn},
        {"meet_fa_first", rr.meet_fa_first},
        {"meet_fa_second", rr.meet_fa_second},
        {"meet_fa_pair", rr.meet_fa_pair},
        {"meet_fetch_lane1", rr.meet_fetch_lane1},
        {"meet_fetch_fa", rr.meet_fetch_fa},
        {"meet_fa_alone", rr.meet_fa_alone},
        {"meet_rd_fa_dec", rr.meet_rd_fa_dec},
        {"meet_rd_tie", rr.meet_rd_tie},
        {"meet_rd_repair", rr.meet_rd_repair},
        {"meet_rd_ret", rr.meet_rd_ret},
        {"meet_rd_ret_other", rr.meet_rd_ret_other},
        {"meet_apb_drain", rr.meet_apb_drain},
        {"meet_apb_sweep", rr.meet_apb_sweep},
        {"meet_reinit_busy", rr.meet_reinit_busy},
        {"meet_apb_count", rr.meet_apb_count},
        {"orphan_same", ms.orphan_same},
        {"orphan_held", ms.orphan_held},
        {"orphan_wait", ms.orphan_wait},
        {"orphan_both", ms.orphan_both},
        {"restart_both", ms.restart_both},
        {"meet_bst_row", ms.meet_bst_row},
        {"meet_w2d_row", ms.meet_w2d_row},
        {"meet_loop_entry", ms.meet_loop_entry},
        {"meet_loop_ab", ms.meet_loop_ab},
        {"meet_btb_half", ms.meet_btb_half},
        {"meet_ind_half", ms.meet_ind_half},
        {"shared_w1d_rows", ms.shared_w1d_rows},
        {"fetch_redirects", rr.fetch_redirects},
        {"fetch_redirects1", rr.fetch_redirects1},
        {"meet_reinit_drain", rr.meet_reinit_drain},
        {"meet_reinit_sweep", rr.meet_reinit_sweep},
        {"meet_apb_threshold", rr.meet_apb_threshold},
        {"meet_apb_dropped", rr.meet_apb_dropped},
        {"held_flush_same", rr.held_flush_same},
        {"held_flush_next", rr.held_flush_next},
        {"held_flush_both", rr.held_flush_both},
        {"busy_discard", rr.busy_discard},
        {"orphan_worst_wait", rr.orphan_worst_wait},
        {"orphan_timed", rr.orphan_timed},
        {"orphan_unbuilt", rr.orphan_unbuilt},
        {"first_rd_exe", rr.first_rd_exe},
        {"first_rd_dec", rr.first_rd_dec},
        {"first_rd_early", rr.first_rd_early},
        {"theta_changes", rr.theta_changes},
        {"theta_placed", rr.theta_placed},
        {"theta_placed_met", rr.theta_placed_met},
        {"dropped_changes", rr.dropped_changes},
        {"restart_fetch_min", rr.restart_fetch_min},
        {"mode_reinits", rr.mode_reinits},
        {"mode_sweeps", ms.mode_sweeps},
        {"sc_changes", ms.sc_changes},
        {"sc_right", ms.sc_right},
        {"sc_wrong", ms.sc_wrong},
        {"sc_slots", ms.sc_slots},
        {"sc_trained", ms.sc_trained},
        {"sc_jobs", ms.sc_jobs},
        {"sc_only_jobs", ms.sc_only_jobs},
        {"sc_theta_up", ms.sc_theta_up},
        {"sc_theta_down", ms.sc_theta_down},
        {"sc_saturate", ms.sc_saturate},
        {"meet_sc_row", ms.meet_sc_row},
        {"sc_en_changes", ms.sc_en_changes},
    };
    std::string delays;
    for (int n = 0; n < 64; n++)
        if ((ms.hart_apply_delays >> n) & 1) delays += (delays.empty() ? "" : ",") + std::to_string(n);
    double bpc = rr.issue_cycles ? (double)rr.issue_blocks / (double)rr.issue_cycles : 0.0;
    char bpc_text[64];
    std::snprintf(bpc_text, sizeof bpc_text, " bpc=%.3f", bpc);
    std::string watch;
    for (uint64_t n : rr.watch_counts) watch += (watch.empty() ? "" : ",") + std::to_string(n);
    std::string pair_text = std::string(bpc_text) + " issues=" + std::to_string(rr.issue_cycles) +
                            " issue_blocks=" + std::to_string(rr.issue_blocks) + " split_flush=" +
                            std::to_string(rr.split_flushes) + " deep=" + std::to_string(rr.deep) +
                            " deep_both=" + std::to_string(rr.deep_both) + " deep_repair=" +
                            std::to_string(rr.deep_worst_repair) + " jobs_peak=" + std::to_string(rr.jobs_peak) +
                            " watch=" + (watch.empty() ? std::string("-") : watch);
    std::string corner_text = pair_text + " hart_delays=" + (delays.empty() ? std::string("-") : delays) +
                              " ind_swept_zero_sweeps=" + (sweep_list.empty() ? std::string("-") : sweep_list) +
                              " wread=" + std::to_string(ms.weight_reads) + " rd0=" + std::to_string(ms.rd0_grants) +
                              " rd1=" + std::to_string(ms.rd1_grants) +
                              " alias=" + std::to_string(env.results().alias_slots) +
                              " sc_en=" + std::to_string(model.sc_enabled() ? 1 : 0);
    for (size_t i = 0; i < rr.quiet_mispredicts.size(); i++)
        corner_text += " quiet" + std::to_string(i) + "_mispredicts=" + std::to_string(rr.quiet_mispredicts[i]);
    for (size_t i = 0; i < rr.taken_predictions.size(); i++)
        corner_text += " never" + std::to_string(i) + "_taken=" + std::to_string(rr.taken_predictions[i]);
    for (size_t i = 0; i < rr.branch_pcs.size(); i++)
        corner_text += " branch" + std::to_string(i) + "_execs=" + std::to_string(rr.branch_execs[i]) + " branch" +
                       std::to_string(i) + "_mispredicts=" + std::to_string(rr.branch_mispredicts[i]);
    if (rr.marked)
        corner_text += " mark_insns=" + std::to_string(rr.mark_instructions) + " mark_mispredicts=" +
                       std::to_string(rr.mark_mispredicts) + " mark_sc_changes=" + std::to_string(rr.mark_sc_changes) +
                       " mark_sc_right=" + std::to_string(rr.mark_sc_right) + " mark_sc_wrong=" +
                       std::to_string(rr.mark_sc_wrong);
    for (const auto& c : corners) corner_text += std::string(" ") + c.first + "=" + std::to_string(c.second);
    // COUNTER or COUNTER:N, at least once or at least N times
    for (const std::string& item : required) {
        size_t colon = item.find(':');
        std::string name = item.substr(0, colon);
        uint64_t least = colon == std::string::npos ? 1 : std::stoull(item.substr(colon + 1));
        const std::pair<const char*, uint64_t>* c = nullptr;
        for (const auto& x : corners)
            if (name == x.first) c = &x;
        if (failure.empty() && !c) failure = "unknown counter " + name + " in --require";
        if (failure.empty() && c && c->second == 0) failure = "corner case " + name + " never occurred";
        if (failure.empty() && c && c->second < least)
            failure = "corner case " + name + " occurred " + std::to_string(c->second) + " times, at least " +
                      std::to_string(least) + " required";
    }
    if (failure.empty() && ms.mode_sweeps < rr.mode_reinits)
        failure = "only " + std::to_string(ms.mode_sweeps) + " of " + std::to_string(rr.mode_reinits) +
                  " hart-mode writes with re-initialize swept after their drain";

    tb::Results& r = env.results();
    double mpki = r.instructions ? 1000.0 * (double)(r.exe_redirects + r.dec_redirects) / (double)r.instructions : 0.0;
    double hart_mpki[HARTS];
    for (int h = 0; h < HARTS; h++)
        hart_mpki[h] = r.hart_insns[h] ? 1000.0 * (double)r.hart_mispredicts[h] / (double)r.hart_insns[h] : 0.0;
    int occupancies = 0, occupancy_max = -1;
    for (int n = 0; n < 64; n++)
        if ((r.occupancy_seen >> n) & 1) occupancies++, occupancy_max = n;
    std::printf("RESULT %s level=%d insns=%llu cycles=%llu mispredicts=%llu mpki=%.3f worst_repair=%llu "
                "lost_slots=%llu dropped=%llu blocks=%llu jobs=%llu p1ovr=%llu p3ovr=%llu cross=%llu forced=%llu "
                "forced_occupancy=%llu forced_repair=%llu late=%llu late_dropped=%llu "
                "insns0=%llu insns1=%llu mpki0=%.3f mpki1=%.3f passes0=%llu passes1=%llu "
                "repair_1h=%llu repair_2h=%llu repairs_1h=%llu repairs_2h=%llu occupancies_2h=%d occupancy_max_2h=%d "
                "cycles_2h=%llu lost_2h=%llu dropped_2h=%llu dual=%llu cross_repair=%llu interrupts=%llu "
                "mode_changes=%llu drain_edges=%llu%s %s\n",
                opt.name.c_str(), opt.level, (unsigned long long)r.instructions, (unsigned long long)cyc,
                (unsigned long long)(r.exe_redirects + r.dec_redirects), mpki, (unsigned long long)r.worst_repair,
                (unsigned long long)r.train_slots, (unsigned long long)r.dropped, (unsigned long long)r.blocks,
                (unsigned long long)ms.jobs_created, (unsigned long long)ms.p1_overrides,
                (unsigned long long)ms.p3_overrides, (unsigned long long)r.cross_blocks, (unsigned long long)r.forced,
                (unsigned long long)r.forced_occupancy, (unsigned long long)r.forced_worst_repair,
                (unsigned long long)r.late_sent, (unsigned long long)r.late_dropped,
                (unsigned long long)r.hart_insns[0], (unsigned long long)r.hart_insns[1], hart_mpki[0], hart_mpki[1],
                (unsigned long long)r.hart_passes[0], (unsigned long long)r.hart_passes[1],
                (unsigned long long)r.worst_repair_mode[0], (unsigned long long)r.worst_repair_mode[1],
                (unsigned long long)r.repairs_mode[0], (unsigned long long)r.repairs_mode[1], occupancies, occupancy_max,
                (unsigned long long)r.two_hart_cycles, (unsigned long long)r.two_hart_lost,
                (unsigned long long)r.two_hart_dropped, (unsigned long long)r.dual_redirects,
                (unsigned long long)r.cross_repairs, (unsigned long long)r.interrupts, (unsigned long long)r.mode_changes,
                (unsigned long long)r.drain_edges, corner_text.c_str(), failure.empty() ? "PASS" : "FAIL");
    if (!failure.empty()) std::printf("  %s\n", failure.c_str());
    return failure.empty() ? 0 : 1;
}
