// =============================================================================
// akb_model.cpp
// Fetch-block reference model of the prediction unit
// =============================================================================
#include "akb_model.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <sstream>

namespace akb {

// =============================================================================
// Formatting
// =============================================================================
std::string hex64(uint64_t v) {
    char buf[32];
    std::snprintf(buf, sizeof buf, "0x%llx", (unsigned long long)v);
    return buf;
}

std::string hexw(uint64_t v, int digits) {
    char buf[40];
    std::snprintf(buf, sizeof buf, "%0*llx", digits, (unsigned long long)v);
    return buf;
}

std::string Bits::hex() const {
    std::string s;
    for (int i = (int)words.size() - 1; i >= 0; i--) s += hexw(words[i], 8);
    return s;
}

void Model::log(const std::string& s) const {
    if (verbose) std::fprintf(stderr, "[%llu] %s\n", (unsigned long long)cyc_, s.c_str());
}

// =============================================================================
// Histories
// =============================================================================
void Hist::pack(Bits& v, int lsb) const {
    v.set(lsb, 16, ghist);
    v.set(lsb + 16, 32, path);
    for (int d = 0; d < RS_DEPTH; d++) {
        const StackEntry& e = stack[d];
        uint64_t x = (uint64_t)e.pos | ((uint64_t)e.out << 8) | ((uint64_t)e.tag << 9) | ((uint64_t)e.valid << 21);
        v.set(lsb + 48 + 22 * d, 22, x);
    }
}

void Hist::unpack(const Bits& v, int lsb) {
    ghist = (uint32_t)v.get(lsb, 16);
    path  = (uint32_t)v.get(lsb + 16, 32);
    for (int d = 0; d < RS_DEPTH; d++) {
        uint64_t x = v.get(lsb + 48 + 22 * d, 22);
        stack[d].pos   = (uint32_t)(x & 0xff);
        stack[d].out   = (x >> 8) & 1;
        stack[d].tag   = (uint32_t)((x >> 9) & 0xfff);
        stack[d].valid = (x >> 21) & 1;
    }
}

std::string Hist::describe() const {
    std::ostringstream os;
    os << "ghist=" << hexw(ghist, 4) << " path=" << hexw(path, 8) << " stack=[";
    for (int d = 0; d < RS_DEPTH; d++) {
        if (!stack[d].valid) continue;
        os << " " << (d + 1) << ":" << hexw(stack[d].tag, 3) << "/" << stack[d].out << "/" << stack[d].pos;
    }
    os << " ]";
    return os.str();
}

void hist_update(Hist& h, LoopCounts* counts, const UpdateSlot& s) {
    if (!s.reach) return;

    // Conditional part
    if (s.cond) {
        h.ghist = ((h.ghist << 1) | (s.taken ? 1u : 0u)) & 0xffffu;
        for (auto& e : h.stack)
            if (e.valid && e.pos < 255) e.pos++;
        if (s.stat == ST_NON_BIASED) {
            uint32_t tag = rs_tag(s.q);
            int m = RS_DEPTH - 1;
            for (int d = 0; d < RS_DEPTH; d++) {
                if (h.stack[d].valid && h.stack[d].tag == tag) {
                    m = d;
                    break;
                }
            }
            for (int d = m; d > 0; d--) h.stack[d] = h.stack[d - 1];
            h.stack[0] = StackEntry{true, tag, s.taken, 0};
        }
    }

    // Path
    h.path = (h.path << 2) | path_bits(s.q);

    // Loop count
    if (counts && s.lhit) {
        uint32_t& c = (*counts)[s.lid];
        c = (s.taken == s.ldir) ? std::min<uint32_t>(c + 1, LOOP_CNT_MAX) : 0;
    }
}

// =============================================================================
// Construction and reset
// =============================================================================
Model::Model() : w1d_(RS_DEPTH) {
    if (const char* v = std::getenv("AKB_LOOP_STAGE")) loop_read_stage = std::atoi(v);
    for (auto& bank : w1d_)
        for (auto& row : bank) row = {0, 0};
    do_reset();
}

void Model::force_settings(int level, bool two_hart, bool keyed, uint32_t key0, uint32_t key1) {
    level_ = req_level_ = level;
    two_hart_ = req_two_hart_ = two_hart;
    keyed_ = req_keyed_ = keyed;
    key_[0] = req_key_[0] = key0;
    key_[1] = req_key_[1] = key1;
    for (int h = 0; h < HARTS; h++) head_[h] = tail_[h] = half_base(h);
}

void Model::clear_tables_for_sweep() {
    for (auto& set : btb_) set.fill(0);
    bst_.fill(0);
    (void)0;
    for (auto& row : w2d_)
        for (auto& s : row) s.fill(0);
    for (auto& bank : w1d_)
        for (auto& row : bank) row = {0, 0};
    ind_.fill(0);
    last_btb_write_ = BtbWriteRecord{};
    write_wait_ = {0, 0};
    for (auto& e : l0_) e = L0Entry{};
    l0_pending_.clear();
    for (auto& r : l0_record_) r = L0Record{};
    plru_ = 0;
    for (auto& e : loop_) e = LoopEntry{};
    theta_ = THETA_INIT;
    tcount_ = 0;
    for (auto& row : sc_bias_)
        for (auto& slot : row) slot = {0, 0};
    for (auto& row : sc_short_) row = {0, 0};
    for (auto& row : sc_long_) row = {0, 0};
    sc_theta_ = SC_THETA_INIT;
    sc_tcount_ = 0;
}

void Model::do_reset() {
    in_reset_ = true;
    reset_release_ = 0;
    ready_ = false;
    sweep_ = false;
    drain_ = false;
    reinit_pending_ = false;
    level_ = req_level_ = LVL_LOOP;
    two_hart_ = req_two_hart_ = false;
    keyed_ = req_keyed_ = false;
    key_[0] = key_[1] = req_key_[0] = req_key_[1] = 0;
    sc_en_ = req_sc_en_ = true;
    hart_change_pending_ = false;

    clear_tables_for_sweep();
    lfsr_ = 0xACE1;
    far_.fill(0);
    far_ptr_ = 0;
    ras_ptr_.fill(0);

    skid_.reset();
    skid_behind_part_ = -1;
    retire_job_.reset();
    for (int h = 0; h < HARTS; h++) {
        spec_[h] = final_[h] = rep_[h] = Hist{};
        final_cnt_[h].fill(0);
        rep_cnt_[h].fill(0);
        pc_valid_[h] = false;
        pcreg_[h] = Candidate{};
        held_part_[h] = HeldPart{};
        orphan_[h].reset();
        last_redirect_exe_[h] = false;
        park_[h].reset();
        first_after_redirect_[h] = false;
        repair_until_[h] = 0;
        repairing_[h] = false;
        pending_repair_[h] = PendingRepair{};
        window_[h] = Window{};
        head_[h] = tail_[h] = half_base(h);
        count_[h] = 0;
    }
    for (auto& s : snap_) s = Hist{};
    for (auto& s : snap_cnt_) s.fill(0);
    for (auto& e : ftq_) e = FtqEntry{};
    p1_.reset();
    p2_.reset();
    p3_.reset();
    last_pick_ = 1;
    prev_in_ = PortIn{};
    jobs_.clear();
    arrivals_.clear();
    dropped_ = 0;
    train_phase_ = -1;
    apb_setup_ = false;
    pmu_expect_ = 0;
    pmu_mask_ = 0;
}

// =============================================================================
// Small helpers
// =============================================================================
void Model::fail(const std::string& event, const std::string& fld, const std::string& exp, const std::string& seen) {
    if (failed_) return;
    failed_ = true;
    std::ostringstream os;
    os << "MISMATCH cycle " << cyc_ << ", event " << event << ", field " << fld << ", expected " << exp
       << ", seen " << seen;
    failure_ = os.str();
}

int Model::pos_in_ftq(int hart, int idx) const {
    int n = half_size();
    return ((idx - head_[hart]) % n + n) % n;
}

int Model::next_idx(int hart, int idx) const {
    int base = half_base(hart), n = half_size();
    return base + ((idx - base + 1) % n);
}

bool Model::entry_held(int hart, int idx) const {
    int base = half_base(hart), n = half_size();
    if (idx < base || idx >= base + n) return false;
    return pos_in_ftq(hart, idx) < count_[hart];
}

// Blocks of the hart in P1 to P3, both lanes counted
int Model::held_inflight(int hart) const {
    int n = 0;
    for (const std::optional<Pair>* p : {&p1_, &p2_, &p3_})
        if (*p && (*p)->hart == hart && !(*p)->killed) n += (*p)->lanes();
    return n;
}

bool Model::credit_a(int hart, bool restart) const {
    if (restart) return true;
    int free_entries = half_size() - count_start_[hart];
    return free_entries > inflight_start_[hart] + 1;
}

// The park register is empty whenever the hart is eligible, so it adds nothing
bool Model::credit_b(int hart) const {
    int free_entries = half_size() - count_start_[hart];
    int parked = park_start_[hart] ? 1 : 0;
    return free_entries > inflight_start_[hart] + parked + 2;
}

// A full buffer of jobs that wait only for their commit or their BTB and
// indirect writes takes no block slot. A write port refused in 8 cycles
// since it last took a write also takes slots.
bool Model::level_high() const {
    if (write_wait_[0] >= 8 || write_wait_[1] >= 8) return true;
    if ((int)jobs_.size() < TRAIN_SLOT_LEVEL) return false;
    auto a = std::find_if(jobs_.begin(), jobs_.end(), [](const Job& x) { return !x.committed; });
    return a != jobs_.end() && !holds_reads(*a);
}

// Read data arrives in the cycle after the grant
bool Model::holds_reads(const Job& j) const {
    bool rd0 = !j.status_work || (j.rd0_granted && j.rd0_cycle < cyc_);
    bool rd1 = !(j.weight_work || j.sc_work) || (j.rd1_granted && j.rd1_cycle < cyc_);
    return rd0 && rd1;
}

// =============================================================================
// Pseudo-LRU, LFSR, BTB targets
// =============================================================================
// Node bit 0 sends the victim search left, so a touch points every node on
// the entry's path away from it.
void Model::plru_touch(uint32_t& tree, int entry) {
    int node = 0;
    for (int d = 0; d < 5; d++) {
        int right = (entry >> (4 - d)) & 1;
        if (right) tree &= ~(1u << node);
        else tree |= (1u << node);
        node = 2 * node + 1 + right;
    }
}

int Model::plru_victim(uint32_t tree) {
    int node = 0, entry = 0;
    for (int d = 0; d < 5; d++) {
        int right = (tree >> node) & 1;
        entry = (entry << 1) | right;
        node = 2 * node + 1 + right;
    }
    return entry;
}

uint32_t Model::lfsr_step(uint32_t v) {
    uint32_t bit = (v ^ (v >> 2) ^ (v >> 3) ^ (v >> 5)) & 1u;
    return ((v >> 1) | (bit << 15)) & 0xffffu;
}

uint64_t Model::btb_s0_target(uint64_t bent, uint64_t p) {
    uint64_t q = slot_pc(p, (int)field(bent, BE_S0OFF_LSB, 4));
    return (uint64_t)(q + sext(field(bent, BE_S0TGT_LSB, 12), 12)) & PC_MASK;
}

uint64_t Model::btb_s1_target(uint64_t bent, uint64_t p) const {
    uint64_t q = slot_pc(p, (int)field(bent, BE_S1OFF_LSB, 4));
    uint64_t t = field(bent, BE_S1TGT_LSB, 20);
    if (field(bent, BE_S1FAR_BIT, 1)) {
        uint64_t hi = far_[(t >> 16) & 0xf];
        return ((hi << 16) | (t & 0xffff)) & PC_MASK;
    }
    return (uint64_t)(q + sext(t, 20)) & PC_MASK;
}

uint64_t Model::l0_next(const L0Entry& e) const {
    if (e.s0v && (e.s0ctr & 2)) return e.s0tgt;
    if (e.s1typ != BR_NONE && (e.s1typ != BR_COND || (e.s1ctr & 2))) return e.s1tgt;
    if (e.end && e.s1typ != BR_NONE) return fall_through(slot_pc(e.pc, e.s1off), e.s1cmp);
    return seq_next(e.pc);
}

// =============================================================================
// Prediction reads
// =============================================================================
void Model::read_p0(Block& b) {
    b.p0_next = seq_next(b.pc);
    if (b.blank) return;
    int h = b.hart;
    uint32_t k = key(h);

    // BTB
    uint32_t set = btb_set(b.pc, k, h), tag = btb_tag(b.pc, k, h);
    b.bvld = 0;
    b.bhit = false;
    for (int w = 0; w < BTB_WAYS; w++) {
        uint64_t e = btb_[set][w];
        bool v = field(e, BE_S0V_BIT, 1) || field(e, BE_S1TYP_LSB, 3) != BR_NONE;
        if (v) b.bvld |= 1 << w;
        if (v && !b.bhit && field(e, BE_TAG_LSB, 12) == tag) {
            b.bhit = true;
            b.bway = w;
            b.bent = e;
        }
    }

    // Status row
    b.bst = level_ == LVL_BASE ? 0u : bst_[bst_row(b.pc, k, h)];

    // L0
    uint32_t kf = key_fold8(k);
    b.l0hit = false;
    for (int i = 0; i < L0_ENTRIES; i++) {
        const L0Entry& e = l0_start_[i];
        if (e.valid && e.hart == h && e.keyf == kf && e.pc == b.pc) {
            b.l0hit = true;
            b.l0idx = i;
            b.l0e = e;
            break;
        }
    }
    if (b.l0hit) b.p0_next = l0_next(b.l0e);
}

// Both blocks index with the history before the pair. B sees the return
// stack as A's P1 operation leaves it.
void Model::read_p1(Pair& pair) {
    int h = pair.hart;
    uint32_t k = key(h);
    std::array<uint64_t, RAS_DEPTH> stack = ras_[h];
    uint32_t ptr = ras_ptr_[h];
    uint32_t word[RS_DEPTH] = {};
    pair.wread = false;
    for (int l = 0; l < LANES; l++) {
        if (!pair.valid[l]) continue;
        Block& b = pair.blk[l];
        b.hist_before = spec_[h];
        b.ghist_unfiltered = b.hist_before.ghist;
        b.rptr = ptr;
        b.rtop = stack[ptr];
        b.ras_top = b.rtop;
        b.wread = false;
        if (pair.blank) {
            b.p1_next = seq_next(b.pc);
            continue;
        }

        // Weights of A's word, each block in its own row
        if (l == 0) {
            uint32_t w2 = w2d_row(b.pc, k, h);
            for (int d = 0; d < RS_DEPTH; d++) {
                const StackEntry& e = b.hist_before.stack[d];
                word[d] = w1d_word(w1d_row(w2, e.tag, e.pos, d + 1, b.hist_before.path));
            }
        } else {
            b.ghist_unfiltered = shift_p1_outcomes(b.hist_before.ghist, pair.blk[0]);
        }
        b.wread = weight_read(b);
        pair.wread |= b.wread;
        if (b.wread) {
            uint32_t row = w2d_row(b.pc, k, h);
            if (pair.valid[1] && std::find(wrote_w2d_.begin(), wrote_w2d_.end(), row) != wrote_w2d_.end())
                stats_.meet_w2d_row++;
            b.w2d = w2d_[row];
            for (int d = 0; d < RS_DEPTH; d++) b.w1d[d] = w1d_[d][w1d_pair_row(word[d], b.pc)];

            // B's SC rows take the history after A's P1 update
            if (l == 0) {
                read_sc(b, b.hist_before);
            } else {
                Hist after = b.hist_before;
                std::array<UpdateSlot, SLOTS> u;
                block_update_slots(pair.blk[0], false, u);
                for (auto& x : u) hist_update(after, nullptr, x);
                read_sc(b, after);
            }
        }
        decide_p1(b);

        // A's operation on a copy, for B's top and checkpoint
        const SlotPred& s1 = b.slot[1];
        if (s1.valid && s1.p1_reach && s1.p1_taken) {
            if (s1.type == BR_CALL || s1.type == BR_ICALL) {
                ptr = (ptr + 1) % RAS_DEPTH;
                stack[ptr] = fall_through(slot_pc(b.pc, s1.off), s1.cmp);
            } else if (s1.type == BR_RET) {
                ptr = (ptr + RAS_DEPTH - 1) % RAS_DEPTH;
            }
        }
    }
    if (pair.valid[1] && !pair.blank && pair.blk[0].wread && pair.blk[1].wread &&
        w1d_lane(pair.blk[0].pc) == w1d_lane(pair.blk[1].pc))
        stats_.shared_w1d_rows++;
}

// SC rows of a block in P1, after this cycle's training writes
void Model::read_sc(Block& b, const Hist& h) {
    uint32_t row = w2d_row(b.pc, key(b.hart), b.hart);
    b.sc_bias_row = row;
    b.sc_short_row = sc_short_row(row, h.ghist);
    b.sc_long_row = sc_long_row(row, h.ghist, h.path);
    b.sc_bias = sc_bias_[b.sc_bias_row];
    b.sc_short = sc_short_[b.sc_short_row];
    b.sc_long = sc_long_[b.sc_long_row];
    for (uint32_t t : {b.sc_bias_row, 256 + b.sc_short_row, 512 + b.sc_long_row})
        if (std::find(wrote_sc_.begin(), wrote_sc_.end(), t) != wrote_sc_.end()) {
            stats_.meet_sc_row++;
            break;
        }
}

// P2 sign and confidence bits of each slot and neural direction, with the
// SC threshold at the start of the P2 cycle
void Model::sc_p2(Pair& pair, uint32_t sc_theta) {
    for (int l = 0; l < LANES; l++) {
        if (!pair.valid[l]) continue;
        Block& b = pair.blk[l];
        b.sc_sign_bits = b.sc_conf_bits = 0;
        if (pair.blank || !b.wread) continue;
        for (int s = 0; s < SLOTS; s++)
            for (int d = 0; d < 2; d++) {
                int sum = (2 * b.sc_bias[s][d] + 1) + (2 * b.sc_short[s] + 1) + (2 * b.sc_long[s] + 1);
                if (sum > 0) b.sc_sign_bits |= 1 << (2 * s + d);
                if (std::abs(sum) >= (int)sc_theta) b.sc_conf_bits |= 1 << (2 * s + d);
            }
    }
}

// Global history as B's unfiltered terms see it
uint32_t Model::shift_p1_outcomes(uint32_t ghist, const Block& a) {
    for (int s = 0; s < SLOTS; s++) {
        const SlotPred& sp = a.slot[s];
        if (sp.valid && sp.p1_reach && sp.type == BR_COND) ghist = ((ghist << 1) | (sp.p1_taken ? 1u : 0u)) & 0xffffu;
    }
    return ghist;
}

// The indirect table is read in P2, only by a block whose P1 slot 1 is a
// usable IJUMP or ICALL, with the path before the pair
void Model::read_p2(Pair& pair) {
    int h = pair.hart;
    for (int l = 0; l < LANES; l++) {
        if (!pair.valid[l]) continue;
        Block& b = pair.blk[l];
        const SlotPred& s1 = b.slot[1];
        b.ind_read = !pair.blank && s1.valid && (s1.type == BR_IJUMP || s1.type == BR_ICALL);
        b.ient = 0;
        b.ind_index = 0;
        if (!b.ind_read) continue;
        b.ind_index = ind_idx(b.pc, pair.blk[0].hist_before.path, key(h), h);
        b.ient = ind_[b.ind_index];
    }
}

// The decision takes the whole status row from the start offset on, because
// the BTB slots are not known early enough in P1
bool Model::weight_read(const Block& b) const {
    if (b.blank || level_ == LVL_BASE) return false;
    for (int off = (int)(b.pc & 0xf); off < 16; off++)
        if ((int)((b.bst >> (2 * off)) & 3) == ST_NON_BIASED) return true;
    return false;
}

bool Model::pair_weight_read(const Pair& pair) const {
    bool any = false;
    for (int l = 0; l < LANES; l++)
        if (pair.valid[l] && !pair.blank) any |= weight_read(pair.blk[l]);
    return any;
}

void Model::read_loop(Pair& pair) {
    for (int l = 0; l < LANES; l++)
        if (pair.valid[l]) read_loop(pair.blk[l], l ? &pair.blk[0] : nullptr);
}

// Lookups go in the slot order A0, A1, B0, B1. A slot that hits an entry
// that an earlier slot of the pair hit reports a miss, reached or not.
static int loop_hit_before(const Block& x, int slots, int id) {
    for (int t = 0; t < slots; t++) {
        const SlotPred& y = x.slot[t];
        if (y.valid && y.type == BR_COND && y.lhit && y.lid == id) return t;
    }
    return -1;
}

void Model::read_loop(Block& b, const Block* a) {
    b.loop_read = true;
    if (b.blank || level_ != LVL_LOOP) return;
    uint32_t k = key(b.hart);
    for (int s = 0; s < SLOTS; s++) {
        SlotPred& sp = b.slot[s];
        sp.lhit = false;
        if (!sp.valid || sp.type != BR_COND) continue;
        uint64_t q = slot_pc(b.pc, sp.off);
        uint32_t set = loop_set(q, k, b.hart), tag = loop_tag(q, k, b.hart);
        for (int w = 0; w < LOOP_WAYS; w++) {
            const LoopEntry& e = loop_[set * LOOP_WAYS + w];
            if (!e.valid || e.tag != tag) continue;
            int id = (int)(set * LOOP_WAYS + w);
            int earlier = a ? loop_hit_before(*a, SLOTS, id) : -1;
            if (earlier >= 0) {
                stats_.meet_loop_ab++;
                if (verbose)
                    log("loop slot B" + std::to_string(s) + " ignores entry " + std::to_string(id) + " of A" +
                        std::to_string(earlier));
                break;
            }
            if (loop_hit_before(b, s, id) >= 0) {
                stats_.meet_loop_slot++;
                break;
            }
            if (std::find(wrote_loop_.begin(), wrote_loop_.end(), id) != wrote_loop_.end()) stats_.meet_loop_entry++;
            sp.lhit = true;
            sp.ldir = e.dir;
            sp.lid = id;
            sp.lconf = e.conf == 3 && e.trip != 0;
            sp.ltrip = e.trip;
            break;
        }
    }
}

// =============================================================================
// P1 and P3 decisions
// =============================================================================
void Model::decide_p1(Block& b) {
    uint64_t p = b.pc;
    int o = (int)(p & 0xf);
    uint64_t e = b.bent;
    SlotPred& s0 = b.slot[0];
    SlotPred& s1 = b.slot[1];
    s0 = SlotPred{};
    s1 = SlotPred{};

    // Usable slots
    if (b.bhit && field(e, BE_S0V_BIT, 1) && (int)field(e, BE_S0OFF_LSB, 4) >= o) {
        s0.valid = true;
        s0.off = (int)field(e, BE_S0OFF_LSB, 4);
        s0.type = BR_COND;
        s0.cmp = field(e, BE_S0CMP_BIT, 1);
        s0.ctr = (int)field(e, BE_S0CTR_LSB, 2);
        s0.btb_target = btb_s0_target(e, p);
        if (b.l0hit && b.l0e.s0v && b.l0e.s0off == s0.off) {
            s0.l0same = true;
            s0.l0ctr = b.l0e.s0ctr;
            s0.l0tgt = b.l0e.s0tgt;
        }
    }
    if (b.bhit && field(e, BE_S1TYP_LSB, 3) != BR_NONE && (int)field(e, BE_S1OFF_LSB, 4) >= o) {
        s1.valid = true;
        s1.off = (int)field(e, BE_S1OFF_LSB, 4);
        s1.type = (int)field(e, BE_S1TYP_LSB, 3);
        s1.cmp = field(e, BE_S1CMP_BIT, 1);
        s1.ctr = (int)field(e, BE_S1CTR_LSB, 2);
        s1.btb_target = btb_s1_target(e, p);
        if (b.l0hit && b.l0e.s1typ != BR_NONE && b.l0e.s1off == s1.off) {
            s1.l0same = true;
            s1.l0ctr = b.l0e.s1ctr;
            s1.l0tgt = b.l0e.s1tgt;
        }
    }

    // Statuses read in P0 for the slot offsets
    for (int s = 0; s < SLOTS; s++)
        b.slot[s].stat = b.slot[s].valid ? (int)((b.bst >> (2 * b.slot[s].off)) & 3) : ST_UNSEEN;

    // Directions and targets
    for (int s = 0; s < SLOTS; s++) {
        SlotPred& sp = b.slot[s];
        if (!sp.valid) continue;
        bool dir;
        if (sp.type != BR_COND) dir = true;
        else if (level_ == LVL_BASE) dir = (sp.ctr >> 1) & 1;
        else dir = sp.l0same ? ((sp.l0ctr >> 1) & 1) : ((sp.ctr >> 1) & 1);
        sp.p1_taken = dir;
        sp.p1_target = sp.btb_target;
    }
    if (s1.valid) {
        if (s1.type == BR_RET) s1.p1_target = b.ras_top;
        else if ((s1.type == BR_IJUMP || s1.type == BR_ICALL) && s1.l0same) s1.p1_target = s1.l0tgt;
    }
    s0.p1_reach = s0.valid;
    s1.p1_reach = s1.valid && !(s0.p1_reach && s0.p1_taken);
    if (!s0.p1_reach) s0.p1_taken = false;
    if (!s1.p1_reach) s1.p1_taken = false;

    // Next PC
    if (s0.p1_taken) b.p1_next = s0.p1_target;
    else if (s1.p1_taken) b.p1_next = s1.p1_target;
    else if (s1.p1_reach && field(e, BE_END_BIT, 1)) b.p1_next = fall_through(slot_pc(p, s1.off), s1.cmp);
    else b.p1_next = seq_next(p);
}

void Model::decide_p3(Block& b, int theta) {
    uint64_t p = b.pc;
    int h = b.hart;
    if (theta < 0) theta = (int)theta_;

    // Neural sums, both slots on the history before the pair
    for (int s = 0; s < SLOTS; s++) {
        int sum = b.w2d[s][0];
        for (int i = 1; i <= UNFILT; i++) sum += ((b.ghist_unfiltered >> (i - 1)) & 1) ? b.w2d[s][i] : -b.w2d[s][i];
        for (int d = 0; d < RS_DEPTH; d++) {
            const StackEntry& e = b.hist_before.stack[d];
            if (!e.valid) continue;
            sum += e.out ? b.w1d[d][s] : -b.w1d[d][s];
        }
        b.slot[s].sum = b.wread ? sum : 0;
    }

    // Directions
    for (int s = 0; s < SLOTS; s++) {
        SlotPred& sp = b.slot[s];
        sp.sc_sign = sp.sc_conf = sp.sc_flip = sp.sc_used = false;
        if (!sp.valid) continue;
        if (sp.type != BR_COND) {
            sp.taken = true;
            sp.src = SRC_COUNTER;
            continue;
        }
        int st = sp.stat;
        bool d = sp.sum >= 0;
        if (st == ST_NON_BIASED && level_ != LVL_BASE) {
            sp.sc_sign = (b.sc_sign_bits >> (2 * s + (int)d)) & 1;
            sp.sc_conf = (b.sc_conf_bits >> (2 * s + (int)d)) & 1;
        }
        if (level_ == LVL_BASE || st == ST_UNSEEN) {
            sp.taken = (sp.ctr >> 1) & 1;
            sp.src = SRC_COUNTER;
        } else if (st == ST_BIASED_NT || st == ST_BIASED_T) {
            sp.taken = st == ST_BIASED_T;
            sp.src = SRC_BIASED;
        } else if (level_ == LVL_LOOP && sp.lhit && sp.lconf) {
            uint32_t c = final_cnt_[h][sp.lid];
            sp.taken = (c == sp.ltrip) ? !sp.ldir : sp.ldir;
            sp.src = SRC_LOOP;
        } else if (sc_en_ && std::abs(sp.sum) <= theta && sp.sc_conf) {
            sp.taken = sp.sc_sign;
            sp.src = SRC_NEURAL;
            sp.sc_used = true;
            sp.sc_flip = sp.sc_sign != d;
        } else {
            sp.taken = sp.sum >= 0;
            sp.src = SRC_NEURAL;
        }
    }

    // Targets
    b.ihit = b.ind_read && field(b.ient, IE_TAG_LSB, 11) == ind_tag(p, key(h), h);
    for (int s = 0; s < SLOTS; s++) b.slot[s].target = b.slot[s].p1_target;
    SlotPred& s0 = b.slot[0];
    SlotPred& s1 = b.slot[1];
    if (s1.valid && (s1.type == BR_IJUMP || s1.type == BR_ICALL) && b.ihit)
        s1.target = ((p >> 21) << 21) | field(b.ient, IE_TGT_LSB, 21);
    if (s1.valid && s1.type == BR_RET) s1.target = b.ras_top;

    // Reach, next PC, end and cross
    s0.reach = s0.valid;
    s1.reach = s1.valid && !(s0.reach && s0.taken);
    if (!s0.reach) s0.taken = false;
    if (!s1.reach) s1.taken = false;
    bool endf = field(b.bent, BE_END_BIT, 1);
    int ender = -1;
    if (s0.taken) {
        b.next = s0.target;
        ender = 0;
    } else if (s1.taken) {
        b.next = s1.target;
        ender = 1;
    } else if (s1.reach && endf) {
        b.next = fall_through(slot_pc(p, s1.off), s1.cmp);
        ender = 1;
    } else {
        b.next = seq_next(p);
    }
    b.end = 15;
    b.cross = false;
    if (ender >= 0) {
        const SlotPred& sp = b.slot[ender];
        if (sp.cmp) b.end = sp.off;
        else if (sp.off < 15) b.end = sp.off + 1;
        else b.cross = true;
    }
}

// The P3 check compares the reach and taken bits too, because B's history
// was built from A's P1 directions
bool Model::p3_fails(const Block& b) {
    if (b.blank) return false;
    if (b.next != b.p1_next) return true;
    for (const SlotPred& sp : b.slot) {
        bool r1 = sp.valid && sp.p1_reach, r3 = sp.valid && sp.reach;
        if (r1 != r3 || (r1 && sp.p1_taken) != (r3 && sp.taken)) return true;
    }
    return false;
}

// =============================================================================
// Update-function inputs
// =============================================================================
void Model::block_update_slots(const Block& b, bool final_dirs, std::array<UpdateSlot, SLOTS>& out) const {
    for (int s = 0; s < SLOTS; s++) {
        const SlotPred& sp = b.slot[s];
        UpdateSlot u;
        u.reach = !b.blank && sp.valid && (final_dirs ? sp.reach : sp.p1_reach);
        u.cond = sp.type == BR_COND;
        u.taken = final_dirs ? sp.taken : sp.p1_taken;
        u.stat = sp.stat;
        u.q = slot_pc(b.pc, sp.off);
        u.lhit = final_dirs && sp.lhit;
        u.ldir = sp.ldir;
        u.lid = sp.lid;
        out[s] = u;
    }
}

void Model::entry_update_slots(const FtqEntry& e, std::array<UpdateSlot, SLOTS>& out) const {
    block_update_slots(e.blk, true, out);
    for (int s = 0; s < SLOTS; s++) {
        out[s].reach = !e.blk.blank && e.blk.slot[s].valid && e.reach[s];
        out[s].taken = e.taken[s];
    }
}

// =============================================================================
// Return stack
// =============================================================================
void Model::ras_op(int hart, int type, bool taken, uint64_t ret_addr) {
    if (!taken) return;
    if (type == BR_CALL || type == BR_ICALL) {
        ras_ptr_[hart] = (ras_ptr_[hart] + 1) % RAS_DEPTH;
        ras_[hart][ras_ptr_[hart]] = ret_addr & PC_MASK;
    } else if (type == BR_RET) {
        ras_ptr_[hart] = (ras_ptr_[hart] + RAS_DEPTH - 1) % RAS_DEPTH;
    }
}

void Model::ras_restore(int hart, uint32_t ptr, uint64_t top) {
    ras_[hart][ptr] = top;
    ras_ptr_[hart] = ptr;
}

void Model::ras_p1_op(int hart, const Block& b) {
    const SlotPred& s1 = b.slot[1];
    if (s1.valid && s1.p1_reach) ras_op(hart, s1.type, s1.p1_taken, fall_through(slot_pc(b.pc, s1.off), s1.cmp));
}

void Model::ras_final_op(int hart, const Block& b) {
    const SlotPred& s1 = b.slot[1];
    if (s1.valid && s1.reach) ras_op(hart, s1.type, s1.taken, fall_through(slot_pc(b.pc, s1.off), s1.cmp));
}

// =============================================================================
// Commit
// =============================================================================
void Model::check_commit_bus(const Block& b, int idx, int lane, int role, const Probe& pr) {
    std::string ev = "commit hart " + std::to_string(b.hart) + " lane " + std::to_string(lane) + " idx " +
                     std::to_string(idx) + " pc " + hex64(b.pc << 1);
    if (verbose) {
        std::string sl;
        for (int s = 0; s < SLOTS; s++)
            if (b.slot[s].valid)
                sl += " s" + std::to_string(s) + "[off " + std::to_string(b.slot[s].off) + " typ " +
                      std::to_string(b.slot[s].type) + " r" + std::to_string(b.slot[s].reach) + " t" +
                      std::to_string(b.slot[s].taken) + " st " + std::to_string(b.slot[s].stat) + " src " +
                      std::to_string(b.slot[s].src) + " sum " + std::to_string(b.slot[s].sum) + " sc " +
                      std::to_string(b.slot[s].sc_sign) + std::to_string(b.slot[s].sc_conf) +
                      std::to_string(b.slot[s].sc_flip) + "]";
        log(ev + (b.blank ? " blank" : "") + " next " + hex64(b.next << 1) + " bhit " + std::to_string(b.bhit) +
            " l0hit " + std::to_string(b.l0hit) + sl);
    }
    if (!((pr.cmt_valid >> lane) & 1))
        return fail(ev, "pipe_cmt_valid[" + std::to_string(lane) + "]", "1", "0");
    if (pr.cmt_hart != b.hart) return fail(ev, "pipe_cmt_hart", std::to_string(b.hart), std::to_string(pr.cmt_hart));
    if (pr.cmt_idx[lane] != idx)
        return fail(ev, "pipe_cmt_idx[" + std::to_string(lane) + "]", std::to_string(idx), std::to_string(pr.cmt_idx[lane]));
    if (pr.cmt_role[lane] != role)
        return fail(ev, "pipe_cmt_role[" + std::to_string(lane) + "]", std::to_string(role), std::to_string(pr.cmt_role[lane]));

    // Expected entry and the bits the specification defines
    struct Field {
        std::string name;
        int lsb, n;
        uint64_t value;
        bool care;
    };
    std::vector<Field> f;
    auto add = [&](const std::string& name, int lsb, int n, uint64_t v, bool care = true) {
        f.push_back(Field{name, lsb, n, v, care});
    };
    add("blank", CE_BLANK_BIT, 1, b.blank);
    add("cross", CE_CROSS_BIT, 1, b.cross);
    add("end", CE_END_LSB, 4, (uint64_t)b.end);
    add("pc", CE_PC_LSB, 47, b.pc);
    add("next", CE_NEXT_LSB, 47, b.next);
    add("rptr", CE_RPTR_LSB, 5, b.rptr);
    add("rtop", CE_RTOP_LSB, 47, b.rtop);
    if (b.blank) {
        add("bhit", CE_BHIT_BIT, 1, 0);
        add("bway", CE_BWAY_LSB, 2, 0);
        add("bvld", CE_BVLD_LSB, 4, 0);
        add("bent", CE_BENT_LSB, 64, 0);
        add("ihit", CE_IHIT_BIT, 1, 0);
        add("ient", CE_IENT_LSB, 34, 0);
        add("l0hit", CE_L0HIT_BIT, 1, 0);
        add("l0idx", CE_L0IDX_LSB, 5, 0);
    } else {
        add("bhit", CE_BHIT_BIT, 1, b.bhit);
        add("bway", CE_BWAY_LSB, 2, (uint64_t)b.bway, b.bhit);
        add("bvld", CE_BVLD_LSB, 4, (uint64_t)b.bvld);
        add("bent", CE_BENT_LSB, 64, b.bent, b.bhit);
        add("ihit", CE_IHIT_BIT, 1, b.ihit);
        add("ient", CE_IENT_LSB, 34, b.ient);
        add("l0hit", CE_L0HIT_BIT, 1, b.l0hit);
        add("l0idx", CE_L0IDX_LSB, 5, (uint64_t)b.l0idx, b.l0hit);
    }
    std::array<uint64_t, SLOTS> tgt{};
    for (int s = 0; s < SLOTS; s++) {
        const SlotPred& sp = b.slot[s];
        int base = CE_SLOT_LSB + s * CS_W;
        std::string pre = "slot" + std::to_string(s) + ".";
        bool v = !b.blank && sp.valid;
        bool cond = sp.type == BR_COND;
        add(pre + "valid", base + CS_VALID_BIT, 1, v);
        add(pre + "reach", base + CS_REACH_BIT, 1, v && sp.reach);
        add(pre + "taken", base + CS_TAKEN_BIT, 1, v && sp.reach && sp.taken);
        add(pre + "cmp", base + CS_CMP_BIT, 1, v && sp.cmp);
        add(pre + "off", base + CS_OFF_LSB, 4, v ? (uint64_t)sp.off : 0);
        add(pre + "type", base + CS_TYPE_LSB, 3, v ? (uint64_t)sp.type : 0);
        add(pre + "stat", base + CS_STAT_LSB, 2, v ? (uint64_t)sp.stat : 0);
        add(pre + "src", base + CS_SRC_LSB, 2, v && cond ? (uint64_t)sp.src : 0);
        add(pre + "sum", base + CS_SUM_LSB, 13, v ? (uint64_t)(sp.sum & 0x1fff) : 0);
        bool lh = v && cond && sp.lhit;
        add(pre + "lhit", base + CS_LHIT_BIT, 1, lh);
        add(pre + "ldir", base + CS_LDIR_BIT, 1, lh && sp.ldir);
        add(pre + "lid", base + CS_LID_LSB, 6, lh ? (uint64_t)sp.lid : 0);
        bool nb = v && cond && sp.stat == ST_NON_BIASED;
        add(pre + "scs", base + CS_SCS_BIT, 1, nb && sp.sc_sign);
        add(pre + "scc", base + CS_SCC_BIT, 1, nb && sp.sc_conf);
        add(pre + "scf", base + CS_SCF_BIT, 1, nb && sp.sc_flip);
        tgt[s] = v ? sp.target : 0;
    }
    for (const Field& x : f) {
        if (!x.care) continue;
        uint64_t seen = pr.cmt_entry.get(lane * CE_W + x.lsb, x.n);
        uint64_t exp = x.value & (x.n >= 64 ? ~0ull : ((1ull << x.n) - 1));
        if (seen != exp) return fail(ev, "pipe_cmt_entry." + x.name, hex64(exp), hex64(seen));
    }
    for (int s = 0; s < SLOTS; s++) {
        uint64_t seen = pr.cmt_target.get((2 * lane + s) * PC_W, PC_W);
        if (seen != tgt[s])
            return fail(ev, "pipe_cmt_target[slot " + std::to_string(s) + "]", hex64(tgt[s] << 1), hex64(seen << 1));
    }
}

// The record of the hart's last committed block gets this block's next PC
// as its entry's after-next PC before the block itself is applied
void Model::l0_commit(const Block& b) {
    int h = b.hart;
    if (b.blank) {
        l0_record_[h] = L0Record{};
        return;
    }
    if (l0_record_[h].valid) {
        L0Entry& r = l0_[l0_record_[h].entry];
        r.an_valid = true;
        r.an_pc = b.next;
    }

    uint32_t kf = key_fold8(key(h));
    int hit = -1;
    for (int i = 0; i < L0_ENTRIES; i++) {
        const L0Entry& e = l0_[i];
        if (e.valid && e.hart == h && e.keyf == kf && e.pc == b.pc) {
            hit = i;
            break;
        }
    }
    auto write_from_block = [&](int i) {
        L0Entry e;
        e.valid = true;
        e.hart = h;
        e.keyf = kf;
        e.pc = b.pc;
        e.end = b.bhit && field(b.bent, BE_END_BIT, 1);
        const SlotPred& s0 = b.slot[0];
        const SlotPred& s1 = b.slot[1];
        e.s0v = s0.valid;
        e.s0off = s0.off;
        e.s0cmp = s0.cmp;
        e.s0ctr = (s0.reach && s0.taken) ? 2 : 1;
        e.s0tgt = s0.target;
        e.s1typ = s1.valid ? s1.type : BR_NONE;
        e.s1off = s1.off;
        e.s1cmp = s1.cmp;
        e.s1ctr = (s1.reach && s1.taken) ? 2 : 1;
        e.s1tgt = s1.target;
        l0_[i] = e;
        plru_touch(plru_, i);
        l0_record_[h] = L0Record{true, i};
    };
    bool any_taken = (b.slot[0].reach && b.slot[0].taken) || (b.slot[1].reach && b.slot[1].taken);
    if (hit >= 0) {
        L0Entry& e = l0_[hit];
        uint64_t before = l0_next(e);
        if (before == b.next) {
            for (int s = 0; s < SLOTS; s++) {
                const SlotPred& sp = b.slot[s];
                if (!sp.valid || !sp.reach || sp.type != BR_COND) continue;
                int& c = s == 0 ? e.s0ctr : e.s1ctr;
                c = sp.taken ? std::min(c + 1, 3) : std::max(c - 1, 0);
            }
            if (l0_next(e) != before) e.an_valid = false;
            plru_touch(plru_, hit);
            l0_record_[h] = L0Record{true, hit};
        } else {
            write_from_block(hit);
        }
    } else if (any_taken) {
        write_from_block(plru_victim(plru_));
    } else {
        l0_record_[h] = L0Record{};
    }
}

void Model::commit_block(Block& b, int lane, int role, const Probe& pr) {
    int h = b.hart;
    int idx = tail_[h];
    check_commit_bus(b, idx, lane, role, pr);
    if (!b.blank && b.epoch != epoch_)
        fail("commit hart " + std::to_string(h) + " pc " + hex64(b.pc << 1), "settings",
             "block predicted under the settings in force", "block of older settings");
    stats_.commits++;

    // The way recorded on a BTB miss is open in the specification, but the
    // repeat test of BTB writes compares it, so take it from the commit bus.
    if (!b.blank && !b.bhit) b.bway = (int)pr.cmt_entry.get(lane * CE_W + CE_BWAY_LSB, 2);
    if (b.blank) stats_.blank_commits++;

    if (idx % SNAP_INTERVAL == 0) {
        snap_[idx / SNAP_INTERVAL] = final_[h];
        snap_cnt_[idx / SNAP_INTERVAL] = final_cnt_[h];
    }
    if (!b.blank) {
        std::array<UpdateSlot, SLOTS> u;
        block_update_slots(b, true, u);
        for (auto& s : u) hist_update(final_[h], &final_cnt_[h], s);
        const SlotPred& s1 = b.slot[1];
        if (s1.valid && (s1.type == BR_IJUMP || s1.type == BR_ICALL) && ind_tag_hash(b.pc, key(h), h) == 0 &&
            field(b.ient, IE_TAG_LSB, 11) == 0) {
            stats_.ind_swept_zero++;
            if (!stats_.ind_swept_zero_sweep.empty()) stats_.ind_swept_zero_sweep.back()++;
        }
        for (int s = 0; s < SLOTS; s++)
            if (b.slot[s].valid && b.slot[s].reach && b.slot[s].src == SRC_LOOP && b.slot[s].type == BR_COND)
                pmu_expect_ |= 1u << EV_LOOP_OVERRIDE;

        // Unreached slots count too: the event names no reach
        for (int s = 0; s < SLOTS; s++) {
            const SlotPred& sp = b.slot[s];
            if (!sp.valid || sp.type != BR_COND) continue;
            if (sp.sc_used) stats_.sc_slots++;
            if (sp.sc_flip) {
                stats_.sc_changes++;
                pmu_expect_ |= 1u << EV_SC_CHANGE;
            }
        }
    }

    l0_pending_.push_back(b);

    FtqEntry& e = ftq_[idx];
    e = FtqEntry{};
    e.held = true;
    e.role = role;
    e.blk = b;
    e.next = b.next;
    for (int s = 0; s < SLOTS; s++) {
        e.reach[s] = b.slot[s].reach;
        e.taken[s] = b.slot[s].taken;
    }
    e.commit_serial = b.serial;
    tail_[h] = next_idx(h, idx);
    count_[h]++;
}

// =============================================================================
// Redirects
// =============================================================================
bool Model::redirect_older(int hart, int idx_a, int off_a, int idx_b, int off_b) const {
    int pa = pos_in_ftq(hart, idx_a), pb = pos_in_ftq(hart, idx_b);
    if (pa != pb) return pa < pb;
    return off_a < off_b;
}

void Model::kill_hart(int hart) {
    if (p1_ && p1_->hart == hart) p1_->killed = true;
    if (p2_ && p2_->hart == hart) p2_->killed = true;
    if (p3_ && p3_->hart == hart) p3_->killed = true;
    park_[hart].reset();
}

void Model::accept_redirect(int h, bool from_exe, const PortIn& in, RedirectEvent& ev) {
    bool flush_all = from_exe && in.exe_type == RD_FLUSH_ALL;
    uint64_t next = ((from_exe ? in.exe_next : in.dec_next) >> 1) & PC_MASK;
    int k = from_exe ? in.exe_idx : in.dec_idx;
    int o = from_exe ? in.exe_off : in.dec_off;
    ev.accepted = true;
    ev.flush_all = flush_all;

    // Checkpoint of the oldest discarded block, taken before the kill
    bool have_cp = false;
    uint32_t cp_ptr = 0;
    uint64_t cp_top = 0;
    if (flush_all) {
        if (count_[h] > 0) {
            const Block& hb = ftq_[head_[h]].blk;
            have_cp = true;
            cp_ptr = hb.rptr;
            cp_top = hb.rtop;
        } else if (p3_ && p3_->hart == h && !p3_->killed) {
            have_cp = true;
            cp_ptr = p3_->blk[0].rptr;
            cp_top = p3_->blk[0].rtop;
        } else if (p2_ && p2_->hart == h && !p2_->killed) {
            have_cp = true;
            cp_ptr = p2_->blk[0].rptr;
            cp_top = p2_->blk[0].rtop;
        }
    }
    kill_hart(h);

    if (flush_all) {
        for (int i = 0; i < count_[h]; i++) {
            int idx = (head_[h] - half_base(h) + i) % half_size() + half_base(h);
            ftq_[idx].held = false;
            ev.discarded.push_back(idx);
        }
        tail_[h] = head_[h];
        count_[h] = 0;
        if (have_cp) ras_restore(h, cp_ptr, cp_top);
        pending_repair_[h] = PendingRepair{true, true, 0, cyc_};
        repair_until_[h] = cyc_ + 2;
    } else {
        // Discard younger entries
        int pk = pos_in_ftq(h, k);
        for (int i = pk + 1; i < count_[h]; i++) {
            int idx = (head_[h] - half_base(h) + i) % half_size() + half_base(h);
            ftq_[idx].held = false;
            ev.discarded.push_back(idx);
        }
        count_[h] = pk + 1;
        tail_[h] = next_idx(h, k);

        // Correct entry k
        FtqEntry& e = ftq_[k];
        if (e.role == ROLE_FIRST && !ev.discarded.empty()) {
            e.role = ROLE_ALONE;
            e.alone_cycle = cyc_;
        }
        e.next = next;
        bool no_branch = from_exe ? in.exe_type == RD_FLUSH : in.dec_kind == DEC_NOT_BRANCH;
        bool dir = from_exe ? in.exe_taken : true;
        int type = from_exe ? in.exe_type : (in.dec_kind == DEC_JUMP ? (in.dec_call ? BR_CALL : BR_JUMP) : BR_NONE);
        bool cmpb = from_exe ? in.exe_cmp : in.dec_cmp;
        const SlotPred& first = e.blk.slot[0];
        const SlotPred& second = e.blk.slot[1];
        if (first.valid && first.type == BR_COND && first.stat == ST_NON_BIASED && first.off == o && second.valid &&
            second.type == BR_COND && second.stat == ST_NON_BIASED && second.off > o && e.reach[1])
            stats_.nb_wrong_path++;
        bool slot_at_o = false;
        for (int s = 0; s < SLOTS; s++) {
            const SlotPred& sp = e.blk.slot[s];
            if (!sp.valid) continue;
            if (sp.off > o) {
                e.reach[s] = false;
                e.taken[s] = false;
            } else if (sp.off == o) {
                slot_at_o = true;
                if (no_branch) {
                    e.reach[s] = false;
                    e.taken[s] = false;
                } else {
                    e.reach[s] = true;
                    e.taken[s] = dir;
                }
            }
        }
        if (e.disc.valid && e.disc.off >= o) e.disc = Discovered{};
        if (!slot_at_o && !no_branch && type != BR_NONE) e.disc = Discovered{true, o, type, cmpb, dir};

        // Return stack: checkpoint of entry k, then the corrected operation
        ras_restore(h, e.blk.rptr, e.blk.rtop);
        if (!no_branch) ras_op(h, type, dir, fall_through(slot_pc(e.blk.pc, o), cmpb));

        // History repair starts in the next cycle
        pending_repair_[h] = PendingRepair{true, false, k, cyc_};
        repair_until_[h] = cyc_ + 1 + SNAP_INTERVAL;
        stats_.repairs++;
    }

    discard_held_part(h, ev.discarded);
    l0_record_[h] = L0Record{};

    pcreg_[h] = Candidate{next, 0, false, BOUT_RESTART};
    pc_valid_[h] = true;
    window_[h] = Window{true, flush_all, k, o, cyc_};
    first_after_redirect_[h] = true;
    last_redirect_cycle_[h] = cyc_;
    last_redirect_exe_[h] = from_exe;
    if (from_exe && (in.exe_type == RD_FLUSH || in.exe_type == RD_FLUSH_ALL)) pmu_expect_ |= 1u << EV_FLUSH;
    else if (from_exe) pmu_expect_ |= 1u << EV_EXE_REDIRECT;
    else pmu_expect_ |= 1u << EV_DEC_REDIRECT;
}

// Cycle 2 of a repair: base from the head and replica of this cycle
void Model::start_repair(int h) {
    PendingRepair pr = pending_repair_[h];
    pending_repair_[h].valid = false;
    if (pr.flush_all) {
        final_[h] = rep_[h];
        final_cnt_[h] = rep_cnt_[h];
        spec_[h] = rep_[h];
        return;
    }
    int k = pr.k;
    int b = k - (k % SNAP_INTERVAL);
    int hd = head_[h];
    bool use_snap = !(b < hd && hd <= k);
    Hist hist = use_snap ? snap_[b / SNAP_INTERVAL] : rep_[h];
    LoopCounts cnt = use_snap ? snap_cnt_[b / SNAP_INTERVAL] : rep_cnt_[h];
    int first = use_snap ? b : hd;
    int n = 0;
    for (int idx = first;; idx = next_idx(h, idx)) {
        const FtqEntry& r = ftq_[idx];
        if (!r.blk.blank) {
            std::array<UpdateSlot, SLOTS> u;
            entry_update_slots(r, u);
            for (auto& x : u) hist_update(hist, &cnt, x);
        }
        n++;
        if (idx == k || n > SNAP_INTERVAL) break;
    }
    if (n > SNAP_INTERVAL) fail("repair", "replay length", "<= 8", std::to_string(n));
    if (!entry_held(h, k)) fail("repair", "entry " + std::to_string(k), "held in cycle 2", "retired");
    final_[h] = hist;
    final_cnt_[h] = cnt;
    spec_[h] = hist;
    int steps = (n + 1) / 2;
    repair_until_[h] = pr.accept_cycle + 1 + (uint64_t)std::max(1, steps);
    log("repair hart " + std::to_string(h) + " from " + (use_snap ? "snapshot" : "replica") + ", " +
        std::to_string(n) + " entries, issue from cycle " + std::to_string(repair_until_[h] - 1));
}

void Model::process_redirects(const PortIn& in) {
    for (int h = 0; h < HARTS; h++) {
        struct Cand {
            bool valid = false;
            bool exe = false;
            bool flush_all = false;
            int  idx = 0;
            int  off = 0;
        };
        Cand d, x;
        if (in.dec_valid && in.dec_hart == h) d = Cand{true, false, false, in.dec_idx, in.dec_off};
        if (in.exe_valid && in.exe_hart == h) x = Cand{true, true, in.exe_type == RD_FLUSH_ALL, in.exe_idx, in.exe_off};
        if (!d.valid && !x.valid) continue;

        auto held_ok = [&](const Cand& c) { return c.flush_all || entry_held(h, c.idx); };
        auto report = [&](const Cand& c, bool accepted) {
            RedirectEvent ev;
            ev.accepted = accepted;
            ev.from_exe = c.exe;
            ev.hart = h;
            ev.idx = c.idx;
            ev.off = c.off;
            ev.type = c.exe ? in.exe_type : in.dec_kind;
            ev.flush_all = c.flush_all;
            ev.next = c.exe ? in.exe_next : in.dec_next;
            ev.cycle = cyc_;
            return ev;
        };

        // Acceptance of each port, then the same-hart arbitration
        const Window& w = window_[h];
        auto window_ok = [&](const Cand& c) {
            if (!w.open || c.flush_all) return true;
            if (w.flush_all) return false;
            return redirect_older(h, c.idx, c.off, w.idx, w.off);
        };
        bool dv = d.valid && held_ok(d) && window_ok(d), xv = x.valid && held_ok(x) && window_ok(x);
        Cand win;
        Cand lose;
        if (dv && xv) {
            if (x.flush_all || !redirect_older(h, d.idx, d.off, x.idx, x.off)) {
                win = x;
                lose = d;
            } else {
                win = d;
                lose = x;
            }
        } else if (dv) {
            win = d;
            lose = x;
        } else if (xv) {
            win = x;
            lose = d;
        } else {
            if (d.valid) redirect_events.push_back(report(d, false));
            if (x.valid) redirect_events.push_back(report(x, false));
            continue;
        }
        if (lose.valid) redirect_events.push_back(report(lose, false));
        bool ok = true;
        RedirectEvent ev = report(win, ok);
        log(std::string(win.exe ? "exe" : "dec") + " redirect hart " + std::to_string(h) + " idx " +
            std::to_string(win.idx) + " off " + std::to_string(win.off) + " type " + std::to_string(ev.type) +
            " next " + hex64(ev.next) + (ok ? " accepted" : " dropped"));
        if (ok) {
            accepted_[h] = true;
            accept_redirect(h, win.exe, in, ev);
        }
        redirect_events.push_back(ev);
    }
}

// =============================================================================
// Retire and training jobs
// =============================================================================
void Model::process_retire(const PortIn& in) {
    // A retire is processed in the cycle after the port
    if (!in.ret_valid) return;
    int h = in.ret_hart;
    std::string ev = "retire hart " + std::to_string(h) + " idx " + std::to_string(in.ret_idx[0]);
    if (!(in.ret_valid & 1)) return fail(ev, "ret_valid_i", "lane 1 only with lane 0", "lane 1 alone");
    bool two = (in.ret_valid >> 1) & 1;

    // The retire port rule leaves nothing to hold
    for (int l = 0; l < (two ? 2 : 1); l++) {
        int idx = in.ret_idx[l];
        bool dec_same = in.dec_valid && in.dec_hart == h && in.dec_idx == idx;
        bool exe_same = in.exe_valid && in.exe_hart == h && in.exe_idx == idx && in.exe_type != RD_FLUSH_ALL;
        if (dec_same || exe_same)
            return fail(ev, "port rule", "no redirect of the same entry in the retire's cycle",
                        exe_same ? "execute redirect" : "decode redirect");
    }
    int idx0 = in.ret_idx[0];
    if (count_[h] == 0 || idx0 != head_[h])
        return fail(ev, "ret_ftq_idx_i[5:0]", "head " + std::to_string(head_[h]) + (count_[h] ? "" : " (empty)"),
                    std::to_string(idx0));
    FtqEntry& e0 = ftq_[idx0];
    int idx1 = next_idx(h, idx0);
    if (two) {
        if (count_[h] < 2 || in.ret_idx[1] != idx1)
            return fail(ev, "ret_ftq_idx_i[11:6]", std::to_string(idx1) + (count_[h] < 2 ? " (not held)" : ""),
                        std::to_string(in.ret_idx[1]));
        if (e0.role != ROLE_FIRST || ftq_[idx1].role != ROLE_SECOND)
            return fail(ev, "roles of a retired pair", "FIRST and SECOND",
                        std::to_string(e0.role) + " and " + std::to_string(ftq_[idx1].role));
    }
    log(ev + (two ? " with " + std::to_string(idx1) : "") + " outcome " + std::to_string(in.ret_outcome) + " role " +
        std::to_string(e0.role) + (e0.blk.blank ? " blank" : ""));

    // Training job of the pair, from the replica before its first block
    int out0 = in.ret_outcome & 0xf, out1 = (in.ret_outcome >> 4) & 0xf;
    if (!e0.blk.blank) {
        if (two) {
            Job j;
            build_job_lane(j, 0, e0, out0, rep_[h], rep_cnt_[h]);
            retire_block(h, idx0, out0);
            build_job_lane(j, 1, ftq_[idx1], out1, rep_[h], rep_cnt_[h]);
            retire_block(h, idx1, out1);
            retire_job_ = std::move(j);
        } else if (e0.role == ROLE_FIRST) {
            HeldPart& part = held_part_[h];
            part = HeldPart{};
            part.valid = true;
            part.second_idx = idx1;
            part.cycle = cyc_;
            build_job_lane(part.job, 0, e0, out0, rep_[h], rep_cnt_[h]);
            stats_.held_firsts++;
            retire_block(h, idx0, out0);
        } else if (e0.role == ROLE_SECOND) {
            HeldPart& part = held_part_[h];
            if (!part.valid || part.second_idx != idx0) return fail(ev, "held FIRST", "part of this SECOND", "none");
            Job j = part.job;
            part = HeldPart{};
            build_job_lane(j, 1, e0, out0, rep_[h], rep_cnt_[h]);
            retire_block(h, idx0, out0);
            retire_job_ = std::move(j);
        } else {
            Job j;
            build_job_lane(j, 0, e0, out0, rep_[h], rep_cnt_[h]);
            retire_block(h, idx0, out0);
            retire_job_ = std::move(j);
        }
    } else {
        retire_block(h, idx0, out0);
        if (two) retire_block(h, idx1, out1);
    }
    pmu_expect_ |= 1u << EV_RETIRE;
}

void Model::retire_block(int h, int idx, int outcome) {
    FtqEntry& e = ftq_[idx];
    if (!e.fetched) fail("retire hart " + std::to_string(h) + " idx " + std::to_string(idx), "entry fetched", "1", "0");
    if (!e.blk.blank) {
        for (int s = 0; s < SLOTS; s++) {
            int o = (outcome >> (2 * s)) & 3;
            const SlotPred& sp = e.blk.slot[s];
            if (o != OUT_NOT_TAKEN && o != OUT_TAKEN) continue;
            if (!sp.valid) {
                fail("retire hart " + std::to_string(h) + " idx " + std::to_string(idx), "outcome of absent slot",
                     "UNREACHED or NOT_BRANCH", std::to_string(o));
                continue;
            }
            if (sp.type == BR_COND && sp.sc_flip) {
                bool right = (o == OUT_TAKEN) != (sp.sum >= 0);
                (right ? stats_.sc_right : stats_.sc_wrong)++;
                pmu_expect_ |= 1u << (right ? EV_SC_RIGHT : EV_SC_WRONG);
            }
            UpdateSlot u;
            u.reach = true;
            u.cond = sp.type == BR_COND;
            u.taken = o == OUT_TAKEN;
            u.stat = sp.stat;
            u.q = slot_pc(e.blk.pc, sp.off);
            u.lhit = sp.lhit;
            u.ldir = sp.ldir;
            u.lid = sp.lid;
            hist_update(rep_[h], &rep_cnt_[h], u);
        }
    }
    e.held = false;
    head_[h] = next_idx(h, idx);
    count_[h]--;
    stats_.retires++;
}

// Lane 0 also captures the pair's 1D rows and stack bits. B's unfiltered
// terms come from the replica after A.
void Model::build_job_lane(Job& j, int lane, const FtqEntry& e, int outcome, const Hist& before,
                           const LoopCounts& cnt) {
    const Block& b = e.blk;
    int h = b.hart;
    if (lane == 0) {
        j.hart = h;
        j.key = key(h);
        j.level = level_;
        j.lanes = 1;
        j.path = before.path;
        uint32_t w2 = w2d_row(b.pc, j.key, h);
        for (int d = 0; d < RS_DEPTH; d++) {
            j.rows[d] = w1d_row(w2, before.stack[d].tag, before.stack[d].pos, d + 1, before.path);
            j.rs_valid[d] = before.stack[d].valid;
            j.rs_out[d] = before.stack[d].out;
        }
    } else {
        j.lanes = 2;
    }
    JobLane& jl = j.lane[lane];
    jl = JobLane{};
    jl.e = e;
    jl.outcome[0] = outcome & 3;
    jl.outcome[1] = (outcome >> 2) & 3;
    jl.ghist = before.ghist & 0x7ff;
    jl.sc_ghist = before.ghist;
    jl.sc_path = before.path;
    jl.ind_index = ind_idx(b.pc, j.path, j.key, h);
    for (int s = 0; s < SLOTS; s++) jl.loop_count[s] = b.slot[s].lhit ? cnt[b.slot[s].lid] : 0;
}

// Work decisions of a job in its creation cycle
bool Model::job_work(Job& j) {
    j.key = key(j.hart);
    j.level = level_;
    decide_work(j);
    for (int l = 0; l < j.lanes; l++) {
        build_btb(j, l);
        build_ind(j, l);
    }
    bool writes = false;
    for (int l = 0; l < j.lanes; l++) writes |= j.lane[l].btb_write || j.lane[l].ind_write;
    return j.status_work || j.weight_work || j.loop_work || j.sc_work || writes;
}

bool Model::finish_job(Job& j) {
    if (sweep_) return false;
    for (int l = 0; l < j.lanes; l++) {
        const Block& b = j.lane[l].e.blk;
        if (b.epoch != epoch_) {
            fail("retire hart " + std::to_string(j.hart) + " pc " + hex64(b.pc << 1), "settings",
                 "job built under the settings of its prediction", "settings changed since the prediction");
            return false;
        }
    }
    if (!job_work(j)) return false;

    j.serial = ++job_serial_;
    if (verbose) {
        std::string text = "job " + std::to_string(j.serial) + " created, " + std::to_string(j.lanes) + " blocks: status " +
                           std::to_string(j.status_work) + " weight " + std::to_string(j.weight_work) + " loop " +
                           std::to_string(j.loop_work) + " sc " + std::to_string(j.sc_work) + " theta " +
                           std::to_string(theta_);
        for (int l = 0; l < j.lanes; l++) {
            const JobLane& jl = j.lane[l];
            const Block& b = jl.e.blk;
            text += " | pc " + hex64(b.pc << 1) + " btb " + std::to_string(jl.btb_write) + " ind " +
                    std::to_string(jl.ind_write) + " train " + std::to_string(jl.train[0]) + std::to_string(jl.train[1]) +
                    " sums " + std::to_string(b.slot[0].sum) + "/" + std::to_string(b.slot[1].sum) + " out " +
                    std::to_string(jl.outcome[0]) + "/" + std::to_string(jl.outcome[1]);
        }
        log(text);
    }
    arrivals_.emplace_back(cyc_ + (uint64_t)job_delay, j);
    return true;
}

// The SECOND of a held FIRST is discarded: the job holds A alone. A FIRST
// retired alone in the cycle of the discard forms its job as an ALONE block.
void Model::discard_held_part(int h, const std::vector<int>& discarded) {
    HeldPart& part = held_part_[h];
    if (!part.valid) return;
    if (std::find(discarded.begin(), discarded.end(), part.second_idx) == discarded.end()) return;
    log("SECOND of held FIRST " + hex64(part.job.lane[0].e.blk.pc << 1) + " discarded, A trains alone");
    if (part.cycle == cyc_) {
        stats_.orphan_same++;
        retire_job_ = part.job;
    } else {
        stats_.orphan_held++;
        orphan_[h] = part.job;
        orphan_cycle_[h] = cyc_;
    }
    part = HeldPart{};
}

// The builder takes one job per cycle, with or without work: a discarded
// part first, hart 0 first when both harts discard in one cycle, then the
// skid register, then the retire of the cycle. A retire that finds the cycle
// taken waits one cycle in the skid register.
void Model::create_jobs() {
    if (orphan_[0] && orphan_[1]) stats_.orphan_both++;
    int part = -1;
    for (int h = 0; h < HARTS; h++)
        if (orphan_[h] && (part < 0 || orphan_cycle_[h] < orphan_cycle_[part])) part = h;
    if (part >= 0) {
        if (cyc_ > orphan_cycle_[part] + 1)
            fail("job creation hart " + std::to_string(part), "held part", "job within two cycles of its discard",
                 "cycle " + std::to_string(cyc_ - orphan_cycle_[part]) + " after the discard");
        if (skid_)
            fail("job creation", "skid register", "empty in a cycle in which a held part creates its job", "full");
        Job j = std::move(*orphan_[part]);
        orphan_[part].reset();
        if (finish_job(j)) orphan_jobs.push_back(OrphanJob{part, stats_.jobs_created + arrivals_.size(), 0});
        else if (retire_job_) skid_behind_part_ = part;
        if (retire_job_) stats_.orphan_wait++;
    } else if (skid_) {
        Job j = std::move(*skid_);
        skid_.reset();
        stats_.skid_jobs++;
        if (finish_job(j) && skid_behind_part_ >= 0)
            orphan_jobs.push_back(OrphanJob{skid_behind_part_, stats_.jobs_created + arrivals_.size(), 1});
        skid_behind_part_ = -1;
    } else if (retire_job_) {
        finish_job(*retire_job_);
        retire_job_.reset();
    }
    if (retire_job_) {
        skid_ = std::move(*retire_job_);
        log("retire job of hart " + std::to_string(skid_->hart) + " waits in the skid register");
    }
    retire_job_.reset();
}

void Model::job_arrivals() {
    while (!arrivals_.empty() && arrivals_.front().first <= cyc_) {
        Job j = arrivals_.front().second;
        arrivals_.pop_front();
        stats_.jobs_created++;
        pmu_expect_ |= 1u << EV_JOB_CREATED;
        if ((int)std::max(jobs_.size(), jobs_start_) >= UPDATE_BUFFER) {
            drop_expected_ = true;
            pmu_expect_ |= 1u << EV_JOB_DROPPED;
            dropped_++;
            stats_.jobs_dropped++;
            auto it = std::find_if(jobs_.begin(), jobs_.end(), [](const Job& x) { return !x.committed; });
            log("buffer full: job " + std::to_string(it == jobs_.end() ? j.serial : it->serial) + " dropped");
            if (it == jobs_.end()) continue;
            jobs_.erase(it);
        }
        jobs_.push_back(j);
    }
}

void Model::decide_work(Job& j) const {
    bool neural = j.level != LVL_BASE;
    j.status_work = j.weight_work = j.loop_work = j.sc_work = false;
    for (int l = 0; l < j.lanes; l++) {
        JobLane& jl = j.lane[l];
        const Block& b = jl.e.blk;
        jl.status_work = jl.weight_work = jl.sc_work = false;
        for (int s = 0; s < SLOTS; s++) {
            const SlotPred& sp = b.slot[s];
            int o = jl.outcome[s];
            bool resolved = sp.valid && sp.type == BR_COND && (o == OUT_TAKEN || o == OUT_NOT_TAKEN);
            bool t = o == OUT_TAKEN;
            bool wrong = (sp.sum >= 0) != t;
            jl.status_slot[s] = neural && resolved &&
                                (sp.stat == ST_UNSEEN || (sp.stat == ST_BIASED_NT && t) || (sp.stat == ST_BIASED_T && !t));
            jl.train[s] = neural && resolved && sp.stat == ST_NON_BIASED && (wrong || std::abs(sp.sum) <= (int)theta_);
            jl.loop_slot[s] = j.level == LVL_LOOP && resolved && sp.stat == ST_NON_BIASED && (sp.lhit || wrong);
            jl.sc_train[s] = neural && resolved && sp.stat == ST_NON_BIASED && (sp.sc_sign != t || !sp.sc_conf);
            jl.sc_work |= jl.sc_train[s];
            jl.status_work |= jl.status_slot[s];
            jl.weight_work |= jl.train[s];
            j.loop_work |= jl.loop_slot[s];
        }
        jl.disc_status = neural && jl.e.disc.valid && jl.e.disc.type == BR_COND;
        jl.status_work |= jl.disc_status;
        j.status_work |= jl.status_work;
        j.weight_work |= jl.weight_work;
        j.sc_work |= jl.sc_work;
    }
}

// Training slots in job order: A slot 0, A slot 1, B slot 0, B slot 1
void Model::job_order(Job& j, std::vector<int>& slots) const {
    slots.clear();
    for (int l = 0; l < j.lanes; l++)
        for (int s = 0; s < SLOTS; s++)
            if (j.lane[l].train[s]) slots.push_back(2 * l + s);
}

void Model::build_btb(Job& job, int lane) {
    JobLane& j = job.lane[lane];
    const Block& b = j.e.blk;
    uint64_t p = b.pc;
    j.btb_hit = b.bhit;
    j.btb_way = b.bway;
    j.btb_vld = b.bvld;
    j.btb_set = btb_set(p, job.key, job.hart);
    j.btb_tag = btb_tag(p, job.key, job.hart);

    // Start from the recorded entry
    uint64_t e = b.bhit ? b.bent : 0;
    j.new_end = b.bhit && field(e, BE_END_BIT, 1);
    j.s0v = b.bhit && field(e, BE_S0V_BIT, 1);
    j.s0off = (int)field(e, BE_S0OFF_LSB, 4);
    j.s0cmp = field(e, BE_S0CMP_BIT, 1);
    j.s0ctr = (int)field(e, BE_S0CTR_LSB, 2);
    j.s0target = btb_s0_target(e, p);
    j.s1 = JobLane::Slot1{};
    j.s1.typ = b.bhit ? (int)field(e, BE_S1TYP_LSB, 3) : BR_NONE;
    j.s1.off = (int)field(e, BE_S1OFF_LSB, 4);
    j.s1.cmp = field(e, BE_S1CMP_BIT, 1);
    j.s1.ctr = (int)field(e, BE_S1CTR_LSB, 2);
    j.s1.target = btb_s1_target(e, p);
    j.s1.keep_raw = true;
    j.s1.raw = (uint32_t)field(e, BE_S1TGT_LSB, 20);
    j.s1.far = field(e, BE_S1FAR_BIT, 1);
    const int end0 = j.new_end, s0v0 = j.s0v, s0ctr0 = j.s0ctr, s1typ0 = j.s1.typ, s1ctr0 = j.s1.ctr;
    const int s0off0 = j.s0off, s1off0 = j.s1.off;
    const bool s0cmp0 = j.s0cmp, s1cmp0 = j.s1.cmp, far0 = j.s1.far;
    const uint64_t s0target0 = j.s0target;
    const uint32_t raw0 = j.s1.raw;

    // 1. Counters of reached conditional slots
    for (int s = 0; s < SLOTS; s++) {
        const SlotPred& sp = b.slot[s];
        int o = j.outcome[s];
        if (!sp.valid || sp.type != BR_COND || (o != OUT_TAKEN && o != OUT_NOT_TAKEN)) continue;
        int& c = s == 0 ? j.s0ctr : j.s1.ctr;
        c = o == OUT_TAKEN ? std::min(c + 1, 3) : std::max(c - 1, 0);
    }

    // 2. Targets of taken COND slots and of indirect jumps in slot 1
    if (b.slot[0].valid && b.slot[0].type == BR_COND && j.outcome[0] == OUT_TAKEN && j.s0target != j.e.next) {
        int64_t diff = sext((j.e.next - slot_pc(p, j.s0off)) & PC_MASK, 47);
        if (diff >= -2048 && diff <= 2047) j.s0target = j.e.next;
    }
    bool s1_retarget = false;
    bool s1_indirect = b.slot[1].type == BR_IJUMP || b.slot[1].type == BR_ICALL;
    if (b.slot[1].valid && (s1_indirect || b.slot[1].type == BR_COND) && j.outcome[1] == OUT_TAKEN &&
        (j.s1.far || j.s1.target != j.e.next)) {
        j.s1.target = j.e.next;
        j.s1.keep_raw = false;
        s1_retarget = true;
    }

    // 3. Slots that are no branch
    if (b.slot[0].valid && j.outcome[0] == OUT_NOT_BRANCH) j.s0v = false;
    if (b.slot[1].valid && j.outcome[1] == OUT_NOT_BRANCH) {
        j.s1.typ = BR_NONE;
        j.new_end = false;
    }

    // 4. Discovered branch
    if (j.e.disc.valid) {
        struct Item {
            int off, type;
            bool cmp;
            int ctr;
            uint64_t target;
            int from;   // 0 slot 0, 1 slot 1, 2 discovered
        };
        std::vector<Item> items;
        const Discovered& d = j.e.disc;
        if (j.s0v && j.s0off != d.off) items.push_back({j.s0off, BR_COND, j.s0cmp, j.s0ctr, j.s0target, 0});
        if (j.s1.typ != BR_NONE && j.s1.off != d.off)
            items.push_back({j.s1.off, j.s1.typ, j.s1.cmp, j.s1.ctr, j.s1.target, 1});
        // A COND found not taken holds its fall-through as target
        items.push_back({d.off, d.type, d.cmp, d.type == BR_COND && !d.taken ? 1 : 2, j.e.next, 2});
        std::sort(items.begin(), items.end(), [](const Item& a, const Item& c) { return a.off < c.off; });
        const Item& f = items[0];
        bool ok = true;
        if (f.type == BR_COND) {
            int64_t diff = sext((f.target - slot_pc(p, f.off)) & PC_MASK, 47);
            if (diff < -2048 || diff > 2047) ok = false;
        }
        if (ok) {
            if (f.type == BR_COND) {
                j.s0v = true;
                j.s0off = f.off;
                j.s0cmp = f.cmp;
                j.s0ctr = f.ctr;
                j.s0target = f.target;
                if (items.size() > 1) {
                    const Item& g = items[1];
                    bool stays = g.from == 1;
                    j.s1.typ = g.type;
                    j.s1.off = g.off;
                    j.s1.cmp = g.cmp;
                    j.s1.ctr = g.ctr;
                    j.s1.target = g.target;
                    if (g.from == 0) {
                        // Slot 0 keeps its displacement as a near slot 1 target
                        j.s1.keep_raw = true;
                        j.s1.raw = (uint32_t)((g.target - slot_pc(p, g.off)) & 0xfffff);
                        j.s1.far = false;
                    } else if (!stays) {
                        j.s1.keep_raw = false;
                    }
                } else {
                    j.s1.typ = BR_NONE;
                }
                j.new_end = items.size() > 2;
            } else {
                j.s0v = false;
                bool stays = f.from == 1;
                j.s1.typ = f.type;
                j.s1.off = f.off;
                j.s1.cmp = f.cmp;
                j.s1.ctr = f.ctr;
                j.s1.target = f.target;
                if (!stays) j.s1.keep_raw = false;
                j.new_end = false;
            }
        }
    }

    // Written when it differs from the recorded entry; a miss needs a slot
    bool any_slot = j.s0v || j.s1.typ != BR_NONE;
    bool differs;
    if (!b.bhit) {
        differs = any_slot;
    } else {
        // A discovered branch that falls out of the entry changes nothing
        differs = j.new_end != (bool)end0 || j.s0v != (bool)s0v0 || j.s1.typ != s1typ0 || s1_retarget;
        if (j.s0v && (j.s0ctr != s0ctr0 || j.s0off != s0off0 || j.s0cmp != s0cmp0 || j.s0target != s0target0))
            differs = true;
        if (j.s1.typ != BR_NONE && (j.s1.ctr != s1ctr0 || j.s1.off != s1off0 || j.s1.cmp != s1cmp0 ||
                                    !j.s1.keep_raw || j.s1.raw != raw0 || j.s1.far != far0))
            differs = true;
    }
    j.btb_write = differs;
}

uint64_t Model::encode_btb(JobLane& j) {
    uint64_t p = j.e.blk.pc;
    uint64_t r = 0;
    r = put(r, BE_TAG_LSB, 12, j.btb_tag);
    r = put(r, BE_END_BIT, 1, j.new_end);
    r = put(r, BE_S0V_BIT, 1, j.s0v);
    if (j.s0v) {
        r = put(r, BE_S0OFF_LSB, 4, (uint64_t)j.s0off);
        r = put(r, BE_S0TGT_LSB, 12, (uint64_t)(j.s0target - slot_pc(p, j.s0off)) & 0xfff);
        r = put(r, BE_S0CTR_LSB, 2, (uint64_t)j.s0ctr);
        r = put(r, BE_S0CMP_BIT, 1, j.s0cmp);
    }
    r = put(r, BE_S1TYP_LSB, 3, (uint64_t)j.s1.typ);
    if (j.s1.typ != BR_NONE) {
        r = put(r, BE_S1OFF_LSB, 4, (uint64_t)j.s1.off);
        r = put(r, BE_S1CMP_BIT, 1, j.s1.cmp);
        r = put(r, BE_S1CTR_LSB, 2, (uint64_t)j.s1.ctr);
        uint32_t tgt;
        bool far;
        if (j.s1.keep_raw) {
            tgt = j.s1.raw;
            far = j.s1.far;
        } else {
            int64_t diff = sext((j.s1.target - slot_pc(p, j.s1.off)) & PC_MASK, 47);
            if (diff >= -(1 << 19) && diff < (1 << 19)) {
                tgt = (uint32_t)diff & 0xfffff;
                far = false;
            } else {
                uint64_t hi = j.s1.target >> 16;
                int idx = -1;
                for (int i = 0; i < FAR_ENTRIES; i++)
                    if (far_[i] == hi) {
                        idx = i;
                        break;
                    }
                if (idx < 0) {
                    idx = far_ptr_;
                    far_[idx] = hi;
                    far_ptr_ = (far_ptr_ + 1) % FAR_ENTRIES;
                }
                tgt = ((uint32_t)idx << 16) | (uint32_t)(j.s1.target & 0xffff);
                far = true;
            }
        }
        r = put(r, BE_S1TGT_LSB, 20, tgt);
        r = put(r, BE_S1FAR_BIT, 1, far);
    }
    return r;
}

void Model::build_ind(Job& job, int lane) {
    JobLane& j = job.lane[lane];
    const Block& b = j.e.blk;
    j.ind_write = false;
    j.ind_entry = b.ient;
    const SlotPred& s1 = b.slot[1];
    if (!s1.valid || (s1.type != BR_IJUMP && s1.type != BR_ICALL) || j.outcome[1] != OUT_TAKEN) return;
    uint64_t t = j.e.next;
    if ((t >> 21) != (b.pc >> 21)) return;
    uint64_t e = b.ient;
    uint64_t tgt = t & 0x1fffff;
    int ctr = (int)field(e, IE_CTR_LSB, 2);
    if (b.ihit) {
        if (field(e, IE_TGT_LSB, 21) == tgt) e = put(e, IE_CTR_LSB, 2, (uint64_t)std::min(ctr + 1, 3));
        else if (ctr == 0) e = put(e, IE_TGT_LSB, 21, tgt);
        else e = put(e, IE_CTR_LSB, 2, (uint64_t)(ctr - 1));
    } else {
        if (ctr == 0) {
            e = 0;
            e = put(e, IE_TAG_LSB, 11, ind_tag(b.pc, job.key, job.hart));
            e = put(e, IE_TGT_LSB, 21, tgt);
        } else {
            e = put(e, IE_CTR_LSB, 2, (uint64_t)(ctr - 1));
        }
    }
    j.ind_entry = e;
    j.ind_write = e != b.ient;
}

static int sat_weight(int w) { return std::max(W_MIN, std::min(W_MAX, w)); }

void Model::train_bfn(Job& j) {
    // Status rule on each block's row as it is now
    for (int l = 0; l < j.lanes; l++) {
        JobLane& jl = j.lane[l];
        if (!jl.status_work) continue;
        const Block& b = jl.e.blk;
        uint32_t row = bst_row(b.pc, j.key, j.hart);
        uint32_t st = bst_[row];
        auto transition = [&](int off, bool taken) {
            uint32_t cur = (st >> (2 * off)) & 3, nxt = cur;
            if (cur == ST_UNSEEN) nxt = taken ? ST_BIASED_T : ST_BIASED_NT;
            else if (cur == ST_BIASED_NT && taken) nxt = ST_NON_BIASED;
            else if (cur == ST_BIASED_T && !taken) nxt = ST_NON_BIASED;
            st = (st & ~(3u << (2 * off))) | (nxt << (2 * off));
        };
        for (int s = 0; s < SLOTS; s++)
            if (jl.status_slot[s]) transition(b.slot[s].off, jl.outcome[s] == OUT_TAKEN);
        if (jl.disc_status) transition(jl.e.disc.off, jl.e.disc.taken);
        count_status_turns(row, bst_[row], st);
        bst_[row] = st;
    }

    // Weights in slot order A0, A1, B0, B1. Blocks on one row of the word
    // share its weights.
    std::vector<int> order;
    job_order(j, order);
    for (int slot_id : order) {
        int l = slot_id / 2, s = slot_id % 2;
        JobLane& jl = j.lane[l];
        const Block& b = jl.e.blk;
        const SlotPred& sp = b.slot[s];
        bool t = jl.outcome[s] == OUT_TAKEN;
        int tv = t ? 1 : -1;
        auto& w = w2d_[w2d_row(b.pc, j.key, j.hart)][s];
        w[0] = sat_weight(w[0] + tv);
        for (int i = 1; i <= UNFILT; i++) {
            int x = ((jl.ghist >> (i - 1)) & 1) ? 1 : -1;
            w[i] = sat_weight(w[i] + tv * x);
        }
        for (int d = 0; d < RS_DEPTH; d++) {
            if (!j.rs_valid[d]) continue;
            int y = j.rs_out[d] ? 1 : -1;
            int& wd = w1d_[d][w1d_pair_row(w1d_word(j.rows[d]), b.pc)][s];
            wd = sat_weight(wd + tv * y);
        }

        // Threshold count from the values of this cycle
        if ((sp.sum >= 0) != t) {
            tcount_++;
            if (tcount_ == 31) {
                theta_ = std::min<uint32_t>(theta_ + 1, 255);
                tcount_ = 0;
            }
        } else {
            tcount_--;
            if (tcount_ == -32) {
                theta_ = theta_ > 0 ? theta_ - 1 : 0;
                tcount_ = 0;
            }
        }
    }
}

// Threshold steps of a job's commit from the given threshold and count, as
// train_bfn takes them. True when the threshold changes.
bool Model::theta_steps(const Job& j, uint32_t& theta, int& count) const {
    if (!j.weight_work) return false;
    Job copy = j;
    std::vector<int> order;
    job_order(copy, order);
    uint32_t start = theta;
    for (int slot_id : order) {
        const JobLane& jl = j.lane[slot_id / 2];
        bool t = jl.outcome[slot_id % 2] == OUT_TAKEN;
        if ((jl.e.blk.slot[slot_id % 2].sum >= 0) != t) {
            if (++count == 31) {
                theta = std::min<uint32_t>(theta + 1, 255);
                count = 0;
            }
        } else if (--count == -32) {
            theta = theta > 0 ? theta - 1 : 0;
            count = 0;
        }
    }
    return theta != start;
}

// One of the two oldest uncommitted jobs changes the threshold at its commit
bool Model::theta_change_queued() const {
    uint32_t theta = theta_;
    int count = tcount_, n = 0;
    for (const Job& j : jobs_) {
        if (j.committed) continue;
        if (theta_steps(j, theta, count)) return true;
        if (++n == 2) break;
    }
    return false;
}

// The oldest uncommitted job is granted its weight read in the next cycle,
// holds every other read it needs and commits one cycle later with a
// threshold change. The weight grant needs only a P1 pair that reads no
// weights, which the pair now in P0 decides, and no arrival may drop the job
// in between.
bool Model::theta_commit_in_two() const {
    auto it = std::find_if(jobs_.begin(), jobs_.end(), [](const Job& x) { return !x.committed; });
    if (it == jobs_.end() || sweep_ || !it->weight_work || it->rd1_granted) return false;
    if (it->status_work && !it->rd0_granted) return false;
    if (p1_ && !p1_->killed && pair_weight_read(*p1_)) return false;
    if (jobs_.size() >= (size_t)UPDATE_BUFFER && !arrivals_.empty() && arrivals_.front().first <= cyc_ + 1)
        return false;
    uint32_t theta = theta_;
    int count = tcount_;
    return theta_steps(*it, theta, count);
}

// Rows of a job lane: the bias row is the 2D row, the short and long rows
// hash the replica before the block
void Model::sc_rows(const Job& j, int lane, uint32_t& bias, uint32_t& shrt, uint32_t& lng) const {
    const JobLane& jl = j.lane[lane];
    bias = w2d_row(jl.e.blk.pc, j.key, j.hart);
    shrt = sc_short_row(bias, jl.sc_ghist);
    lng = sc_long_row(bias, jl.sc_ghist, jl.sc_path);
}

static int sat_sc(int c, int t, uint64_t& saturate) {
    int n = c + t;
    if (n > SC_MAX || n < SC_MIN) saturate++;
    return std::max(SC_MIN, std::min(SC_MAX, n));
}

// Counters of each training slot in job order, then the SC threshold from
// its value in the cycle of the commit
void Model::train_sc(Job& j) {
    for (int l = 0; l < j.lanes; l++) {
        JobLane& jl = j.lane[l];
        const Block& b = jl.e.blk;
        uint32_t bias, shrt, lng;
        sc_rows(j, l, bias, shrt, lng);
        for (int s = 0; s < SLOTS; s++) {
            if (!jl.sc_train[s]) continue;
            const SlotPred& sp = b.slot[s];
            bool t = jl.outcome[s] == OUT_TAKEN;
            int tv = t ? 1 : -1;
            int d = sp.sum >= 0 ? 1 : 0;
            sc_bias_[bias][s][d] = sat_sc(sc_bias_[bias][s][d], tv, stats_.sc_saturate);
            sc_short_[shrt][s] = sat_sc(sc_short_[shrt][s], tv, stats_.sc_saturate);
            sc_long_[lng][s] = sat_sc(sc_long_[lng][s], tv, stats_.sc_saturate);
            stats_.sc_trained++;
            if (sp.sc_sign != t) {
                sc_tcount_++;
                if (sc_tcount_ == 31) {
                    if (sc_theta_ < 255) stats_.sc_theta_up++;
                    sc_theta_ = std::min<uint32_t>(sc_theta_ + 1, 255);
                    sc_tcount_ = 0;
                }
            } else {
                sc_tcount_--;
                if (sc_tcount_ == -32) {
                    if (sc_theta_ > 0) stats_.sc_theta_down++;
                    sc_theta_ = sc_theta_ > 0 ? sc_theta_ - 1 : 0;
                    sc_tcount_ = 0;
                }
            }
        }
    }
}

// A biased offset that turns NON_BIASED while instances predicted with the
// old status are still held
void Model::count_status_turns(uint32_t row, uint32_t before, uint32_t after) {
    for (int off = 0; off < 16; off++) {
        int old_st = (int)((before >> (2 * off)) & 3), new_st = (int)((after >> (2 * off)) & 3);
        if (new_st != ST_NON_BIASED || (old_st != ST_BIASED_NT && old_st != ST_BIASED_T)) continue;
        stats_.nb_turn++;
        int held = 0;
        for (const FtqEntry& e : ftq_) {
            if (!e.held || e.blk.blank) continue;
            if (bst_row(e.blk.pc, key(e.blk.hart), e.blk.hart) != row) continue;
            for (const SlotPred& sp : e.blk.slot)
                if (sp.valid && sp.type == BR_COND && sp.off == off && sp.stat == old_st) held++;
        }
        if (held >= 2) stats_.nb_turn_inflight++;
        log("status row " + std::to_string(row) + " offset " + std::to_string(off) + " turns NON_BIASED with " +
            std::to_string(held) + " held instances of status " + std::to_string(old_st));
    }
}

// A slot never allocates a way that an earlier slot of the job allocated
void Model::train_loop(Job& j) {
    std::vector<int> taken_ways;
    for (int l = 0; l < j.lanes; l++) {
        JobLane& jl = j.lane[l];
        const Block& b = jl.e.blk;
        for (int s = 0; s < SLOTS; s++) {
            const SlotPred& sp = b.slot[s];
            int o = jl.outcome[s];
            if (!jl.loop_slot[s]) continue;
            bool t = o == OUT_TAKEN;
            uint64_t q = slot_pc(b.pc, sp.off);
            uint32_t tag = loop_tag(q, j.key, j.hart);
            if (sp.lhit) {
                LoopEntry& e = loop_[sp.lid];
                if (!e.valid || e.tag != tag) continue;
                uint32_t c = jl.loop_count[s];
                wrote_loop_.push_back(sp.lid);
                if (t != e.dir && c == e.trip) e.conf = std::min<uint32_t>(e.conf + 1, 3);
                else if (t != e.dir) {
                    e.trip = c;
                    e.conf = 0;
                } else if (c >= e.trip) {
                    e.conf = 0;
                }
            } else if ((sp.sum >= 0) != t) {
                uint32_t set = loop_set(q, j.key, j.hart);
                auto free_way = [&](int id) {
                    return std::find(taken_ways.begin(), taken_ways.end(), id) == taken_ways.end();
                };
                int way = -1;
                for (int w = 0; w < LOOP_WAYS && way < 0; w++)
                    if (!loop_[set * LOOP_WAYS + w].valid && free_way((int)(set * LOOP_WAYS + w))) way = w;
                for (int w = 0; w < LOOP_WAYS && way < 0; w++)
                    if (loop_[set * LOOP_WAYS + w].conf == 0 && free_way((int)(set * LOOP_WAYS + w))) way = w;
                if (way >= 0) {
                    loop_[set * LOOP_WAYS + way] = LoopEntry{true, tag, !t, 0, 0};
                    wrote_loop_.push_back((int)(set * LOOP_WAYS + way));
                    taken_ways.push_back((int)(set * LOOP_WAYS + way));
                }
            }
        }
    }
}

void Model::apply_job_commit(const Probe& pr) {
    auto it = std::find_if(jobs_.begin(), jobs_.end(), [](const Job& x) { return !x.committed; });
    if (!pr.trn_commit) {
        if (it != jobs_.end() && holds_reads(*it))
            fail("job " + std::to_string(it->serial) + " holds its reads", "trn_commit_valid", "1", "0");
        return;
    }
    if (it == jobs_.end()) return fail("job commit", "trn_commit_valid", "0 (no job waiting)", "1");
    Job& j = *it;
    if (!holds_reads(j))
        return fail("job " + std::to_string(j.serial) + " commit", "trn_commit_valid",
                    std::string("0 (") + (j.status_work && !(j.rd0_granted && j.rd0_cycle < cyc_) ? "status" : "weight") +
                        " read data not yet returned)",
                    "1");
    log("job " + std::to_string(j.serial) + " commits");
    for (int l = 0; l < j.lanes; l++)
        if (j.lane[l].e.blk.epoch != epoch_)
            fail("job commit", "settings", "job of the settings in force", "job created under older settings");
    std::string ev = "job commit (block pc " + hex64(j.lane[0].e.blk.pc << 1) +
                     (j.lanes > 1 ? " and " + hex64(j.lane[1].e.blk.pc << 1) : std::string()) + ")";
    auto cmp = [&](const std::string& name, uint64_t exp, uint64_t seen) {
        if (!failed_ && exp != seen) fail(ev, name, hex64(exp), hex64(seen));
    };

    // Rows and masks of each job lane
    uint32_t bst_rows[LANES] = {}, w2_rows[LANES] = {}, bst_masks[LANES] = {};
    for (int l = 0; l < j.lanes; l++) {
        const JobLane& jl = j.lane[l];
        const Block& b = jl.e.blk;
        bst_rows[l] = bst_row(b.pc, j.key, j.hart);
        w2_rows[l] = w2d_row(b.pc, j.key, j.hart);
        for (int s = 0; s < SLOTS; s++)
            if (jl.status_slot[s]) bst_masks[l] |= 3u << (2 * b.slot[s].off);
        if (jl.disc_status) bst_masks[l] |= 3u << (2 * jl.e.disc.off);
    }
    train_bfn(j);

    // Loop rule inputs, slot i = 2 * lane + slot
    uint32_t lp_valid = 0, lp_hit = 0, lp_alloc = 0, lp_taken = 0;
    if (j.level == LVL_LOOP) {
        for (int l = 0; l < j.lanes; l++) {
            const JobLane& jl = j.lane[l];
            for (int s = 0; s < SLOTS; s++) {
                const SlotPred& sp = jl.e.blk.slot[s];
                int o = jl.outcome[s], i = 2 * l + s;
                if (!jl.loop_slot[s]) continue;
                lp_valid |= 1u << i;
                if (sp.lhit) lp_hit |= 1u << i;
                if ((sp.sum >= 0) != (o == OUT_TAKEN)) lp_alloc |= 1u << i;
                if (o == OUT_TAKEN) lp_taken |= 1u << i;
            }
        }
    }
    if (pr.have_writes && !failed_) {
        cmp("trn_loop_valid", lp_valid != 0, pr.loop_valid);
        if (lp_valid) {
            cmp("trn_loop_hart", (uint64_t)j.hart, pr.loop_hart);
            cmp("trn_loop_slot_valid", lp_valid, pr.loop_slot_valid);
            cmp("trn_loop_hit", lp_hit, pr.loop_hit & lp_valid);
            cmp("trn_loop_alloc", lp_alloc, pr.loop_alloc & lp_valid);
            cmp("trn_loop_taken", lp_taken, pr.loop_taken & lp_valid);
            for (int i = 0; i < 2 * LANES; i++) {
                if (!((lp_valid >> i) & 1)) continue;
                const JobLane& jl = j.lane[i / 2];
                const SlotPred& sp = jl.e.blk.slot[i % 2];
                std::string sl = " slot " + std::to_string(i);
                cmp("trn_loop_pc" + sl, slot_pc(jl.e.blk.pc, sp.off), pr.loop_pc.get(47 * i, 47));
                if ((lp_hit >> i) & 1) {
                    cmp("trn_loop_id" + sl, (uint64_t)sp.lid, (pr.loop_id >> (6 * i)) & 0x3f);
                    cmp("trn_loop_cnt" + sl, jl.loop_count[i % 2], (pr.loop_cnt >> (10 * i)) & 0x3ff);
                }
            }
        }
    }
    train_loop(j);
    train_sc(j);

    // SC rows written whole, and the SC threshold
    if (pr.have_sc && !failed_) {
        uint32_t sc_we = 0;
        for (int l = 0; l < j.lanes; l++)
            if (j.lane[l].sc_work) sc_we |= 1u << l;
        cmp("trn_sc_we", sc_we, (uint64_t)pr.sc_we);
        for (int l = 0; l < j.lanes; l++) {
            if (!((sc_we >> l) & 1)) continue;
            std::string ln = " lane " + std::to_string(l);
            uint32_t bias, shrt, lng;
            sc_rows(j, l, bias, shrt, lng);
            cmp("trn_sc_wbias_row" + ln, bias, (pr.sc_wbias_row >> (8 * l)) & 0xff);
            cmp("trn_sc_wshort_row" + ln, shrt, (pr.sc_wshort_row >> (8 * l)) & 0xff);
            cmp("trn_sc_wlong_row" + ln, lng, (pr.sc_wlong_row >> (8 * l)) & 0xff);
            for (int s = 0; s < SLOTS; s++) {
                std::string sl = ln + " slot " + std::to_string(s);
                for (int d = 0; d < 2; d++)
                    cmp("trn_sc_bias_wdata" + sl + " dir " + std::to_string(d), (uint64_t)(sc_bias_[bias][s][d] & 0x3f),
                        (pr.sc_bias_wdata >> (24 * l + 12 * s + 6 * d)) & 0x3f);
                cmp("trn_sc_short_wdata" + sl, (uint64_t)(sc_short_[shrt][s] & 0x3f),
                    (pr.sc_short_wdata >> (12 * l + 6 * s)) & 0x3f);
                cmp("trn_sc_long_wdata" + sl, (uint64_t)(sc_long_[lng][s] & 0x3f),
                    (pr.sc_long_wdata >> (12 * l + 6 * s)) & 0x3f);
            }
        }
        cmp("trn_sc_theta_we", j.sc_work, pr.sc_theta_we);
        if (j.sc_work) {
            cmp("trn_sc_theta", sc_theta_, pr.sc_theta);
            cmp("trn_sc_tc", (uint64_t)(sc_tcount_ & 0x3f), pr.sc_tc);
        }
    }
    if (j.sc_work) {
        stats_.sc_jobs++;
        if (!j.status_work && !j.weight_work && !j.loop_work) stats_.sc_only_jobs++;
    }

    if (pr.have_writes && !failed_) {
        uint32_t bst_we = 0, w2_we = 0;
        for (int l = 0; l < j.lanes; l++) {
            if (j.lane[l].status_work) bst_we |= 1u << l;
            if (j.lane[l].weight_work) w2_we |= 1u << l;
        }
        cmp("trn_bfn_bst_we", bst_we, (uint64_t)pr.bst_we);
        for (int l = 0; l < j.lanes; l++) {
            if (!((bst_we >> l) & 1)) continue;
            std::string ln = " lane " + std::to_string(l);
            cmp("trn_bfn_bst_wrow" + ln, bst_rows[l], (pr.bst_wrow >> (8 * l)) & 0xff);
            cmp("trn_bfn_bst_wmask" + ln, bst_masks[l], (pr.bst_wmask >> (32 * l)) & 0xffffffffu);
            cmp("trn_bfn_bst_wdata (masked)" + ln, bst_[bst_rows[l]] & bst_masks[l],
                (pr.bst_wdata >> (32 * l)) & bst_masks[l]);
        }
        cmp("trn_bfn_w2d_we", w2_we, (uint64_t)pr.w2d_we);
        for (int l = 0; l < j.lanes; l++) {
            if (!((w2_we >> l) & 1)) continue;
            std::string ln = " lane " + std::to_string(l);
            cmp("trn_bfn_w2d_wrow" + ln, w2_rows[l], (pr.w2d_wrow >> (8 * l)) & 0xff);
            for (int s = 0; s < SLOTS; s++)
                for (int t = 0; t < W2D_TERMS; t++)
                    cmp("trn_bfn_w2d_wdata" + ln + " slot " + std::to_string(s) + " term " + std::to_string(t),
                        (uint64_t)(w2d_[w2_rows[l]][s][t] & 0x7f), pr.w2d_wdata.get(168 * l + 84 * s + 7 * t, 7));
        }

        // One word per bank, masked to the rows of the blocks that train
        uint64_t we1 = 0;
        uint32_t row_mask = 0;
        for (int l = 0; l < j.lanes; l++)
            if (j.lane[l].weight_work) row_mask |= 1u << w1d_lane(j.lane[l].e.blk.pc);
        for (int d = 0; d < RS_DEPTH; d++)
            if (j.weight_work && j.rs_valid[d]) we1 |= 1ull << d;
        cmp("trn_bfn_w1d_we", we1, pr.w1d_we);
        for (int d = 0; d < RS_DEPTH; d++) {
            if (!((we1 >> d) & 1)) continue;
            std::string bank = " bank " + std::to_string(d + 1);
            uint32_t word = w1d_word(j.rows[d]);
            cmp("trn_bfn_w1d_wword" + bank, word, pr.w1d_wword.get(6 * d, 6));
            cmp("trn_bfn_w1d_wmask" + bank, row_mask, pr.w1d_wmask.get(4 * d, 4));
            for (int r = 0; r < 4; r++) {
                if (!((row_mask >> r) & 1)) continue;
                for (int s = 0; s < SLOTS; s++)
                    cmp("trn_bfn_w1d_wdata" + bank + " row " + std::to_string(r) + " slot " + std::to_string(s),
                        (uint64_t)(w1d_[d][(word << 2) | (uint32_t)r][s] & 0x7f),
                        pr.w1d_wdata.get(56 * d + 14 * r + 7 * s, 7));
            }
        }
        cmp("trn_bfn_theta_we", j.weight_work, pr.theta_we);
        if (j.weight_work) {
            cmp("trn_bfn_theta", theta_, pr.theta);
            cmp("trn_bfn_tc", (uint64_t)(tcount_ & 0x3f), pr.tc);
        }
    }
    for (int l = 0; l < j.lanes; l++) {
        if (j.lane[l].status_work) wrote_bst_.push_back(bst_rows[l]);
        if (j.lane[l].weight_work) wrote_w2d_.push_back(w2_rows[l]);
        if (j.lane[l].sc_work) {
            uint32_t bias, shrt, lng;
            sc_rows(j, l, bias, shrt, lng);
            for (uint32_t t : {bias, 256 + shrt, 512 + lng}) wrote_sc_.push_back(t);
        }
    }
    j.committed = true;
    j.commit_cycle = cyc_;
    stats_.jobs_committed++;

    // Repeats in lane order, A's own write included
    for (int l = 0; l < j.lanes; l++)
        if (j.lane[l].btb_write && skip_btb_write(j.lane[l])) j.lane[l].btb_write = false;
    if (!j.writes_pending()) jobs_.erase(it);
}

// A BTB write that repeats the last one committed before it, as the write
// port would carry them, is skipped at its commit
bool Model::skip_btb_write(JobLane& j) {
    BtbWriteRecord r;
    r.valid = true;
    r.set = j.btb_set;
    r.way = (uint32_t)j.btb_way;
    r.valid_ways = (uint32_t)j.btb_vld;
    r.alloc = !j.btb_hit;
    r.pc = j.e.blk.pc;
    r.s1_new = j.s1.typ != BR_NONE && !j.s1.keep_raw;
    r.s1_target = r.s1_new ? j.s1.target : 0;
    JobLane port = j;
    if (r.s1_new) {
        port.s1.keep_raw = true;
        port.s1.raw = 0;
        port.s1.far = false;
    }
    r.entry = encode_btb(port);
    bool skip = r.same(last_btb_write_) && !(r.alloc && r.valid_ways == 0xf);
    last_btb_write_ = r;
    if (skip) {
        stats_.btb_skips++;
        log("BTB write of pc " + hex64(j.e.blk.pc << 1) + " skipped as a repeat");
    }
    return skip;
}

// Writes leave in commit order and, within a job, in lane order
void Model::apply_btb_write(const Probe& pr) {
    Job* job = nullptr;
    int lane = -1;
    for (Job& x : jobs_) {
        if (!x.writes_pending()) continue;
        job = &x;
        for (int l = 0; l < x.lanes && lane < 0; l++)
            if (x.lane[l].btb_write && !x.lane[l].btb_done) lane = l;
        break;
    }
    if (job && lane < 0)
        return fail("BTB write", "trn_btb_valid", "0 (writes of job " + std::to_string(job->serial) + " still pending)", "1");
    if (!job || !job->committed) return fail("BTB write", "trn_btb_valid", "0 (no committed job)", "1");
    if (job->commit_cycle == cyc_) return fail("BTB write", "trn_btb_valid", "0 (cycle of the job's commit)", "1");
    JobLane& j = job->lane[lane];
    bool s1_new = j.s1.typ != BR_NONE && !j.s1.keep_raw;
    uint64_t raw = encode_btb(j);
    if (pr.have_writes) {
        std::string ev = "BTB write (block pc " + hex64(j.e.blk.pc << 1) + ", job lane " + std::to_string(lane) + ")";
        auto cmp = [&](const std::string& name, uint64_t exp, uint64_t seen) {
            if (!failed_ && exp != seen) fail(ev, name, hex64(exp), hex64(seen));
        };
        cmp("trn_btb_set", j.btb_set, pr.btb_set);
        cmp("trn_btb_alloc", !j.btb_hit, pr.btb_alloc);
        if (j.btb_hit) cmp("trn_btb_way", (uint64_t)j.btb_way, pr.btb_way);
        else cmp("trn_btb_valid_ways", (uint64_t)j.btb_vld, pr.btb_valid_ways);
        cmp("trn_btb_pc", j.e.blk.pc, pr.btb_pc);
        cmp("trn_btb_s1_new", s1_new, pr.btb_s1_new);
        uint64_t mask = ~0ull;
        if (s1_new && pr.btb_s1_new) {
            mask &= ~(((1ull << 21) - 1) << BE_S1FAR_BIT);
            cmp("trn_btb_s1_target", j.s1.target, pr.btb_s1_target);
        }
        cmp("trn_btb_entry", raw & mask, pr.btb_entry & mask);
    }
    int way = j.btb_way;
    if (!j.btb_hit) {
        way = -1;
        for (int w = 0; w < BTB_WAYS; w++)
            if (!((j.btb_vld >> w) & 1)) {
                way = w;
                break;
            }
        if (way < 0) way = (int)(lfsr_ & 3);
        lfsr_ = lfsr_step(lfsr_);
    }
    btb_[j.btb_set][way] = raw;
    wrote_btb_set_ = (int)j.btb_set;
    log("job " + std::to_string(job->serial) + " BTB write set " + std::to_string(j.btb_set) + " way " +
        std::to_string(way) + " " + hex64(raw));
    j.btb_done = true;
    stats_.btb_writes++;
    if (!job->writes_pending()) {
        uint64_t serial = job->serial;
        jobs_.erase(std::find_if(jobs_.begin(), jobs_.end(), [&](const Job& x) { return x.serial == serial; }));
    }
}

void Model::apply_ind_write(const Probe& pr) {
    Job* job = nullptr;
    int lane = -1;
    for (Job& x : jobs_) {
        if (!x.writes_pending()) continue;
        job = &x;
        for (int l = 0; l < x.lanes && lane < 0; l++)
            if (x.lane[l].ind_write && !x.lane[l].ind_done) lane = l;
        break;
    }
    if (job && lane < 0)
        return fail("indirect write", "trn_ind_valid",
                    "0 (writes of job " + std::to_string(job->serial) + " still pending)", "1");
    if (!job || !job->committed)
        return fail("indirect write", "trn_ind_valid", "0 (no committed job with an indirect write)", "1");
    if (job->commit_cycle == cyc_) return fail("indirect write", "trn_ind_valid", "0 (cycle of the job's commit)", "1");
    JobLane& j = job->lane[lane];
    if (pr.have_writes) {
        std::string ev = "indirect write (block pc " + hex64(j.e.blk.pc << 1) + ", job lane " + std::to_string(lane) + ")";
        if (pr.ind_idx != j.ind_index) return fail(ev, "trn_ind_idx", hex64(j.ind_index), hex64(pr.ind_idx));
        if (pr.ind_entry != j.ind_entry) return fail(ev, "trn_ind_entry", hex64(j.ind_entry), hex64(pr.ind_entry));
    }
    ind_[j.ind_index] = j.ind_entry;
    wrote_ind_idx_ = (int)j.ind_index;
    log("job " + std::to_string(job->serial) + " indirect write idx " + std::to_string(j.ind_index) + " " +
        hex64(j.ind_entry));
    j.ind_done = true;
    stats_.ind_writes++;
    if (!job->writes_pending()) {
        uint64_t serial = job->serial;
        jobs_.erase(std::find_if(jobs_.begin(), jobs_.end(), [&](const Job& x) { return x.serial == serial; }));
    }
}

// A port offers the pending write of the oldest job with writes, from the
// cycle after that job's commit
void Model::count_write_waits(const Probe& pr) {
    bool offered[2] = {false, false};
    for (const Job& x : jobs_) {
        if (!x.writes_pending()) continue;
        if (x.committed && x.commit_cycle < cyc_)
            for (int l = 0; l < x.lanes; l++) {
                offered[0] |= x.lane[l].btb_write && !x.lane[l].btb_done;
                offered[1] |= x.lane[l].ind_write && !x.lane[l].ind_done;
            }
        break;
    }
    bool taken[2] = {pr.trn_btb_write, pr.trn_ind_write};
    for (int p = 0; p < 2; p++) {
        if (taken[p]) write_wait_[p] = 0;
        else if (offered[p]) write_wait_[p] = std::min(write_wait_[p] + 1, 8);
    }
}

// =============================================================================
// Training reads
// =============================================================================
// The window is the oldest two uncommitted jobs at the start of the cycle.
// Each port serves A while A still needs it, else B.
void Model::grant_reads(const Probe& pr) {
    std::array<Job*, 2> window{nullptr, nullptr};
    int n = 0;
    for (Job& j : jobs_) {
        if (j.committed) continue;
        window[n++] = &j;
        if (n == 2) break;
    }
    Job* g0 = nullptr;
    Job* g1 = nullptr;
    bool p1_reads = p1_ && pair_weight_read(*p1_);
    for (Job* j : window) {
        if (!j) continue;
        if (!g0 && j->status_work && !j->rd0_granted) g0 = j;
        if (!g1 && (j->weight_work || j->sc_work) && !j->rd1_granted) g1 = j;
    }

    // A P0 read of the other half leaves the status read free
    bool p0_reads = false;
    if (g0 && !pr.p0_blank && level_ != LVL_BASE)
        for (int l = 0; l < LANES; l++) {
            if (!((pr.p0_valid >> l) & 1)) continue;
            for (int k = 0; k < g0->lanes; k++)
                if (g0->lane[k].status_work && half_of(g0->lane[k].e.blk.pc) == half_of(pr.p0_pc[l])) p0_reads = true;
        }
    if (p0_reads || sweep_) g0 = nullptr;
    if (p1_reads || sweep_) g1 = nullptr;

    if (pr.have_grants) {
        std::string ev = "training reads";
        if (pr.wread_p1 != p1_reads)
            return fail("P1" + std::string(p1_ ? " pc " + hex64(p1_->blk[0].pc << 1) : ""), "bfn_wread_p1",
                        std::to_string(p1_reads), std::to_string(pr.wread_p1));
        auto busy = [](bool reads, const char* what) { return std::string(reads ? what : "no job waits"); };
        if (pr.rd0_grant != (g0 != nullptr))
            return fail(ev, "bfn_rd0_grant",
                        g0 ? "1 (status row of job " + std::to_string(g0->serial) + ")"
                           : "0 (" + busy(p0_reads, "P0 block reads the job's status half") + ")",
                        std::to_string(pr.rd0_grant));
        if (pr.rd1_grant != (g1 != nullptr))
            return fail(ev, "bfn_rd1_grant",
                        g1 ? "1 (weight rows of job " + std::to_string(g1->serial) + ")"
                           : "0 (" + busy(p1_reads, "P1 block reads its weights") + ")",
                        std::to_string(pr.rd1_grant));

        // The SC rows go with the grant of the P1 read port
        if (g1 && pr.have_sc) {
            int lanes = 0;
            for (int l = 0; l < g1->lanes; l++)
                if (g1->lane[l].sc_work) lanes |= 1 << l;
            std::string job = "training read of job " + std::to_string(g1->serial);
            if (pr.sc_rvalid != lanes)
                return fail(job, "trn_sc_rvalid", std::to_string(lanes), std::to_string(pr.sc_rvalid));
            for (int l = 0; l < g1->lanes; l++) {
                if (!((lanes >> l) & 1)) continue;
                uint32_t bias, shrt, lng;
                sc_rows(*g1, l, bias, shrt, lng);
                std::string ln = " lane " + std::to_string(l);
                if (((pr.sc_bias_row >> (8 * l)) & 0xff) != bias)
                    return fail(job, "trn_sc_bias_row" + ln, hex64(bias), hex64((pr.sc_bias_row >> (8 * l)) & 0xff));
                if (((pr.sc_short_row >> (8 * l)) & 0xff) != shrt)
                    return fail(job, "trn_sc_short_row" + ln, hex64(shrt), hex64((pr.sc_short_row >> (8 * l)) & 0xff));
                if (((pr.sc_long_row >> (8 * l)) & 0xff) != lng)
                    return fail(job, "trn_sc_long_row" + ln, hex64(lng), hex64((pr.sc_long_row >> (8 * l)) & 0xff));
            }
        }
    }
    if (p1_reads) stats_.weight_reads++;
    if (g0) {
        g0->rd0_granted = true;
        g0->rd0_cycle = cyc_;
        stats_.rd0_grants++;
        log("job " + std::to_string(g0->serial) + " status read granted");
    }
    if (g1) {
        g1->rd1_granted = true;
        g1->rd1_cycle = cyc_;
        stats_.rd1_grants++;
        log("job " + std::to_string(g1->serial) + " weight read granted");
    }
}

// =============================================================================
// State, fetch, APB and PMU checks
// =============================================================================
void Model::check_state(const Probe& pr) {
    for (int h = 0; h < HARTS && !failed_; h++) {
        std::string hs = "hart " + std::to_string(h);
        Hist seen;
        seen.unpack(pr.hist_rep, h * HST_W);
        if (!(seen == rep_[h])) return fail("state " + hs, "hist_rep_q", rep_[h].describe(), seen.describe());
        for (int e = 0; e < LOOP_ENTRIES; e++) {
            uint64_t v = pr.rep_cnt.get((h * LOOP_ENTRIES + e) * 10, 10);
            if (v != rep_cnt_[h][e])
                return fail("state " + hs, "hist_rep_cnt_q[" + std::to_string(e) + "]", std::to_string(rep_cnt_[h][e]),
                            std::to_string(v));
        }
        if (cyc_ >= repair_until_[h]) {
            seen.unpack(pr.hist_final, h * HST_W);
            if (!(seen == final_[h])) return fail("state " + hs, "hist_final_q", final_[h].describe(), seen.describe());
            seen.unpack(pr.hist_spec, h * HST_W);
            if (!(seen == spec_[h])) return fail("state " + hs, "hist_spec_q", spec_[h].describe(), seen.describe());
            for (int e = 0; e < LOOP_ENTRIES; e++) {
                uint64_t v = pr.final_cnt.get((h * LOOP_ENTRIES + e) * 10, 10);
                if (v != final_cnt_[h][e])
                    return fail("state " + hs, "hist_final_cnt_q[" + std::to_string(e) + "]",
                                std::to_string(final_cnt_[h][e]), std::to_string(v));
            }
        }
        uint64_t ptr = pr.ras_ptr.get(h * 5, 5);
        if (ptr != ras_ptr_[h]) return fail("state " + hs, "ras_ptr_q", std::to_string(ras_ptr_[h]), std::to_string(ptr));
        for (int i = 0; i < RAS_DEPTH; i++) {
            uint64_t v = pr.ras_stack.get((h * RAS_DEPTH + i) * PC_W, PC_W);
            if (v != ras_[h][i])
                return fail("state " + hs, "ras_stack_q[" + std::to_string(i) + "]", hex64(ras_[h][i] << 1),
                            hex64(v << 1));
        }
        stats_.checks++;
    }
}

// Lane 0 offers the hart's oldest unfetched entry, lane 1 the one after it
void Model::check_fetch(const PortIn& in, const Probe& pr) {
    if (!pr.fetch_valid) return;
    int h = pr.fetch_hart;
    std::string ev = "fetch hart " + std::to_string(h) + " idx " + std::to_string(pr.fetch_idx[0]);
    if (!(pr.fetch_valid & 1)) return fail(ev, "fetch_valid_o", "lane 1 only with lane 0", "lane 1 alone");

    std::array<int, LANES> want{-1, -1};
    int n = 0;
    for (int i = 0; i < count_[h] && n < LANES; i++) {
        int idx = (head_[h] - half_base(h) + i) % half_size() + half_base(h);
        if (!ftq_[idx].fetched) want[n++] = idx;
    }
    bool accepted[LANES] = {false, false};
    for (int l = 0; l < LANES && !failed_; l++) {
        if (!((pr.fetch_valid >> l) & 1)) continue;
        std::string lane = "[lane " + std::to_string(l) + "]";
        if (want[l] < 0) return fail(ev, "fetch_valid_o" + lane, "0 (nothing to fetch)", "1");
        if (pr.fetch_idx[l] != want[l])
            return fail(ev, "fetch_ftq_idx_o" + lane, std::to_string(want[l]), std::to_string(pr.fetch_idx[l]));
        FtqEntry& e = ftq_[want[l]];
        const Block& b = e.blk;
        auto cmp = [&](const std::string& name, uint64_t exp, uint64_t seen) {
            if (!failed_ && exp != seen) fail(ev, name + lane, hex64(exp), hex64(seen));
        };
        // A request keeps the role it was loaded with, a cycle ahead
        if (!e.shown_cycle) e.shown_cycle = cyc_;
        int role = e.alone_cycle && e.shown_cycle <= e.alone_cycle + 1 ? ROLE_FIRST : e.role;
        cmp("fetch_role_o", (uint64_t)role, (uint64_t)pr.fetch_role[l]);
        cmp("fetch_pc_o", b.pc << 1, pr.fetch_pc[l]);
        cmp("fetch_next_pc_o", e.next << 1, pr.fetch_next[l]);
        cmp("fetch_end_o", (uint64_t)b.end, (uint64_t)pr.fetch_end[l]);
        cmp("fetch_cross_o", b.cross, pr.fetch_cross[l]);
        int sv = 0, st = 0;
        for (int s = 0; s < SLOTS; s++) {
            bool r = !b.blank && b.slot[s].valid && e.reach[s];
            if (r) {
                sv |= 1 << s;
                if (e.taken[s]) st |= 1 << s;
                cmp("fetch_slot_offset_o slot " + std::to_string(s), (uint64_t)b.slot[s].off,
                    (uint64_t)((pr.fetch_slot_offset >> (8 * l + 4 * s)) & 0xf));
            }
        }
        int seen_valid = (pr.fetch_slot_valid >> (2 * l)) & 3, seen_taken = (pr.fetch_slot_taken >> (2 * l)) & 3;
        cmp("fetch_slot_valid_o", (uint64_t)sv, (uint64_t)seen_valid);
        cmp("fetch_slot_taken_o", (uint64_t)st, (uint64_t)(seen_taken & seen_valid));
        accepted[l] = !((in.fetch_stall >> l) & 1) && (l == 0 || accepted[0]);
    }
    for (int l = 0; l < LANES; l++) {
        if (!accepted[l] || failed_) continue;
        ftq_[want[l]].fetched = true;
        stats_.fetches++;
    }
    if (accepted[0]) {
        pmu_expect_ |= 1u << EV_FETCH;
        if (window_[h].open && window_[h].accept_cycle < cyc_) window_[h].open = false;
    }
}

bool Model::drain_condition() const {
    for (int h = 0; h < HARTS; h++) {
        for (int i = 0; i < count_[h]; i++) {
            int idx = (head_[h] - half_base(h) + i) % half_size() + half_base(h);
            if (!ftq_[idx].blk.blank) return false;
        }
        if (park_[h] && !park_[h]->blank) return false;
    }
    if (p1_ && !p1_->blank) return false;
    if (p2_ && !p2_->blank) return false;
    if (p3_ && !p3_->blank) return false;
    for (int h = 0; h < HARTS; h++)
        if (held_part_[h].valid || orphan_[h]) return false;
    return !skid_ && jobs_.empty() && arrivals_.empty();
}

void Model::apply_settings() {
    if (level_ != req_level_ || keyed_ != req_keyed_ || key_[0] != req_key_[0] || key_[1] != req_key_[1] ||
        sc_en_ != req_sc_en_)
        epoch_++;
    if (sc_en_ != req_sc_en_) stats_.sc_en_changes++;
    sc_en_ = req_sc_en_;
    level_ = req_level_;
    keyed_ = req_keyed_;
    key_[0] = req_key_[0];
    key_[1] = req_key_[1];
}

// A drain that meets a hart-mode hold issues no pair, so its end cannot be
// read from the first non-blank issue. It ends at its condition, the new
// settings apply and a re-initialize starts its sweep, and the hart mode
// applies after it. The design may end the drain a few cycles later, which
// no port shows before the flush-alls that restart the harts.
void Model::end_drain_in_hold() {
    if (!drain_ || !hart_change_pending_ || !drain_condition()) return;
    apply_settings();
    if (reinit_pending_) {
        clear_tables_for_sweep();
        l0_start_ = l0_;
        stats_.ind_swept_zero_sweep.push_back(0);
        stats_.mode_sweeps++;
        sweep_ = true;
        sweep_end_min_ = cyc_ + SWEEP_ROWS;
        log("drain ended in the hart-mode hold, sweep started");
    }
    reinit_pending_ = false;
    drain_ = false;
    drain_end_cycle_ = cyc_;
}

// The hart mode changes once both FTQ halves, the pipeline and the park
// registers are empty. The halves then start at their base entries.
void Model::apply_hart_mode(bool p0_issue, bool status_new) {
    if (!hart_change_pending_ || drain_) return;
    for (int h = 0; h < HARTS; h++)
        if (count_[h] || park_[h]) {
            hart_cond_cycle_ = 0;
            return;
        }
    // Blocks killed in this cycle no longer count
    auto live = [](const std::optional<Pair>& b) { return b && !b->killed; };
    if (live(p1_) || live(p2_) || live(p3_) || !jobs_.empty() || !arrivals_.empty()) {
        hart_cond_cycle_ = 0;
        return;
    }
    if (!hart_cond_cycle_) hart_cond_cycle_ = cyc_;
    // The design applies the change two or three cycles after the condition.
    // The first P0 issue or STATUS read of the new mode inside the window
    // marks it, else the window's end. No hart issues after the change
    // before its flush-all, so the STATUS polls that software makes before
    // that flush-all place the change ahead of it.
    uint64_t waited = cyc_ - hart_cond_cycle_;
    bool seen = p0_issue || status_new;
    if (waited < (uint64_t)hart_apply_min || (waited < (uint64_t)hart_apply_max && !seen)) return;
    log("hart mode change " + std::to_string(waited) + " cycles after its condition");
    if (p0_issue) stats_.hart_apply_delays |= 1ull << std::min<uint64_t>(waited, 63);
    if (req_two_hart_ != two_hart_) epoch_++;
    two_hart_ = req_two_hart_;
    hart_change_pending_ = false;
    hart_apply_cycle_ = cyc_;
    hart_cond_cycle_ = 0;
    for (int h = 0; h < HARTS; h++) head_[h] = tail_[h] = half_base(h);

    // Only a redirect taken in this cycle keeps its hart's PC
    for (int h = 0; h < HARTS; h++)
        if (!accepted_[h]) pc_valid_[h] = false;
    log(std::string("hart mode applied: ") + (two_hart_ ? "two harts" : "one hart"));
}

void Model::process_apb(const PortIn& in, const Probe& pr, uint32_t theta_start, uint64_t dropped_start) {
    if (!(in.psel && in.penable)) return;
    std::string ev = "APB " + std::string(in.pwrite ? "write " : "read ") + hexw(in.paddr, 3);
    if (!pr.ready) {
        if (pr.pready) fail(ev, "pready_o", "0 (not ready)", "1");
        return;
    }
    if (!pr.pready) return fail(ev, "pready_o", "1", "0");

    uint32_t a = in.paddr & 0xfff;
    bool mapped = a == 0x000 || a == 0x004 || a == 0x008 || a == 0x00C || a == 0x010 || a == 0x014 || a == 0x018 ||
                  a == 0x01C;
    auto merge = [&](uint32_t old) {
        uint32_t v = old;
        for (int i = 0; i < 4; i++)
            if ((in.pstrb >> i) & 1) v = (v & ~(0xffu << (8 * i))) | (in.pwdata & (0xffu << (8 * i)));
        return v;
    };
    uint32_t ctrl = (uint32_t)req_level_ | ((uint32_t)req_two_hart_ << 4) | ((uint32_t)req_keyed_ << 8) |
                    ((uint32_t)req_sc_en_ << 12);

    if (!in.pwrite) {
        if (pr.pslverr != !mapped) return fail(ev, "pslverr_o", std::to_string(!mapped), std::to_string(pr.pslverr));
        if (!mapped) return;
        uint32_t exp = 0;
        bool check = true;
        switch (a) {
        case 0x000: exp = ID_VALUE; break;
        case 0x004: exp = ctrl; break;
        case 0x008: {
            exp = ((uint32_t)level_ << 2) | ((uint32_t)two_hart_ << 4) | ((uint32_t)keyed_ << 5) |
                  ((uint32_t)sc_en_ << 6) | (1u << 8);
            exp |= (drain_ ? 1u : 0u) | (sweep_ ? 2u : 0u);
            check = !drain_ && !sweep_ && cyc_ > drain_end_cycle_ + 4 && cyc_ > drain_start_ + 4 &&
                    !hart_change_pending_ && cyc_ > hart_apply_cycle_ + 4;
            break;
        }
        case 0x00C:
        case 0x010: exp = 0; break;
        case 0x014: exp = theta_start; break;
        case 0x018: exp = (uint32_t)std::min<uint64_t>(dropped_start, 0xffffffffu); break;
        case 0x01C: exp = sc_theta_start_; break;
        }
        if (check && pr.prdata != exp) fail(ev, "prdata_o", hexw(exp, 8), hexw(pr.prdata, 8));
        return;
    }

    // Writes
    bool err = !mapped || !(in.pprot & 1) || a == 0x000 || a == 0x008 || a == 0x014 || a == 0x018 || a == 0x01C;
    uint32_t v = 0;
    if (!err && a == 0x004) {
        v = merge(ctrl);
        if ((in.pstrb & 1) && (v & 3) == 3) err = true;
    }
    if (pr.pslverr != err) return fail(ev, "pslverr_o", std::to_string(err), std::to_string(pr.pslverr));
    if (err) return;
    bool start_drain = false;
    if (a == 0x004) {
        int lvl = (int)(v & 3);
        bool th = (v >> 4) & 1, kd = (v >> 8) & 1, reinit = (v >> 16) & 1, sc = (v >> 12) & 1;
        if (lvl != req_level_ || kd != req_keyed_ || sc != req_sc_en_) start_drain = true;
        req_sc_en_ = sc;
        if (reinit) {
            start_drain = true;
            reinit_pending_ = true;
        }
        if (th != req_two_hart_) hart_change_pending_ = true;
        req_level_ = lvl;
        req_keyed_ = kd;
        req_two_hart_ = th;
    } else if (a == 0x00C || a == 0x010) {
        int h = a == 0x00C ? 0 : 1;
        uint32_t k = merge(req_key_[h]);
        if (k != req_key_[h]) start_drain = true;
        req_key_[h] = k;
    }
    if (start_drain && !drain_) {
        drain_ = true;
        drain_start_ = cyc_;
    } else if (start_drain) {
        drain_start_ = std::max<uint64_t>(drain_start_, 0);
    }
}

void Model::check_pmu(const Probe& pr) {
    uint32_t mask = pmu_checked_mask_;
    if (const char* m = std::getenv("AKB_PMU_MASK")) mask &= (uint32_t)std::strtoul(m, nullptr, 0);
    uint32_t seen = pr.pmu & mask, exp = pmu_prev_ & mask;
    if (seen != exp) fail("PMU events", "pmu_event_o", hexw(exp, 7), hexw(seen, 7));
}

// =============================================================================
// P0 eligibility
// =============================================================================
bool Model::eligible(int h, bool ignore_train) const {
    if (h == 1 && !two_hart_) return false;
    if (!pc_valid_[h] || hart_change_pending_) return false;
    if (accepted_[h]) return false;
    // Issue may start in the cycle of the last replay step
    if (cyc_ + 1 < repair_until_[h]) return false;
    if (park_start_[h]) return false;
    if (park_start_[1 - h] && count_start_[1 - h] < half_size()) return false;
    if (!credit_a(h, first_after_redirect_[h])) return false;
    if (!ignore_train && train_blocked_) return false;
    return true;
}

// L0 pair of a block: C is its L0 next PC and, with a valid after-next PC in
// the other half, D
static Candidate l0_pair(const Block& b) {
    Candidate n{b.p0_next, 0, false, BOUT_L0};
    if (b.l0e.an_valid) {
        if (half_of(b.l0e.an_pc) != half_of(n.a)) {
            n.b = b.l0e.an_pc;
            n.b_valid = true;
        } else {
            n.cause = BOUT_HALF;
        }
    }
    return n;
}

// A that leaves B's path takes its own L0 pair. Otherwise the key block, B
// when the pair has one, gives the L0 pair or the sequential pair.
Candidate Model::next_candidate(const Pair& pair) const {
    const Block& a = pair.blk[0];
    const Block& key = pair.blk[pair.last()];
    if (!pair.blank && pair.valid[1] && a.l0hit && a.p0_next != pair.blk[1].pc) return l0_pair(a);
    if (!pair.blank && key.l0hit) return l0_pair(key);
    uint64_t s = seq_next(key.pc);
    return Candidate{s, seq_next(s), true, BOUT_CREDIT};
}

// Check 1 discards B when A leaves it, so A becomes the last valid block.
// Check 2 overrides at the last valid block when its P1 next PC is not the A
// that P0 loaded after the pair.
void Model::p1_checks(const Pair& pair, bool& disc_b, int& at) {
    disc_b = false;
    at = -1;
    if (pair.blank) return;
    int last = pair.last();
    if (pair.valid[1] && pair.blk[0].p1_next != pair.blk[1].pc) {
        disc_b = true;
        last = 0;
    }
    if (pair.blk[last].p1_next != pair.loaded_a) at = last;
}

// =============================================================================
// One cycle
// =============================================================================
bool Model::cycle(const PortIn& in, const Probe& pr) {
    if (failed_) return false;
    cyc_++;
    redirect_events.clear();
    orphan_jobs.clear();

    // Reset
    if (!in.rst_n) {
        do_reset();
        reset_cycles_++;
        if (pr.ready)
            fail("reset (cycle " + std::to_string(reset_cycles_) + " with rst_n low)", "ready_o", "0", "1");
        return !failed_;
    }
    reset_cycles_ = 0;
    if (in_reset_) {
        reset_release_++;
        if (!pr.ready) {
            if (reset_release_ > 4) fail("reset release", "ready_o", "1 within 4 cycles", "0");
            prev_in_ = PortIn{};
            return !failed_;
        }
        if (reset_release_ < 2) fail("reset release", "ready_o", "0 for two cycles", "1");
        in_reset_ = false;
        log("ready after " + std::to_string(reset_release_) + " cycles");
        ready_ = true;
        ready_cycle_ = cyc_;
        sweep_ = true;
        sweep_end_min_ = cyc_ + SWEEP_ROWS - 1;
        stats_.ind_swept_zero_sweep.push_back(0);
        if (!ras_seeded_) {
            for (int h = 0; h < HARTS; h++)
                for (int i = 0; i < RAS_DEPTH; i++) ras_[h][i] = pr.ras_stack.get((h * RAS_DEPTH + i) * PC_W, PC_W);
            ras_seeded_ = true;
        }
        pmu_prev_ = 0;
    } else if (!pr.ready) {
        return fail("ready", "ready_o", "1", "0"), false;
    }

    if (verbose) {
        if (in.exe_valid)
            log("port exe hart " + std::to_string(in.exe_hart) + " idx " + std::to_string(in.exe_idx) + " off " +
                std::to_string(in.exe_off) + " type " + std::to_string(in.exe_type) + " taken " +
                std::to_string(in.exe_taken) + " next " + hex64(in.exe_next));
        if (in.dec_valid)
            log("port dec hart " + std::to_string(in.dec_hart) + " idx " + std::to_string(in.dec_idx) + " off " +
                std::to_string(in.dec_off) + " kind " + std::to_string(in.dec_kind) + " next " + hex64(in.dec_next));
        if (in.ret_valid)
            log("port retire hart " + std::to_string(in.ret_hart) + " lanes " + std::to_string(in.ret_valid) + " idx " +
                std::to_string(in.ret_idx[0]) + "/" + std::to_string(in.ret_idx[1]) + " outcome " +
                std::to_string(in.ret_outcome));
        if (pr.pmu) log("pmu " + hexw(pr.pmu, 4));
        if (pr.trn_commit || pr.bst_we || pr.w2d_we || pr.theta_we || pr.loop_valid || pr.w1d_we)
            log("training ports: theta " + std::to_string(pr.theta) + " tc " + std::to_string(pr.tc) + " commit " +
                std::to_string(pr.trn_commit) + " bst_we " + std::to_string(pr.bst_we) +
                " w2d_we " + std::to_string(pr.w2d_we) + " w1d_we " + hex64(pr.w1d_we) + " theta_we " +
                std::to_string(pr.theta_we) + " loop_valid " + std::to_string(pr.loop_valid));
        if (pr.fetch_valid)
            log("fetch hart " + std::to_string(pr.fetch_hart) + " lanes " + std::to_string(pr.fetch_valid) + " idx " +
                std::to_string(pr.fetch_idx[0]) + "/" + std::to_string(pr.fetch_idx[1]) + " pc " +
                hex64(pr.fetch_pc[0]) + "/" + hex64(pr.fetch_pc[1]) + " stall " + std::to_string(in.fetch_stall));
    }

    // Registered state and last cycle's events
    check_state(pr);
    check_pmu(pr);
    pmu_expect_ = 0;
    drop_expected_ = false;
    uint32_t theta_start = theta_;
    sc_theta_start_ = sc_theta_;
    uint64_t dropped_start = dropped_;
    for (int h = 0; h < HARTS; h++) {
        accepted_[h] = false;
        count_start_[h] = count_[h];
        inflight_start_[h] = held_inflight(h);
        park_start_[h] = park_[h].has_value();
        if (count_[h] == half_size() && (h == 0 || two_hart_)) pmu_expect_ |= 1u << EV_FTQ_FULL;
    }
    bool lvl_high = level_high();
    jobs_start_ = jobs_.size();
    std::array<Candidate, HARTS> pc_start = pcreg_;
    l0_start_ = l0_;

    // The L0 applies a commit one cycle after the commit bus, lane 0 first
    for (const Block& b : l0_pending_) l0_commit(b);
    l0_pending_.clear();
    check_fetch(in, pr);

    // Training writes of this cycle, seen by this cycle's reads
    wrote_bst_.clear();
    wrote_w2d_.clear();
    wrote_sc_.clear();
    wrote_loop_.clear();
    wrote_btb_set_ = wrote_ind_idx_ = -1;
    grant_reads(pr);
    apply_job_commit(pr);
    count_write_waits(pr);
    if (pr.trn_btb_write) apply_btb_write(pr);
    if (pr.trn_ind_write) apply_ind_write(pr);

    // A BTB write goes ahead only while no lane of a non-blank P0 pair,
    // killed or not, reads the write's half
    if (wrote_btb_set_ >= 0 && pr.p0_valid && !pr.p0_blank) {
        bool other = false;
        for (int l = 0; l < LANES; l++) {
            if (!((pr.p0_valid >> l) & 1)) continue;
            if ((int)((pr.p0_pc[l] >> 4) & 1) == (wrote_btb_set_ & 1))
                fail("BTB write set " + std::to_string(wrote_btb_set_), "trn_btb_valid",
                     "0 (P0 lane " + std::to_string(l) + " reads that half)", "1");
            else
                other = true;
        }
        if (other) stats_.meet_btb_half++;
    }

    // Decisions on the state at the start of the cycle, killed pairs included
    bool raw_p3 = false, raw_p1 = false, disc_p1 = false;
    int p3_at = -1, p1_at = -1;
    if (p3_) {
        Pair& pair = *p3_;
        for (int l = 0; l < LANES; l++) {
            if (!pair.valid[l]) continue;
            Block& b = pair.blk[l];
            if (pair.blank) {
                b.next = seq_next(b.pc);
                b.end = 15;
                b.cross = false;
                continue;
            }
            if (!b.loop_read) read_loop(b, l ? &pair.blk[0] : nullptr);
            decide_p3(b, (int)theta_start);
        }
        for (int l = 0; l < LANES && p3_at < 0; l++)
            if (pair.valid[l] && p3_fails(pair.blk[l])) p3_at = l;
        raw_p3 = p3_at >= 0;
    }
    if (p2_) {
        if (loop_read_stage == 2) read_loop(*p2_);
        read_p2(*p2_);
        sc_p2(*p2_, sc_theta_start_);

        // An indirect write goes ahead only while no P2 lane reads its RAM
        if (wrote_ind_idx_ >= 0) {
            bool other = false;
            for (int l = 0; l < LANES; l++) {
                const Block& b = p2_->blk[l];
                if (!p2_->valid[l] || !b.ind_read) continue;
                if ((b.ind_index & 1) == (uint32_t)(wrote_ind_idx_ & 1))
                    fail("indirect write idx " + std::to_string(wrote_ind_idx_), "trn_ind_valid",
                         "0 (P2 lane " + std::to_string(l) + " reads that RAM)", "1");
                else
                    other = true;
            }
            if (other) stats_.meet_ind_half++;
        }
    }
    if (p1_) {
        Pair& pair = *p1_;
        read_p1(pair);
        if (!pair.blank) {
            if (loop_read_stage == 1) read_loop(pair);
            p1_checks(pair, disc_p1, p1_at);
            raw_p1 = p1_at >= 0;
        }
    }
    auto where = [](const std::optional<Pair>& p, const char* stage) {
        return std::string(stage) + (p ? " pc " + hex64(p->blk[0].pc << 1) : std::string());
    };
    if (pr.p3_override != raw_p3)
        fail(where(p3_, "P3"), "pipe_p3_override", std::to_string(raw_p3), std::to_string(pr.p3_override));
    if (pr.p1_override != raw_p1)
        fail(where(p1_, "P1"), "pipe_p1_override", std::to_string(raw_p1), std::to_string(pr.p1_override));
    if (pr.p1_disc_b != disc_p1)
        fail(where(p1_, "P1"), "pipe_p1_disc_b", std::to_string(disc_p1), std::to_string(pr.p1_disc_b));

    // Redirects and retire registered last cycle
    for (int h = 0; h < HARTS; h++)
        if (pending_repair_[h].valid && pending_repair_[h].accept_cycle + 1 == cyc_) start_repair(h);
    // The hart repairs until the cycle before its last replay step, after the
    // repair length is known and before this cycle's redirects
    for (int h = 0; h < HARTS; h++) {
        repairing_[h] = cyc_ > last_redirect_cycle_[h] && cyc_ + 1 < repair_until_[h];
        if (repairing_[h]) pmu_expect_ |= 1u << EV_REPAIR_CYCLE;
    }
    retire_job_.reset();
    bool fa_first = false;
    if (prev_in_.exe_valid && prev_in_.exe_type == RD_FLUSH_ALL) {
        fa_first = prev_in_.ret_valid && prev_in_.ret_hart == prev_in_.exe_hart;
    }
    if (fa_first) {
        process_retire(prev_in_);
        process_redirects(prev_in_);
    } else {
        process_redirects(prev_in_);
        process_retire(prev_in_);
    }
    create_jobs();
    if (sweep_) {
        for (HeldPart& part : held_part_) part = HeldPart{};
        for (auto& o : orphan_) o.reset();
        skid_.reset();
        skid_behind_part_ = -1;
    }
    job_arrivals();
    if (pr.trn_drop != drop_expected_)
        fail("job creation", "trn_drop", std::to_string(drop_expected_), std::to_string(pr.trn_drop));

    // P3: A alone commits when A fails, both lanes otherwise
    std::array<bool, HARTS> kill_p0{};
    for (int h = 0; h < HARTS; h++) kill_p0[h] = accepted_[h];
    bool committed = false;
    int cmt_lanes = 0;
    if (p3_ && !p3_->killed) {
        Pair pair = *p3_;
        int h = pair.hart;
        int n = p3_at == 0 ? 1 : pair.lanes();
        if (raw_p3) {
            const Block& fb = pair.blk[p3_at];
            stats_.p3_overrides++;
            pmu_expect_ |= 1u << EV_P3_OVERRIDE;
            if (p3_at == 0 && pair.valid[1]) {
                stats_.b_disc_p3++;
                pmu_expect_ |= 1u << EV_B_DISC_P3;
            }
            pcreg_[h] = Candidate{fb.next, 0, false, BOUT_RESTART};
            if (p2_ && p2_->hart == h) p2_->killed = true;
            if (p1_ && p1_->hart == h) p1_->killed = true;
            kill_p0[h] = true;
            Hist hs = final_[h];
            for (int l = 0; l <= p3_at; l++) {
                std::array<UpdateSlot, SLOTS> u;
                block_update_slots(pair.blk[l], true, u);
                for (auto& x : u) hist_update(hs, nullptr, x);
            }
            spec_[h] = hs;
            if (ras_fix_on_p3) {
                ras_restore(h, fb.rptr, fb.rtop);
                ras_final_op(h, fb);
            }
        }
        if (count_start_[h] + n > half_size()) {
            if (!pair.first_after_redirect || n != 1)
                fail("P3 hart " + std::to_string(h), "FTQ credit", "free entries for a pair that is not a restart",
                     std::to_string(half_size() - count_start_[h]) + " free for " + std::to_string(n));
            park_[h] = pair.blk[0];
            if (raw_p3) {
                stats_.park_p3++;
                log("restart block of hart " + std::to_string(h) + " parked with a P3 override");
            }
        } else {
            for (int l = 0; l < n; l++) {
                int role = n == 2 ? (l ? ROLE_SECOND : ROLE_FIRST) : ROLE_ALONE;
                commit_block(pair.blk[l], l, role, pr);
            }
            committed = true;
            cmt_lanes = n == 2 ? 3 : 1;
        }
    }
    bool p3_committed = committed;
    for (int h = 0; h < HARTS && !failed_; h++) {
        if (!(park_start_[h] && park_[h] && count_start_[h] < half_size())) continue;
        if (p3_committed && p3_ && p3_->hart != h) {
            stats_.park_wait++;
            log("parked block of hart " + std::to_string(h) + " waits for the P3 commit");
        }
        if (committed) continue;
        Block b = *park_[h];
        park_[h].reset();
        commit_block(b, 0, ROLE_ALONE, pr);
        committed = true;
        cmt_lanes = 1;
    }
    if (!failed_ && pr.cmt_valid != cmt_lanes)
        fail("commit bus", "pipe_cmt_valid", std::to_string(cmt_lanes), std::to_string(pr.cmt_valid));
    if (!failed_ && cmt_lanes != 3) {
        Bits zero_entry(CE_W), zero_target(2 * PC_W);
        for (int i = 0; i < CE_W; i += 32) zero_entry.set(i, std::min(32, CE_W - i), pr.cmt_entry.get(CE_W + i, 32));
        for (int i = 0; i < 2 * PC_W; i += 32)
            zero_target.set(i, std::min(32, 2 * PC_W - i), pr.cmt_target.get(2 * PC_W + i, 32));
        if (zero_entry != Bits(CE_W)) fail("commit bus", "pipe_cmt_entry lane 1", "0", zero_entry.hex());
        else if (zero_target != Bits(2 * PC_W)) fail("commit bus", "pipe_cmt_target lane 1", "0", zero_target.hex());
        else if (pr.cmt_role[1] != 0) fail("commit bus", "pipe_cmt_role[3:2]", "0", std::to_string(pr.cmt_role[1]));
    }

    // P1 effects, A before B, and B only when it survives check 1
    if (p1_ && !p1_->killed) {
        Pair& pair = *p1_;
        int h = pair.hart;
        if (!pair.blank) {
            for (int l = 0; l < LANES; l++) {
                if (!pair.valid[l] || (l == 1 && disc_p1)) continue;
                const Block& b = pair.blk[l];
                std::array<UpdateSlot, SLOTS> u;
                block_update_slots(b, false, u);
                for (auto& x : u) hist_update(spec_[h], nullptr, x);
                ras_p1_op(h, b);
            }
        }
        if (disc_p1) {
            pair.valid[1] = false;
            stats_.b_disc_p1++;
            pmu_expect_ |= 1u << EV_B_DISC_P1;
        }
        if (raw_p1) {
            stats_.p1_overrides++;
            pmu_expect_ |= 1u << EV_P1_OVERRIDE;
            if (!kill_p0[h]) pcreg_[h] = Candidate{pair.blk[p1_at].p1_next, 0, false, BOUT_RESTART};
            kill_p0[h] = true;
        }
    }

    // Hart-mode change, once its conditions hold
    end_drain_in_hold();
    bool status_new = in.psel && in.penable && !in.pwrite && (in.paddr & 0xfff) == 0x008 && pr.pready &&
                      (((pr.prdata >> 4) & 1) != 0) == req_two_hart_;
    apply_hart_mode(pr.p0_valid != 0, status_new);

    // P0 issue
    train_blocked_ = false;
    bool elig[HARTS];
    for (int h = 0; h < HARTS; h++) elig[h] = eligible(h, true);
    bool any = elig[0] || elig[1];
    bool restart = (elig[0] && first_after_redirect_[0]) || (elig[1] && first_after_redirect_[1]);
    if (any && lvl_high && !restart && train_phase_ >= 0 && (int)(cyc_ % 4) == train_phase_) train_blocked_ = true;
    int pick = -1;
    if (any && !train_blocked_) {
        if (elig[0] && elig[1]) {
            // Restarts first: the earlier redirect, then the execute port, then hart 0
            bool r0 = first_after_redirect_[0], r1 = first_after_redirect_[1];
            if (r0 && r1) stats_.restart_both++;
            pick = 1 - last_pick_;
            if (r0 != r1) pick = r0 ? 0 : 1;
            else if (r0 && last_redirect_cycle_[0] != last_redirect_cycle_[1])
                pick = last_redirect_cycle_[0] < last_redirect_cycle_[1] ? 0 : 1;
            else if (r0 && last_redirect_exe_[0] != last_redirect_exe_[1])
                pick = last_redirect_exe_[0] ? 0 : 1;
            else if (r0)
                pick = 0;
        } else {
            pick = elig[0] ? 0 : 1;
        }
    }
    std::optional<Pair> p0;
    if (!pr.p0_valid) {
        if (pick >= 0) {
            if (lvl_high && !restart && train_phase_ < 0) {
                train_phase_ = (int)(cyc_ % 4);
                train_blocked_ = true;
            } else {
                fail("P0", "pipe_valid_p0", "1 (hart " + std::to_string(pick) + " eligible)", "0");
            }
        }
        if (train_blocked_) {
            stats_.train_slots++;
            pmu_expect_ |= 1u << EV_TRAIN_SLOT;
        }
    } else {
        int h = pr.p0_hart;
        const Candidate& c = pc_start[h];
        if (pick < 0) {
            fail("P0", "pipe_valid_p0", train_blocked_ ? "0 (training slot)" : "0 (no hart eligible)",
                 "1 hart " + std::to_string(h));
        } else if (h != pick) {
            fail("P0", "pipe_hart_p0", std::to_string(pick), std::to_string(h));
        } else if (pr.p0_pc[0] != c.a) {
            fail("P0 hart " + std::to_string(h), "pipe_pc_p0[46:0]", hex64(c.a << 1), hex64(pr.p0_pc[0] << 1));
        }
        // Blank blocks follow the sweep and the drain
        bool blank = pr.p0_blank;
        if (blank && !sweep_ && !drain_) fail("P0", "pipe_blank_p0", "0 (no sweep or drain)", "1");
        if (!blank && sweep_) {
            if (cyc_ < sweep_end_min_) fail("P0", "pipe_blank_p0", "1 (sweep runs 256 cycles)", "0");
            sweep_ = false;
        }
        if (!blank && drain_ && cyc_ > drain_start_ + 2) {
            if (!drain_condition()) fail("P0", "pipe_blank_p0", "1 (drain not complete)", "0");
            if (reinit_pending_ && cyc_ < drain_cond_cycle_ + SWEEP_ROWS)
                fail("P0", "pipe_blank_p0", "1 (sweep after re-initialize)", "0");
            apply_settings();
            if (reinit_pending_) {
                clear_tables_for_sweep();
                l0_start_ = l0_;
                stats_.ind_swept_zero_sweep.push_back(0);
            }
            reinit_pending_ = false;
            drain_ = false;
            drain_end_cycle_ = cyc_;
        }

        // B when the candidate has one and the credit allows two blocks.
        // A blank pair is the sequential pair of A unless it restarts.
        bool first = first_after_redirect_[h];
        bool cand_b = blank ? !first : c.b_valid;
        uint64_t b_pc = blank ? seq_next(c.a) : c.b;
        bool issue_b = cand_b && credit_b(h);
        int cause = cand_b ? BOUT_CREDIT : (blank ? BOUT_RESTART : c.cause);
        int lanes = issue_b ? 3 : 1;
        if (!failed_ && pr.p0_valid != lanes)
            fail("P0 hart " + std::to_string(h) + " pc " + hex64(c.a << 1), "pipe_valid_p0", std::to_string(lanes),
                 std::to_string(pr.p0_valid));
        if (!failed_ && issue_b && pr.p0_pc[1] != b_pc)
            fail("P0 hart " + std::to_string(h), "pipe_pc_p0[93:47]", hex64(b_pc << 1), hex64(pr.p0_pc[1] << 1));
        if (!failed_) {
            Pair pair;
            pair.serial = ++serial_;
            pair.hart = h;
            pair.blank = blank;
            pair.first_after_redirect = first;
            pair.valid = {true, issue_b};
            for (int l = 0; l < (issue_b ? 2 : 1); l++) {
                Block& b = pair.blk[l];
                b.serial = pair.serial;
                b.lane = l;
                b.hart = h;
                b.pc = l ? b_pc : c.a;
                b.blank = blank;
                b.first_after_redirect = first && l == 0;
                b.issue_cycle = cyc_;
                b.epoch = epoch_;
                read_p0(b);
                if (issue_b && !blank && level_ != LVL_BASE &&
                    std::find(wrote_bst_.begin(), wrote_bst_.end(), bst_row(b.pc, key(h), h)) != wrote_bst_.end())
                    stats_.meet_bst_row++;
            }
            Candidate next = next_candidate(pair);
            pair.loaded_a = next.a;
            log("P0 hart " + std::to_string(h) + " pc " + hex64(c.a << 1) +
                (issue_b ? " and " + hex64(b_pc << 1) : " alone, cause " + std::to_string(cause)) +
                (blank ? " blank" : "") + (kill_p0[h] ? " killed" : ""));
            first_after_redirect_[h] = false;
            last_pick_ = h;
            if (!kill_p0[h]) pcreg_[h] = next;
            if (blank) pmu_expect_ |= 1u << EV_BLANK;
            if (pair.blk[0].l0hit || (issue_b && pair.blk[1].l0hit)) pmu_expect_ |= 1u << EV_L0_HIT;
            stats_.issue_cycles++;
            stats_.issued_blocks += issue_b ? 2 : 1;
            if (issue_b) {
                stats_.two_block_pairs++;
                pmu_expect_ |= 1u << EV_PAIR;
            } else {
                static const int events[4] = {EV_B_OUT_HALF, EV_B_OUT_L0, EV_B_OUT_CREDIT, EV_B_OUT_RESTART};
                uint64_t* counts[4] = {&stats_.b_out_half, &stats_.b_out_l0, &stats_.b_out_credit, &stats_.b_out_restart};
                pmu_expect_ |= 1u << events[cause];
                (*counts[cause])++;
            }
            pair.killed = kill_p0[h];
            p0 = pair;
        }
    }
    if (drain_ && !drain_cond_seen_ && drain_condition()) {
        drain_cond_seen_ = true;
        drain_cond_cycle_ = cyc_;
    }
    if (!drain_) drain_cond_seen_ = false;

    // APB
    process_apb(in, pr, theta_start, dropped_start);

    // Stage advance
    if (!failed_) {
        p3_ = p2_;
        p2_ = p1_;
        p1_ = p0;
        if (p3_ && p3_->killed) p3_.reset();
        if (p2_ && p2_->killed) p2_.reset();
        if (p1_ && p1_->killed) p1_.reset();
    }
    pmu_prev_ = pmu_expect_;
    prev_in_ = pr.ready ? in : PortIn{};
    if (!prev_in_.rst_n) prev_in_.rst_n = true;
    return !failed_;
}

}  // namespace akb
