// =============================================================================
// tb_env.cpp : program image, decode, fetch and back-end models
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
Env::Env(const Program& prog, const Options& opt) : prog_(prog), opt_(opt), rng_(opt.seed) { restart(); }

void Env::fail(const std::string& s) {
    if (error_.empty()) error_ = "cycle " + std::to_string(cyc_) + ": " + s;
}

void Env::restart() {
    started_ = false;
    first_ready_seen_ = false;
    end_state_ = 0;
    blocks_.clear();
    order_.clear();
    tpos_ = 0;
    wrong_path_ = false;
    carry_ = false;
    pending_block_ = -1;
    dec_queue_.clear();
    exe_queue_.clear();
    ret_driven_ = false;
    exe_driven_ = dec_driven_ = false;
    prev_exe_valid_ = prev_dec_valid_ = false;
    end_cycle_ = 0;
    repair_timing_ = false;
    apb_queue_.clear();
    apb_phase_ = 0;
    last_retire_cycle_ = cyc_;

    // Configuration: one access waits through the reset and completes in the
    // first ready cycle
    if (opt_.first_apb) apb_queue_.push_back(opt_.first_apb_op);
    apb_queue_.push_back(ApbOp{false, 0x000, 0, 0xf, 1, false, "ID"});
    if (opt_.level != LVL_LOOP) apb_queue_.push_back(ApbOp{true, 0x004, (uint32_t)opt_.level, 0x1, 1, false, "CTRL"});
    apb_queue_.push_back(ApbOp{false, 0x004, 0, 0xf, 1, false, "CTRL"});
    apb_queue_.push_back(ApbOp{true, 0x000, 0, 0xf, 1, true, "ID write"});
    apb_queue_.push_back(ApbOp{true, 0x004, 0x3, 0x1, 1, true, "reserved level"});
    apb_queue_.push_back(ApbOp{true, 0x004, (uint32_t)opt_.level, 0x1, 0, true, "unprivileged"});
    apb_queue_.push_back(ApbOp{false, 0x100, 0, 0xf, 1, true, "unmapped"});
    apb_queue_.push_back(ApbOp{false, 0x00C, 0, 0xf, 1, false, "KEY0"});
}

FetchedBlock* Env::find(int idx) {
    auto it = blocks_.find(idx);
    return it == blocks_.end() ? nullptr : &it->second;
}

void Env::schedule(Redirect r) {
    if (r.exe) exe_queue_.push_back(r);
    else dec_queue_.push_back(r);
    if (FetchedBlock* b = find(r.idx))
        if (b->serial == r.serial) {
            b->pending++;
            if (std::getenv("AKB_DEBUG_ENV"))
                std::fprintf(stderr, "env %llu schedule %s idx %d serial %llu off %d due %llu pending %d\n",
                             (unsigned long long)cyc_, r.exe ? "exe" : "dec", r.idx, (unsigned long long)r.serial,
                             r.off, (unsigned long long)r.due, b->pending);
        }
}

// -----------------------------------------------------------------------------
// Drive
// -----------------------------------------------------------------------------
void Env::drive(PortIn& in, bool ready) {
    in.fetch_stall = rnd(0, 99) < opt_.stall_percent;
    for (size_t i = 0; i < opt_.apb_writes.size(); i++)
        if (opt_.apb_cycles[i] == cyc_) apb_queue_.push_back(opt_.apb_writes[i]);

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
    bool ret_last = ret_driven_;
    ret_driven_ = false;

    if (!ready || done_ || idle) return;

    // Start the hart in the first ready cycle
    if (!first_ready_seen_) {
        first_ready_seen_ = true;
        Redirect r;
        r.exe = true;
        r.type = RD_FLUSH_ALL;
        r.next = prog_.trace[0].pc;
        r.due = cyc_;
        r.serial = 0;
        exe_queue_.push_back(r);
    }

    // Stale redirects that missed their cycle never arrive
    for (auto* q : {&exe_queue_, &dec_queue_})
        q->erase(std::remove_if(q->begin(), q->end(), [&](const Redirect& x) { return x.stale && x.due < cyc_; }),
                 q->end());

    // Oldest due redirect per port
    auto pick = [&](std::vector<Redirect>& q) -> int {
        int best = -1;
        for (int i = 0; i < (int)q.size(); i++)
            if (q[i].due <= cyc_ && (best < 0 || q[i].serial < q[best].serial)) best = i;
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
                        if (FetchedBlock* b = find(it->idx))
                            if (b->serial == it->serial && b->pending) b->pending--;
                        it->due = cyc_ + (uint64_t)rnd(1, 2);
                        it->serial = r.serial + 1000000000ull;
                        it->stale = true;
                        ++it;
                        continue;
                    }
                    if (FetchedBlock* b = find(it->idx))
                        if (b->serial == it->serial && b->pending) b->pending--;
                    it = q->erase(it);
                } else {
                    ++it;
                }
            }
        }
    };
    int e = pick(exe_queue_);
    int d = pick(dec_queue_);
    if (e >= 0) {
        exe_last_ = exe_queue_[e];
        exe_queue_.erase(exe_queue_.begin() + e);
        exe_driven_ = true;
        in.exe_valid = true;
        in.exe_hart = exe_last_.hart;
        in.exe_idx = exe_last_.idx;
        in.exe_off = exe_last_.off;
        in.exe_taken = exe_last_.taken;
        in.exe_next = exe_last_.next;
        in.exe_type = exe_last_.type;
        in.exe_cmp = exe_last_.cmp;
        exe_port_cycle_ = cyc_;
        cancel_younger(exe_last_);

        // Stale decode redirects for a discarded entry, one and two cycles on.
        // The entry right after the redirect is skipped because its index is
        // reused by the restart block.
        if (opt_.late_decode && exe_last_.correct_path && !order_.empty()) {
            FetchedBlock* y = find(order_.back());
            if (y && y->serial > exe_last_.serial && y->idx != (exe_last_.idx + 1) % FTQ_DEPTH && !y->insns.empty()) {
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
    if (d >= 0) {
        d = pick(dec_queue_);
    }
    if (d >= 0) {
        dec_last_ = dec_queue_[d];
        dec_queue_.erase(dec_queue_.begin() + d);
        dec_driven_ = true;
        in.dec_valid = true;
        in.dec_hart = dec_last_.hart;
        in.dec_idx = dec_last_.idx;
        in.dec_off = dec_last_.off;
        in.dec_kind = dec_last_.type;
        in.dec_next = dec_last_.next;
        in.dec_call = dec_last_.call;
        in.dec_cmp = dec_last_.cmp;
        if (dec_last_.late) res_.late_sent++;
        if (!dec_last_.stale) cancel_younger(dec_last_);
    }

    // Retire the oldest block once resolved
    (void)ret_last;
    if (!order_.empty()) {
        FetchedBlock* b = find(order_.front());
        if (b && (!holding() || step_retire_) && b->walked && !b->wrong_path && b->pending == 0 && cyc_ >= b->resolve_cycle &&
            cyc_ > b->last_redirect_cycle && !(exe_driven_ && exe_last_.idx == b->idx) &&
            !(dec_driven_ && dec_last_.idx == b->idx)) {
            in.ret_valid = true;
            in.ret_hart = b->hart;
            in.ret_idx = b->idx;
            in.ret_outcome = outcome(*b);
            ret_driven_ = true;
            ret_idx_ = b->idx;
            res_.instructions += (uint64_t)b->trace_insns;
            res_.blocks++;
            last_retire_cycle_ = cyc_;
            step_retire_ = false;
            if (b->final_block) {
                // The flush-all after the trap goes out with the retire when
                // the execute port is free in this cycle
                end_state_ = 1;
                Redirect r;
                r.exe = true;
                r.hart = b->hart;
                r.type = RD_FLUSH_ALL;
                r.next = prog_.trace.back().pc + (uint64_t)prog_.trace.back().len;
                r.due = cyc_ + 1;
                r.serial = 0;
                if (!exe_driven_) {
                    exe_last_ = r;
                    exe_driven_ = true;
                    in.exe_valid = true;
                    in.exe_hart = r.hart;
                    in.exe_idx = 0;
                    in.exe_off = 0;
                    in.exe_taken = false;
                    in.exe_next = r.next;
                    in.exe_type = RD_FLUSH_ALL;
                    in.exe_cmp = false;
                    exe_port_cycle_ = cyc_;
                } else {
                    exe_queue_.push_back(r);
                }
            }
            blocks_.erase(b->idx);
            order_.pop_front();
        }
    }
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
void Env::on_fetch(const Probe& pr) {
    FetchedBlock b;
    b.valid = true;
    b.hart = pr.fetch_hart;
    b.idx = pr.fetch_idx;
    b.pc = pr.fetch_pc;
    b.end = pr.fetch_end;
    b.cross = pr.fetch_cross;
    b.slot_valid = pr.fetch_slot_valid;
    b.slot_off[0] = pr.fetch_slot_offset & 0xf;
    b.slot_off[1] = (pr.fetch_slot_offset >> 4) & 0xf;
    b.slot_taken = pr.fetch_slot_taken & pr.fetch_slot_valid;
    b.next = pr.fetch_next;
    b.fetch_cycle = cyc_;
    b.serial = ++serial_;

    // A 4-byte instruction at offset 15 of the sequential predecessor
    b.carry_in = carry_ && carry_pc_ == b.pc;
    blocks_[b.idx] = b;
    order_.push_back(b.idx);
    FetchedBlock& f = blocks_[b.idx];
    decode_block(f);
    carry_ = false;
    if (f.end == 15 && !f.cross && f.next == (f.pc & ~0x1full) + 32 && !f.insns.empty()) {
        const DecInsn& last = f.insns.back();
        carry_ = ((last.pc >> 1) & 0xf) == 15 && last.len == 4;
        carry_pc_ = f.next;
    }
}

void Env::decode_block(FetchedBlock& b) {
    uint64_t region = b.pc & ~0x1full;
    uint64_t a = b.pc + (b.carry_in ? 2 : 0);
    while (a < region + 32 && (int)((a >> 1) & 0xf) <= b.end) {
        DecInsn d = decode_at(prog_, a);
        b.insns.push_back(d);
        a += (uint64_t)d.len;
    }

    // A taken 4-byte instruction at offset 15 needs the next region's first
    // halfword, which only the cross flag requests
    for (const DecInsn& d : b.insns) {
        int off = (int)((d.pc >> 1) & 0xf);
        bool taken_here = false;
        for (int s = 0; s < 2; s++)
            if (((b.slot_taken >> s) & 1) && b.slot_off[s] == off) taken_here = true;
        if (off == 15 && d.len == 4 && (taken_here || b.next != region + 32) && !b.cross)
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
        r.due = cyc_ + (uint64_t)rnd(opt_.decode_min, opt_.decode_max);
        if (covered >= 0) {
            if (d.type == BR_NONE || covered != off) {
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
void Env::walk(FetchedBlock& b) {
    b.walked = true;
    if (wrong_path_ || end_state_ != 0 || tpos_ >= prog_.trace.size()) {
        b.wrong_path = true;
        return;
    }
    const auto& tr = prog_.trace;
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
    if (view.empty()) {
        fail("block " + std::to_string(b.idx) + " at " + hex64(b.pc) + " holds no instruction");
        return;
    }

    for (size_t i = 0; i < view.size(); i++) {
        const DecInsn& d = view[i];
        int off = (int)((d.pc >> 1) & 0xf);
        if (tr[tpos_].pc != d.pc) {
            fail("committed path at trace line " + std::to_string(tpos_ + 1) + " is " + hex64(tr[tpos_].pc) +
                 ", block " + std::to_string(b.idx) + " fetched " + hex64(d.pc));
            return;
        }
        bool last = i + 1 == view.size();
        uint64_t seq = d.pc + (uint64_t)d.len;
        uint64_t pred = seq;
        if (last) {
            pred = b.next;
            if (!b.corrected && b.next == region_next && seq > region_next) pred = seq;
        }
        bool have_next = tpos_ + 1 < tr.size();
        uint64_t actual = have_next ? tr[tpos_ + 1].pc : seq;
        bool taken = actual != seq;
        int delay = rnd(opt_.resolve_min, opt_.resolve_max);
        if (d.type != BR_NONE) maxres = std::max(maxres, delay);
        b.exec.push_back(ExecInsn{off, d.type, taken});
        b.trace_insns++;
        tpos_++;
        if (!have_next) {
            b.final_block = true;
            b.final_off = off;
            break;
        }
        if (actual != pred) {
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
            wrong_path_ = true;
            pending_block_ = b.idx;
            pending_serial_ = b.serial;
            break;
        }
    }
    b.resolve_cycle = b.fetch_cycle + (uint64_t)maxres;
}

// -----------------------------------------------------------------------------
// Redirect outcomes from the model
// -----------------------------------------------------------------------------
void Env::on_redirect(const RedirectEvent& ev, const Model& model) {
    (void)model;
    const Redirect* r = nullptr;
    if (ev.from_exe && prev_exe_valid_ && prev_exe_.idx == ev.idx && prev_exe_.hart == ev.hart) r = &prev_exe_;
    if (!ev.from_exe && prev_dec_valid_ && prev_dec_.idx == ev.idx && prev_dec_.hart == ev.hart) r = &prev_dec_;
    FetchedBlock* b = find(ev.idx);
    if (r && b && b->serial == r->serial && b->pending) b->pending--;
    if (std::getenv("AKB_DEBUG_ENV"))
        std::fprintf(stderr, "env %llu event %s idx %d accepted %d r %d b %d pending %d\n", (unsigned long long)cyc_,
                     ev.from_exe ? "exe" : "dec", ev.idx, ev.accepted, r != nullptr, b != nullptr, b ? b->pending : -1);

    if (ev.accepted) carry_ = false;
    if (r && r->forced) force_inflight_ = false;
    if (r && r->late) {
        if (ev.accepted) fail("stale decode redirect at discarded idx " + std::to_string(ev.idx) + " was accepted");
        else res_.late_dropped++;
    }
    if (!ev.accepted) {
        if (r && r->correct_path) fail("correct-path execute redirect at idx " + std::to_string(ev.idx) + " was dropped");
        return;
    }
    if (ev.flush_all) {
        blocks_.clear();
        order_.clear();
        for (auto* q : {&exe_queue_, &dec_queue_})
            q->erase(std::remove_if(q->begin(), q->end(), [&](const Redirect& x) { return x.hart == ev.hart && x.serial; }),
                     q->end());
        wrong_path_ = false;
        return;
    }

    // Discards
    for (int idx : ev.discarded) {
        for (auto* q : {&exe_queue_, &dec_queue_})
            q->erase(std::remove_if(q->begin(), q->end(),
                                    [&](const Redirect& x) { return x.hart == ev.hart && x.idx == idx && !x.late; }),
                     q->end());
        blocks_.erase(idx);
        order_.erase(std::remove(order_.begin(), order_.end(), idx), order_.end());
    }
    if (!b) return;

    // Correction of the named entry
    b->corrected = true;
    b->cut_off = ev.off;
    b->cut_kind = ev.from_exe ? (ev.type == RD_FLUSH ? 1 : 0) : (ev.type == DEC_NOT_BRANCH ? 1 : 0);
    b->next = ev.next;
    b->last_redirect_cycle = cyc_;
    if (ev.from_exe && ((ev.type >= BR_COND && ev.type <= BR_ICALL) || (r && r->forced))) {
        if (ev.type >= BR_COND && ev.type <= BR_ICALL) res_.exe_redirects++;
        repair_forced_ = r && r->forced;
        if (repair_forced_) force_done_cycle_ = cyc_;
        repair_timing_ = true;
        repair_start_ = prev_exe_cycle_;
        repair_hart_ = ev.hart;
    }
    if (!ev.from_exe && !b->wrong_path) res_.dec_redirects++;
    if (b->idx == pending_block_ && b->serial == pending_serial_ && r && r->correct_path) {
        wrong_path_ = false;
        pending_block_ = -1;
    }
}

// -----------------------------------------------------------------------------
// Directed cases: held retire and forced redirects
// -----------------------------------------------------------------------------
bool Env::holding() const {
    if (!opt_.hold_length || cyc_ < opt_.hold_start || cyc_ >= opt_.hold_start + opt_.hold_length) return false;

    // The hold ends a little after the last forced redirect
    if ((int)res_.forced >= opt_.force_redirects && !force_inflight_ && cyc_ > force_done_cycle_ + 40) return false;
    return true;
}

void Env::try_force(const Probe& pr, const Model& model) {
    if ((int)res_.forced >= opt_.force_redirects || force_inflight_ || !holding() || wrong_path_ || order_.empty())
        return;
    if (pr.fetch_valid || end_state_ != 0) return;
    FetchedBlock* y = find(order_.back());
    if (!y || !y->walked || y->wrong_path || y->pending || y->final_block || y->exec.empty() || y->insns.empty())
        return;

    // The first one needs a full FTQ, the next ones the restart block
    if (res_.forced == 0 && model.held_count(y->hart) < FTQ_DEPTH - 1) return;
    if (res_.forced > 0 && y->serial <= force_serial_) return;

    // Last executed instruction of the block
    const ExecInsn& x = y->exec.back();
    const DecInsn* d = nullptr;
    for (const DecInsn& i : y->insns)
        if ((int)((i.pc >> 1) & 0xf) == x.off) d = &i;
    if (!d || tpos_ >= prog_.trace.size()) return;
    // Retire one block at a time until the youngest ends in a crossing
    // instruction, because the youngest of a full FTQ never changes otherwise
    if (opt_.force_apb && res_.forced == 0 && !(x.off == 15 && d->len == 4 && !x.taken)) {
        step_retire_ = true;
        return;
    }

    Redirect r;
    r.exe = true;
    r.hart = y->hart;
    r.idx = y->idx;
    r.off = x.off;
    r.taken = x.taken;
    r.next = prog_.trace[tpos_].pc;
    r.type = d->type == BR_NONE ? RD_FLUSH : d->type;
    r.cmp = d->len == 2;
    r.serial = y->serial;
    r.correct_path = true;
    r.forced = true;
    r.due = cyc_ + (opt_.force_apb && res_.forced == 0 ? 3 : 1);
    schedule(r);
    wrong_path_ = true;
    pending_block_ = y->idx;
    pending_serial_ = y->serial;
    force_inflight_ = true;
    force_serial_ = serial_;
    if (res_.forced == 0) res_.forced_occupancy = (uint64_t)model.held_count(y->hart);
    if (opt_.force_apb && res_.forced == 0) apb_queue_.push_back(opt_.force_apb_op);
    res_.forced++;
}

void Env::finish() {
    if ((int)res_.forced < opt_.force_redirects)
        fail("only " + std::to_string(res_.forced) + " of " + std::to_string(opt_.force_redirects) +
             " forced redirects found their condition");
    if (opt_.late_decode && res_.late_sent == 0) fail("no stale decode redirect reached the port");
}

// -----------------------------------------------------------------------------
// Observe one cycle
// -----------------------------------------------------------------------------
void Env::observe(const PortIn& in, const Probe& pr, const Model& model) {
    // Redirect decisions of this cycle
    for (const RedirectEvent& ev : model.redirect_events) on_redirect(ev, model);

    // Fetch accepted, unless its entry was discarded in this cycle
    if (pr.ready && pr.fetch_valid && !in.fetch_stall && model.entry_held(pr.fetch_hart, pr.fetch_idx)) on_fetch(pr);

    // Repair latency to the first issue of the hart
    if (repair_timing_ && pr.p0_valid && pr.p0_hart == repair_hart_ && cyc_ > repair_start_ + 1) {
        res_.worst_repair = std::max<uint64_t>(res_.worst_repair, cyc_ - repair_start_);
        if (cyc_ - repair_start_ > 6 && std::getenv("AKB_DEBUG_ENV"))
            std::fprintf(stderr, "env: repair from port cycle %llu to issue cycle %llu\n",
                         (unsigned long long)repair_start_, (unsigned long long)cyc_);
        res_.repairs_measured++;
        if (repair_forced_) {
            res_.forced_worst_repair = std::max<uint64_t>(res_.forced_worst_repair, cyc_ - repair_start_);
            if (opt_.repair_limit && cyc_ - repair_start_ > opt_.repair_limit)
                fail("forced redirect repaired in " + std::to_string(cyc_ - repair_start_) + " cycles, limit " +
                     std::to_string(opt_.repair_limit));
        }
        repair_timing_ = false;
    }
    if ((pr.pmu >> EV_TRAIN_SLOT) & 1) res_.train_slots++;
    if (pr.trn_drop) res_.dropped++;

    // Back end walks blocks in order once decode is settled
    for (int idx : order_) {
        FetchedBlock* b = find(idx);
        if (!b) continue;
        if (b->walked) continue;
        if (b->pending || cyc_ < b->fetch_cycle + 1) break;
        walk(*b);
        if (error()) break;
    }

    try_force(pr, model);

    // APB completion
    if (apb_phase_ == 2 && pr.ready && pr.pready) apb_phase_ = 0;

    // End of run and watchdog
    if (end_state_ >= 1 && end_cycle_ == 0) end_cycle_ = cyc_;
    if (end_state_ >= 1 && cyc_ > end_cycle_ + 60 && apb_phase_ == 0) done_ = true;
    if (first_ready_seen_ && end_state_ == 0 && cyc_ > last_retire_cycle_ + opt_.watchdog)
    {
        std::string st;
        if (!order_.empty()) {
            const FetchedBlock* b = find(order_.front());
            if (b)
                st = "; oldest fetched idx " + std::to_string(b->idx) + " pc " + hex64(b->pc) + " walked " +
                     std::to_string(b->walked) + " wrong_path " + std::to_string(b->wrong_path) + " pending " +
                     std::to_string(b->pending) + " resolve " + std::to_string(b->resolve_cycle) + " model head " +
                     std::to_string(model.head(b->hart)) + " held " + std::to_string(model.held_count(b->hart));
        } else {
            st = "; no fetched block";
        }
        st += "; exe queue " + std::to_string(exe_queue_.size()) + ", dec queue " + std::to_string(dec_queue_.size()) +
              ", trace line " + std::to_string(tpos_ + 1) + ", wrong path " + std::to_string(wrong_path_);
        fail("watchdog: no block retired for " + std::to_string(opt_.watchdog) + " cycles" + st);
    }
    cyc_++;
    res_.cycles = cyc_;
}

}  // namespace tb
