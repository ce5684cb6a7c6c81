// =============================================================================
// tb_env.cpp
// Program image, decode, fetch and back-end models
// =============================================================================
#include "tb_env.h"

#include <algorithm>
#include <cstdlib>
#include <cstdio>
#include <fstream>
#include <sstream>

using namespace akb;

namespace tb {

// =============================================================================
// Program
// =============================================================================
bool Program::load(const std::string& stem, std::string& err) {
    name = stem.substr(stem.find_last_of('/') + 1);
    std::ifstream bin(stem + ".bin", std::ios::binary);
    if (!bin) return err = "cannot open " + stem + ".bin", false;
    image.assign(std::istreambuf_iterator<char>(bin), std::istreambuf_iterator<char>());

    std::ifstream bf(stem + ".base");
    std::string s;
    if (!bf || !(bf >> s)) return err = "cannot read " + stem + ".base", false;
    base = std::stoull(s, nullptr, 16);

    std::ifstream tf(stem + ".trace");
    if (!tf) return err = "cannot open " + stem + ".trace", false;
    std::string line;
    size_t n = 0;
    while (std::getline(tf, line)) {
        n++;
        if (line.empty()) continue;
        std::istringstream ls(line);
        std::string pc, bits;
        int len = 0;
        if (!(ls >> pc >> bits >> len) || (len != 2 && len != 4))
            return err = stem + ".trace line " + std::to_string(n) + ": cannot parse '" + line + "'", false;
        trace.push_back(TraceInsn{std::stoull(pc, nullptr, 16), (uint32_t)std::stoul(bits, nullptr, 16), len});
    }
    if (trace.empty()) return err = stem + ".trace is empty", false;

    // Labels of the synthetic programs, for the pair checks
    std::ifstream lf(stem + ".labels");
    while (lf && std::getline(lf, line)) {
        std::istringstream ls(line);
        std::string key, pc;
        if (ls >> key >> pc) labels[key] = std::stoull(pc, nullptr, 16);
    }

    // The image must hold every committed instruction
    for (size_t i = 0; i < trace.size(); i++) {
        const TraceInsn& t = trace[i];
        uint32_t v = half(t.pc) | (t.len == 4 ? (uint32_t)half(t.pc + 2) << 16 : 0u);
        if (v != t.bits) {
            char buf[160];
            std::snprintf(buf, sizeof buf, "trace line %zu: image holds %08x at %llx, trace %08x", i + 1, v,
                          (unsigned long long)t.pc, t.bits);
            return err = buf, false;
        }
    }
    return true;
}

bool Program::label(const std::string& key, uint64_t& pc) const {
    auto it = labels.find(key);
    if (it == labels.end()) return false;
    pc = it->second;
    return true;
}

uint16_t Program::half(uint64_t addr) const {
    if (addr < base || addr + 2 > base + image.size()) return 0;
    size_t o = (size_t)(addr - base);
    return (uint16_t)(image[o] | (image[o + 1] << 8));
}

// =============================================================================
// RV64GC control-transfer decode
// =============================================================================
static uint64_t bitsel(uint32_t v, int hi, int lo) { return (v >> lo) & ((1u << (hi - lo + 1)) - 1); }

DecInsn decode_at(const Program& prog, uint64_t pc) {
    DecInsn d;
    d.pc = pc;
    uint32_t lo = prog.half(pc);
    if ((lo & 3) != 3) {
        d.len = 2;
        uint32_t c = lo, op = c & 3, f3 = (c >> 13) & 7;
        if (op == 1 && f3 == 5) {
            // c.j
            uint64_t imm = (bitsel(c, 12, 12) << 11) | (bitsel(c, 11, 11) << 4) | (bitsel(c, 10, 9) << 8) |
                           (bitsel(c, 8, 8) << 10) | (bitsel(c, 7, 7) << 6) | (bitsel(c, 6, 6) << 7) |
                           (bitsel(c, 5, 3) << 1) | (bitsel(c, 2, 2) << 5);
            d.type = BR_JUMP;
            d.direct = true;
            d.target = pc + (uint64_t)sext(imm, 12);
        } else if (op == 1 && (f3 == 6 || f3 == 7)) {
            // c.beqz, c.bnez
            uint64_t imm = (bitsel(c, 12, 12) << 8) | (bitsel(c, 11, 10) << 3) | (bitsel(c, 6, 5) << 6) |
                           (bitsel(c, 4, 3) << 1) | (bitsel(c, 2, 2) << 5);
            d.type = BR_COND;
            d.direct = true;
            d.target = pc + (uint64_t)sext(imm, 9);
        } else if (op == 2 && f3 == 4) {
            uint32_t rs1 = (c >> 7) & 31, rs2 = (c >> 2) & 31, b12 = (c >> 12) & 1;
            if (rs2 == 0 && rs1 != 0) {
                if (!b12) d.type = (rs1 == 1 || rs1 == 5) ? BR_RET : BR_IJUMP;   // c.jr
                else d.type = BR_ICALL;                                           // c.jalr
            }
        }
        return d;
    }
    d.len = 4;
    uint32_t i = lo | ((uint32_t)prog.half(pc + 2) << 16);
    uint32_t opc = i & 0x7f, rd = (i >> 7) & 31, rs1 = (i >> 15) & 31;
    if (opc == 0x6f) {
        uint64_t imm = (bitsel(i, 31, 31) << 20) | (bitsel(i, 30, 21) << 1) | (bitsel(i, 20, 20) << 11) |
                       (bitsel(i, 19, 12) << 12);
        d.type = (rd == 1 || rd == 5) ? BR_CALL : BR_JUMP;
        d.direct = true;
        d.target = pc + (uint64_t)sext(imm, 21);
    } else if (opc == 0x67) {
        uint32_t imm = i >> 20;
        if (rd == 1 || rd == 5) d.type = BR_ICALL;
        else if (rd == 0 && (rs1 == 1 || rs1 == 5) && imm == 0) d.type = BR_RET;
        else d.type = BR_IJUMP;
    } else if (opc == 0x63) {
        uint64_t imm = (bitsel(i, 31, 31) << 12) | (bitsel(i, 30, 25) << 5) | (bitsel(i, 11, 8) << 1) |
                       (bitsel(i, 7, 7) << 11);
        d.type = BR_COND;
        d.direct = true;
        d.target = pc + (uint64_t)sext(imm, 13);
    }
    d.target &= (1ull << 48) - 1;
    return d;
}

// =============================================================================
// Environment
// =============================================================================
Env::Env(const Program& prog0, const Program* prog1, const Options& opt) : opt_(opt), rng_(opt.seed) {
    hart_[0].prog = &prog0;
    hart_[1].prog = prog1;
    for (int h = 0; h < HARTS; h++) hart_[h].rng.seed(opt.seed * 2654435761u + 977u * (uint32_t)(h + 1));
    for (const std::string& name : opt_.count_branches) {
        uint64_t pc = 0;
        if (!prog0.label(name, pc)) fail("label " + name + " not in " + prog0.name + ".labels");
        res_.branch_pcs.push_back(pc);
    }
    res_.branch_execs.assign(res_.branch_pcs.size(), 0);
    res_.branch_mispredicts.assign(res_.branch_pcs.size(), 0);
    auto label_pc = [&](const std::string& name) {
        uint64_t pc = 0;
        if (!prog0.label(name, pc)) fail("label " + name + " not in " + prog0.name + ".labels");
        return pc;
    };
    for (const std::string& name : opt_.flush_first) flush_first_pcs_.push_back(label_pc(name));
    flush_first_done_.assign(flush_first_pcs_.size(), false);
    for (const auto& q : opt_.quiet_branches) quiet_pcs_.push_back(label_pc(q.first));
    for (const auto& q : opt_.never_taken) never_pcs_.push_back(label_pc(q.first));
    res_.quiet_mispredicts.assign(quiet_pcs_.size(), 0);
    res_.taken_predictions.assign(never_pcs_.size(), 0);
    restart();
}

void Env::fail(const std::string& s) {
    if (error_.empty()) error_ = "cycle " + std::to_string(cyc_) + ": " + s;
}

void Env::restart() {
    first_ready_seen_ = false;
    end_cycle_ = 0;
    for (int h = 0; h < HARTS; h++) {
        HartState& hs = hart_[h];
        hs.active = h == 0 || (opt_.two_hart && hs.prog);
        hs.start_pending = hs.active;
        hs.start_due = 0;
        hs.mode_quiet = false;
        hs.mode_restart = 0;
        hs.end_state = 0;
        hs.last_retire_cycle = cyc_;
        hs.blocks.clear();
        hs.order.clear();
        hs.carry = false;
        hs.tpos = hs.retired_tpos = 0;
        hs.wrong_path = false;
        hs.pending_block = -1;
        hs.repair_timing = false;
        hs.flush_inflight = false;
        hs.last_fetch_idx = -1;
        hs.last_fetch_role = kRoleAlone;
        hs.alone_idx = -1;
        hs.split_second = -1;
        hs.split_flush_sent = false;
        hs.split_mode = 0;
        hs.split_second_retired = false;
        hs.fetched_since_redirect = false;
        hs.restart_port_cycle = 0;
        hs.held_state = 0;
        hs.held_accept_cycle = 0;
    }
    busy_phase_ = 0;
    orphan_timings_.clear();
    for (IssueRecord& r : issues_) r = IssueRecord{};
    last_in_ = PortIn{};
    last_take_[0] = last_take_[1] = false;
    fr_state_ = 0;
    p3_watch_hart_ = -1;
    jobs_held_ = 0;
    deep_inflight_ = false;
    deep_next_hart_ = -1;
    dec_queue_.clear();
    exe_queue_.clear();
    exe_driven_ = dec_driven_ = false;
    prev_exe_valid_ = prev_dec_valid_ = false;
    apb_queue_.clear();
    apb_phase_ = 0;
    two_hart_now_ = false;
    in_drain_ = false;

    // Configuration: one access waits through the reset and completes in the
    // first ready cycle. Two-hart runs start with the hart-mode write and
    // start the harts once STATUS shows the mode applied.
    if (opt_.first_apb) apb_queue_.push_back(opt_.first_apb_op);
    uint32_t ctrl = (uint32_t)opt_.level | (opt_.two_hart ? 0x10u : 0u) | (opt_.sc_off ? 0u : 0x1000u);
    mode_phase_ = 0;
    if (opt_.two_hart) {
        apb_queue_.push_back(ApbOp{true, 0x004, ctrl, 0xf, 1, false, "CTRL"});
        mode_phase_ = 3;
        mode_target_ = true;
    }
    apb_queue_.push_back(ApbOp{false, 0x000, 0, 0xf, 1, false, "ID"});
    // The SC enable sits in byte 1, so only a run with the SC off writes it
    if (!opt_.two_hart && (opt_.level != LVL_LOOP || opt_.sc_off))
        apb_queue_.push_back(ApbOp{true, 0x004, ctrl, opt_.sc_off ? 0x3u : 0x1u, 1, false, "CTRL"});
    apb_queue_.push_back(ApbOp{false, 0x004, 0, 0xf, 1, false, "CTRL"});
    apb_queue_.push_back(ApbOp{true, 0x000, 0, 0xf, 1, true, "ID write"});
    apb_queue_.push_back(ApbOp{true, 0x004, 0x3, 0x1, 1, true, "reserved level"});
    apb_queue_.push_back(ApbOp{true, 0x004, ctrl, 0x1, 0, true, "unprivileged"});
    apb_queue_.push_back(ApbOp{false, 0x100, 0, 0xf, 1, true, "unmapped"});
    apb_queue_.push_back(ApbOp{false, 0x00C, 0, 0xf, 1, false, "KEY0"});
}

FetchedBlock* Env::find(int hart, int idx) {
    auto& m = hart_[hart].blocks;
    auto it = m.find(idx);
    return it == m.end() ? nullptr : &it->second;
}

void Env::schedule(Redirect r) {
    if (r.exe) exe_queue_.push_back(r);
    else dec_queue_.push_back(r);
    if (FetchedBlock* b = find(r.hart, r.idx))
        if (b->serial == r.serial) b->pending++;
}

void Env::drive_exe(PortIn& in, const Redirect& r) {
    if (std::getenv("AKB_DEBUG_ENV"))
        std::fprintf(stderr, "env %llu exe hart %d idx %d type %d serial %llu forced %d correct %d stale %d\n",
                     (unsigned long long)cyc_, r.hart, r.idx, r.type, (unsigned long long)r.serial, r.forced,
                     r.correct_path, r.stale);
    exe_last_ = r;
    exe_driven_ = true;
    in.exe_valid = true;
    in.exe_hart = r.hart;
    in.exe_idx = r.idx;
    in.exe_off = r.off;
    in.exe_taken = r.taken;
    in.exe_next = r.next;
    in.exe_type = r.type;
    in.exe_cmp = r.cmp;
    exe_port_cycle_ = cyc_;
    if (r.type == RD_FLUSH_ALL) hart_[r.hart].flush_inflight = true;
    if (r.type == RD_FLUSH_ALL && hart_[r.hart].mode_quiet && !hart_[r.hart].mode_restart)
        hart_[r.hart].mode_restart = cyc_;
}

void Env::drive_dec(PortIn& in, const Redirect& r) {
    dec_last_ = r;
    dec_driven_ = true;
    in.dec_valid = true;
    in.dec_hart = r.hart;
    in.dec_idx = r.idx;
    in.dec_off = r.off;
    in.dec_kind = r.type;
    in.dec_next = r.next;
    in.dec_call = r.call;
    in.dec_cmp = r.cmp;
}

// Flush-all that restarts a hart at a trace line, sent as soon as the
// execute port is free
void Env::start_hart(int h, uint64_t due) {
    HartState& hs = hart_[h];
    Redirect r;
    r.exe = true;
    r.hart = h;
    r.type = RD_FLUSH_ALL;
    r.next = hs.retired_tpos < hs.prog->trace.size() ? hs.prog->trace[hs.retired_tpos].pc
                                                     : hs.prog->trace.back().pc + (uint64_t)hs.prog->trace.back().len;
    r.due = due;
    r.serial = 0;
    exe_queue_.push_back(r);
    hs.start_pending = false;
}

// Asynchronous interrupt: the flush-all restarts the hart after its last
// retired block, this cycle's retire included
void Env::send_interrupt(PortIn& in, int h) {
    HartState& hs = hart_[h];
    Redirect r;
    r.exe = true;
    r.hart = h;
    r.type = RD_FLUSH_ALL;
    r.next = hs.retired_tpos < hs.prog->trace.size() ? hs.prog->trace[hs.retired_tpos].pc
                                                     : hs.prog->trace.back().pc + (uint64_t)hs.prog->trace.back().len;
    r.serial = 0;
    r.due = cyc_;
    drive_exe(in, r);
    for (auto* q : {&exe_queue_, &dec_queue_})
        for (auto it = q->begin(); it != q->end();) {
            if (it->hart == h && it->serial != 0) {
                if (FetchedBlock* b = find(h, it->idx))
                    if (b->serial == it->serial && b->pending) b->pending--;
                it = q->erase(it);
            } else {
                ++it;
            }
        }
}

// -----------------------------------------------------------------------------
// Drive
// -----------------------------------------------------------------------------
void Env::drive(PortIn& in, bool ready) {
    // Fetch takes no lane, lane 0 alone or both. Lane 1's stall bit is
    // random while lane 0 stalls, as the block must ignore it then.
    int draw = rnd(0, 99);
    int lane1 = rnd(0, 1);
    if (draw < opt_.stall_percent) in.fetch_stall = 1 | (lane1 << 1);
    else if (draw < opt_.stall_percent + opt_.single_percent) in.fetch_stall = 2;
    else in.fetch_stall = 0;
    if (fr_state_ == 1) in.fetch_stall = 0;
    for (size_t i = 0; i < opt_.apb_writes.size(); i++)
        if (opt_.apb_cycles[i] == cyc_) apb_queue_.push_back(opt_.apb_writes[i]);

    // Hart-mode change requested: CTRL write keeping the other fields
    if (mode_phase_ == 0 && mode_next_ < opt_.mode_changes.size() && cyc_ >= opt_.mode_changes[mode_next_] &&
        first_ready_seen_ && !hart_[0].start_pending && !hart_[1].start_pending) {
        bool reinit = opt_.mode_reinit[mode_next_];
        mode_next_++;
        mode_target_ = !two_hart_now_;
        uint32_t ctrl = (uint32_t)opt_.level | (mode_target_ ? 0x10u : 0u) | (opt_.sc_off ? 0u : 0x1000u);
        for (size_t i = 0; i < opt_.apb_writes.size(); i++)
            if (opt_.apb_writes[i].addr == 0x004 && opt_.apb_cycles[i] <= cyc_)
                ctrl = (opt_.apb_writes[i].data & ~0x10010u) | (mode_target_ ? 0x10u : 0u);
        if (reinit) {
            ctrl |= 0x10000u;
            res_.mode_reinits++;
        }
        apb_queue_.push_back(ApbOp{true, 0x004, ctrl, 0xf, 1, false, "mode"});
        mode_phase_ = 1;
        mode_counted_ = true;
    }

    // Status polling of a hart-mode change
    if (mode_phase_ == 3 && apb_phase_ == 0 && apb_queue_.empty())
        apb_queue_.push_back(ApbOp{false, 0x008, 0, 0xf, 1, false, "STATUS"});
    if (opt_.drain_edge && in_drain_ && apb_phase_ == 0 && apb_queue_.empty())
        apb_queue_.push_back(ApbOp{false, 0x008, 0, 0xf, 1, false, "STATUS drain"});

    // Count polls. A THRESHOLD read starts when the model expects the
    // threshold to change two cycles on, so that its access meets the
    // commit. DROPPED is read while the port is idle otherwise, unless one
    // of the two oldest jobs will change the threshold and the port must
    // stay free for it.
    if (opt_.poll_counts && first_ready_seen_ && !end_cycle_ && mode_phase_ == 0 && apb_phase_ == 0 &&
        apb_queue_.empty()) {
        if (theta_in_two_) {
            apb_queue_.push_back(ApbOp{false, 0x014u, 0, 0xf, 1, false, "placed"});
            res_.theta_placed++;
        } else if (!theta_queued_) {
            apb_queue_.push_back(ApbOp{false, 0x018u, 0, 0xf, 1, false, "poll"});
        }
    }

    // APB: setup, then access held until ready
    bool idle = cyc_ < opt_.idle_start;
    if (apb_phase_ == 0 && !apb_queue_.empty() && !idle) {
        apb_cur_ = apb_queue_.front();
        apb_queue_.pop_front();
        apb_phase_ = 1;
    } else if (apb_phase_ == 1) {
        apb_phase_ = 2;
    }
    if (apb_phase_) {
        in.psel = true;
        in.penable = apb_phase_ == 2;
        in.pwrite = apb_cur_.write;
        in.paddr = apb_cur_.addr;
        in.pwdata = apb_cur_.data;
        in.pstrb = apb_cur_.write ? apb_cur_.strb : 0;
        in.pprot = apb_cur_.prot;
    }

    prev_exe_valid_ = exe_driven_;
    prev_dec_valid_ = dec_driven_;
    prev_exe_ = exe_last_;
    prev_dec_ = dec_last_;
    prev_exe_cycle_ = exe_port_cycle_;
    exe_driven_ = dec_driven_ = false;
    ret_role_[0] = ret_role_[1] = -1;

    if (!ready || done_ || idle) {
        fr_state_ = 0;
        return;
    }
    bool edge = drain_edge_now_;
    drain_edge_now_ = false;

    // Start the harts in the first ready cycle, or once a two-hart start has
    // been applied
    if (!first_ready_seen_) {
        first_ready_seen_ = true;
        if (mode_phase_ == 0) start_hart(0, cyc_);
    }

    // Stale redirects that missed their cycle never arrive
    for (auto* q : {&exe_queue_, &dec_queue_})
        q->erase(std::remove_if(q->begin(), q->end(), [&](const Redirect& x) { return x.stale && x.due < cyc_; }),
                 q->end());

    // While a drain is about to end, redirects and retires wait for the
    // first cycle after it
    bool edge_hold = opt_.drain_edge && drain_edge_armed_ && !edge;

    // Oldest due redirect per port
    auto pick = [&](std::vector<Redirect>& q) -> int {
        int best = -1;
        for (int i = 0; i < (int)q.size(); i++) {
            if (q[i].due > cyc_) continue;
            if (edge_hold && q[i].serial != 0) continue;
            if (hart_[q[i].hart].flush_inflight && q[i].serial != 0) continue;
            if (best < 0 || (q[i].serial != 0 && q[best].serial != 0 ? q[i].serial < q[best].serial : q[i].serial == 0))
                best = i;
        }
        return best;
    };
    auto cancel_younger = [&](const Redirect& r) {
        bool flush_all = r.exe && r.type == RD_FLUSH_ALL;
        for (auto* q : {&exe_queue_, &dec_queue_}) {
            for (auto it = q->begin(); it != q->end();) {
                bool younger = flush_all ? it->serial != 0 : it->serial > r.serial;
                if (it->hart == r.hart && younger) {
                    // Some stale decode redirects reach the port inside the window
                    if (opt_.late_wrong_path && !it->exe && rnd(0, 3) == 0) {
                        if (FetchedBlock* b = find(it->hart, it->idx))
                            if (b->serial == it->serial && b->pending) b->pending--;
                        it->due = cyc_ + (uint64_t)rnd(1, 2);
                        it->serial = r.serial + 1000000000ull;
                        it->stale = true;
                        ++it;
                        continue;
                    }
                    if (FetchedBlock* b = find(it->hart, it->idx))
                        if (b->serial == it->serial && b->pending) b->pending--;
                    it = q->erase(it);
                } else {
                    ++it;
                }
            }
        }
    };
    // A directed flush at lane 0's entry goes out with the take of both lanes
    int e = -1;
    bool dec_met = false;
    drive_held_flush(in);
    if (exe_driven_) {
        fr_state_ = 0;
    } else if (fr_state_ == 1) {
        drive_exe(in, fr_redirect_);
        fr_state_ = 2;
    } else {
        e = pick(exe_queue_);
    }
    if (e >= 0) {
        Redirect r = exe_queue_[e];
        exe_queue_.erase(exe_queue_.begin() + e);
        drive_exe(in, r);

        // With --meet-ab the decode redirect queued at the SECOND of an
        // execute redirect's FIRST goes out in the same cycle. Without one,
        // a wrong-path decode redirect at the SECOND's first instruction
        // goes along, which must be dropped.
        if (opt_.meet_ab && exe_last_.serial != 0 && exe_last_.type != RD_FLUSH_ALL && !exe_last_.stale) {
            FetchedBlock* x = find(exe_last_.hart, exe_last_.idx);
            FetchedBlock* y = x ? find(x->hart, next_idx(x->hart, x->idx)) : nullptr;
            if (x && y && x->serial == exe_last_.serial && x->role == kRoleFirst && y->role == kRoleSecond) {
                for (auto it = dec_queue_.begin(); it != dec_queue_.end(); ++it)
                    if (it->hart == y->hart && it->idx == y->idx && it->serial == y->serial && !it->stale) {
                        Redirect m = *it;
                        dec_queue_.erase(it);
                        m.meet = true;
                        drive_dec(in, m);
                        dec_met = true;
                        break;
                    }
                if (!dec_met && !y->insns.empty()) {
                    const DecInsn& f = y->insns.front();
                    Redirect m;
                    m.exe = false;
                    m.hart = y->hart;
                    m.idx = y->idx;
                    m.off = (int)((f.pc >> 1) & 0xf);
                    m.type = DEC_NOT_BRANCH;
                    m.next = f.pc + (uint64_t)f.len;
                    m.cmp = f.len == 2;
                    m.due = cyc_;
                    m.stale = true;
                    m.meet = true;
                    drive_dec(in, m);
                    dec_met = true;
                }
            }
        }
        cancel_younger(exe_last_);

        // Stale decode redirects for a discarded entry, one and two cycles on.
        // The entry right after the redirect is skipped because its index is
        // reused by the restart block.
        HartState& hs = hart_[exe_last_.hart];
        int half = two_hart_now_ ? FTQ_DEPTH / 2 : FTQ_DEPTH;
        int base = two_hart_now_ && exe_last_.hart ? FTQ_DEPTH / 2 : 0;
        if (opt_.late_decode && exe_last_.correct_path && !hs.order.empty()) {
            FetchedBlock* y = find(exe_last_.hart, hs.order.back());
            if (y && y->serial > exe_last_.serial && y->idx != (exe_last_.idx - base + 1) % half + base &&
                !y->insns.empty()) {
                const DecInsn& first = y->insns.front();
                for (int delay = 1; delay <= 2; delay++) {
                    Redirect late;
                    late.exe = false;
                    late.hart = y->hart;
                    late.idx = y->idx;
                    late.off = (int)((first.pc >> 1) & 0xf);
                    late.type = DEC_NOT_BRANCH;
                    late.next = first.pc + (uint64_t)first.len;
                    late.cmp = first.len == 2;
                    late.due = cyc_ + (uint64_t)delay;
                    late.serial = exe_last_.serial + 1000000000ull;
                    late.stale = true;
                    late.late = true;
                    dec_queue_.push_back(late);
                }
            }
        }
    }
    int d = dec_met ? -1 : pick(dec_queue_);

    // With --meet-ab a decode redirect at a SECOND waits for the execute
    // redirect queued at its FIRST, which then takes it along
    if (opt_.meet_ab && d >= 0 && !dec_queue_[d].stale && !dec_queue_[d].deferred) {
        const Redirect& y = dec_queue_[d];
        int x_idx = -1;
        if (FetchedBlock* yb = find(y.hart, y.idx))
            for (const auto& kv : hart_[y.hart].blocks)
                if (yb->role == kRoleSecond && kv.second.role == kRoleFirst && next_idx(y.hart, kv.first) == y.idx)
                    x_idx = kv.first;
        uint64_t meet = 0;
        for (const Redirect& x : exe_queue_)
            if (x.hart == y.hart && x.idx == x_idx && x.serial != 0 && !x.stale && x.due > cyc_ && x.due <= cyc_ + 30)
                meet = x.due;
        if (meet) {
            dec_queue_[d].due = meet;
            dec_queue_[d].deferred = true;
            d = -1;
        }
    }

    // With --pair-redirects a decode redirect waits, once and for up to four
    // cycles, for an execute redirect of the other hart that is due by then,
    // so that redirects of both harts meet at the ports
    if (opt_.pair_redirects && d >= 0 && !dec_queue_[d].stale && !dec_queue_[d].deferred &&
        !(e >= 0 && exe_last_.hart != dec_queue_[d].hart)) {
        int h = dec_queue_[d].hart;
        uint64_t meet = 0;
        for (const Redirect& x : exe_queue_)
            if (x.hart != h && x.due > cyc_ && x.due <= cyc_ + 4 && !x.stale && x.serial != 0 && (!meet || x.due < meet))
                meet = x.due;
        if (meet) {
            dec_queue_[d].due = meet;
            dec_queue_[d].deferred = true;
            d = -1;
        }
    }
    if (d >= 0) {
        Redirect r = dec_queue_[d];
        dec_queue_.erase(dec_queue_.begin() + d);
        drive_dec(in, r);
        if (dec_last_.late) res_.late_sent++;
        if (!dec_last_.stale) cancel_younger(dec_last_);

        // With --meet-ab a decode redirect at a FIRST takes a wrong-path
        // execute flush at its SECOND along, which must be dropped
        FetchedBlock* x = find(dec_last_.hart, dec_last_.idx);
        FetchedBlock* y = x ? find(x->hart, next_idx(x->hart, x->idx)) : nullptr;
        if (opt_.meet_ab && !exe_driven_ && !dec_last_.stale && x && y && x->serial == dec_last_.serial &&
            x->role == kRoleFirst && y->role == kRoleSecond && !y->insns.empty()) {
            const DecInsn& f = y->insns.front();
            Redirect m;
            m.exe = true;
            m.hart = y->hart;
            m.idx = y->idx;
            m.off = (int)((f.pc >> 1) & 0xf);
            m.type = RD_FLUSH;
            m.next = f.pc + (uint64_t)f.len;
            m.cmp = f.len == 2;
            m.due = cyc_;
            m.stale = true;
            m.meet = true;
            drive_exe(in, m);
        }
    }
    if (opt_.meet_tie && dec_driven_ && !exe_driven_) drive_tie(in);

    // Retire one block, the hart not served last first
    bool retired = false;
    if (!edge_hold) {
        int first = park_step_now_ ? opt_.force_hart : 1 - last_retire_hart_;
        for (int k = 0; k < HARTS && !retired; k++) retired = try_retire(in, (first + k) % HARTS);
    }
    if (park_step_now_ && step_retire_) {
        // A retire that missed its cycle waits for the next one that fits
        step_retire_ = false;
        parked_step_ = false;
    } else if (park_step_now_) {
        park_done_ = true;
    }
    park_step_now_ = false;
    if (edge && apb_phase_ == 2 && retired && (exe_driven_ || dec_driven_)) res_.drain_edges++;

    // Interrupts, and the flush-alls of a hart-mode change
    for (int h = 0; h < HARTS; h++) {
        HartState& hs = hart_[h];
        if (exe_driven_) break;
        if (hs.interrupt_next < opt_.interrupts[h].size() && cyc_ >= opt_.interrupts[h][hs.interrupt_next] &&
            hs.active && !hs.start_pending && hs.end_state == 0 && mode_phase_ == 0 &&
            hs.retired_tpos < hs.prog->trace.size()) {
            hs.interrupt_next++;
            res_.interrupts++;
            send_interrupt(in, h);
        }
    }
    // Flush-all with a FIRST retired and its SECOND held
    for (int h = 0; h < HARTS && !exe_driven_; h++) {
        HartState& hs = hart_[h];
        if (hs.split_second < 0 || hs.split_flush_sent || cyc_ < hs.split_due || hs.flush_inflight) continue;
        if (hs.split_mode == 1 && !hs.split_second_retired && cyc_ < hs.split_due + 200) continue;
        bool other_job = in.ret_valid && in.ret_hart == 1 - h && !(in.ret_valid == 1 && ret_role_[0] == kRoleFirst);
        if (hs.split_mode == 2 && !other_job && cyc_ < hs.split_due + 200) continue;
        hs.split_flush_sent = true;
        send_interrupt(in, h);
    }
    if (mode_phase_ == 2 && !exe_driven_) {
        for (int h = 0; h < HARTS; h++) {
            HartState& hs = hart_[h];
            if (hs.active && !hs.start_pending && !hs.mode_flushed) {
                hs.mode_flushed = true;
                send_interrupt(in, h);
                break;
            }
        }
        bool all = true;
        for (int h = 0; h < HARTS; h++)
            if (hart_[h].active && !hart_[h].start_pending && !hart_[h].mode_flushed) all = false;
        if (all) mode_phase_ = 3;
    }

    // Harts waiting for their first flush-all
    for (int h = 0; h < HARTS && !exe_driven_; h++) {
        HartState& hs = hart_[h];
        if (!hs.active || !hs.start_pending || mode_phase_ != 0 || cyc_ < hs.start_due) continue;
        start_hart(h, cyc_);
        Redirect r = exe_queue_.back();
        exe_queue_.pop_back();
        drive_exe(in, r);
    }
    check_port_rules(in);
}

bool Env::retire_ready(const FetchedBlock& b, const PortIn& in, int h) const {
    return b.walked && !b.wrong_path && !b.pending && cyc_ >= b.resolve_cycle && cyc_ > b.last_redirect_cycle &&
           !redirect_names(in, h, b.idx);
}

int Env::next_idx(int h, int idx) const {
    int half = two_hart_now_ ? FTQ_DEPTH / 2 : FTQ_DEPTH;
    int base = two_hart_now_ && h ? FTQ_DEPTH / 2 : 0;
    return (idx - base + 1) % half + base;
}

// Retire the head block, with its SECOND on lane 1 when both are ready. A
// ready FIRST sometimes goes alone, and its SECOND follows on lane 0.
bool Env::try_retire(PortIn& in, int h) {
    HartState& hs = hart_[h];
    if (hs.order.empty() || hs.flush_inflight) return false;
    FetchedBlock* b = find(h, hs.order.front());
    bool hold = holding() && h == opt_.force_hart && !step_retire_ && refill_ == 0;
    if (busy_phase_ == 1 && h == 1) hold = true;
    if (b && b->first_redirect == 1) hold = true;
    if (!b || hold || !retire_ready(*b, in, h)) return false;
    if (hs.split_second >= 0 && b->idx == hs.split_second && b->serial == hs.split_serial) {
        // With --split-meet some SECONDs retire in the cycle of the flush-all
        if (hs.split_mode != 1 || hs.split_flush_sent || cyc_ < hs.split_due || exe_driven_ || hs.flush_inflight ||
            b->final_block)
            return false;
        retire_block(in, h, 0, *b);
        hs.split_second_retired = true;
        if (h == opt_.force_hart) step_retire_ = false;
        return true;
    }

    FetchedBlock* s = nullptr;
    if (b->role == kRoleFirst && hs.order.size() > 1) {
        s = find(h, hs.order[1]);
        if (s && (s->role != kRoleSecond || s->idx != next_idx(h, b->idx))) s = nullptr;
    }
    bool s_ready = s && !b->final_block && !step_retire_ && retire_ready(*s, in, h);
    if ((opt_.held_flush || opt_.busy_discards) && held_retire(in, h, *b, s)) return true;
    int draw = rnd(0, 99);

    // Directed flush-all: the FIRST retires alone and its SECOND is held
    // until the flush-all, sent in this cycle or up to three cycles on
    bool split_now = false;
    if (opt_.split_flush && s && !s->wrong_path && b->role == kRoleFirst && mode_phase_ == 0 && hs.end_state == 0 &&
        (int)res_.split_flushes < opt_.split_flush && !b->final_block) {
        bool busy = false;
        for (const HartState& o : hart_)
            if (o.split_second >= 0) busy = true;
        split_now = !busy;
    }
    // A FIRST still waiting for its SECOND 64 cycles after its fetch
    // retires alone. Without a fetched SECOND by then, the harness may have
    // missed its discard, so that case is counted.
    bool pair = s_ready && !split_now && draw >= opt_.split_percent;
    bool late = cyc_ > b->fetch_cycle + 64;
    // With --meet-retire a FIRST retires alone in the cycle of a redirect
    // at its SECOND
    bool meet = opt_.meet_retire && b->role == kRoleFirst && s && redirect_names(in, h, s->idx);
    // The single retire of a held FTQ goes out in its cycle, so a FIRST
    // then leaves without its SECOND
    if (b->role == kRoleFirst && !pair && !split_now && !s_ready && draw >= opt_.split_percent && !late &&
        !step_retire_ && !meet)
        return false;
    if (b->role == kRoleFirst && !pair && !split_now && !s && late) res_.lone_firsts++;

    retire_block(in, h, 0, *b);
    if (pair) {
        retire_block(in, h, 1, *s);
        res_.retire_pairs++;
    } else if (b->role == kRoleFirst) {
        res_.retire_split++;
    }
    if (split_now) {
        hs.split_second = s->idx;
        hs.split_serial = s->serial;
        if (opt_.split_meet) {
            // In turn: the flush-all with the FIRST's retire, with the
            // SECOND's retire, and with the SECOND held. In two-hart mode
            // the last waits for a retire of the other hart that creates a
            // job, so that the discarded part's job meets it.
            int mode = split_meets_++ % 3;
            hs.split_mode = mode == 1 ? 1 : (mode == 2 && two_hart_now_ ? 2 : 0);
            hs.split_due = cyc_ + (mode == 0 ? 0 : (uint64_t)rnd(1, 3));
        } else {
            hs.split_mode = 0;
            hs.split_due = cyc_ + (uint64_t)rnd(0, 3);
        }
        hs.split_flush_sent = false;
        hs.split_second_retired = false;
    }
    // With --split-meet a flush-all goes out with a pair's retire now and then
    if (pair && opt_.split_meet && cyc_ >= fa_pair_next_ && !exe_driven_ && hs.split_second < 0 && hs.end_state == 0 &&
        mode_phase_ == 0 && !hs.flush_inflight && hs.retired_tpos < hs.prog->trace.size()) {
        fa_pair_next_ = cyc_ + 1500;
        res_.fa_pairs_sent++;
        send_interrupt(in, h);
    }
    if (h == opt_.force_hart) step_retire_ = false;
    if (h == opt_.force_hart && refill_ > 0) refill_ = std::max(0, refill_ - (pair ? 2 : 1));
    return true;
}

void Env::retire_block(PortIn& in, int h, int lane, FetchedBlock& b) {
    HartState& hs = hart_[h];
    ret_role_[lane] = b.role;
    in.ret_valid |= 1 << lane;
    in.ret_hart = h;
    in.ret_idx[lane] = b.idx;
    in.ret_outcome |= outcome(b) << (4 * lane);
    res_.instructions += (uint64_t)b.trace_insns;
    res_.hart_insns[h] += (uint64_t)b.trace_insns;
    res_.blocks++;
    for (size_t i = 0; i < res_.branch_pcs.size(); i++)
        for (const ExecInsn& x : b.exec)
            if (x.type == BR_COND && ((b.pc & ~0x1full) | ((uint64_t)x.off << 1)) == res_.branch_pcs[i])
                res_.branch_execs[i]++;
    hs.last_retire_cycle = cyc_;
    hs.retired_tpos = b.tpos_end;
    last_retire_hart_ = h;
    if (h == 1) busy_retired_ |= 1;
    if (b.first_redirect == 2 && b.restart_written) (b.first_redirect_exe ? res_.first_rd_exe : res_.first_rd_dec)++;
    else if (b.first_redirect) res_.first_rd_early++;
    if (b.final_block) {
        // The trap at the end of the trace: the flush-all goes out with the
        // retire when the execute port is free. A hart whose partner has not
        // finished its first pass starts its trace again.
        res_.hart_passes[h]++;
        bool again = false;
        for (int o = 0; o < HARTS; o++)
            if (o != h && hart_[o].active && res_.hart_passes[o] == 0) again = true;
        hs.retired_tpos = again ? 0 : hs.prog->trace.size();
        if (!again) hs.end_state = 1;
        start_hart(h, cyc_ + 1);
        if (!exe_driven_) {
            Redirect r = exe_queue_.back();
            exe_queue_.pop_back();
            drive_exe(in, r);
        }
    }
    int idx = b.idx;
    hs.blocks.erase(idx);
    hs.order.erase(std::find(hs.order.begin(), hs.order.end(), idx));
}

// A retire waits a cycle when a redirect of its hart names its entry in the
// same cycle (flush-all excepted), as the interface rules out that meeting.
bool Env::redirect_names(const PortIn& in, int hart, int idx) const {
    if (in.exe_valid && in.exe_type != RD_FLUSH_ALL && (int)in.exe_hart == hart && (int)in.exe_idx == idx) return true;
    if (in.dec_valid && (int)in.dec_hart == hart && (int)in.dec_idx == idx) return true;
    return false;
}

void Env::check_port_rules(const PortIn& in) {
    for (int l = 0; l < 2; l++)
        if (((in.ret_valid >> l) & 1) && redirect_names(in, in.ret_hart, in.ret_idx[l]))
            fail("retire of hart " + std::to_string(in.ret_hart) + " idx " + std::to_string(in.ret_idx[l]) +
                 " on lane " + std::to_string(l) + " driven with a redirect naming the same entry");
    if ((in.ret_valid & 2) && (!(in.ret_valid & 1) || in.ret_idx[1] != next_idx(in.ret_hart, in.ret_idx[0])))
        fail("retire lane 1 idx " + std::to_string(in.ret_idx[1]) + " is not the next entry after lane 0");
}

// -----------------------------------------------------------------------------
// Retire outcomes
// -----------------------------------------------------------------------------
int Env::outcome(const FetchedBlock& b) const {
    int out = 0;
    for (int s = 0; s < 2; s++) {
        int o = OUT_UNREACHED;
        int off = b.slot_off[s];
        if (!((b.slot_valid >> s) & 1)) o = OUT_UNREACHED;
        else if (b.final_block && off > b.final_off) o = OUT_UNREACHED;
        else if (b.corrected && off > b.cut_off) o = OUT_UNREACHED;
        else if (b.corrected && off == b.cut_off && b.cut_kind == 1) o = OUT_NOT_BRANCH;
        else {
            o = OUT_NOT_BRANCH;
            for (const ExecInsn& x : b.exec)
                if (x.off == off && x.type != BR_NONE) o = x.taken ? OUT_TAKEN : OUT_NOT_TAKEN;
        }
        out |= o << (2 * s);
    }
    return out;
}

// -----------------------------------------------------------------------------
// Fetch and decode
// -----------------------------------------------------------------------------
void Env::on_fetch(const Probe& pr, int lane) {
    HartState& hs = hart_[pr.fetch_hart];
    if (!hs.prog) return fail("fetch request for hart " + std::to_string(pr.fetch_hart) + ", which runs no program");
    FetchedBlock b;
    b.valid = true;
    b.hart = pr.fetch_hart;
    b.lane = lane;
    b.idx = pr.fetch_idx[lane];
    b.role = pr.fetch_role[lane];
    b.pc = pr.fetch_pc[lane];
    b.end = pr.fetch_end[lane];
    b.cross = pr.fetch_cross[lane];
    b.slot_valid = (pr.fetch_slot_valid >> (2 * lane)) & 3;
    int offsets = (pr.fetch_slot_offset >> (8 * lane)) & 0xff;
    b.slot_off[0] = offsets & 0xf;
    b.slot_off[1] = (offsets >> 4) & 0xf;
    b.slot_taken = (pr.fetch_slot_taken >> (2 * lane)) & b.slot_valid;
    b.next = pr.fetch_next[lane];
    b.fetch_cycle = cyc_;
    b.serial = ++serial_;

    // A SECOND follows its FIRST at the previous index of the half
    int half = two_hart_now_ ? FTQ_DEPTH / 2 : FTQ_DEPTH;
    int base = two_hart_now_ && b.hart ? FTQ_DEPTH / 2 : 0;
    int prev = (b.idx - base + half - 1) % half + base;
    if (b.role > kRoleSecond)
        return fail("fetch lane " + std::to_string(lane) + " idx " + std::to_string(b.idx) + " has role " +
                    std::to_string(b.role));
    if (b.role == kRoleSecond && !(hs.last_fetch_role == kRoleFirst && hs.last_fetch_idx == prev))
        return fail("fetch lane " + std::to_string(lane) + " idx " + std::to_string(b.idx) +
                    " is a SECOND, but the last fetched entry of hart " + std::to_string(b.hart) + " is idx " +
                    std::to_string(hs.last_fetch_idx) + " with role " + std::to_string(hs.last_fetch_role));
    // A request loaded before a redirect at its FIRST still shows FIRST
    if (b.idx == hs.alone_idx) {
        if (b.role == kRoleFirst) b.role = kRoleAlone;
        hs.alone_idx = -1;
    }
    hs.last_fetch_idx = b.idx;
    hs.last_fetch_role = b.role;
    hs.fetched_since_redirect = true;

    // A 4-byte instruction at offset 15 of the sequential predecessor
    b.carry_in = hs.carry && hs.carry_pc == b.pc;
    hs.blocks[b.idx] = b;
    hs.order.push_back(b.idx);
    FetchedBlock& f = hs.blocks[b.idx];
    decode_block(hs, f);
    hs.carry = false;
    if (f.end == 15 && !f.cross && f.next == (f.pc & ~0x1full) + 32 && !f.insns.empty()) {
        const DecInsn& last = f.insns.back();
        hs.carry = ((last.pc >> 1) & 0xf) == 15 && last.len == 4;
        hs.carry_pc = f.next;
    }
}

void Env::decode_block(HartState& hs, FetchedBlock& b) {
    const Program& prog = *hs.prog;
    uint64_t region = b.pc & ~0x1full;
    uint64_t a = b.pc + (b.carry_in ? 2 : 0);
    while (a < region + 32 && (int)((a >> 1) & 0xf) <= b.end) {
        DecInsn d = decode_at(prog, a);
        b.insns.push_back(d);
        a += (uint64_t)d.len;
    }

    // A slot predicted taken at offset 0 of a block that starts inside the
    // previous block's 4-byte instruction names no instruction. Only an
    // entry of another PC that aliases in set and tag predicts it.
    if (b.carry_in)
        for (int s = 0; s < 2; s++)
            if (((b.slot_taken >> s) & 1) && b.slot_off[s] == 0) {
                res_.alias_slots++;
                Redirect r;
                r.exe = false;
                r.hart = b.hart;
                r.idx = b.idx;
                r.off = 0;
                r.type = DEC_NOT_BRANCH;
                r.next = b.pc + 2;
                r.serial = b.serial;
                r.due = cyc_ + (uint64_t)hrnd(b.hart, opt_.decode_min, opt_.decode_max);
                schedule(r);
                return;
            }

    // A taken 4-byte branch at offset 15 needs the next region's first
    // halfword, which only the cross flag requests. Any other instruction
    // there is known to be no branch from its first halfword.
    for (const DecInsn& d : b.insns) {
        int off = (int)((d.pc >> 1) & 0xf);
        bool taken_here = false;
        for (int s = 0; s < 2; s++)
            if (((b.slot_taken >> s) & 1) && b.slot_off[s] == off) taken_here = true;
        if (off == 15 && d.len == 4 && d.type != BR_NONE && (taken_here || b.next != region + 32) && !b.cross)
            fail("block " + std::to_string(b.idx) + " at " + hex64(b.pc) + ": 4-byte instruction at " + hex64(d.pc) +
                 " ends in a halfword that was not requested (cross flag low)");
        if (taken_here) break;
    }
    if (b.cross) res_.cross_blocks++;

    // First predicted-taken non-branch or unpredicted direct jump
    for (const DecInsn& d : b.insns) {
        int off = (int)((d.pc >> 1) & 0xf);
        int covered = -1;
        for (int s = 0; s < 2; s++) {
            if (!((b.slot_valid >> s) & 1) || !((b.slot_taken >> s) & 1)) continue;
            int so = b.slot_off[s];
            if (so == off || (d.len == 4 && so == off + 1)) covered = so;
        }
        Redirect r;
        r.exe = false;
        r.hart = b.hart;
        r.idx = b.idx;
        r.off = off;
        r.cmp = d.len == 2;
        r.serial = b.serial;
        r.due = cyc_ + (uint64_t)hrnd(b.hart, opt_.decode_min, opt_.decode_max);
        if (covered >= 0) {
            // A slot inside a 4-byte branch is reported at its own offset, so
            // that the branch stays older than the redirect and resolves
            if (covered != off && d.type != BR_NONE) r.off = covered;
            if (d.type == BR_NONE || covered != off) {
                res_.alias_slots++;
                r.type = DEC_NOT_BRANCH;
                r.next = d.pc + (uint64_t)d.len;
                schedule(r);
            }
            return;
        }
        if (d.direct && (d.type == BR_JUMP || d.type == BR_CALL)) {
            r.type = DEC_JUMP;
            r.call = d.type == BR_CALL;
            r.next = d.target;
            schedule(r);
            return;
        }
    }
}

// -----------------------------------------------------------------------------
// Back end: follow the committed path
// -----------------------------------------------------------------------------
void Env::walk(HartState& hs, FetchedBlock& b) {
    b.walked = true;
    const auto& tr = hs.prog->trace;
    b.tpos_end = hs.tpos;
    if (hs.wrong_path || hs.tpos >= tr.size()) {
        b.wrong_path = true;
        return;
    }
    uint64_t region_next = (b.pc & ~0x1full) + 32;
    int maxres = 3;

    std::vector<DecInsn> view;
    for (const DecInsn& d : b.insns) {
        int off = (int)((d.pc >> 1) & 0xf);
        if (b.corrected && off > b.cut_off) break;
        view.push_back(d);
        bool taken_slot = false;
        for (int s = 0; s < 2; s++)
            if (((b.slot_taken >> s) & 1) && b.slot_off[s] == off) taken_slot = true;
        if (!b.corrected && taken_slot) break;
    }
    if (view.empty() && b.carry_in) {
        // Only the second half of the previous block's last instruction
        if (tr[hs.tpos].pc != b.next)
            fail("hart " + std::to_string(b.hart) + " block " + std::to_string(b.idx) + " at " + hex64(b.pc) +
                 " holds no instruction of its own and leads to " + hex64(b.next) + ", committed path " +
                 hex64(tr[hs.tpos].pc));
        b.tpos_end = hs.tpos;
        b.resolve_cycle = b.fetch_cycle + 3;
        return;
    }
    if (view.empty()) {
        fail("block " + std::to_string(b.idx) + " at " + hex64(b.pc) + " holds no instruction");
        return;
    }

    for (size_t i = 0; i < view.size(); i++) {
        const DecInsn& d = view[i];
        int off = (int)((d.pc >> 1) & 0xf);
        if (tr[hs.tpos].pc != d.pc) {
            fail("hart " + std::to_string(b.hart) + " committed path at trace line " + std::to_string(hs.tpos + 1) +
                 " is " + hex64(tr[hs.tpos].pc) + ", block " + std::to_string(b.idx) + " fetched " + hex64(d.pc));
            return;
        }
        bool last = i + 1 == view.size();
        uint64_t seq = d.pc + (uint64_t)d.len;
        uint64_t pred = seq;
        if (last) {
            pred = b.next;
            if (!b.corrected && b.next == region_next && seq > region_next) pred = seq;
        }
        bool have_next = hs.tpos + 1 < tr.size();
        uint64_t actual = have_next ? tr[hs.tpos + 1].pc : seq;
        bool taken = actual != seq;

        // The back end redirects at the first execution of a listed branch
        // whatever its prediction, so that a not-taken branch is discovered
        bool flush_here = false;
        for (size_t k = 0; k < flush_first_pcs_.size(); k++)
            if (!flush_first_done_[k] && d.pc == flush_first_pcs_[k] && d.type == BR_COND) {
                flush_first_done_[k] = true;
                flush_here = true;
            }
        for (size_t k = 0; k < never_pcs_.size(); k++) {
            if (d.pc != never_pcs_[k] || res_.instructions < opt_.never_taken[k].second) continue;
            for (int s = 0; s < 2; s++)
                if (((b.slot_valid >> s) & 1) && ((b.slot_taken >> s) & 1) && b.slot_off[s] == off)
                    res_.taken_predictions[k]++;
        }
        int delay = hrnd(b.hart, opt_.resolve_min[b.hart], opt_.resolve_max[b.hart]);
        if (d.type != BR_NONE) maxres = std::max(maxres, delay);
        b.exec.push_back(ExecInsn{off, d.type, taken, hs.tpos});
        b.trace_insns++;
        hs.tpos++;
        if (!have_next) {
            b.final_block = true;
            b.final_off = off;
            break;
        }
        if (actual != pred || flush_here) {
            Redirect r;
            r.exe = true;
            r.hart = b.hart;
            r.idx = b.idx;
            r.off = off;
            r.taken = taken;
            r.next = actual;
            r.type = d.type;   // FLUSH for a non-branch that changes the flow
            r.cmp = d.len == 2;
            r.serial = b.serial;
            r.correct_path = true;
            r.due = std::max(cyc_ + 1, b.fetch_cycle + (uint64_t)delay);
            schedule(r);
            hs.wrong_path = true;
            hs.pending_block = b.idx;
            hs.pending_serial = b.serial;
            break;
        }
    }
    b.tpos_end = hs.tpos;
    b.resolve_cycle = b.fetch_cycle + (uint64_t)maxres;
}

// -----------------------------------------------------------------------------
// Redirect outcomes from the model
// -----------------------------------------------------------------------------
void Env::on_redirect(const RedirectEvent& ev, const Model& model) {
    const Redirect* r = nullptr;
    if (ev.from_exe && prev_exe_valid_ && prev_exe_.idx == ev.idx && prev_exe_.hart == ev.hart) r = &prev_exe_;
    if (!ev.from_exe && prev_dec_valid_ && prev_dec_.idx == ev.idx && prev_dec_.hart == ev.hart) r = &prev_dec_;
    if (ev.from_exe && ev.flush_all && prev_exe_valid_ && prev_exe_.hart == ev.hart) r = &prev_exe_;
    HartState& hs = hart_[ev.hart];
    FetchedBlock* b = ev.flush_all ? nullptr : find(ev.hart, ev.idx);
    if (r && b && b->serial == r->serial && b->pending) b->pending--;

    if (ev.accepted) hs.carry = false;
    if (r && r->forced) force_inflight_ = false;
    if (r && r->late) {
        if (ev.accepted) fail("stale decode redirect at discarded idx " + std::to_string(ev.idx) + " was accepted");
        else res_.late_dropped++;
    }
    if (!ev.accepted) {
        if (r && r->correct_path) fail("correct-path execute redirect at idx " + std::to_string(ev.idx) + " was dropped");
        return;
    }
    if (r && r->meet && r->stale)
        fail(std::string(ev.from_exe ? "execute" : "decode") + " redirect at SECOND idx " + std::to_string(ev.idx) +
             ", sent with a redirect at its FIRST from the other port, was taken");
    hs.fetched_since_redirect = false;
    hs.restart_port_cycle = cyc_ - 1;
    if (ev.flush_all) {
        if (hs.split_flush_sent && hs.split_second >= 0) {
            FetchedBlock* s = find(ev.hart, hs.split_second);
            if ((s && s->serial == hs.split_serial) || hs.split_second_retired) res_.split_flushes++;

            // A directed flush-all of a held part, alone or beside the other
            // hart's, one cycle apart
            if (hs.held_state == 3 && s && s->serial == hs.split_serial) {
                hs.held_accept_cycle = cyc_;
                if (!model.two_hart()) (hs.held_gap == 0 ? res_.held_flush_same : res_.held_flush_next)++;
                else if (hart_[1 - ev.hart].held_accept_cycle + 1 == cyc_) res_.held_flush_both++;
            }
            if (busy_phase_ == 2 && ev.hart == 0 && s && s->serial == hs.split_serial) busy_phase_ = 3;
        }
        hs.held_state = 0;
        hs.split_second = -1;
        hs.split_flush_sent = false;
        hs.split_mode = 0;
        hs.split_second_retired = false;
        hs.last_fetch_idx = -1;
        hs.last_fetch_role = kRoleAlone;
        hs.alone_idx = -1;
        hs.flush_inflight = false;
        hs.blocks.clear();
        hs.order.clear();
        for (auto* q : {&exe_queue_, &dec_queue_})
            q->erase(std::remove_if(q->begin(), q->end(), [&](const Redirect& x) { return x.hart == ev.hart && x.serial; }),
                     q->end());
        hs.wrong_path = false;
        hs.pending_block = -1;
        hs.tpos = hs.retired_tpos;
        hs.repair_timing = false;
        return;
    }

    // Discards
    for (int idx : ev.discarded) {
        for (auto* q : {&exe_queue_, &dec_queue_})
            q->erase(std::remove_if(q->begin(), q->end(),
                                    [&](const Redirect& x) { return x.hart == ev.hart && x.idx == idx && !x.late; }),
                     q->end());
        hs.blocks.erase(idx);
        hs.order.erase(std::remove(hs.order.begin(), hs.order.end(), idx), hs.order.end());
    }
    if (hs.split_second >= 0 && !find(ev.hart, hs.split_second)) hs.split_second = -1;
    if (std::find(ev.discarded.begin(), ev.discarded.end(), hs.alone_idx) != ev.discarded.end()) hs.alone_idx = -1;
    if (!b) {
        hs.alone_idx = ev.idx;
        return;
    }

    // A redirect at A discards its B, so A retires as ALONE. Some of
    // these As wait for the restart block at the next entry.
    if (b->role == kRoleFirst && opt_.first_redirects && ev.from_exe == (opt_.first_redirect_port == 1) &&
        !b->first_redirect && (int)(res_.first_rd_exe + res_.first_rd_dec) < opt_.first_redirects) {
        b->first_redirect = (res_.rd_first & 1) ? 2 : 1;
        b->first_redirect_exe = ev.from_exe;
        b->first_redirect_cycle = cyc_;
    }
    if (b->role == kRoleFirst) res_.rd_first++;
    if (b->role == kRoleSecond) res_.rd_second++;
    if (b->role == kRoleFirst) b->role = kRoleAlone;
    if (hs.last_fetch_idx >= 0 && !find(ev.hart, hs.last_fetch_idx)) {
        hs.last_fetch_idx = b->idx;
        hs.last_fetch_role = b->role;
    }

    // A flush inside the block keeps the instructions up to it
    if (r && r->deep) {
        b->exec.resize((size_t)r->keep_insns);
        b->trace_insns = r->keep_insns;
        b->tpos_end = r->rewind_tpos;
        hs.tpos = r->rewind_tpos;
        deep_inflight_ = false;
    }

    // A directed flush cuts the block before decode's redirects at it
    if (r && r->meet && !r->stale)
        for (auto* q : {&exe_queue_, &dec_queue_})
            for (auto it = q->begin(); it != q->end();) {
                if (it->hart == ev.hart && it->idx == ev.idx && it->serial == b->serial && it->off >= ev.off) {
                    if (b->pending) b->pending--;
                    it = q->erase(it);
                } else {
                    ++it;
                }
            }

    // Correction of the named entry
    b->corrected = true;
    b->cut_off = ev.off;
    b->cut_kind = ev.from_exe ? (ev.type == RD_FLUSH ? 1 : 0) : (ev.type == DEC_NOT_BRANCH ? 1 : 0);
    b->next = ev.next;
    b->last_redirect_cycle = cyc_;
    if (ev.from_exe && ((ev.type >= BR_COND && ev.type <= BR_ICALL) || (r && (r->forced || r->deep)))) {
        if (ev.type >= BR_COND && ev.type <= BR_ICALL) {
            res_.exe_redirects++;
            if (!b->wrong_path) res_.hart_mispredicts[ev.hart]++;
            uint64_t pc = (b->pc & ~0x1full) | ((uint64_t)ev.off << 1);
            for (size_t i = 0; i < res_.branch_pcs.size(); i++)
                if (ev.type == BR_COND && !b->wrong_path && pc == res_.branch_pcs[i]) res_.branch_mispredicts[i]++;
            for (size_t i = 0; i < quiet_pcs_.size(); i++)
                if (ev.type == BR_COND && !b->wrong_path && pc == quiet_pcs_[i] &&
                    res_.instructions >= opt_.quiet_branches[i].second)
                    res_.quiet_mispredicts[i]++;
        }
        HartState& other = hart_[1 - ev.hart];
        if (model.two_hart() && other.repair_timing) res_.cross_repairs++;
        hs.repair_forced = r && r->forced;
        hs.repair_deep = r && r->deep;
        if (hs.repair_forced) force_done_cycle_ = cyc_;

        // A hart redirected while a hart-mode change is pending waits for
        // the change, so the repair limit does not apply
        hs.repair_timing = !model.hart_change_pending();
        hs.repair_start = prev_exe_cycle_;
        hs.repair_two_hart = model.two_hart();
        if (model.two_hart()) res_.occupancy_seen |= 1ull << std::min(hs.port_occupancy, 63);
    }
    if (!ev.from_exe && !b->wrong_path) {
        res_.dec_redirects++;
        res_.hart_mispredicts[ev.hart]++;
    }
    if (b->idx == hs.pending_block && b->serial == hs.pending_serial && r && r->correct_path) {
        hs.wrong_path = false;
        hs.pending_block = -1;
    }
}

// -----------------------------------------------------------------------------
// Directed cases: held retire and forced redirects
// -----------------------------------------------------------------------------
bool Env::holding() const {
    if (!opt_.hold_length || cyc_ < opt_.hold_start || cyc_ >= opt_.hold_start + opt_.hold_length) return false;

    // The hold ends a little after the last forced redirect. With
    // --park-wait it lasts until the parked block's timed retire went out,
    // because the other hart may have filled its own half by then and have
    // no block in P1 for a while.
    if ((int)res_.forced >= opt_.force_redirects && !force_inflight_ && cyc_ > force_done_cycle_ + 40 &&
        (!opt_.park_wait || park_done_))
        return false;
    return true;
}

void Env::try_force(const Probe& pr, const Model& model) {
    int h = opt_.force_hart;
    HartState& hs = hart_[h];
    // With --park-wait the block parked after the last forced redirect still
    // gets its timed retire. The first forced redirect leaves the half full,
    // as the credit check never fills its last entry, so only the restart
    // block of a later one parks.
    bool forcing = (int)res_.forced < opt_.force_redirects;
    if ((!forcing && !opt_.park_wait) || force_inflight_ || !holding() || hs.order.empty() || refill_ > 0) return;
    if ((pr.fetch_valid && pr.fetch_hart == h) || hs.end_state != 0 || !hs.active || mode_phase_ != 0) return;
    FetchedBlock* y = find(h, hs.order.back());

    // A misprediction at the youngest block is resolved at its last executed
    // instruction, so its queued redirect is the one the force would send.
    // It is taken over as the forced one; once accepted, the block is
    // corrected and could never be forced again.
    Redirect* queued = nullptr;
    if (y && y->pending && hs.pending_block == y->idx && hs.pending_serial == y->serial)
        for (Redirect& q : exe_queue_)
            if (q.hart == h && q.idx == y->idx && q.serial == y->serial && q.correct_path && !q.stale && !q.late)
                queued = &q;
    if (hs.wrong_path && !queued) return;

    // A restart block parked behind a full half needs one retire. It is
    // given only after the restart block had time to be fetched, so that a
    // second redirect can meet a full half.
    if (y && !queued && res_.forced > 0 && y->serial <= force_serial_ && model.held_count(h) == model.half_size() &&
        cyc_ > force_done_cycle_ + 30 && !parked_step_) {
        // With --park-wait the retire goes out while the other hart has a
        // block in P1. The entry is free two cycles later, as that block
        // commits at P3, so the parked block waits one more cycle.
        bool timed = !opt_.park_wait || (model.parked(h) && model.p1_live(1 - h));
        if (timed) {
            step_retire_ = true;
            parked_step_ = true;
            park_step_now_ = opt_.park_wait;
        }
    }
    if (!forcing) return;
    if (!y || !y->walked || y->wrong_path || (y->pending && !queued) || y->corrected || y->final_block ||
        y->exec.empty() || y->insns.empty())
        return;

    // The first one needs a full FTQ half, the next ones the restart block,
    // each at the youngest held entry, which must have been fetched
    if (res_.forced == 0 && model.held_count(h) < model.half_size() - 1) return;
    if ((int)hs.order.size() != model.held_count(h)) return;
    if (res_.forced > 0 && y->serial <= force_serial_) return;

    // Last executed instruction of the block
    const ExecInsn& x = y->exec.back();
    const DecInsn* d = nullptr;
    for (const DecInsn& i : y->insns)
        if ((int)((i.pc >> 1) & 0xf) == x.off) d = &i;
    if (!d || hs.tpos >= hs.prog->trace.size()) return;
    // Retire one block at a time until the youngest ends in a crossing
    // instruction, because the youngest of a full FTQ never changes otherwise
    bool cross_wanted = opt_.force_apb && opt_.force_apb_op.addr != 0x004;

    // Each single retire lets one block in, and a block issued into the last
    // free entry never gets a B, so the search for a crossing youngest can
    // use up every held pair. The half is then half emptied and refilled.
    bool pairs = false;
    for (const auto& kv : hs.blocks)
        if (kv.second.role != kRoleAlone) pairs = true;
    if (cross_wanted && res_.forced == 0 && !pairs) {
        refill_ = model.half_size() / 2;
        return;
    }
    if (cross_wanted && res_.forced == 0 && !(x.off == 15 && d->len == 4 && !x.taken)) {
        if (!queued) step_retire_ = true;
        return;
    }

    Redirect r;
    r.exe = true;
    r.hart = h;
    r.idx = y->idx;
    r.off = x.off;
    r.taken = x.taken;
    r.next = hs.prog->trace[hs.tpos].pc;
    r.type = d->type == BR_NONE ? RD_FLUSH : d->type;
    r.cmp = d->len == 2;
    r.serial = y->serial;
    r.correct_path = true;
    r.forced = true;
    r.due = cyc_ + (opt_.force_apb && res_.forced == 0 ? 3 : 1);
    if (queued) {
        if (queued->off != r.off || queued->next != r.next || queued->taken != r.taken) {
            fail("queued redirect at hart " + std::to_string(h) + " idx " + std::to_string(y->idx) +
                 " is not at the last executed instruction");
            return;
        }
        queued->forced = true;
        queued->due = std::max(queued->due, r.due);
    } else {
        schedule(r);
    }
    hs.wrong_path = true;
    hs.pending_block = y->idx;
    hs.pending_serial = y->serial;
    force_inflight_ = true;
    force_serial_ = serial_;
    parked_step_ = false;
    if (res_.forced == 0) res_.forced_occupancy = (uint64_t)model.held_count(h);
    if (opt_.force_apb && res_.forced == 0) {
        for (const auto& kv : hs.blocks)
            if (kv.second.role != kRoleAlone) {
                res_.pairs_at_force++;
                break;
            }
        apb_queue_.push_back(opt_.force_apb_op);
        // A hart-mode write goes on through the change sequence
        if (opt_.force_apb_op.addr == 0x004 && (((opt_.force_apb_op.data >> 4) & 1) != (uint32_t)two_hart_now_)) {
            apb_queue_.back().what = "mode";
            forced_mode_ = true;
            mode_target_ = !two_hart_now_;
            mode_phase_ = 1;
            mode_counted_ = true;
        }
    }
    res_.forced++;
}

// -----------------------------------------------------------------------------
// Pair cases: P0 issues, full-depth flushes, reset under traffic
// -----------------------------------------------------------------------------
void Env::watch_issue(const Probe& pr) {
    for (int i = 3; i > 0; i--) issues_[i] = issues_[i - 1];
    IssueRecord& now = issues_[0];
    now.valid = pr.p0_valid & 3;
    now.hart = pr.p0_hart;
    now.blank = pr.p0_blank;
    now.pc[0] = pr.p0_pc[0];
    now.pc[1] = pr.p0_pc[1];

    // A P1 override at A drops B of the pair issued in the last cycle
    if (pr.p1_disc_b) issues_[1].valid &= 1;

    // The pair in P3 was issued three cycles ago. When only A commits with
    // a P3 override, B was discarded, and a restart at B's own PC means that
    // A changed its reach or taken bits but kept its next PC.
    if (p3_watch_hart_ >= 0 && (now.valid & 1) && now.hart == p3_watch_hart_) {
        if (now.pc[0] == p3_watch_pc_) res_.same_next_p3++;
        p3_watch_hart_ = -1;
    }
    if (p3_watch_hart_ >= 0 && cyc_ > p3_watch_until_) p3_watch_hart_ = -1;
    const IssueRecord& p3 = issues_[3];
    if (pr.p3_override && pr.cmt_valid == 1 && p3.valid == 3 && !p3.blank && p3.hart == pr.cmt_hart &&
        p3.pc[0] == pr.cmt_entry.get(CE_PC_LSB, PC_W)) {
        p3_watch_hart_ = p3.hart;
        p3_watch_pc_ = p3.pc[1];
        p3_watch_until_ = cyc_ + 16;
    }

    // Committed pairs whose blocks both end in a taken indirect slot, and
    // pairs with a call in A and a return in B
    if (pr.cmt_valid == 3) {
        int type[2];
        for (int l = 0; l < 2; l++) {
            int lsb = l * CE_W + CE_SLOT_LSB + CS_W;
            bool taken = pr.cmt_entry.get(lsb + CS_VALID_BIT, 1) && pr.cmt_entry.get(lsb + CS_TAKEN_BIT, 1);
            type[l] = taken ? (int)pr.cmt_entry.get(lsb + CS_TYPE_LSB, 3) : BR_NONE;
        }
        bool ind0 = type[0] == BR_IJUMP || type[0] == BR_ICALL, ind1 = type[1] == BR_IJUMP || type[1] == BR_ICALL;
        if (ind0 && ind1) res_.ind_pairs++;
        if ((type[0] == BR_CALL || type[0] == BR_ICALL) && type[1] == BR_RET) res_.call_ret_pairs++;
    }

    // Pairs of labelled blocks
    if (now.valid == 3 && !now.blank && hart_[now.hart].prog) {
        res_.watch_counts.resize(opt_.watch_pairs.size());
        for (size_t i = 0; i < opt_.watch_pairs.size(); i++) {
            uint64_t a = 0, b = 0;
            const Program& prog = *hart_[now.hart].prog;
            if (prog.label(opt_.watch_pairs[i].first, a) && prog.label(opt_.watch_pairs[i].second, b) &&
                now.pc[0] == (a >> 1) && now.pc[1] == (b >> 1))
                res_.watch_counts[i]++;
        }
    }
}

void Env::note_reset(const Probe& pr) {
    (void)pr;
    bool pairs = false;
    for (const IssueRecord& r : issues_)
        if (r.valid == 3 && !r.blank) pairs = true;
    for (const HartState& hs : hart_)
        for (const auto& kv : hs.blocks)
            if (kv.second.role != kRoleAlone) pairs = true;
    if (pairs) res_.pairs_at_reset++;
}

// A held, walked block on the committed path whose entry ends a snapshot
// group with the whole group held, so its redirect replays eight entries.
// Two more entries are asked for, as two blocks may retire before the
// redirect is accepted.
bool Env::deep_candidate(int h, const Model& model, FetchedBlock*& y, const DecInsn*& d) const {
    const HartState& hs = hart_[h];
    if (!hs.active || hs.start_pending || hs.end_state != 0 || hs.wrong_path || hs.flush_inflight ||
        hs.split_second >= 0 || hs.repair_timing || mode_phase_ != 0 || !hs.prog)
        return false;
    for (const auto* q : {&exe_queue_, &dec_queue_})
        for (const Redirect& x : *q)
            if (x.hart == h && x.serial != 0) return false;
    for (size_t pos = 9; pos < hs.order.size(); pos++) {
        auto it = hs.blocks.find(hs.order[pos]);
        if (it == hs.blocks.end()) continue;
        const FetchedBlock& b = it->second;
        if ((b.idx - model.half_base(h)) % SNAP_INTERVAL != SNAP_INTERVAL - 1) continue;
        if (!b.walked || b.wrong_path || b.pending || b.corrected || b.final_block || b.exec.empty()) continue;
        for (size_t i = b.exec.size(); i-- > 0;) {
            if (b.exec[i].type != BR_NONE || b.exec[i].tpos + 1 >= hs.prog->trace.size()) continue;
            for (const DecInsn& x : b.insns) {
                if ((int)((x.pc >> 1) & 0xf) != b.exec[i].off || x.type != BR_NONE) continue;
                y = const_cast<FetchedBlock*>(&b);
                d = &x;
                return true;
            }
        }
    }
    return false;
}

void Env::send_deep(PortIn& in, int h, const Model& model) {
    (void)in;
    (void)model;
    HartState& hs = hart_[h];
    FetchedBlock* y = nullptr;
    const DecInsn* d = nullptr;
    if (!deep_candidate(h, model, y, d)) return;
    size_t keep = 0;
    for (size_t i = 0; i < y->exec.size(); i++)
        if (y->exec[i].off == (int)((d->pc >> 1) & 0xf)) keep = i + 1;
    const ExecInsn& x = y->exec[keep - 1];

    // A flush at a plain instruction, as after a fence.i
    Redirect r;
    r.exe = true;
    r.hart = h;
    r.idx = y->idx;
    r.off = x.off;
    r.taken = false;
    r.next = hs.prog->trace[x.tpos + 1].pc;
    r.type = RD_FLUSH;
    r.cmp = d->len == 2;
    r.serial = y->serial;
    r.correct_path = true;
    r.deep = true;
    r.rewind_tpos = x.tpos + 1;
    r.keep_insns = (int)keep;
    r.due = cyc_ + 1;
    schedule(r);
    hs.wrong_path = true;
    hs.pending_block = y->idx;
    hs.pending_serial = y->serial;
    deep_inflight_ = true;
    deep_cycle_ = cyc_;
    res_.deep++;
}

void Env::try_deep(const PortIn& in, const Model& model) {
    (void)in;
    if ((int)res_.deep >= opt_.deep_redirects || deep_inflight_ || jobs_held_ < opt_.deep_jobs) {
        if (deep_inflight_ && cyc_ > deep_cycle_ + 200) deep_inflight_ = false;
        return;
    }
    FetchedBlock* y = nullptr;
    const DecInsn* d = nullptr;
    bool ok[HARTS];
    for (int h = 0; h < HARTS; h++) {
        y = nullptr;
        d = nullptr;
        ok[h] = deep_candidate(h, model, y, d);
    }
    PortIn none;
    if (opt_.deep_both) {
        // Both harts, in consecutive cycles at the execute port
        if (!model.two_hart() || !ok[0] || !ok[1]) return;
        int first = 1 - deep_last_hart_;
        send_deep(none, first, model);
        send_deep(none, 1 - first, model);
        deep_last_hart_ = first;
        res_.deep_both++;
        return;
    }
    for (int k = 0; k < HARTS; k++) {
        int h = (deep_last_hart_ + 1 + k) % HARTS;
        if (!ok[h]) continue;
        send_deep(none, h, model);
        deep_last_hart_ = h;
        return;
    }
}

// -----------------------------------------------------------------------------
// Meeting requests
// -----------------------------------------------------------------------------
// The model has just taken the redirects and retire of the last port cycle.
// Roles are those the harness holds before this cycle's redirects.
void Env::count_meetings(const PortIn& in, const Probe& pr, const Model& model, bool take0, bool take1) {
    (void)in;
    (void)take1;
    const PortIn& p = last_in_;
    for (const RedirectEvent& ev : model.redirect_events) {
        if (!ev.accepted) continue;
        int h = ev.hart;
        if (!ev.flush_all && p.ret_valid == 1 && p.ret_hart == h && last_ret_role_[0] == kRoleFirst &&
            ev.idx == next_idx(h, p.ret_idx[0]))
            res_.meet_ret_a_rd_b++;
        if (p.ret_valid == 3 && p.ret_hart != h) res_.meet_ret_pair_rd_other++;
        if (ev.flush_all && p.ret_valid && p.ret_hart == h) {
            if (p.ret_valid == 3) res_.meet_fa_pair++;
            else if (last_ret_role_[0] == kRoleFirst) res_.meet_fa_first++;
            else if (last_ret_role_[0] == kRoleSecond) res_.meet_fa_second++;
        }
        if (!ev.flush_all && last_take_[1] && last_take_hart_ == h && ev.idx == last_take_idx_[0]) {
            res_.meet_fetch_lane0++;
            if (last_take_role_[1] == kRoleSecond) res_.meet_fetch_second++;
        }
        if (take0 && pr.fetch_hart != h) res_.meet_fetch_other++;
        if (!ev.flush_all && last_take_[1] && last_take_hart_ == h && ev.idx == last_take_idx_[1])
            res_.meet_fetch_lane1++;
        if (ev.flush_all && last_take_[0] && last_take_hart_ == h) res_.meet_fetch_fa++;
        if (ev.flush_all && p.ret_valid == 1 && p.ret_hart == h && last_ret_role_[0] == kRoleAlone)
            res_.meet_fa_alone++;
        if (!ev.flush_all && p.ret_valid && p.ret_hart == h) res_.meet_rd_ret++;
        if (p.ret_valid && p.ret_hart != h) res_.meet_rd_ret_other++;
        if (repairing_prev_[h]) res_.meet_rd_repair++;
        if (ev.flush_all && p.dec_valid && p.dec_hart == h) res_.meet_rd_fa_dec++;
        if (!ev.flush_all && ev.from_exe && p.dec_valid && p.exe_valid && p.dec_hart == h && p.exe_hart == h &&
            p.dec_idx == p.exe_idx && p.dec_off == p.exe_off)
            res_.meet_rd_tie++;

        // A request of an entry that the redirect discards is gone in the
        // cycle in which the redirect is taken
        bool unfetched = false;
        for (int idx : ev.discarded)
            if (!find(h, idx)) unfetched = true;
        bool offered = (pr.fetch_valid & 1) && pr.fetch_hart == h;
        for (int l = 0; l < 2 && offered; l++)
            if (((pr.fetch_valid >> l) & 1) &&
                std::find(ev.discarded.begin(), ev.discarded.end(), pr.fetch_idx[l]) != ev.discarded.end())
                fail("fetch lane " + std::to_string(l) + " offers idx " + std::to_string(pr.fetch_idx[l]) +
                     " of hart " + std::to_string(h) + " in the cycle in which a redirect that discards it is taken");
        if (unfetched && !offered) res_.meet_fetch_withdrawn++;
    }

    // Redirects at A and at B of one pair: A's is taken, B's dropped
    if (p.dec_valid && p.exe_valid && p.dec_hart == p.exe_hart && p.exe_type != RD_FLUSH_ALL) {
        int h = p.exe_hart;
        bool exe_at_a = next_idx(h, p.exe_idx) == p.dec_idx, dec_at_a = next_idx(h, p.dec_idx) == p.exe_idx;
        const FetchedBlock* a = find(h, exe_at_a ? p.exe_idx : p.dec_idx);
        bool a_taken = false, b_dropped = false;
        for (const RedirectEvent& ev : model.redirect_events) {
            if (ev.hart != h || ev.flush_all) continue;
            if (ev.from_exe == exe_at_a && ev.accepted) a_taken = true;
            if (ev.from_exe != exe_at_a && !ev.accepted) b_dropped = true;
        }
        if ((exe_at_a || dec_at_a) && a && a->role == kRoleFirst && a_taken && b_dropped) {
            if (exe_at_a) res_.meet_rd_ab_exe++;
            else res_.meet_rd_ab_dec++;
        }
    }

    // Register accesses against the state at the start of this cycle
    bool access = pr.ready && in.psel && in.penable;
    if (access && in.pwrite) {
        if (drain_prev_) res_.meet_apb_drain++;
        if (sweep_prev_) res_.meet_apb_sweep++;
        if ((in.paddr & 0xfff) == 0x004 && ((in.pwdata >> 16) & 1) && (in.pstrb & 4) && (drain_prev_ || sweep_prev_)) {
            res_.meet_reinit_busy++;
            if (drain_prev_) res_.meet_reinit_drain++;
            if (sweep_prev_) res_.meet_reinit_sweep++;
        }
    }
    bool theta_read = access && !in.pwrite && (in.paddr & 0xfff) == 0x014 && model.threshold() != theta_prev_;
    bool dropped_read = access && !in.pwrite && (in.paddr & 0xfff) == 0x018 && model.dropped() != dropped_prev_;
    if (theta_read || dropped_read) res_.meet_apb_count++;
    if (theta_read) res_.meet_apb_threshold++;
    if (theta_read && apb_cur_.what == "placed") res_.theta_placed_met++;
    if (dropped_read) res_.meet_apb_dropped++;
    if (model.threshold() != theta_prev_) res_.theta_changes++;
    if (model.dropped() != dropped_prev_) res_.dropped_changes++;
    drain_prev_ = model.in_drain();
    sweep_prev_ = model.in_sweep();
    theta_prev_ = model.threshold();
    dropped_prev_ = model.dropped();
    for (int h = 0; h < HARTS; h++) repairing_prev_[h] = model.repairing(h);
}

// A held request with a FIRST on lane 0 and its SECOND on lane 1, whose
// lane 0 stalled in this cycle, is taken whole in the next cycle together
// with a flush at lane 0's entry. The flush names the block's first
// instruction, a plain one on the committed path, so the hart goes on at
// the instruction after it.
void Env::arm_fetch_redirect(const PortIn& in, const Probe& pr, const Model& model, int lane) {
    if (fr_state_ || !pr.ready || pr.fetch_valid != 3 || !(in.fetch_stall & 1)) return;
    if (lane == 0 && (pr.fetch_role[0] != kRoleFirst || pr.fetch_role[1] != kRoleSecond)) return;
    int h = pr.fetch_hart;
    HartState& hs = hart_[h];
    if (!hs.prog || !hs.active || hs.start_pending || hs.end_state != 0 || hs.wrong_path || hs.flush_inflight ||
        hs.split_second >= 0 || !hs.fetched_since_redirect || mode_phase_ != 0 || holding() || deep_inflight_)
        return;
    if (hs.restart_port_cycle && cyc_ < hs.restart_port_cycle + 50) return;
    if ((in.exe_valid && (int)in.exe_hart == h) || (in.dec_valid && (int)in.dec_hart == h)) return;
    for (const RedirectEvent& ev : model.redirect_events)
        if (ev.hart == h) return;
    for (const auto* q : {&exe_queue_, &dec_queue_})
        for (const Redirect& x : *q)
            if (x.hart == h) return;
    for (int idx : hs.order) {
        const FetchedBlock* b = find(h, idx);
        if (!b || !b->walked || b->pending) return;
    }
    uint64_t pc = pr.fetch_pc[0];
    const auto& tr = hs.prog->trace;
    if (hs.carry && hs.carry_pc == pc) return;
    if (hs.tpos + 1 >= tr.size() || tr[hs.tpos].pc != pc) return;

    // At lane 1 the block of lane 0 must lead along the committed path to
    // lane 1's PC, with no redirect of its own
    size_t pos = hs.tpos;
    if (lane == 1) {
        if (!lane0_on_path(hs, pr, pos)) return;
        pc = pr.fetch_pc[1];
        if (pos + 1 >= tr.size() || tr[pos].pc != pc) return;
    }
    DecInsn d = decode_at(*hs.prog, pc);
    int off = (int)((pc >> 1) & 0xf);
    if (d.type != BR_NONE || off + d.len / 2 - 1 > pr.fetch_end[lane] || tr[pos + 1].pc != pc + (uint64_t)d.len)
        return;

    Redirect r;
    r.exe = true;
    r.hart = h;
    r.idx = pr.fetch_idx[lane];
    r.off = off;
    r.taken = false;
    r.next = pc + (uint64_t)d.len;
    r.type = RD_FLUSH;
    r.cmp = d.len == 2;
    r.due = cyc_ + 1;
    r.correct_path = true;
    r.meet = true;
    fr_redirect_ = r;
    fr_hart_ = h;
    fr_idx_[0] = pr.fetch_idx[0];
    fr_idx_[1] = pr.fetch_idx[1];
    fr_lane_ = lane;
    fr_state_ = 1;
}

// Lane 0's block follows the trace from pos, its predicted slots and next PC
// agree with it, and it ends at lane 1's PC. pos is left at lane 1's first
// instruction.
bool Env::lane0_on_path(const HartState& hs, const Probe& pr, size_t& pos) const {
    const auto& tr = hs.prog->trace;
    uint64_t pc = pr.fetch_pc[0], region = pc & ~0x1full;
    int valid = pr.fetch_slot_valid & 3, taken = pr.fetch_slot_taken & valid, offsets = pr.fetch_slot_offset & 0xff;
    for (uint64_t a = pc; a < region + 32 && (int)((a >> 1) & 0xf) <= pr.fetch_end[0];) {
        if (pos + 1 >= tr.size() || tr[pos].pc != a) return false;
        DecInsn d = decode_at(*hs.prog, a);
        if (a + (uint64_t)d.len > region + 32) return false;
        int off = (int)((a >> 1) & 0xf);
        bool t = false;
        for (int s = 0; s < 2; s++)
            if (((taken >> s) & 1) && ((offsets >> (4 * s)) & 0xf) == off) t = true;
        pos++;
        if (tr[pos].pc != (t ? pr.fetch_next[0] : a + (uint64_t)d.len)) return false;
        if (t) break;
        a += (uint64_t)d.len;
    }
    return tr[pos].pc == pr.fetch_next[0] && pr.fetch_next[0] == pr.fetch_pc[1];
}

// An execute redirect at the instruction of the decode redirect just
// driven, with the same next PC. Execute wins the tie.
void Env::drive_tie(PortIn& in) {
    const Redirect& dr = dec_last_;
    if (dr.stale || dr.late || dr.serial == 0 || hart_[dr.hart].flush_inflight) return;
    FetchedBlock* b = find(dr.hart, dr.idx);
    if (!b || b->serial != dr.serial) return;
    const DecInsn* at = nullptr;
    for (const DecInsn& x : b->insns)
        if ((int)((x.pc >> 1) & 0xf) == dr.off) at = &x;
    if (!at) return;
    Redirect m;
    m.exe = true;
    m.hart = dr.hart;
    m.idx = dr.idx;
    m.off = dr.off;
    m.cmp = dr.cmp;
    m.next = dr.next;
    m.serial = dr.serial;
    m.due = cyc_;
    if (dr.type == DEC_JUMP) {
        m.type = dr.call ? BR_CALL : BR_JUMP;
        m.taken = true;
    } else {
        if (at->type != BR_NONE) return;
        m.type = RD_FLUSH;
    }
    b->pending++;
    drive_exe(in, m);
}

// A FIRST retires alone and its SECOND is held for a directed flush-all.
// In one-hart mode the flush-all goes with the retire or one cycle later, in
// turn. In two-hart mode each hart holds a part, and the flush-alls go out
// one cycle apart, the harts taking turns to go first. Under a busy discard
// the flush-all of hart 0 waits for the retires of hart 1.
bool Env::held_retire(PortIn& in, int h, FetchedBlock& b, FetchedBlock* s) {
    HartState& hs = hart_[h];
    if (b.role != kRoleFirst || !s || s->wrong_path || b.final_block || s->final_block || mode_phase_ != 0 ||
        hs.end_state != 0 || hs.held_state != 0 || hs.split_second >= 0 || hs.flush_inflight ||
        hs.retired_tpos >= hs.prog->trace.size())
        return false;
    bool busy = busy_phase_ == 1 && h == 0;
    bool held = opt_.held_flush && held_flushes_ < opt_.held_flush && !busy_phase_;
    if (!busy && !held) return false;
    int gap = two_hart_now_ || busy ? 1 : (held_flushes_ & 1);
    if (gap == 0 && exe_driven_) return false;

    hs.split_second = s->idx;
    hs.split_serial = s->serial;
    hs.split_due = ~0ull;
    hs.split_mode = 0;
    hs.split_flush_sent = false;
    hs.split_second_retired = false;
    hs.held_retire_cycle = cyc_;
    hs.held_gap = gap;
    retire_block(in, h, 0, b);
    res_.retire_split++;
    if (busy) {
        hs.held_state = 1;
        return true;
    }
    if (!two_hart_now_) {
        held_flushes_++;
        hs.held_state = 2;
        hs.held_due = cyc_ + (uint64_t)gap;
        if (gap == 0) {
            hs.held_state = 3;
            hs.split_flush_sent = true;
            send_interrupt(in, h);
        }
        return true;
    }
    hs.held_state = 1;
    if (hart_[1 - h].held_state == 1) {
        held_flushes_++;
        int first = held_first_hart_;
        held_first_hart_ ^= 1;
        hart_[first].held_state = hart_[1 - first].held_state = 2;
        hart_[first].held_due = cyc_ + 1;
        hart_[1 - first].held_due = cyc_ + 2;
    }
    return true;
}

// Flush-alls of held parts go ahead of every other execute redirect, so
// that they keep their cycles. A part that waits too long for the other
// hart's is flushed alone.
void Env::drive_held_flush(PortIn& in) {
    for (int h = 0; h < HARTS; h++) {
        HartState& hs = hart_[h];
        if (hs.held_state == 1 && !busy_phase_ && cyc_ > hs.held_retire_cycle + 3000) {
            hs.held_state = 2;
            hs.held_due = cyc_;
        }
        if (hs.held_state != 2 || cyc_ < hs.held_due || exe_driven_ || hs.flush_inflight) continue;
        hs.held_state = 3;
        hs.split_flush_sent = true;
        if (busy_phase_ == 2 && h == 0) busy_flush_cycle_ = cyc_;
        send_interrupt(in, h);
    }
}

// Held part discarded by a flush-all: cycles from the discard as akb_train
// sees it (ftq_bdisc_rd) to the cycle in which the part enters the job build
// (trn_valid_rt with its hart). A part enters the build with or without
// work, so every discard is timed, also one that creates no job. When both
// harts discard in one cycle, hart 1 goes one cycle behind hart 0. The first
// candidate of the hart after the discard is taken as the part's, because
// the harness sends no retire of a hart between its flush-all and the cycle
// in which the flush-all is taken.
void Env::time_orphans(const Probe& pr) {
    for (int h = 0; h < HARTS; h++)
        if ((pr.trn_bdisc >> h) & 1)
            orphan_timings_.push_back(OrphanTiming{h, cyc_, (uint64_t)(h == 1 && (pr.trn_bdisc & 1))});
    if (pr.trn_build_valid)
        for (auto it = orphan_timings_.begin(); it != orphan_timings_.end(); ++it) {
            if (it->hart != pr.trn_build_hart) continue;
            uint64_t wait = cyc_ - it->discard - it->behind;
            if (cyc_ < it->discard + it->behind) wait = 0;
            res_.orphan_timed++;
            res_.orphan_worst_wait = std::max(res_.orphan_worst_wait, wait);
            if (opt_.orphan_bound >= 0 && wait > (uint64_t)opt_.orphan_bound)
                fail("held part of hart " + std::to_string(it->hart) + " discarded in cycle " +
                     std::to_string(it->discard) + " entered the job build " + std::to_string(wait) +
                     " cycles after the discard, at most " + std::to_string(opt_.orphan_bound) + " allowed");
            orphan_timings_.erase(it);
            break;
        }

    // A discard that no candidate of its hart follows
    uint64_t bound = opt_.orphan_bound >= 0 ? (uint64_t)opt_.orphan_bound : 16;
    while (!orphan_timings_.empty() && cyc_ > orphan_timings_.front().discard + orphan_timings_.front().behind + bound) {
        const OrphanTiming& t = orphan_timings_.front();
        if (opt_.orphan_bound >= 0)
            fail("held part of hart " + std::to_string(t.hart) + " discarded in cycle " + std::to_string(t.discard) +
                 " entered no job build within " + std::to_string(bound) + " cycles");
        else
            res_.orphan_unbuilt++;
        orphan_timings_.pop_front();
    }
}

// Busy discard: hart 1 builds a backlog of ready blocks while hart 0 holds a
// part, then retires in every cycle, and the flush-all of hart 0 goes out
// after its first two retires. The retires of hart 1 in the port cycles from
// one before the flush-all to three after it are checked once they are
// known.
void Env::watch_busy(const Model& model) {
    if (!opt_.busy_discards) return;

    HartState& held = hart_[0];
    HartState& other = hart_[1];
    bool running = model.two_hart() && mode_phase_ == 0 && held.active && other.active && !held.start_pending &&
                   !other.start_pending && held.end_state == 0 && other.end_state == 0;
    // Each discard starts 50 cycles after a sweep, once the blank blocks of
    // the sweep have retired, while the tables hold little of hart 1, so
    // that its retires form jobs. The sweep of a re-initialize ends with its
    // drain in the model.
    bool busy = model.in_sweep() || model.in_drain();
    bool sweep_end = busy_sweep_prev_ && !busy;
    busy_sweep_prev_ = busy;
    if (sweep_end) busy_start_ = cyc_ + 50;
    if (busy_phase_ == 0) {
        if ((int)res_.busy_discard < opt_.busy_discards && cyc_ == busy_start_ && running && held.held_state == 0 &&
            held.split_second < 0) {
            busy_phase_ = 1;
            busy_wait_start_ = cyc_;
        }
    } else if (busy_phase_ == 1) {
        int ready = 0;
        for (int idx : other.order) {
            const FetchedBlock* b = find(1, idx);
            if (!b || !b->walked || b->wrong_path || b->pending || cyc_ < b->resolve_cycle ||
                cyc_ <= b->last_redirect_cycle || b->final_block)
                break;
            ready++;
        }
        if (held.held_state == 1 && ready >= 16) {
            busy_phase_ = 2;
            busy_wait_start_ = cyc_;
            busy_retired_ = 0;
        } else if (cyc_ > busy_wait_start_ + 800 || !running) {
            // No backlog or no part: the SECOND retires as usual
            if (held.held_state == 1) {
                held.held_state = 0;
                held.split_second = -1;
            }
            busy_phase_ = 0;
        }
    } else if (busy_phase_ == 2) {
        if (held.held_state == 1 && (busy_retired_ & 3) == 3) {
            held.held_state = 2;
            held.held_due = cyc_ + 1;
        } else if (cyc_ > busy_wait_start_ + 200) {
            if (held.held_state == 1) held.held_state = 2, held.held_due = cyc_ + 1;
            busy_phase_ = 0;
        }
    } else if (busy_phase_ == 3 && cyc_ >= busy_flush_cycle_ + 3) {
        if ((busy_retired_ & 0x1f) == 0x1f) res_.busy_discard++;
        busy_phase_ = 0;
    }
    busy_retired_ <<= 1;
}

// A FIRST redirected before its retire waits until the restart block holds
// the next entry, or for 200 cycles at most
void Env::watch_first_redirects(const Model& model) {
    for (int h = 0; h < HARTS; h++)
        for (auto& kv : hart_[h].blocks) {
            FetchedBlock& b = kv.second;
            if (b.first_redirect != 1) continue;
            if (model.entry_held(h, next_idx(h, b.idx))) {
                b.first_redirect = 2;
                b.restart_written = true;
            } else if (cyc_ > b.first_redirect_cycle + 200) {
                b.first_redirect = 2;
            }
        }
}

// No request of a hart from the STATUS read that shows a new hart mode until
// 6 cycles after the flush-all that restarts it. The change applies before
// that read, so the window is no wider than the one of the interface.
void Env::check_mode_quiet(const Probe& pr) {
    for (int h = 0; h < HARTS; h++) {
        HartState& hs = hart_[h];
        if (!hs.mode_quiet) continue;
        if (hs.mode_restart && cyc_ >= hs.mode_restart + 6) {
            hs.mode_quiet = false;
            continue;
        }
        if (!pr.ready || !(pr.fetch_valid & 1) || pr.fetch_hart != h) continue;
        res_.mode_quiet_requests++;
        fail("fetch request of hart " + std::to_string(h) + " idx " + std::to_string(pr.fetch_idx[0]) + " pc " +
             hex64(pr.fetch_pc[0]) + " after the hart-mode change and " +
             (hs.mode_restart ? "fewer than 6 cycles after its flush-all (port cycle " +
                                    std::to_string(hs.mode_restart) + ")"
                              : std::string("before its flush-all")));
    }
}

void Env::finish() {
    if ((int)res_.forced < opt_.force_redirects)
        fail("only " + std::to_string(res_.forced) + " of " + std::to_string(opt_.force_redirects) +
             " forced redirects found their condition");
    if (opt_.late_decode && res_.late_sent == 0) fail("no stale decode redirect reached the port");
    if (res_.interrupts < opt_.interrupts[0].size() + opt_.interrupts[1].size())
        fail("only " + std::to_string(res_.interrupts) + " interrupts were sent");
    // A forced CTRL write counts as a hart-mode change only when it changes bit 4
    bool forced_mode = forced_mode_;
    if (res_.mode_changes < opt_.mode_changes.size() + (forced_mode ? 1 : 0))
        fail("only " + std::to_string(res_.mode_changes) + " of " + std::to_string(opt_.mode_changes.size()) +
             " hart-mode changes completed");
    if (res_.theta_placed_met < res_.theta_placed)
        fail(std::to_string(res_.theta_placed - res_.theta_placed_met) + " of " + std::to_string(res_.theta_placed) +
             " THRESHOLD reads placed on an expected threshold change missed it");
    if (opt_.orphan_bound >= 0 && res_.orphan_timed == 0)
        fail("--orphan-bound given, but no discarded part was timed");
    if (opt_.drain_edge && res_.drain_edges == 0)
        fail("no drain ended with an APB access, a redirect and a retire in the next cycle");
    if ((int)res_.split_flushes < opt_.split_flush)
        fail("only " + std::to_string(res_.split_flushes) + " of " + std::to_string(opt_.split_flush) +
             " flush-alls met a retired FIRST with its SECOND held");
    if ((int)res_.deep < opt_.deep_redirects)
        fail("only " + std::to_string(res_.deep) + " of " + std::to_string(opt_.deep_redirects) +
             " full-depth flushes found " + std::to_string(opt_.deep_jobs) + " uncommitted jobs (peak " +
             std::to_string(res_.jobs_peak) + ")");
    if (opt_.deep_both && res_.deep_both == 0) fail("no full-depth flushes of both harts went out together");
    if ((int)res_.fetch_redirects < opt_.fetch_redirects)
        fail("only " + std::to_string(res_.fetch_redirects) + " of " + std::to_string(opt_.fetch_redirects) +
             " flushes at lane 0's entry met the take of both lanes");
    if ((int)res_.fetch_redirects1 < opt_.fetch_redirects1)
        fail("only " + std::to_string(res_.fetch_redirects1) + " of " + std::to_string(opt_.fetch_redirects1) +
             " flushes at lane 1's entry met the take of both lanes");
    uint64_t held = res_.held_flush_same + res_.held_flush_next + res_.held_flush_both;
    if (opt_.held_flush && (int)held < opt_.held_flush)
        fail("only " + std::to_string(held) + " of " + std::to_string(opt_.held_flush) +
             " directed flush-alls found their held parts");
    if ((int)res_.busy_discard < opt_.busy_discards)
        fail("only " + std::to_string(res_.busy_discard) + " of " + std::to_string(opt_.busy_discards) +
             " held parts were discarded while hart 1 retired in every cycle");
    uint64_t firsts = res_.first_rd_exe + res_.first_rd_dec;
    if ((int)firsts < opt_.first_redirects)
        fail("only " + std::to_string(firsts) + " of " + std::to_string(opt_.first_redirects) +
             " redirected FIRSTs retired after their restart block was written");
    double bpc = res_.issue_cycles ? (double)res_.issue_blocks / (double)res_.issue_cycles : 0.0;
    if (opt_.min_bpc > 0.0 && bpc < opt_.min_bpc) {
        char buf[120];
        std::snprintf(buf, sizeof buf, "%.3f blocks per prediction cycle, %.2f required", bpc, opt_.min_bpc);
        fail(buf);
    }
    for (size_t i = 0; i < quiet_pcs_.size(); i++)
        if (res_.quiet_mispredicts[i])
            fail(std::to_string(res_.quiet_mispredicts[i]) + " mispredictions of " + opt_.quiet_branches[i].first +
                 " after the first " + std::to_string(opt_.quiet_branches[i].second) + " instructions, none allowed");
    for (size_t i = 0; i < never_pcs_.size(); i++)
        if (res_.taken_predictions[i])
            fail(std::to_string(res_.taken_predictions[i]) + " fetched blocks predicted " + opt_.never_taken[i].first +
                 " taken after the first " + std::to_string(opt_.never_taken[i].second) +
                 " instructions, none allowed");
    for (size_t i = 0; i < flush_first_pcs_.size(); i++)
        if (!flush_first_done_[i]) fail("branch " + opt_.flush_first[i] + " never executed for its directed redirect");
    if (opt_.quiet_p1 >= 0 && res_.p1_late)
        fail(std::to_string(res_.p1_late) + " P1_OVERRIDE events after the first " + std::to_string(opt_.quiet_p1) +
             " instructions, none allowed");
    res_.watch_counts.resize(opt_.watch_pairs.size());
    for (size_t i = 0; i < opt_.watch_pairs.size(); i++) {
        uint64_t pc = 0;
        const std::string& a = opt_.watch_pairs[i].first;
        const std::string& b = opt_.watch_pairs[i].second;
        if (!hart_[0].prog->label(a, pc) || !hart_[0].prog->label(b, pc))
            fail("label " + a + " or " + b + " not in " + hart_[0].prog->name + ".labels");
        else if (res_.watch_counts[i] == 0)
            fail("no pair issued with A at " + a + " and B at " + b);
    }
}

// -----------------------------------------------------------------------------
// Observe one cycle
// -----------------------------------------------------------------------------
void Env::observe(const PortIn& in, const Probe& pr, const Model& model) {
    // Figures over the first instructions of the run
    if (opt_.mark_insns && !res_.marked && res_.instructions >= opt_.mark_insns) {
        res_.marked = true;
        res_.mark_instructions = res_.instructions;
        res_.mark_mispredicts = res_.exe_redirects + res_.dec_redirects;
        res_.mark_sc_changes = model.stats().sc_changes;
        res_.mark_sc_right = model.stats().sc_right;
        res_.mark_sc_wrong = model.stats().sc_wrong;
    }
    bool take0 = pr.ready && (pr.fetch_valid & 1) && !(in.fetch_stall & 1);
    bool take1 = take0 && (pr.fetch_valid & 2) && !(in.fetch_stall & 2);
    count_meetings(in, pr, model, take0, take1);

    // The directed flush went out with the take of the held request
    if (fr_state_ == 2) {
        fr_state_ = 0;
        if (pr.fetch_valid != 3 || pr.fetch_hart != fr_hart_ || pr.fetch_idx[0] != fr_idx_[0] ||
            pr.fetch_idx[1] != fr_idx_[1])
            fail("fetch request of hart " + std::to_string(fr_hart_) + " idx " + std::to_string(fr_idx_[0]) + "/" +
                 std::to_string(fr_idx_[1]) + ", not accepted on lane 0 in the last cycle, changed to lanes " +
                 std::to_string(pr.fetch_valid) + " hart " + std::to_string(pr.fetch_hart) + " idx " +
                 std::to_string(pr.fetch_idx[0]) + "/" + std::to_string(pr.fetch_idx[1]));
        else
            (fr_lane_ ? res_.fetch_redirects1 : res_.fetch_redirects)++;
    }

    // Redirect decisions of this cycle
    int harts_redirected = 0;
    for (const RedirectEvent& ev : model.redirect_events) {
        if (ev.accepted) harts_redirected |= 1 << ev.hart;
        on_redirect(ev, model);
    }
    if (harts_redirected == 3) res_.dual_redirects++;

    // Occupancy of the hart's FTQ half when its execute redirect is at the port
    if (in.exe_valid && in.exe_type != RD_FLUSH_ALL) hart_[in.exe_hart].port_occupancy = model.held_count(in.exe_hart);

    // Fetch lanes accepted, unless their entry was discarded in this cycle
    if ((pr.fetch_valid & 2) && !(pr.fetch_valid & 1)) fail("fetch lane 1 valid without lane 0");
    if (take0 && model.entry_held(pr.fetch_hart, pr.fetch_idx[0])) on_fetch(pr, 0);
    if (take1 && model.entry_held(pr.fetch_hart, pr.fetch_idx[1])) on_fetch(pr, 1);
    if (take1) res_.fetch_pairs++;

    // Pair events at the port, P0 issues and the update buffer level
    for (int e = 0; e < kPairEvents; e++)
        if ((pr.pmu >> (kEvPair + e)) & 1) res_.pmu_pair[e]++;
    if ((pr.p0_valid & 1) && !pr.p0_blank) {
        res_.issue_cycles++;
        res_.issue_blocks += (pr.p0_valid & 2) ? 2 : 1;
    }
    if (opt_.quiet_p1 >= 0 && res_.instructions >= (uint64_t)opt_.quiet_p1 && ((pr.pmu >> EV_P1_OVERRIDE) & 1))
        res_.p1_late++;
    check_mode_quiet(pr);
    watch_issue(pr);
    jobs_held_ += (int64_t)((pr.pmu >> EV_JOB_CREATED) & 1) - (pr.trn_commit ? 1 : 0) - (pr.trn_drop ? 1 : 0);
    if (jobs_held_ < 0) jobs_held_ = 0;
    res_.jobs_peak = std::max(res_.jobs_peak, (uint64_t)jobs_held_);

    // Repair latency to the first issue of the hart
    for (int h = 0; h < HARTS; h++) {
        HartState& hs = hart_[h];
        if (!(hs.repair_timing && (pr.p0_valid & 1) && pr.p0_hart == h && cyc_ > hs.repair_start + 1)) continue;
        uint64_t lat = cyc_ - hs.repair_start;
        res_.worst_repair = std::max(res_.worst_repair, lat);
        res_.worst_repair_mode[hs.repair_two_hart] = std::max(res_.worst_repair_mode[hs.repair_two_hart], lat);
        res_.repairs_mode[hs.repair_two_hart]++;
        res_.repairs_measured++;
        if (hs.repair_forced) {
            res_.forced_worst_repair = std::max(res_.forced_worst_repair, lat);
            if (opt_.repair_limit && lat > opt_.repair_limit)
                fail("forced redirect of hart " + std::to_string(h) + " repaired in " + std::to_string(lat) +
                     " cycles, limit " + std::to_string(opt_.repair_limit));
        }
        if (hs.repair_deep) {
            res_.deep_worst_repair = std::max(res_.deep_worst_repair, lat);
            if (opt_.repair_limit && lat > opt_.repair_limit)
                fail("full-depth flush of hart " + std::to_string(h) + " repaired in " + std::to_string(lat) +
                     " cycles, limit " + std::to_string(opt_.repair_limit));
        }
        hs.repair_timing = false;
    }
    bool lost = (pr.pmu >> EV_TRAIN_SLOT) & 1;
    if (lost) res_.train_slots++;
    if (pr.trn_drop) res_.dropped++;
    if (model.two_hart()) {
        res_.two_hart_cycles++;
        if (lost) res_.two_hart_lost++;
        if (pr.trn_drop) res_.two_hart_dropped++;
    }

    // Back end walks blocks in order once decode is settled
    for (int h = 0; h < HARTS && !error(); h++) {
        HartState& hs = hart_[h];
        for (int idx : hs.order) {
            FetchedBlock* b = find(h, idx);
            if (!b) continue;
            if (b->walked) continue;
            if (b->pending || cyc_ < b->fetch_cycle + 1) break;
            walk(hs, *b);
            if (error()) break;
        }
    }

    try_force(pr, model);
    try_deep(in, model);
    if ((int)res_.fetch_redirects < opt_.fetch_redirects) arm_fetch_redirect(in, pr, model, 0);
    if ((int)res_.fetch_redirects1 < opt_.fetch_redirects1) arm_fetch_redirect(in, pr, model, 1);
    watch_busy(model);
    time_orphans(pr);
    theta_in_two_ = opt_.poll_counts && model.theta_commit_in_two();
    theta_queued_ = opt_.poll_counts && model.theta_change_queued();
    if (opt_.first_redirects) watch_first_redirects(model);

    // First request of a hart after its redirect
    if (pr.fetch_valid & 1) {
        HartState& hs = hart_[pr.fetch_hart];
        if (hs.restart_port_cycle && cyc_ > hs.restart_port_cycle + 1) {
            uint64_t lag = cyc_ - hs.restart_port_cycle;
            if (!res_.restart_fetch_min || lag < res_.restart_fetch_min) res_.restart_fetch_min = lag;
            hs.restart_port_cycle = 0;
        }
    }
    last_in_ = in;
    last_ret_role_[0] = ret_role_[0];
    last_ret_role_[1] = ret_role_[1];
    last_take_[0] = take0;
    last_take_[1] = take1;
    last_take_hart_ = pr.fetch_hart;
    for (int l = 0; l < 2; l++) {
        last_take_idx_[l] = pr.fetch_idx[l];
        last_take_role_[l] = pr.fetch_role[l];
    }

    // APB completion, and the STATUS polls of a hart-mode change
    if (apb_phase_ == 2 && pr.ready && pr.pready) {
        apb_phase_ = 0;
        if (apb_cur_.what == "mode" && mode_phase_ == 1) {
            mode_phase_ = opt_.mode_retire ? 3 : 2;
            for (auto& hs : hart_) hs.mode_flushed = false;
        }
        if (apb_cur_.what == "STATUS" && mode_phase_ == 3 && ((pr.prdata >> 4) & 1) == (uint32_t)mode_target_ &&
            !(pr.prdata & 1)) {
            // Applied: the harts of the new mode restart with a flush-all
            mode_phase_ = 0;
            if (mode_counted_) res_.mode_changes++;
            mode_counted_ = false;
            hart_[1].active = mode_target_ && hart_[1].prog;
            for (int h = 0; h < HARTS; h++) {
                HartState& hs = hart_[h];
                if (hs.active) hs.start_pending = true;
                hs.start_due = cyc_ + opt_.mode_wait;
                hs.mode_quiet = true;
                hs.mode_restart = 0;
            }
        }
    }
    two_hart_now_ = model.two_hart();

    // Drain edge: the cycle after the drain ends gets an APB access, a
    // redirect and a retire
    if (opt_.drain_edge) {
        if (in_drain_ && !model.in_drain()) drain_edge_now_ = true;
        drain_edge_armed_ = model.in_drain() && model.drain_ready();
    }
    in_drain_ = model.in_drain();

    // End of run and watchdog
    bool all_ended = true;
    for (int h = 0; h < HARTS; h++)
        if (hart_[h].active && hart_[h].end_state == 0) all_ended = false;
    if (all_ended && end_cycle_ == 0) end_cycle_ = cyc_;
    if (all_ended && cyc_ > end_cycle_ + 60 && apb_phase_ == 0 && mode_phase_ == 0) done_ = true;
    for (int h = 0; h < HARTS && first_ready_seen_; h++) {
        HartState& hs = hart_[h];
        if (!hs.active || hs.end_state != 0 || hs.start_pending || mode_phase_ != 0) {
            hs.last_retire_cycle = cyc_;
            continue;
        }
        if (cyc_ <= hs.last_retire_cycle + opt_.watchdog) continue;
        std::string st;
        if (!hs.order.empty()) {
            const FetchedBlock* b = find(h, hs.order.front());
            if (b)
                st = "; oldest fetched idx " + std::to_string(b->idx) + " pc " + hex64(b->pc) + " walked " +
                     std::to_string(b->walked) + " wrong_path " + std::to_string(b->wrong_path) + " pending " +
                     std::to_string(b->pending) + " resolve " + std::to_string(b->resolve_cycle) + " model head " +
                     std::to_string(model.head(h)) + " held " + std::to_string(model.held_count(h));
        } else {
            st = "; no fetched block";
        }
        st += "; exe queue " + std::to_string(exe_queue_.size()) + ", dec queue " + std::to_string(dec_queue_.size()) +
              ", trace line " + std::to_string(hs.tpos + 1) + ", wrong path " + std::to_string(hs.wrong_path);
        fail("watchdog: hart " + std::to_string(h) + " retired no block for " + std::to_string(opt_.watchdog) +
             " cycles" + st);
    }
    cyc_++;
    res_.cycles = cyc_;
}

}  // namespace tb
