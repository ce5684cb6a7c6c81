// =============================================================================
// model_tests.cpp
// Unit tests of the reference model rules
// =============================================================================
#include <cstdio>
#include <cstdlib>
#include <set>
#include <vector>
#include <string>

#include "akb_model.h"

using namespace akb;

static int passed = 0, failed = 0;
static std::string current;

#define CHECK(cond)                                                                  \
    do {                                                                             \
        if (cond) {                                                                  \
            passed++;                                                                \
        } else {                                                                     \
            failed++;                                                                \
            std::printf("FAIL %s: %s (line %d)\n", current.c_str(), #cond, __LINE__); \
        }                                                                            \
    } while (0)

#define CHECK_EQ(a, b)                                                                           \
    do {                                                                                         \
        unsigned long long va_ = (unsigned long long)(a), vb_ = (unsigned long long)(b);         \
        if (va_ == vb_) {                                                                        \
            passed++;                                                                            \
        } else {                                                                                 \
            failed++;                                                                            \
            std::printf("FAIL %s: %s == %s (0x%llx vs 0x%llx, line %d)\n", current.c_str(), #a, \
                        #b, va_, vb_, __LINE__);                                                 \
        }                                                                                        \
    } while (0)

// -----------------------------------------------------------------------------
// Hashes
// -----------------------------------------------------------------------------
static void test_hashes() {
    current = "hashes";
    CHECK_EQ(key_fold8(0x12345678u), 0x08);
    CHECK_EQ(key_fold9(0xffffffffu), 0x1e0);
    CHECK_EQ(key_fold11(0xffffffffu), 0x3ff);
    CHECK_EQ(key_fold12(0xffffffffu), 0x0ff);
    CHECK_EQ(key_fold8(0), 0);

    // pc_fold8 of a 47-bit all-ones value: five full bytes and one 7-bit chunk
    CHECK_EQ(pc_fold8(PC_MASK), 0x80);
    // pc_fold9: five 9-bit chunks and one 2-bit chunk
    CHECK_EQ(pc_fold9(PC_MASK), 0x1fc);
    CHECK_EQ(path_fold8(0x01020304u), 0x04);
    CHECK_EQ(path_fold9(0xffffffffu), 0x1e0);

    // BTB set: the hart flips bit 8
    uint64_t p = 0x123456789abull;
    CHECK_EQ(btb_set(p, 0, 1) ^ btb_set(p, 0, 0), 0x100);
    // Single-block fold 0x1ab ^ 0x1c4 = 0x06f, then {0x3, 0x7, 1 ^ 0 ^ 0, P[4] = 0}
    CHECK_EQ(btb_set(p, 0, 0), 0x07e);
    CHECK_EQ(btb_tag(p, 0, 0), (((p >> 9) & 0xfff) ^ ((p >> 21) & 0xfff) ^ ((p >> 33) & 0xfff) ^ ((p >> 45) & 3)));
    CHECK_EQ(btb_tag(p, 0x1000u, 0) ^ btb_tag(p, 0, 0), 0x001);

    // The hart flips the top bit of every tag
    CHECK_EQ(btb_tag(p, 0, 1) ^ btb_tag(p, 0, 0), 0x800);
    CHECK_EQ(btb_tag(p, 0x5a17c3e9u, 1) ^ btb_tag(p, 0x5a17c3e9u, 0), 0x800);
    CHECK_EQ(ind_tag_hash(p, 0, 1) ^ ind_tag_hash(p, 0, 0), 0x400);
    CHECK_EQ(loop_tag(p, 0, 1) ^ loop_tag(p, 0, 0), 0x200);

    // Status row depends only on the region
    CHECK_EQ(bst_row(0x1230, 0, 0), bst_row(0x123f, 0, 0));
    CHECK_EQ(bst_row(0x1230, 0, 1) ^ bst_row(0x1230, 0, 0), 0x80);
    CHECK_EQ(bst_row(0x1230, 0, 0), 0x27);

    // 2D row and depth term of the 1D row
    CHECK_EQ(w2d_row(0x0102, 0, 0), 0x06);
    CHECK_EQ(w1d_row(0, 0, 0, 7, 0), 3);
    CHECK_EQ(w1d_row(0, 0, 0, 36, 0), (36 * 37) & 0xff);
    CHECK_EQ(w1d_row(0, 0xabc, 0, 0, 0), 0xbc ^ 0xa0);
    CHECK_EQ(w1d_row(0x11, 0, 0x22, 0, 0x33000000u), 0x11 ^ 0x22 ^ 0x33);

    // Indirect, loop, recency-stack and path inputs
    CHECK_EQ(ind_idx(0, 0, 0, 1), 0x100);
    CHECK_EQ(ind_tag(1ull << 9, 0, 0), 1);
    CHECK_EQ(ind_tag(1ull << 42, 0, 0), 1);
    // A hash of zero for hart 0 is 0x400 for hart 1, and 0x400 of hart 0 is
    // zero for hart 1, replaced by one
    CHECK_EQ(ind_tag(1ull << 9, 0, 1), 0x401);
    CHECK_EQ(ind_tag(1ull << 19, 0, 1), 1);
    CHECK_EQ(loop_set(0x12, 0, 0), 0x3);
    CHECK_EQ(loop_set(0x12, 0, 1), 0xb);
    CHECK_EQ(loop_tag(0x3ff00, 0, 0), 0x3ff);
    CHECK_EQ(loop_tag(0, 0x01010101u, 0), 0);
    CHECK_EQ(loop_tag(0x3ff00, 0, 1), 0x1ff);
    CHECK_EQ(rs_tag(0xabcdef), 0x753);
    CHECK_EQ(path_bits(0xe), 0x1);

    // PC arithmetic
    CHECK_EQ(seq_next(0x1234), 0x1240);
    CHECK_EQ(seq_next(PC_MASK), 0);
    CHECK_EQ(slot_pc(0x1234, 9), 0x1239);
    CHECK_EQ(fall_through(0x123f, false), 0x1241);
}

// -----------------------------------------------------------------------------
// Update function
// -----------------------------------------------------------------------------
static UpdateSlot cond_slot(uint64_t q, bool taken, int stat) {
    UpdateSlot s;
    s.reach = true;
    s.cond = true;
    s.taken = taken;
    s.stat = stat;
    s.q = q;
    return s;
}

static void test_update() {
    current = "update";
    Hist h;
    LoopCounts c{};
    c.fill(0);

    // Unreached slots change nothing
    UpdateSlot u = cond_slot(0x10, true, ST_NON_BIASED);
    u.reach = false;
    hist_update(h, &c, u);
    CHECK(h == Hist{});

    // First non-biased branch
    hist_update(h, &c, cond_slot(0x10, true, ST_NON_BIASED));
    CHECK_EQ(h.ghist, 1);
    CHECK_EQ(h.path, path_bits(0x10));
    CHECK(h.stack[0].valid && h.stack[0].tag == rs_tag(0x10) && h.stack[0].out && h.stack[0].pos == 0);
    CHECK(!h.stack[1].valid);

    // Biased branch: global shift and positions, no stack change
    hist_update(h, &c, cond_slot(0x24, false, ST_BIASED_NT));
    CHECK_EQ(h.ghist, 2);
    CHECK_EQ(h.stack[0].pos, 1);
    CHECK(!h.stack[1].valid);
    CHECK_EQ(h.path, (path_bits(0x10) << 2) | path_bits(0x24));

    // Second branch pushes the first one deeper
    hist_update(h, &c, cond_slot(0x31, false, ST_NON_BIASED));
    CHECK_EQ(h.stack[0].tag, rs_tag(0x31));
    CHECK_EQ(h.stack[0].pos, 0);
    CHECK(!h.stack[0].out);
    CHECK_EQ(h.stack[1].tag, rs_tag(0x10));
    CHECK_EQ(h.stack[1].pos, 2);

    // Recurrence moves to the front without a duplicate
    hist_update(h, &c, cond_slot(0x10, false, ST_NON_BIASED));
    CHECK_EQ(h.stack[0].tag, rs_tag(0x10));
    CHECK(!h.stack[0].out);
    CHECK_EQ(h.stack[1].tag, rs_tag(0x31));
    CHECK_EQ(h.stack[1].pos, 1);
    CHECK(!h.stack[2].valid);

    // Unconditional slots only extend the path
    Hist before = h;
    UpdateSlot j;
    j.reach = true;
    j.cond = false;
    j.taken = true;
    j.q = 0x7;
    hist_update(h, &c, j);
    CHECK_EQ(h.ghist, before.ghist);
    CHECK(h.stack == before.stack);
    CHECK_EQ(h.path, (before.path << 2) | path_bits(0x7));

    // Full stack: the deepest entry falls out
    Hist f;
    for (int i = 0; i < RS_DEPTH; i++) hist_update(f, nullptr, cond_slot(0x100 + i, true, ST_NON_BIASED));
    CHECK(f.stack[RS_DEPTH - 1].valid);
    CHECK_EQ(f.stack[RS_DEPTH - 1].tag, rs_tag(0x100));
    hist_update(f, nullptr, cond_slot(0x200, true, ST_NON_BIASED));
    CHECK_EQ(f.stack[RS_DEPTH - 1].tag, rs_tag(0x101));
    CHECK_EQ(f.stack[0].tag, rs_tag(0x200));
    std::set<uint32_t> tags;
    for (auto& e : f.stack) tags.insert(e.tag);
    CHECK_EQ(tags.size(), RS_DEPTH);
    // An existing entry in the middle: only the entries above it move
    hist_update(f, nullptr, cond_slot(0x110, true, ST_NON_BIASED));
    CHECK_EQ(f.stack[0].tag, rs_tag(0x110));
    CHECK_EQ(f.stack[RS_DEPTH - 1].tag, rs_tag(0x101));

    // Position saturates at 255
    Hist s;
    hist_update(s, nullptr, cond_slot(0x10, true, ST_NON_BIASED));
    for (int i = 0; i < 300; i++) hist_update(s, nullptr, cond_slot(0x20, true, ST_BIASED_T));
    CHECK_EQ(s.stack[0].pos, 255);

    // Loop counts
    UpdateSlot l = cond_slot(0x10, true, ST_NON_BIASED);
    l.lhit = true;
    l.ldir = true;
    l.lid = 5;
    c[5] = 1022;
    hist_update(h, &c, l);
    CHECK_EQ(c[5], 1023);
    hist_update(h, &c, l);
    CHECK_EQ(c[5], 1023);
    l.taken = false;
    hist_update(h, &c, l);
    CHECK_EQ(c[5], 0);

    // Packing round trip and layout
    Bits v(2 * HST_W);
    h.pack(v, HST_W);
    Hist back;
    back.unpack(v, HST_W);
    CHECK(back == h);
    CHECK_EQ(v.get(HST_W, 16), h.ghist);
    CHECK_EQ(v.get(HST_W + 16, 32), h.path);
    CHECK_EQ(v.get(HST_W + 48 + 21, 1), 1);
    CHECK_EQ(v.get(HST_W + 48 + 9, 12), h.stack[0].tag);
}

// -----------------------------------------------------------------------------
// Pseudo-LRU and LFSR
// -----------------------------------------------------------------------------
static void test_plru_lfsr() {
    current = "plru";
    uint32_t t = 0;
    CHECK_EQ(Model::plru_victim(t), 0);
    Model::plru_touch(t, 0);
    CHECK_EQ(Model::plru_victim(t), 16);
    // The most recent entry is never the victim, and a full round visits all
    std::set<int> seen;
    t = 0;
    for (int i = 0; i < 32; i++) {
        int v = Model::plru_victim(t);
        seen.insert(v);
        Model::plru_touch(t, v);
        CHECK(Model::plru_victim(t) != v);
    }
    CHECK_EQ(seen.size(), 32);

    current = "lfsr";
    CHECK_EQ(Model::lfsr_step(0xACE1), 0x5670);
    uint32_t x = 0xACE1;
    int period = 0;
    do {
        x = Model::lfsr_step(x);
        period++;
    } while (x != 0xACE1 && period < 70000);
    CHECK_EQ(period, 65535);
}

// -----------------------------------------------------------------------------
// P1 and P3 decisions
// -----------------------------------------------------------------------------
static uint64_t btb_entry(uint32_t tag, bool end, bool s0v, int s0off, int s0tgt, int s0ctr, int s1typ, int s1off,
                          uint32_t s1tgt, bool s1far, int s1ctr) {
    uint64_t e = 0;
    e = put(e, BE_TAG_LSB, 12, tag);
    e = put(e, BE_END_BIT, 1, end);
    e = put(e, BE_S0V_BIT, 1, s0v);
    e = put(e, BE_S0OFF_LSB, 4, (uint64_t)s0off);
    e = put(e, BE_S0TGT_LSB, 12, (uint64_t)s0tgt & 0xfff);
    e = put(e, BE_S0CTR_LSB, 2, (uint64_t)s0ctr);
    e = put(e, BE_S1TYP_LSB, 3, (uint64_t)s1typ);
    e = put(e, BE_S1OFF_LSB, 4, (uint64_t)s1off);
    e = put(e, BE_S1TGT_LSB, 20, s1tgt & 0xfffff);
    e = put(e, BE_S1FAR_BIT, 1, s1far);
    e = put(e, BE_S1CTR_LSB, 2, (uint64_t)s1ctr);
    return e;
}

static void test_decisions() {
    current = "p1";
    Model m;
    m.force_settings(LVL_LOOP, false, false, 0, 0);
    uint64_t pc = 0x40000012;   // offset 2
    Block b;
    b.pc = pc;
    b.bhit = true;

    // Slot 0 below the start offset is not usable; slot 1 CALL at offset 6
    b.bent = btb_entry(0, false, true, 1, 10, 3, BR_CALL, 6, 0x100, false, 0);
    m.decide_p1(b);
    CHECK(!b.slot[0].valid);
    CHECK(b.slot[1].valid && b.slot[1].p1_reach && b.slot[1].p1_taken);
    CHECK_EQ(b.p1_next, slot_pc(pc, 6) + 0x100);

    // Slot 0 taken by its counter hides slot 1
    b.bent = btb_entry(0, false, true, 3, -4, 2, BR_JUMP, 6, 0x100, false, 0);
    m.decide_p1(b);
    CHECK(b.slot[0].p1_taken);
    CHECK(!b.slot[1].p1_reach);
    CHECK_EQ(b.p1_next, slot_pc(pc, 3) - 4);

    // The L0 direction wins outside BASE mode
    b.l0hit = true;
    b.l0e = L0Entry{};
    b.l0e.s0v = true;
    b.l0e.s0off = 3;
    b.l0e.s0ctr = 1;
    m.decide_p1(b);
    CHECK(!b.slot[0].p1_taken);
    CHECK(b.slot[1].p1_reach);
    m.force_settings(LVL_BASE, false, false, 0, 0);
    m.decide_p1(b);
    CHECK(b.slot[0].p1_taken);
    m.force_settings(LVL_LOOP, false, false, 0, 0);
    b.l0hit = false;

    // End flag: fall-through of a not-taken conditional slot 1
    b.bent = btb_entry(0, true, true, 3, 8, 1, BR_COND, 9, 0x40, false, 0);
    m.decide_p1(b);
    CHECK(b.slot[1].p1_reach && !b.slot[1].p1_taken);
    CHECK_EQ(b.p1_next, slot_pc(pc, 9) + 2);
    // Without the end flag the block runs to the region end
    b.bent = btb_entry(0, false, true, 3, 8, 1, BR_COND, 9, 0x40, false, 0);
    m.decide_p1(b);
    CHECK_EQ(b.p1_next, seq_next(pc));

    // Far target
    m.set_far(5, 0x1234567);
    b.bent = btb_entry(0, false, false, 0, 0, 0, BR_JUMP, 4, (5u << 16) | 0xbeef, true, 0);
    m.decide_p1(b);
    CHECK_EQ(b.p1_next, (0x1234567ull << 16) | 0xbeef);

    current = "p3";
    // Status table order
    b.bent = btb_entry(0, true, true, 3, 8, 2, BR_COND, 9, 0x40, false, 1);
    b.bst = (ST_BIASED_NT << 6) | (ST_NON_BIASED << 18);
    m.decide_p1(b);
    b.wread = true;
    b.w2d = {};
    b.w2d[1][0] = -5;
    b.hist_before = Hist{};
    m.decide_p3(b);
    CHECK_EQ(b.slot[0].src, SRC_BIASED);
    CHECK(!b.slot[0].taken);
    CHECK_EQ(b.slot[1].src, SRC_NEURAL);
    CHECK_EQ(b.slot[1].sum, -5 + 0);
    CHECK(!b.slot[1].taken);
    CHECK_EQ(b.next, slot_pc(pc, 9) + 2);
    CHECK_EQ(b.end, 10);
    CHECK(!b.cross);

    // Sum of 2D and 1D terms
    b.w2d[1][0] = 0;
    b.w2d[1][1] = 7;     // newest outcome, not taken: -7
    b.w2d[1][2] = 3;     // taken: +3
    b.hist_before.ghist = 0x2;
    b.ghist_unfiltered = 0x2;
    b.hist_before.stack[4] = StackEntry{true, 1, true, 3};
    b.w1d[4][1] = 20;
    m.decide_p3(b);
    CHECK_EQ(b.slot[1].sum, -7 + 3 + 20);

    // A block that read no weights has sum zero
    b.wread = false;
    m.decide_p3(b);
    CHECK_EQ(b.slot[1].sum, 0);
    CHECK(b.slot[1].taken);
    b.wread = true;

    // Loop override with the speculative count
    b.slot[1].lhit = true;
    b.slot[1].lconf = true;
    b.slot[1].ldir = true;
    b.slot[1].ltrip = 4;
    b.slot[1].lid = 9;
    b.loop_read = true;
    m.set_final_count(0, 9, 3);
    m.decide_p3(b);
    CHECK_EQ(b.slot[1].src, SRC_LOOP);
    CHECK(b.slot[1].taken);
    m.set_final_count(0, 9, 4);
    m.decide_p3(b);
    CHECK(!b.slot[1].taken);

    // Cross flag of a 4-byte taken slot at offset 15
    b.bent = btb_entry(0, false, false, 0, 0, 0, BR_JUMP, 15, 0x80, false, 0);
    b.bst = 0;
    m.decide_p1(b);
    m.decide_p3(b);
    CHECK_EQ(b.end, 15);
    CHECK(b.cross);

    // Indirect hit replaces the target of an IJUMP slot
    b.bent = btb_entry(0, false, false, 0, 0, 0, BR_IJUMP, 7, 0x80, false, 0);
    m.decide_p1(b);
    b.ient = put(put(0, IE_TAG_LSB, 11, ind_tag(pc, 0, 0)), IE_TGT_LSB, 21, 0x1555);
    b.ind_read = false;
    m.decide_p3(b);
    CHECK(!b.ihit);
    b.ind_read = true;
    m.decide_p3(b);
    CHECK(b.ihit);
    CHECK_EQ(b.next, ((pc >> 21) << 21) | 0x1555);
    CHECK_EQ(b.end, 8);
}

// -----------------------------------------------------------------------------
// Training rules
// -----------------------------------------------------------------------------
// -----------------------------------------------------------------------------
// Weight read in P1
// -----------------------------------------------------------------------------
static void test_weight_read() {
    current = "weight read";
    Model m;
    m.force_settings(LVL_LOOP, false, false, 0, 0);
    Block b;
    b.pc = 0x40000016;   // offset 6
    b.bst = 0;
    CHECK(!m.weight_read(b));

    // NON_BIASED below the start offset does not count, at or above it does
    b.bst = (uint32_t)ST_NON_BIASED << 10;
    CHECK(!m.weight_read(b));
    b.bst = (uint32_t)ST_NON_BIASED << 12;
    CHECK(m.weight_read(b));
    b.bst = (uint32_t)ST_NON_BIASED << 30;
    CHECK(m.weight_read(b));
    b.bst = ((uint32_t)ST_BIASED_T << 12) | ((uint32_t)ST_BIASED_NT << 30) | 0x3ffu;
    CHECK(!m.weight_read(b));

    // Blank blocks and BASE level never read
    b.bst = (uint32_t)ST_NON_BIASED << 30;
    b.blank = true;
    CHECK(!m.weight_read(b));
    b.blank = false;
    m.force_settings(LVL_NEURAL, false, false, 0, 0);
    CHECK(m.weight_read(b));
    m.force_settings(LVL_BASE, false, false, 0, 0);
    CHECK(!m.weight_read(b));
}

static Job make_job(Model& m, uint64_t pc, uint64_t bent, bool bhit, int out0, int out1) {
    Job j;
    j.lane[0].e.blk.pc = pc;
    j.lane[0].e.blk.bhit = bhit;
    j.lane[0].e.blk.bent = bent;
    j.lane[0].e.blk.bvld = bhit ? 1 : 0;
    j.lane[0].e.blk.l0hit = false;
    m.decide_p1(j.lane[0].e.blk);

    // The next PC of a taken slot is its target
    const Block& b = j.lane[0].e.blk;
    j.lane[0].e.next = seq_next(pc);
    if (out0 == OUT_TAKEN && b.slot[0].valid) j.lane[0].e.next = b.slot[0].target;
    else if (out1 == OUT_TAKEN && b.slot[1].valid) j.lane[0].e.next = b.slot[1].target;
    j.hart = 0;
    j.key = 0;
    j.level = LVL_LOOP;
    j.lane[0].outcome[0] = out0;
    j.lane[0].outcome[1] = out1;
    return j;
}

static void test_btb_rule() {
    current = "btb rule";
    Model m;
    m.force_settings(LVL_LOOP, false, false, 0, 0);
    uint64_t pc = 0x40000010;
    uint32_t tag = btb_tag(pc, 0, 0);

    // Counter step, no other change
    uint64_t e = btb_entry(tag, false, true, 2, 6, 1, BR_NONE, 0, 0, false, 0);
    Job j = make_job(m, pc, e, true, OUT_TAKEN, OUT_UNREACHED);
    m.build_btb(j);
    CHECK(j.lane[0].btb_write);
    CHECK_EQ(field(m.encode_btb(j.lane[0]), BE_S0CTR_LSB, 2), 2);
    CHECK_EQ(field(m.encode_btb(j.lane[0]), BE_S0TGT_LSB, 12), 6);
    // Saturated counter in the outcome's direction: nothing to write
    e = btb_entry(tag, false, true, 2, 6, 3, BR_NONE, 0, 0, false, 0);
    j = make_job(m, pc, e, true, OUT_TAKEN, OUT_UNREACHED);
    m.build_btb(j);
    CHECK(!j.lane[0].btb_write);

    // NOT_BRANCH removes slot 1 and clears the end flag
    e = btb_entry(tag, true, true, 2, 6, 1, BR_COND, 8, 5, false, 1);
    j = make_job(m, pc, e, true, OUT_NOT_TAKEN, OUT_NOT_BRANCH);
    m.build_btb(j);
    CHECK(j.lane[0].btb_write);
    uint64_t r = m.encode_btb(j.lane[0]);
    CHECK_EQ(field(r, BE_S1TYP_LSB, 3), BR_NONE);
    CHECK_EQ(field(r, BE_END_BIT, 1), 0);
    CHECK_EQ(field(r, BE_S0CTR_LSB, 2), 0);

    // Discovered conditional branch below slot 0 takes slot 0
    e = btb_entry(tag, false, true, 6, 6, 2, BR_JUMP, 9, 0x30, false, 0);
    j = make_job(m, pc, e, true, OUT_NOT_TAKEN, OUT_UNREACHED);
    j.lane[0].e.disc = Discovered{true, 2, BR_COND, true, true};
    j.lane[0].e.next = slot_pc(pc, 2) + 20;
    m.build_btb(j);
    r = m.encode_btb(j.lane[0]);
    CHECK(j.lane[0].btb_write);
    CHECK_EQ(field(r, BE_S0OFF_LSB, 4), 2);
    CHECK_EQ(field(r, BE_S0CTR_LSB, 2), 2);
    CHECK_EQ(field(r, BE_S0TGT_LSB, 12), 20);
    CHECK_EQ(field(r, BE_S1TYP_LSB, 3), BR_COND);
    CHECK_EQ(field(r, BE_S1OFF_LSB, 4), 6);
    CHECK_EQ(field(r, BE_S1TGT_LSB, 20), 6);
    CHECK_EQ(field(r, BE_S1CTR_LSB, 2), 1);
    CHECK_EQ(field(r, BE_END_BIT, 1), 1);

    // Discovered jump first: slot 1 only, end flag cleared
    e = btb_entry(tag, false, true, 6, 6, 2, BR_NONE, 0, 0, false, 0);
    j = make_job(m, pc, e, true, OUT_UNREACHED, OUT_UNREACHED);
    j.lane[0].e.disc = Discovered{true, 1, BR_CALL, false, true};
    j.lane[0].e.next = (0x55ull << 16) | 0x1234;
    m.build_btb(j);
    r = m.encode_btb(j.lane[0]);
    CHECK_EQ(field(r, BE_S0V_BIT, 1), 0);
    CHECK_EQ(field(r, BE_S1TYP_LSB, 3), BR_CALL);
    CHECK_EQ(field(r, BE_S1OFF_LSB, 4), 1);
    CHECK_EQ(field(r, BE_S1CTR_LSB, 2), 2);
    CHECK_EQ(field(r, BE_S1FAR_BIT, 1), 1);
    CHECK_EQ(m.far_entry(0), 0x55);
    CHECK_EQ(m.far_pointer(), 1);
    CHECK_EQ(field(r, BE_S1TGT_LSB, 20) & 0xffff, 0x1234);

    // A second far target in the same region reuses the far entry
    j = make_job(m, pc, e, true, OUT_UNREACHED, OUT_UNREACHED);
    j.lane[0].e.disc = Discovered{true, 1, BR_JUMP, false, true};
    j.lane[0].e.next = (0x55ull << 16) | 0x5678;
    m.build_btb(j);
    r = m.encode_btb(j.lane[0]);
    CHECK_EQ(field(r, BE_S1TGT_LSB, 20) >> 16, 0);
    CHECK_EQ(m.far_pointer(), 1);

    // A discovered conditional branch after a jump in slot 1 falls out, and
    // the unchanged entry is not written
    e = btb_entry(tag, false, false, 0, 0, 0, BR_JUMP, 1, 0x30, false, 0);
    j = make_job(m, pc + 3, e, true, OUT_UNREACHED, OUT_UNREACHED);
    j.lane[0].e.disc = Discovered{true, 6, BR_COND, false, true};
    j.lane[0].e.next = slot_pc(pc, 6) - 2;
    m.build_btb(j);
    CHECK(!j.lane[0].btb_write);

    // Slot 0 target out of the 12-bit range: not inserted
    e = btb_entry(tag, false, false, 0, 0, 0, BR_NONE, 0, 0, false, 0);
    j = make_job(m, pc, e, true, OUT_UNREACHED, OUT_UNREACHED);
    j.lane[0].e.disc = Discovered{true, 3, BR_COND, false, true};
    j.lane[0].e.next = slot_pc(pc, 3) + 4096;
    m.build_btb(j);
    CHECK(!j.lane[0].btb_write);

    // Miss with a discovered branch writes; miss without one does not
    j = make_job(m, pc, 0, false, OUT_UNREACHED, OUT_UNREACHED);
    m.build_btb(j);
    CHECK(!j.lane[0].btb_write);
    j.lane[0].e.disc = Discovered{true, 3, BR_JUMP, true, true};
    j.lane[0].e.next = slot_pc(pc, 3) + 100;
    m.build_btb(j);
    CHECK(j.lane[0].btb_write);
    r = m.encode_btb(j.lane[0]);
    CHECK_EQ(field(r, BE_TAG_LSB, 12), tag);
    CHECK_EQ(field(r, BE_S1TGT_LSB, 20), 100);
    CHECK_EQ(field(r, BE_S1CMP_BIT, 1), 1);

    // A taken IJUMP with a far target is always rewritten
    m.set_far(2, (slot_pc(pc, 5) + 64) >> 16);
    e = btb_entry(tag, false, false, 0, 0, 0, BR_IJUMP, 5, (2u << 16) | ((slot_pc(pc, 5) + 64) & 0xffff), true, 0);
    j = make_job(m, pc, e, true, OUT_UNREACHED, OUT_TAKEN);
    j.lane[0].e.next = slot_pc(pc, 5) + 64;
    m.build_btb(j);
    CHECK(j.lane[0].btb_write);
    CHECK_EQ(field(m.encode_btb(j.lane[0]), BE_S1FAR_BIT, 1), 0);

    // Taken IJUMP stores the next PC
    e = btb_entry(tag, false, false, 0, 0, 0, BR_IJUMP, 5, 16, false, 0);
    j = make_job(m, pc, e, true, OUT_UNREACHED, OUT_TAKEN);
    j.lane[0].e.next = slot_pc(pc, 5) + 64;
    m.build_btb(j);
    CHECK(j.lane[0].btb_write);
    CHECK_EQ(field(m.encode_btb(j.lane[0]), BE_S1TGT_LSB, 20), 64);

    current = "btb rule, conditional targets";

    // A COND found not taken goes in with counter 1 and its fall-through
    e = btb_entry(tag, false, false, 0, 0, 0, BR_NONE, 0, 0, false, 0);
    j = make_job(m, pc, e, true, OUT_UNREACHED, OUT_UNREACHED);
    j.lane[0].e.disc = Discovered{true, 2, BR_COND, false, false};
    j.lane[0].e.next = slot_pc(pc, 2) + 2;
    m.build_btb(j);
    r = m.encode_btb(j.lane[0]);
    CHECK(j.lane[0].btb_write);
    CHECK_EQ(field(r, BE_S0V_BIT, 1), 1);
    CHECK_EQ(field(r, BE_S0OFF_LSB, 4), 2);
    CHECK_EQ(field(r, BE_S0CTR_LSB, 2), 1);
    CHECK_EQ(field(r, BE_S0TGT_LSB, 12), 2);

    // Found taken, it keeps counter 2
    j.lane[0].e.disc.taken = true;
    j.lane[0].e.next = slot_pc(pc, 2) + 14;
    m.build_btb(j);
    r = m.encode_btb(j.lane[0]);
    CHECK_EQ(field(r, BE_S0CTR_LSB, 2), 2);
    CHECK_EQ(field(r, BE_S0TGT_LSB, 12), 14);

    // Its first taken instance moves the slot 0 target to the next PC
    e = btb_entry(tag, false, true, 2, 2, 1, BR_NONE, 0, 0, false, 0);
    j = make_job(m, pc, e, true, OUT_TAKEN, OUT_UNREACHED);
    j.lane[0].e.next = slot_pc(pc, 2) + 14;
    m.build_btb(j);
    r = m.encode_btb(j.lane[0]);
    CHECK(j.lane[0].btb_write);
    CHECK_EQ(field(r, BE_S0CTR_LSB, 2), 2);
    CHECK_EQ(field(r, BE_S0TGT_LSB, 12), 14);

    // A taken slot 0 whose next PC is out of the 12-bit range keeps its target
    e = btb_entry(tag, false, true, 2, 2, 3, BR_NONE, 0, 0, false, 0);
    j = make_job(m, pc, e, true, OUT_TAKEN, OUT_UNREACHED);
    j.lane[0].e.next = slot_pc(pc, 2) + 4096;
    m.build_btb(j);
    CHECK(!j.lane[0].btb_write);

    // A taken slot 1 COND is retargeted with trn_btb_s1_new
    e = btb_entry(tag, false, true, 1, 6, 0, BR_COND, 7, 1, false, 1);
    j = make_job(m, pc, e, true, OUT_NOT_TAKEN, OUT_TAKEN);
    j.lane[0].e.next = slot_pc(pc, 7) + 40;
    m.build_btb(j);
    CHECK(j.lane[0].btb_write);
    CHECK(!j.lane[0].s1.keep_raw);
    r = m.encode_btb(j.lane[0]);
    CHECK_EQ(field(r, BE_S1TGT_LSB, 20), 40);
    CHECK_EQ(field(r, BE_S1CTR_LSB, 2), 2);

    // The same slot taken to its own target changes only its counter
    e = btb_entry(tag, false, true, 1, 6, 0, BR_COND, 7, 40, false, 1);
    j = make_job(m, pc, e, true, OUT_NOT_TAKEN, OUT_TAKEN);
    j.lane[0].e.next = slot_pc(pc, 7) + 40;
    m.build_btb(j);
    CHECK(j.lane[0].btb_write);
    CHECK(j.lane[0].s1.keep_raw);
}

static void test_btb_repeat() {
    current = "btb repeat";
    Model m;
    m.force_settings(LVL_LOOP, false, false, 0, 0);
    uint64_t pc = 0x40000010;
    uint32_t tag = btb_tag(pc, 0, 0);
    uint64_t e = btb_entry(tag, false, true, 2, 6, 1, BR_NONE, 0, 0, false, 0);

    // The first write is kept, an equal one after it is skipped
    Job a = make_job(m, pc, e, true, OUT_TAKEN, OUT_UNREACHED);
    m.build_btb(a);
    Job b = a;
    CHECK(!m.skip_btb_write(a.lane[0]));
    CHECK(m.skip_btb_write(b.lane[0]));

    // Another way breaks the repeat, and the record follows the last write
    Job c = a;
    c.lane[0].btb_way = 2;
    CHECK(!m.skip_btb_write(c.lane[0]));
    CHECK(!m.skip_btb_write(a.lane[0]));

    // An allocation with every way valid is never skipped
    Job d = make_job(m, pc, 0, false, OUT_TAKEN, OUT_UNREACHED);
    d.lane[0].e.blk.bvld = 0xf;
    m.build_btb(d);
    Job f = d;
    m.skip_btb_write(d.lane[0]);
    CHECK(!m.skip_btb_write(f.lane[0]));
}

static void test_ind_rule() {
    current = "indirect rule";
    Model m;
    uint64_t pc = 0x40000010;
    uint64_t e = btb_entry(btb_tag(pc, 0, 0), false, false, 0, 0, 0, BR_IJUMP, 5, 16, false, 0);
    Job j = make_job(m, pc, e, true, OUT_UNREACHED, OUT_TAKEN);
    uint64_t t = (pc & ~0x1fffffull) | 0x777;
    j.lane[0].e.next = t;

    // Miss with counter 0 replaces the entry
    j.lane[0].e.blk.ihit = false;
    j.lane[0].e.blk.ient = put(0, IE_CTR_LSB, 2, 0);
    m.build_ind(j);
    CHECK(j.lane[0].ind_write);
    CHECK_EQ(field(j.lane[0].ind_entry, IE_TAG_LSB, 11), ind_tag(pc, 0, 0));
    CHECK_EQ(field(j.lane[0].ind_entry, IE_TGT_LSB, 21), 0x777);
    CHECK_EQ(field(j.lane[0].ind_entry, IE_CTR_LSB, 2), 0);
    // Miss with a counter lowers it
    j.lane[0].e.blk.ient = put(0, IE_CTR_LSB, 2, 2);
    m.build_ind(j);
    CHECK_EQ(j.lane[0].ind_entry, 1);
    // Hit with the same target raises the counter
    j.lane[0].e.blk.ihit = true;
    j.lane[0].e.blk.ient = put(put(0, IE_TGT_LSB, 21, 0x777), IE_CTR_LSB, 2, 3);
    m.build_ind(j);
    CHECK(!j.lane[0].ind_write);
    j.lane[0].e.blk.ient = put(put(0, IE_TGT_LSB, 21, 0x777), IE_CTR_LSB, 2, 1);
    m.build_ind(j);
    CHECK_EQ(field(j.lane[0].ind_entry, IE_CTR_LSB, 2), 2);
    // Hit with another target: replace at 0, else lower
    j.lane[0].e.blk.ient = put(put(0, IE_TGT_LSB, 21, 0x123), IE_CTR_LSB, 2, 0);
    m.build_ind(j);
    CHECK_EQ(field(j.lane[0].ind_entry, IE_TGT_LSB, 21), 0x777);
    j.lane[0].e.blk.ient = put(put(0, IE_TGT_LSB, 21, 0x123), IE_CTR_LSB, 2, 2);
    m.build_ind(j);
    CHECK_EQ(field(j.lane[0].ind_entry, IE_TGT_LSB, 21), 0x123);
    CHECK_EQ(field(j.lane[0].ind_entry, IE_CTR_LSB, 2), 1);
    // Target outside the block's 4 MiB region: no change
    j.lane[0].e.next = t + (1ull << 21);
    j.lane[0].e.blk.ihit = false;
    j.lane[0].e.blk.ient = 0;
    m.build_ind(j);
    CHECK(!j.lane[0].ind_write);
}

static void test_bfn_rules() {
    current = "status rule";
    Model m;
    m.force_settings(LVL_NEURAL, false, false, 0, 0);
    uint64_t pc = 0x40000010;
    uint32_t tag = btb_tag(pc, 0, 0);
    uint64_t e = btb_entry(tag, false, true, 2, 6, 1, BR_COND, 7, 8, false, 1);
    Job j = make_job(m, pc, e, true, OUT_TAKEN, OUT_NOT_TAKEN);
    uint32_t row = bst_row(pc, 0, 0);
    m.set_bst(row, (uint32_t)ST_BIASED_T << 14);
    j.lane[0].e.disc = Discovered{true, 9, BR_COND, false, true};
    { m.decide_work(j); m.train_bfn(j); }
    CHECK_EQ((m.bst(row) >> 4) & 3, ST_BIASED_T);
    CHECK_EQ((m.bst(row) >> 14) & 3, ST_NON_BIASED);
    CHECK_EQ((m.bst(row) >> 18) & 3, ST_BIASED_T);

    // A discovered COND steps by its recorded direction
    m.set_bst(row, 0);
    j = make_job(m, pc, e, true, OUT_UNREACHED, OUT_UNREACHED);
    j.lane[0].e.disc = Discovered{true, 9, BR_COND, false, false};
    { m.decide_work(j); m.train_bfn(j); }
    CHECK_EQ((m.bst(row) >> 18) & 3, ST_BIASED_NT);
    j.lane[0].e.disc.taken = true;
    { m.decide_work(j); m.train_bfn(j); }
    CHECK_EQ((m.bst(row) >> 18) & 3, ST_NON_BIASED);
    m.set_bst(row, (uint32_t)ST_BIASED_NT << 18);
    j.lane[0].e.disc.taken = false;
    { m.decide_work(j); m.train_bfn(j); }
    CHECK_EQ((m.bst(row) >> 18) & 3, ST_BIASED_NT);

    current = "weight rule";
    Model w;
    w.force_settings(LVL_NEURAL, false, false, 0, 0);
    j = make_job(w, pc, e, true, OUT_TAKEN, OUT_UNREACHED);
    j.lane[0].e.blk.slot[0].stat = ST_NON_BIASED;
    j.lane[0].e.blk.slot[0].sum = -3;
    j.lane[0].ghist = 0x1;   // newest outcome taken
    j.rs_valid[0] = true;
    j.rs_out[0] = false;
    j.rows[0] = 77;
    j.rows[1] = 78;
    uint32_t wrow = w2d_row(pc, 0, 0);
    w.set_w2d(wrow, 0, 2, 63);
    { w.decide_work(j); w.train_bfn(j); }
    CHECK_EQ(w.w2d(wrow, 0, 0), 1);
    CHECK_EQ(w.w2d(wrow, 0, 1), 1);
    CHECK_EQ((int)w.w2d(wrow, 0, 2), 62);
    CHECK_EQ((int)w.w2d(wrow, 0, 3), -1);
    // Word 0x13 ^ 1 of row 77, and the row of lane 1 in it
    CHECK_EQ((int)w.w1d(0, 0x49, 0), -1);
    CHECK_EQ((int)w.w1d(1, 78, 0), 0);
    CHECK_EQ((int)w.w2d(wrow, 1, 0), 0);
    CHECK_EQ(w.tcount(), 1);

    // Confident and correct: no weight change, count goes down only within theta
    Model c;
    c.force_settings(LVL_NEURAL, false, false, 0, 0);
    j = make_job(c, pc, e, true, OUT_TAKEN, OUT_UNREACHED);
    j.lane[0].e.blk.slot[0].stat = ST_NON_BIASED;
    j.lane[0].e.blk.slot[0].sum = 200;
    { c.decide_work(j); c.train_bfn(j); }
    CHECK_EQ(c.w2d(wrow, 0, 0), 0);
    CHECK_EQ(c.tcount(), 0);
    j.lane[0].e.blk.slot[0].sum = 105;
    { c.decide_work(j); c.train_bfn(j); }
    CHECK_EQ(c.w2d(wrow, 0, 0), 1);
    CHECK_EQ(c.tcount(), -1);

    current = "threshold rule";
    Model t;
    t.force_settings(LVL_NEURAL, false, false, 0, 0);
    j = make_job(t, pc, e, true, OUT_NOT_TAKEN, OUT_UNREACHED);
    j.lane[0].e.blk.slot[0].stat = ST_NON_BIASED;
    j.lane[0].e.blk.slot[0].sum = 500;
    for (int i = 0; i < 30; i++) { t.decide_work(j); t.train_bfn(j); }
    CHECK_EQ(t.threshold(), 105);
    CHECK_EQ(t.tcount(), 30);
    { t.decide_work(j); t.train_bfn(j); }
    CHECK_EQ(t.threshold(), 106);
    CHECK_EQ(t.tcount(), 0);
    j.lane[0].outcome[0] = OUT_TAKEN;
    j.lane[0].e.blk.slot[0].sum = 0;
    for (int i = 0; i < 32; i++) { t.decide_work(j); t.train_bfn(j); }
    CHECK_EQ(t.threshold(), 105);
    CHECK_EQ(t.tcount(), 0);

    // Saturation at -64
    Model s;
    s.force_settings(LVL_NEURAL, false, false, 0, 0);
    j = make_job(s, pc, e, true, OUT_NOT_TAKEN, OUT_UNREACHED);
    j.lane[0].e.blk.slot[0].stat = ST_NON_BIASED;
    j.lane[0].e.blk.slot[0].sum = 0;
    for (int i = 0; i < 70; i++) { s.decide_work(j); s.train_bfn(j); }
    CHECK_EQ((int)s.w2d(wrow, 0, 0), -64);
}

static void test_job_work() {
    current = "job work";
    Model m;
    m.force_settings(LVL_LOOP, false, false, 0, 0);
    uint64_t pc = 0x40000010;
    uint64_t e = btb_entry(btb_tag(pc, 0, 0), false, true, 2, 6, 1, BR_COND, 7, 8, false, 1);
    Job j = make_job(m, pc, e, true, OUT_TAKEN, OUT_NOT_TAKEN);
    j.lane[0].e.blk.slot[0].stat = ST_BIASED_T;
    j.lane[0].e.blk.slot[1].stat = ST_NON_BIASED;
    j.lane[0].e.blk.slot[1].sum = -200;
    m.decide_work(j);
    CHECK(!j.status_work && !j.weight_work && !j.loop_work);
    j.lane[0].e.blk.slot[1].sum = -50;
    m.decide_work(j);
    CHECK(!j.status_work && j.weight_work && !j.loop_work);
    CHECK(!j.lane[0].train[0] && j.lane[0].train[1]);
    j.lane[0].outcome[0] = OUT_NOT_TAKEN;
    j.lane[0].e.blk.slot[1].sum = 3;
    m.decide_work(j);
    CHECK(j.status_work && j.lane[0].status_slot[0] && !j.lane[0].status_slot[1]);
    CHECK(j.loop_work && j.lane[0].loop_slot[1] && !j.lane[0].loop_slot[0]);
    m.force_settings(LVL_BASE, false, false, 0, 0);
    j.level = LVL_BASE;
    m.decide_work(j);
    CHECK(!j.status_work && !j.weight_work && !j.loop_work);
}

static void test_loop_rule() {
    current = "loop rule";
    Model m;
    m.force_settings(LVL_LOOP, false, false, 0, 0);
    uint64_t pc = 0x40000010;
    uint64_t e = btb_entry(btb_tag(pc, 0, 0), false, true, 2, 6, 1, BR_NONE, 0, 0, false, 0);
    uint64_t q = slot_pc(pc, 2);
    uint32_t set = loop_set(q, 0, 0), tag = loop_tag(q, 0, 0);

    // Allocation on a wrong final direction without a hit
    Job j = make_job(m, pc, e, true, OUT_NOT_TAKEN, OUT_UNREACHED);
    j.lane[0].e.blk.slot[0].stat = ST_NON_BIASED;
    j.lane[0].e.blk.slot[0].reach = true;
    j.lane[0].e.blk.slot[0].taken = false;
    j.lane[0].e.blk.slot[0].sum = 4;
    { m.decide_work(j); m.train_loop(j); }
    const LoopEntry& a = m.loop((int)set * 4);
    CHECK(a.valid);
    CHECK_EQ(a.tag, tag);
    CHECK(a.dir);
    CHECK_EQ(a.trip, 0);
    CHECK_EQ(a.conf, 0);

    // Exit with a new count sets the trip count
    j.lane[0].e.blk.slot[0].lhit = true;
    j.lane[0].e.blk.slot[0].lid = (int)set * 4;
    j.lane[0].loop_count[0] = 7;
    { m.decide_work(j); m.train_loop(j); }
    CHECK_EQ(m.loop((int)set * 4).trip, 7);
    CHECK_EQ(m.loop((int)set * 4).conf, 0);
    // Exits at the trip count raise confidence to 3
    for (int i = 0; i < 4; i++) { m.decide_work(j); m.train_loop(j); }
    CHECK_EQ(m.loop((int)set * 4).conf, 3);
    // Continuing past the trip count clears it
    j.lane[0].outcome[0] = OUT_TAKEN;
    j.lane[0].loop_count[0] = 7;
    { m.decide_work(j); m.train_loop(j); }
    CHECK_EQ(m.loop((int)set * 4).conf, 0);
    // Continuing below the trip count changes nothing
    m.set_loop((int)set * 4, LoopEntry{true, tag, true, 7, 2});
    j.lane[0].loop_count[0] = 3;
    { m.decide_work(j); m.train_loop(j); }
    CHECK_EQ(m.loop((int)set * 4).conf, 2);

    // Full set with confident ways: no allocation
    for (int w = 0; w < 4; w++) m.set_loop((int)set * 4 + w, LoopEntry{true, (tag + 1 + w) & 0x3ff, true, 5, 1});
    j.lane[0].e.blk.slot[0].lhit = false;
    j.lane[0].outcome[0] = OUT_NOT_TAKEN;
    { m.decide_work(j); m.train_loop(j); }
    for (int w = 0; w < 4; w++) CHECK(m.loop((int)set * 4 + w).tag != tag);
    m.set_loop((int)set * 4 + 2, LoopEntry{true, 0, true, 5, 0});
    { m.decide_work(j); m.train_loop(j); }
    CHECK_EQ(m.loop((int)set * 4 + 2).tag, tag);
}

// -----------------------------------------------------------------------------
// L0 next PC
// -----------------------------------------------------------------------------
static void test_l0() {
    current = "l0";
    Model m;
    L0Entry e;
    e.valid = true;
    e.pc = 0x1000;
    CHECK_EQ(m.l0_next(e), 0x1010);
    e.s1typ = BR_COND;
    e.s1off = 5;
    e.s1ctr = 1;
    e.s1tgt = 0x2000;
    e.end = true;
    CHECK_EQ(m.l0_next(e), 0x1007);
    e.s1ctr = 2;
    CHECK_EQ(m.l0_next(e), 0x2000);
    e.s0v = true;
    e.s0ctr = 3;
    e.s0tgt = 0x3000;
    CHECK_EQ(m.l0_next(e), 0x3000);
    e.s0ctr = 1;
    e.s1typ = BR_RET;
    e.s1ctr = 0;
    CHECK_EQ(m.l0_next(e), 0x2000);
}

// -----------------------------------------------------------------------------
// Pair forms of the indices
// -----------------------------------------------------------------------------
static void test_pair_hashes() {
    current = "pair hashes";

    // BTB set: single fold s, then {s[8:5], s[3:1], s[0] ^ s[4] ^ P[4], P[4]}.
    // Start offsets 0 and 3 of one region keep sets of their own.
    CHECK_EQ(btb_set(0x10, 0, 0), 0x001);
    CHECK_EQ(btb_set(0x01, 0, 0), 0x002);
    CHECK_EQ(btb_set(0x03, 0, 0), 0x006);
    CHECK_EQ(btb_set(0x13, 0, 1), 0x107);

    // Status row: region 0x122 folds to 0x23, then {1, 1, 1 ^ 0 ^ 0, 0}
    CHECK_EQ(bst_row(0x1220, 0, 0), 0x26);
    CHECK_EQ(bst_row(0x1230, 0, 1), 0xa7);
    CHECK_EQ(bst_row(0x1230, 0, 0) & 1, 1);

    // 2D row: fold 0x12 ^ 0x01 = 0x13, then {0, 1, 1 ^ 1 ^ 1, 1}
    CHECK_EQ(w2d_row(0x0112, 0, 0), 0x07);
    CHECK_EQ(w2d_row(0x0112, 0x01000000u, 0), 0x05);

    // 1D word and lane
    CHECK_EQ(w1d_word(0xb7), 0x2e);
    CHECK_EQ(w1d_word(0x03), 0x03);
    CHECK_EQ(w1d_word(0xff), 0x3c);
    CHECK_EQ(w1d_lane(0x3ff), 3);
    CHECK_EQ(w1d_lane(0x155), 1);
    CHECK_EQ(w1d_lane(0x0c4), 2);
    CHECK_EQ(w1d_lane(0x400), 0);
    CHECK_EQ(w1d_pair_row(0x2e, 0x0c4), 0xba);

    // Indirect index with the path before the pair
    CHECK_EQ(ind_idx(0x10, 0, 0, 0), 0x001);
    CHECK_EQ(ind_idx(0x01, 0, 0, 0), 0x002);
    CHECK_EQ(ind_idx(0x00, 0x00000003u, 0, 0), 0x006);
    CHECK_EQ(ind_idx(0x00, 0x00000005u, 0, 0), 0x00a);
    CHECK_EQ(ind_idx(0x10, 0, 0, 1), 0x101);

    // A sequential pair always spans both halves
    uint64_t a = 0x40000020, s = seq_next(a);
    CHECK(half_of(s) != half_of(seq_next(s)));
    CHECK_EQ(btb_set(s, 0, 0) & 1, half_of(s));
    CHECK_EQ(btb_set(seq_next(s), 0, 0) & 1, half_of(seq_next(s)));
}

// -----------------------------------------------------------------------------
// L0 after-next record and candidates
// -----------------------------------------------------------------------------
static Block taken_block(uint64_t pc, uint64_t target) {
    Block b;
    b.pc = pc;
    b.hart = 0;
    b.bhit = true;
    b.slot[1].valid = true;
    b.slot[1].type = BR_JUMP;
    b.slot[1].off = 3;
    b.slot[1].reach = true;
    b.slot[1].taken = true;
    b.slot[1].target = target;
    b.next = target;
    return b;
}

static void test_l0_after_next() {
    current = "l0 after-next";
    Model m;
    m.force_settings(LVL_LOOP, false, false, 0, 0);
    int rec = -1;

    // X allocates entry 0 and becomes the record
    Block x = taken_block(0x1000, 0x2000);
    m.l0_apply(x);
    CHECK(m.l0(0).valid && m.l0(0).pc == 0x1000);
    CHECK(!m.l0(0).an_valid);
    CHECK(m.l0_record(0, rec) && rec == 0);

    // Y without a taken slot is not written: it gives X's after-next PC and
    // clears the record
    Block y;
    y.pc = 0x2000;
    y.next = seq_next(0x2000);
    m.l0_apply(y);
    CHECK(m.l0(0).an_valid);
    CHECK_EQ(m.l0(0).an_pc, 0x2010);
    CHECK(!m.l0_record(0, rec));

    // A hit with the same next PC keeps the after-next PC
    m.l0_apply(x);
    CHECK(m.l0(0).an_valid);
    CHECK(m.l0_record(0, rec) && rec == 0);

    // The record writes the next block's final next PC, taken or not
    Block z = taken_block(0x2000, 0x3000);
    m.l0_apply(z);
    CHECK_EQ(m.l0(0).an_pc, 0x3000);
    CHECK(m.l0_record(0, rec) && rec != 0);
    int z_entry = rec;

    // A rewrite clears the entry's after-next valid bit
    Block x2 = taken_block(0x1000, 0x2400);
    m.l0_apply(x2);
    CHECK(m.l0(z_entry).an_valid);
    CHECK_EQ(m.l0(z_entry).an_pc, 0x2400);
    CHECK(!m.l0(0).an_valid);
    CHECK(m.l0_record(0, rec) && rec == 0);

    // A redirect and a blank block clear the record
    m.l0_redirect(0);
    CHECK(!m.l0_record(0, rec));
    m.l0_apply(x2);
    CHECK(m.l0_record(0, rec));
    Block blank;
    blank.blank = true;
    blank.pc = 0x5000;
    m.l0_apply(blank);
    CHECK(!m.l0_record(0, rec));

    // A counter step that changes the L0 next PC clears the after-next PC
    Model c;
    c.force_settings(LVL_LOOP, false, false, 0, 0);
    Block w;
    w.pc = 0x1000;
    w.bhit = true;
    w.slot[0].valid = true;
    w.slot[0].type = BR_COND;
    w.slot[0].off = 2;
    w.slot[0].reach = true;
    w.slot[0].taken = true;
    w.slot[0].target = 0x1800;
    w.next = 0x1800;
    c.l0_apply(w);
    c.l0_apply(taken_block(0x1800, 0x1900));
    CHECK(c.l0(0).an_valid);
    // Not taken with the L0 next PC as final: counter 2 to 1, next sequential
    w.slot[0].taken = false;
    c.l0_apply(w);
    CHECK_EQ(c.l0(0).s0ctr, 1);
    CHECK(!c.l0(0).an_valid);

    current = "pair candidates";
    Pair p;
    p.hart = 0;
    p.valid = {true, false};
    p.blk[0].pc = 0x1000;
    CHECK_EQ(m.next_candidate(p).a, 0x1010);
    CHECK_EQ(m.next_candidate(p).b, 0x1020);
    CHECK(m.next_candidate(p).b_valid);

    // The key block is B when the pair has one
    p.valid = {true, true};
    p.blk[1].pc = 0x1010;
    CHECK_EQ(m.next_candidate(p).a, 0x1020);

    // L0 pair: C from the entry, D only in the other half
    p.blk[1].l0hit = true;
    p.blk[1].p0_next = 0x2000;
    p.blk[1].l0e.an_valid = false;
    Candidate n = m.next_candidate(p);
    CHECK(n.a == 0x2000 && !n.b_valid && n.cause == BOUT_L0);
    p.blk[1].l0e.an_valid = true;
    p.blk[1].l0e.an_pc = 0x2004;
    n = m.next_candidate(p);
    CHECK(n.a == 0x2000 && !n.b_valid && n.cause == BOUT_HALF);
    p.blk[1].l0e.an_pc = 0x2014;
    n = m.next_candidate(p);
    CHECK(n.a == 0x2000 && n.b_valid && n.b == 0x2014);

    // A blank pair reads no L0
    p.blank = true;
    n = m.next_candidate(p);
    CHECK(n.a == 0x1020 && n.b_valid && n.b == 0x1030);
}

// -----------------------------------------------------------------------------
// Pair credit
// -----------------------------------------------------------------------------
static void test_pair_credit() {
    current = "pair credit";
    Model m;
    m.force_settings(LVL_LOOP, false, false, 0, 0);

    // One hart: 48 entries. A needs free > blocks in flight + 1, B + 2.
    m.set_credit_state(0, 40, 6);
    CHECK(m.credit_a(0, false));
    CHECK(!m.credit_b(0));
    m.set_credit_state(0, 39, 6);
    CHECK(m.credit_b(0));
    m.set_credit_state(0, 41, 6);
    CHECK(!m.credit_a(0, false));

    // A restart needs no free entry
    m.set_credit_state(0, 48, 0);
    CHECK(m.credit_a(0, true));
    CHECK(!m.credit_b(0));

    // Two harts: 24 entries per half
    m.force_settings(LVL_LOOP, true, false, 0, 0);
    m.set_credit_state(1, 15, 6);
    CHECK(m.credit_b(1));
    m.set_credit_state(1, 16, 6);
    CHECK(!m.credit_b(1));
    CHECK(m.credit_a(1, false));
}

// -----------------------------------------------------------------------------
// Pair jobs
// -----------------------------------------------------------------------------
static void test_pair_job() {
    current = "pair job order";
    Model m;
    m.force_settings(LVL_NEURAL, false, false, 0, 0);
    uint64_t pa = 0x40000000, pb = 0x40000011;
    CHECK(half_of(pa) != half_of(pb));
    CHECK_EQ(w1d_lane(pa), w1d_lane(pb));
    uint64_t ea = btb_entry(btb_tag(pa, 0, 0), false, true, 2, 6, 1, BR_COND, 7, 8, false, 1);
    uint64_t eb = btb_entry(btb_tag(pb, 0, 0), false, true, 4, 6, 1, BR_NONE, 0, 0, false, 0);
    Job a = make_job(m, pa, ea, true, OUT_TAKEN, OUT_NOT_TAKEN);
    Job b = make_job(m, pb, eb, true, OUT_TAKEN, OUT_UNREACHED);
    Job j = a;
    j.lanes = 2;
    j.lane[1] = b.lane[0];
    for (int l = 0; l < 2; l++)
        for (int s = 0; s < 2; s++) {
            j.lane[l].e.blk.slot[s].stat = ST_NON_BIASED;
            j.lane[l].e.blk.slot[s].sum = -3;
        }
    j.lane[0].ghist = 0x1;
    j.lane[1].ghist = 0x2;
    j.rs_valid[0] = true;
    j.rs_out[0] = false;
    j.rows[0] = 77;
    m.decide_work(j);
    std::vector<int> order;
    m.job_order(j, order);
    CHECK_EQ(order.size(), 3);
    CHECK(order == std::vector<int>({0, 1, 2}));
    CHECK(j.weight_work && j.lane[0].weight_work && j.lane[1].weight_work);

    // Own 2D rows, one shared 1D row, threshold steps in slot order
    m.train_bfn(j);
    uint32_t ra = w2d_row(pa, 0, 0), rb = w2d_row(pb, 0, 0);
    CHECK(ra != rb);
    CHECK_EQ(m.w2d(ra, 0, 0), 1);
    CHECK_EQ(m.w2d(ra, 1, 0), (uint64_t)-1);
    CHECK_EQ(m.w2d(rb, 0, 0), 1);
    CHECK_EQ(m.w2d(ra, 0, 1), 1);                  // A: newest outcome taken
    CHECK_EQ(m.w2d(rb, 0, 1), (uint64_t)-1);       // B: newest outcome not taken
    CHECK_EQ(m.w2d(rb, 0, 2), 1);
    uint32_t row = w1d_pair_row(w1d_word(77), pa);
    CHECK_EQ(m.w1d(0, row, 0), (uint64_t)-2);      // A slot 0 and B slot 0
    CHECK_EQ(m.w1d(0, row, 1), 1);                 // A slot 1, not taken
    CHECK_EQ(m.tcount(), 1);                       // wrong, right, wrong

    current = "pair job loop ways";
    Model l;
    l.force_settings(LVL_LOOP, false, false, 0, 0);
    Job k = make_job(l, pa, ea, true, OUT_NOT_TAKEN, OUT_UNREACHED);
    Job k2 = make_job(l, pa, ea, true, OUT_NOT_TAKEN, OUT_UNREACHED);
    k.lanes = 2;
    k.lane[1] = k2.lane[0];
    for (int n = 0; n < 2; n++) {
        k.lane[n].e.blk.slot[0].stat = ST_NON_BIASED;
        k.lane[n].e.blk.slot[0].sum = 5;
    }
    l.decide_work(k);
    l.train_loop(k);
    uint32_t set = loop_set(slot_pc(pa, 2), 0, 0);
    CHECK(l.loop((int)set * 4).valid);
    CHECK(l.loop((int)set * 4 + 1).valid);       // B's slot takes the next way
}

// -----------------------------------------------------------------------------
// P3 check and loop sharing
// -----------------------------------------------------------------------------
static void test_pair_checks() {
    current = "p3 check";
    Block b;
    b.pc = 0x1000;
    b.slot[0].valid = true;
    b.slot[0].type = BR_COND;
    b.slot[0].p1_reach = b.slot[0].reach = true;
    b.slot[1].valid = true;
    b.slot[1].type = BR_JUMP;
    b.slot[1].p1_reach = b.slot[1].reach = true;
    b.slot[1].p1_taken = b.slot[1].taken = true;
    b.next = b.p1_next = 0x2000;
    CHECK(!Model::p3_fails(b));

    // Same next PC, other directions: slot 0 taken to the jump's target
    b.slot[0].taken = true;
    b.slot[1].reach = false;
    b.slot[1].taken = false;
    CHECK(Model::p3_fails(b));
    b.blank = true;
    CHECK(!Model::p3_fails(b));

    current = "unfiltered terms of B";
    Block a;
    a.slot[0].valid = true;
    a.slot[0].type = BR_COND;
    a.slot[0].p1_reach = true;
    a.slot[0].p1_taken = false;
    a.slot[1].valid = true;
    a.slot[1].type = BR_COND;
    a.slot[1].p1_reach = true;
    a.slot[1].p1_taken = true;
    CHECK_EQ(Model::shift_p1_outcomes(0x8001, a), 0x0005);
    a.slot[1].type = BR_JUMP;
    CHECK_EQ(Model::shift_p1_outcomes(0x8001, a), 0x0002);

    current = "loop sharing";
    Model m;
    m.force_settings(LVL_LOOP, false, false, 0, 0);
    uint64_t pa = 0x40000000;
    uint64_t q = slot_pc(pa, 2);
    uint32_t set = loop_set(q, 0, 0);
    m.set_loop((int)set * 4 + 1, LoopEntry{true, loop_tag(q, 0, 0), true, 4, 3});
    Block x;
    x.pc = pa;
    x.slot[0].valid = true;
    x.slot[0].type = BR_COND;
    x.slot[0].off = 2;
    Block y = x;
    m.read_loop(x);
    CHECK(x.slot[0].lhit && x.slot[0].lid == (int)set * 4 + 1);
    m.read_loop(y, &x);
    CHECK(!y.slot[0].lhit);
    x.slot[0].lhit = false;
    m.read_loop(y, &x);
    CHECK(y.slot[0].lhit);
}

// -----------------------------------------------------------------------------
// Loop lookups in slot order
// -----------------------------------------------------------------------------
static Block loop_block(uint64_t pc, int off0, int off1) {
    Block b;
    b.pc = pc;
    b.slot[0].valid = true;
    b.slot[0].type = BR_COND;
    b.slot[0].off = off0;
    b.slot[1].valid = off1 >= 0;
    b.slot[1].type = BR_COND;
    b.slot[1].off = off1 < 0 ? 0 : off1;
    return b;
}

static void test_loop_order() {
    current = "loop sets of one block";
    // The set takes the slot offset, so two slots of one block never share
    // an entry, in any mode or hart
    const uint32_t keys[] = {0, 0x5a17c3e9u, 0x0badf00du};
    uint64_t pc = 0x2468ace1357ull;
    for (int n = 0; n < 64; n++) {
        pc = (pc * 6364136223846793005ull + 1442695040888963407ull) & PC_MASK;
        for (uint32_t k : keys)
            for (int h = 0; h < HARTS; h++)
                for (int o0 = 0; o0 < 16; o0++)
                    for (int o1 = o0 + 1; o1 < 16; o1++)
                        CHECK(loop_set(slot_pc(pc, o0), k, h) != loop_set(slot_pc(pc, o1), k, h));
    }

    // A and B of a sequential pair: B's offset flipped in bit 0 gives A's
    // set and tag
    uint64_t pa = 0x40000000, pb = 0x40000010;
    CHECK(half_of(pa) != half_of(pb));
    CHECK_EQ(loop_set(slot_pc(pa, 2), 0, 0), loop_set(slot_pc(pb, 3), 0, 0));
    CHECK_EQ(loop_tag(slot_pc(pa, 2), 0, 0), loop_tag(slot_pc(pb, 3), 0, 0));
    CHECK_EQ(loop_set(slot_pc(pa, 6), 0, 0), loop_set(slot_pc(pb, 7), 0, 0));

    current = "loop lookups in slot order";
    Model m;
    m.force_settings(LVL_LOOP, false, false, 0, 0);
    uint32_t set = loop_set(slot_pc(pa, 2), 0, 0), tag = loop_tag(slot_pc(pa, 2), 0, 0);
    uint32_t set2 = loop_set(slot_pc(pa, 6), 0, 0), tag2 = loop_tag(slot_pc(pa, 6), 0, 0);
    int e1 = (int)set * 4 + 2, e2 = (int)set2 * 4;
    m.set_loop(e1 - 1, LoopEntry{true, (tag + 5) & 0x3ff, true, 9, 3});
    m.set_loop(e1, LoopEntry{true, tag, true, 4, 3});
    m.set_loop(e2, LoopEntry{true, tag2, false, 6, 1});

    // A1 hits its own entry, B0 and B1 both alias A's entries
    Block a = loop_block(pa, 2, 6);
    Block b = loop_block(pb, 3, 7);
    m.read_loop(a);
    CHECK(a.slot[0].lhit && a.slot[0].lid == e1);
    CHECK(a.slot[0].lconf && a.slot[0].ltrip == 4 && a.slot[0].ldir);
    CHECK(a.slot[1].lhit && a.slot[1].lid == e2);
    CHECK(!a.slot[1].lconf);
    m.read_loop(b, &a);
    CHECK(!b.slot[0].lhit && !b.slot[1].lhit);
    CHECK_EQ(b.slot[0].lid, 0);
    CHECK_EQ(m.stats().meet_loop_ab, 2);

    // An earlier slot filters a later one whether or not it is reached
    a.slot[1].p1_reach = a.slot[1].reach = false;
    b = loop_block(pb, 7, -1);
    m.read_loop(b, &a);
    CHECK(!b.slot[0].lhit);
    CHECK_EQ(m.stats().meet_loop_ab, 3);

    // A slot of A that did not hit filters nothing: B keeps its hit
    a.slot[1].lhit = false;
    b = loop_block(pb, 7, -1);
    m.read_loop(b, &a);
    CHECK(b.slot[0].lhit && b.slot[0].lid == e2);

    // B slot 1 after a B slot 0 that hit another entry keeps its hit
    Block c = loop_block(pb, 3, 7);
    Block lone = loop_block(pa, 9, -1);
    m.read_loop(lone);
    CHECK(!lone.slot[0].lhit);
    m.read_loop(c, &lone);
    CHECK(c.slot[0].lhit && c.slot[0].lid == e1);
    CHECK(c.slot[1].lhit && c.slot[1].lid == e2);

    // Two slots of one block on one entry: the second reports a miss. Only
    // a block built by hand gets here, as the sets above show.
    Block d = loop_block(pa, 2, 2);
    m.read_loop(d);
    CHECK(d.slot[0].lhit && d.slot[0].lid == e1);
    CHECK(!d.slot[1].lhit && !d.slot[1].lconf);
    CHECK_EQ(m.stats().meet_loop_slot, 1);

    // A slot that is not conditional looks nothing up and filters nothing
    Block f = loop_block(pa, 2, 2);
    f.slot[0].type = BR_JUMP;
    m.read_loop(f);
    CHECK(!f.slot[0].lhit);
    CHECK(f.slot[1].lhit && f.slot[1].lid == e1);

    // Lookups only at LOOP level
    Model base;
    base.force_settings(LVL_NEURAL, false, false, 0, 0);
    base.set_loop(e1, LoopEntry{true, tag, true, 4, 3});
    Block g = loop_block(pa, 2, -1);
    base.read_loop(g);
    CHECK(!g.slot[0].lhit);
}

// -----------------------------------------------------------------------------
// Job builder: discarded parts and the skid register
// -----------------------------------------------------------------------------
static void test_job_builder() {
    current = "job builder";
    uint64_t pc = 0x40000010;
    auto job = [](Model& m, uint64_t p, int hart, bool work) {
        uint64_t e = btb_entry(btb_tag(p, 0, hart), false, true, 2, 6, 3, BR_NONE, 0, 0, false, 0);
        Job j = make_job(m, p, e, true, OUT_TAKEN, OUT_UNREACHED);
        j.hart = hart;
        j.lane[0].e.blk.hart = hart;
        j.lane[0].e.blk.slot[0].stat = work ? ST_UNSEEN : ST_BIASED_T;
        return j;
    };
    using Arrivals = std::vector<std::pair<uint64_t, int>>;

    // A part of hart 0 meets a retire of hart 1: the retire waits one cycle,
    // and a chain of retires each waits one cycle until a cycle without a
    // retire that forms a job. A job without work still takes its cycle.
    {
        Model m;
        m.force_settings(LVL_LOOP, true, false, 0, 0);
        m.hold_orphan(0, job(m, pc, 0, true));
        m.offer_retire_job(job(m, pc + 0x100, 1, true));
        m.create_jobs();
        CHECK(m.skid_full());
        CHECK(m.arrivals() == Arrivals({{2, 0}}));
        m.next_cycle();
        m.offer_retire_job(job(m, pc + 0x200, 0, true));
        m.create_jobs();
        CHECK(m.skid_full());
        m.next_cycle();
        m.offer_retire_job(job(m, pc + 0x300, 1, false));
        m.create_jobs();
        CHECK(m.skid_full());
        m.next_cycle();
        m.create_jobs();
        CHECK(!m.skid_full());
        m.next_cycle();
        m.offer_retire_job(job(m, pc + 0x400, 1, true));
        m.create_jobs();
        CHECK(m.arrivals() == Arrivals({{2, 0}, {3, 1}, {4, 0}, {6, 1}}));
        CHECK_EQ(m.stats().orphan_wait, 1);
        CHECK_EQ(m.stats().skid_jobs, 3);
        CHECK(!m.failed());
    }

    // Parts of both harts discarded in one cycle: hart 0 in cycle 0, hart 1
    // in cycle 1, and a retire of cycle 1 waits for the part
    {
        Model m;
        m.force_settings(LVL_LOOP, true, false, 0, 0);
        m.hold_orphan(0, job(m, pc, 0, true));
        m.hold_orphan(1, job(m, pc, 1, true));
        m.create_jobs();
        CHECK_EQ(m.stats().orphan_both, 1);
        m.next_cycle();
        m.offer_retire_job(job(m, pc + 0x100, 0, true));
        m.create_jobs();
        CHECK(m.skid_full());
        m.next_cycle();
        m.create_jobs();
        CHECK(m.arrivals() == Arrivals({{2, 0}, {3, 1}, {4, 0}}));
        CHECK(!m.failed());
    }

    // A part without work takes its cycle as well
    {
        Model m;
        m.force_settings(LVL_LOOP, true, false, 0, 0);
        m.hold_orphan(1, job(m, pc, 1, false));
        m.offer_retire_job(job(m, pc + 0x100, 0, true));
        m.create_jobs();
        CHECK(m.skid_full());
        CHECK(m.arrivals().empty());
        m.next_cycle();
        m.create_jobs();
        CHECK(m.arrivals() == Arrivals({{3, 0}}));
    }

    // A retire job in the skid register when a part creates its job breaks
    // the rule, and so does a part that waits past cycle 1
    {
        Model m;
        m.force_settings(LVL_LOOP, true, false, 0, 0);
        m.hold_orphan(0, job(m, pc, 0, true));
        m.hold_orphan(1, job(m, pc, 1, true));
        m.offer_retire_job(job(m, pc + 0x100, 0, true));
        m.create_jobs();
        m.next_cycle();
        m.create_jobs();
        CHECK(m.failed());
    }
    {
        Model m;
        m.force_settings(LVL_LOOP, true, false, 0, 0);
        m.hold_orphan(1, job(m, pc, 1, true));
        m.next_cycle();
        m.next_cycle();
        m.create_jobs();
        CHECK(m.failed());
    }
}

// -----------------------------------------------------------------------------
// Statistical corrector
// -----------------------------------------------------------------------------
static void test_sc() {
    current = "sc hashes";
    CHECK_EQ(sc_mix8(0xff), 0xfc);
    CHECK_EQ(sc_mix8(0x01), 0x02);
    CHECK_EQ(sc_mix8(0x10), 0x02);
    CHECK_EQ(sc_mix8(0x11), 0x00);
    CHECK_EQ(sc_mix8(0x0e), 0x1c);
    CHECK_EQ(sc_short_row(0x35, 0xfff5), 0x05);
    // Path fold 0x04, swapped 0x40, global fold 0x26
    CHECK_EQ(sc_long_row(0x35, 0x1234, 0x01020304u), 0x59);
    for (uint32_t r = 0; r < 256; r += 37)
        for (uint32_t g = 0; g < 0x10000; g += 4099) {
            CHECK_EQ(sc_short_row(r, g) & 1, r & 1);
            CHECK_EQ(sc_long_row(r, g, g * 2654435761u) & 1, r & 1);
        }

    current = "sc sums";
    Model m;
    m.force_settings(LVL_LOOP, false, false, 0, 0);
    Pair pair;
    pair.valid = {true, false};
    Block& pb = pair.blk[0];
    pb.wread = true;
    pb.sc_bias[1][0] = 4;
    pb.sc_short[1] = -1;
    pb.sc_long[1] = 2;
    pb.sc_bias[1][1] = -32;
    m.sc_p2(pair, 13);
    // S_0 = 9 - 1 + 5 = 13, S_1 = -63 - 1 + 5 = -59, slot 0 sums are 3
    CHECK_EQ(pb.sc_sign_bits, 0x7);
    CHECK_EQ(pb.sc_conf_bits, 0xc);
    m.sc_p2(pair, 14);
    CHECK_EQ(pb.sc_conf_bits, 0x8);
    m.sc_p2(pair, 0);
    CHECK_EQ(pb.sc_conf_bits, 0xf);
    pb.wread = false;
    m.sc_p2(pair, 0);
    CHECK_EQ(pb.sc_sign_bits | pb.sc_conf_bits, 0);

    current = "sc decision";
    uint64_t pc = 0x40000012;
    Block b;
    b.pc = pc;
    b.bhit = true;
    b.bent = btb_entry(0, true, true, 3, 8, 2, BR_COND, 9, 0x40, false, 1);
    b.bst = (ST_NON_BIASED << 6) | (ST_NON_BIASED << 18);
    m.decide_p1(b);
    b.wread = true;
    b.w2d = {};
    b.w2d[0][0] = 3;      // slot 0, d = 1
    b.w2d[1][0] = -5;     // slot 1, d = 0
    b.hist_before = Hist{};
    b.sc_sign_bits = 1 << 2;            // slot 1, d = 0: taken
    b.sc_conf_bits = (1 << 2) | (1 << 1);
    m.decide_p3(b, 105);
    // Slot 0: the confident SC turns the taken neural direction
    CHECK(b.slot[0].sc_used && b.slot[0].sc_flip && !b.slot[0].sc_sign && b.slot[0].sc_conf);
    CHECK(!b.slot[0].taken && b.slot[1].reach);
    b.w2d[0][0] = -3;     // slot 0 not taken, slot 1 reached
    m.decide_p3(b, 105);
    CHECK(b.slot[1].reach && b.slot[1].taken && b.slot[1].sc_flip && b.slot[1].sc_used);
    CHECK_EQ(b.slot[1].src, SRC_NEURAL);
    CHECK(b.slot[1].sc_sign && b.slot[1].sc_conf);
    // Slot 0 with d = 0 reads bit 0, which is clear
    CHECK(!b.slot[0].sc_sign && !b.slot[0].sc_conf && !b.slot[0].sc_used);
    // A confident neural sum keeps its direction, the bits are still recorded
    m.decide_p3(b, 4);
    CHECK(!b.slot[1].taken && !b.slot[1].sc_flip && !b.slot[1].sc_used);
    CHECK(b.slot[1].sc_sign && b.slot[1].sc_conf);
    // At the threshold the sum is of low confidence
    m.decide_p3(b, 5);
    CHECK(b.slot[1].taken && b.slot[1].sc_flip);
    // SC disabled
    m.force_sc(false);
    m.decide_p3(b, 105);
    CHECK(!b.slot[1].taken && !b.slot[1].sc_flip && b.slot[1].sc_sign);
    m.force_sc(true);
    // Confidence bit of d clear
    b.sc_conf_bits = 0;
    m.decide_p3(b, 105);
    CHECK(!b.slot[1].taken && !b.slot[1].sc_conf && !b.slot[1].sc_used);
    b.sc_conf_bits = 1 << 2;
    // A confident loop entry decides ahead of the SC
    b.slot[1].lhit = true;
    b.slot[1].lconf = true;
    b.slot[1].ldir = false;
    b.slot[1].ltrip = 4;
    b.slot[1].lid = 9;
    m.set_final_count(0, 9, 1);
    m.decide_p3(b, 105);
    CHECK_EQ(b.slot[1].src, SRC_LOOP);
    CHECK(!b.slot[1].taken && !b.slot[1].sc_flip && b.slot[1].sc_sign && b.slot[1].sc_conf);
    b.slot[1].lhit = false;
    // A biased status records nothing
    b.bst = (ST_NON_BIASED << 6) | (ST_BIASED_NT << 18);
    m.decide_p1(b);
    m.decide_p3(b, 105);
    CHECK(!b.slot[1].sc_sign && !b.slot[1].sc_conf && !b.slot[1].sc_flip && !b.slot[1].taken);

    current = "sc work";
    uint64_t jpc = 0x40000010;
    uint64_t e = btb_entry(btb_tag(jpc, 0, 0), false, true, 2, 6, 1, BR_COND, 7, 8, false, 1);
    Job j = make_job(m, jpc, e, true, OUT_TAKEN, OUT_NOT_TAKEN);
    SlotPred& s0 = j.lane[0].e.blk.slot[0];
    SlotPred& s1 = j.lane[0].e.blk.slot[1];
    s0.stat = s1.stat = ST_NON_BIASED;
    s0.sum = 200;
    s1.sum = -200;
    s0.sc_sign = true;
    s0.sc_conf = true;
    s1.sc_sign = false;
    s1.sc_conf = true;
    m.decide_work(j);
    CHECK(!j.sc_work && !j.weight_work);
    s1.sc_conf = false;
    m.decide_work(j);
    CHECK(j.sc_work && !j.lane[0].sc_train[0] && j.lane[0].sc_train[1]);
    s1.sc_conf = true;
    s0.sc_sign = false;
    m.decide_work(j);
    CHECK(j.sc_work && j.lane[0].sc_train[0] && !j.lane[0].sc_train[1]);
    // Unresolved and biased slots never train the SC
    j.lane[0].outcome[0] = OUT_NOT_BRANCH;
    m.decide_work(j);
    CHECK(!j.sc_work);
    j.lane[0].outcome[0] = OUT_TAKEN;
    s0.stat = ST_BIASED_T;
    m.decide_work(j);
    CHECK(!j.sc_work);
    s0.stat = ST_NON_BIASED;
    j.level = LVL_BASE;
    m.decide_work(j);
    CHECK(!j.sc_work);
    j.level = LVL_NEURAL;
    m.decide_work(j);
    CHECK(j.sc_work);

    current = "sc rule";
    Model t;
    t.force_settings(LVL_NEURAL, false, false, 0, 0);
    j.lane[0].sc_ghist = 0xa5c3;
    j.lane[0].sc_path = 0x12345678;
    uint32_t bias, shrt, lng;
    t.sc_rows(j, 0, bias, shrt, lng);
    CHECK_EQ(bias, w2d_row(jpc, 0, 0));
    CHECK_EQ(shrt, sc_short_row(bias, 0xa5c3));
    CHECK_EQ(lng, sc_long_row(bias, 0xa5c3, 0x12345678));
    // Slot 0: sign wrong (not taken against a taken outcome), d = 1
    t.decide_work(j);
    t.train_sc(j);
    CHECK_EQ(t.sc_bias(bias, 0, 1), 1);
    CHECK_EQ(t.sc_bias(bias, 0, 0), 0);
    CHECK_EQ(t.sc_short(shrt, 0), 1);
    CHECK_EQ(t.sc_long(lng, 0), 1);
    CHECK_EQ(t.sc_short(shrt, 1), 0);
    CHECK_EQ(t.sc_count(), 1);
    CHECK_EQ(t.sc_threshold(), 32);
    // Both slots in job order: slot 1 trains for its missing confidence
    s1.sc_conf = false;
    t.decide_work(j);
    t.train_sc(j);
    CHECK_EQ(t.sc_bias(bias, 0, 1), 2);
    CHECK_EQ((int)t.sc_bias(bias, 1, 0), -1);
    CHECK_EQ((int)t.sc_short(shrt, 1), -1);
    CHECK_EQ((int)t.sc_long(lng, 1), -1);
    CHECK_EQ(t.sc_count(), 1);
    // Saturation at both ends
    t.set_sc_bias(bias, 0, 1, 31);
    t.set_sc_long(lng, 1, -32);
    t.decide_work(j);
    t.train_sc(j);
    CHECK_EQ(t.sc_bias(bias, 0, 1), 31);
    CHECK_EQ((int)t.sc_long(lng, 1), -32);
    CHECK(t.stats().sc_saturate >= 2);
    // The threshold rises at a count of +31 and falls at -32
    s1.sc_conf = true;
    t.decide_work(j);
    t.set_sc_threshold(32, 30);
    t.train_sc(j);
    CHECK_EQ(t.sc_threshold(), 33);
    CHECK_EQ(t.sc_count(), 0);
    s0.sc_sign = true;
    s0.sc_conf = false;
    t.decide_work(j);
    t.set_sc_threshold(33, -31);
    t.train_sc(j);
    CHECK_EQ(t.sc_threshold(), 32);
    CHECK_EQ(t.sc_count(), 0);
    t.set_sc_threshold(0, -31);
    t.train_sc(j);
    CHECK_EQ(t.sc_threshold(), 0);
    CHECK_EQ(t.sc_count(), 0);
    s0.sc_sign = false;
    t.decide_work(j);
    t.set_sc_threshold(255, 30);
    t.train_sc(j);
    CHECK_EQ(t.sc_threshold(), 255);
    CHECK_EQ(t.sc_count(), 0);

    // B's rows come from its own replica history, in the other half
    current = "sc pair rows";
    Job p = j;
    p.lanes = 2;
    p.lane[1] = j.lane[0];
    p.lane[1].e.blk.pc = jpc + 0x10;
    p.lane[1].sc_ghist = 0xa5c3 << 1;
    uint32_t b1, s1r, l1;
    t.sc_rows(p, 1, b1, s1r, l1);
    CHECK_EQ(b1 & 1, 1u - (bias & 1));
    CHECK_EQ(s1r, sc_short_row(b1, 0xa5c3 << 1));
    CHECK_EQ(l1 & 1, b1 & 1);
}

// -----------------------------------------------------------------------------
// Candidate pairs and P1 checks
// -----------------------------------------------------------------------------
static Block l0_block(uint64_t pc, uint64_t next, bool an_valid, uint64_t an_pc) {
    Block b;
    b.pc = pc;
    b.l0hit = true;
    b.p0_next = next;
    b.l0e.valid = true;
    b.l0e.pc = pc;
    b.l0e.an_valid = an_valid;
    b.l0e.an_pc = an_pc;
    return b;
}

static Pair pair_of(const Block& a, const Block* b) {
    Pair p;
    p.valid = {true, b != nullptr};
    p.blk[0] = a;
    if (b) p.blk[1] = *b;
    return p;
}

static void test_pair_candidate() {
    current = "candidate pairs";
    Model m;
    m.force_settings(LVL_LOOP, false, false, 0, 0);

    // Loop A (falls through) and B (jumps back to A), issued on the
    // sequential path as A and S: A's L0 pair replaces B's path
    uint64_t a_pc = 0x20000800, b_pc = 0x20000810, s_pc = 0x20000820;
    Block a = l0_block(a_pc, b_pc, true, a_pc);
    Block s;
    s.pc = s_pc;
    Pair p = pair_of(a, &s);
    Candidate c = m.next_candidate(p);
    CHECK_EQ(c.a, b_pc);
    CHECK(c.b_valid);
    CHECK_EQ(c.b, a_pc);

    // A hits with no after-next PC: A alone follows, cause L0
    p.blk[0] = l0_block(a_pc, b_pc, false, 0);
    c = m.next_candidate(p);
    CHECK_EQ(c.a, b_pc);
    CHECK(!c.b_valid);
    CHECK_EQ(c.cause, BOUT_L0);

    // A's L0 next PC is B: the key block B gives the pair
    Block b = l0_block(b_pc, a_pc, true, b_pc);
    p = pair_of(l0_block(a_pc, b_pc, true, a_pc), &b);
    c = m.next_candidate(p);
    CHECK_EQ(c.a, a_pc);
    CHECK(c.b_valid);
    CHECK_EQ(c.b, b_pc);

    // The same with B missing in the L0: the sequential pair of B
    Block b_miss;
    b_miss.pc = b_pc;
    p = pair_of(l0_block(a_pc, b_pc, true, a_pc), &b_miss);
    c = m.next_candidate(p);
    CHECK_EQ(c.a, seq_next(b_pc));
    CHECK_EQ(c.b, seq_next(seq_next(b_pc)));
    CHECK(c.b_valid);

    // A misses in the L0: the key block B decides, even when A leaves B
    Block a_miss;
    a_miss.pc = a_pc;
    p = pair_of(a_miss, &b);
    c = m.next_candidate(p);
    CHECK_EQ(c.a, a_pc);

    // A alone is its own key block
    p = pair_of(l0_block(a_pc, 0x20001000, false, 0), nullptr);
    c = m.next_candidate(p);
    CHECK_EQ(c.a, 0x20001000);

    // A blank pair always takes the sequential pair
    p = pair_of(l0_block(a_pc, b_pc, true, a_pc), &s);
    p.blank = true;
    c = m.next_candidate(p);
    CHECK_EQ(c.a, seq_next(s_pc));

    current = "p1 checks";
    bool disc = false;
    int at = -1;

    // B off A's path with P0 already on A's L0 pair: discard, no override
    Pair q = pair_of(a, &s);
    q.blk[0].p1_next = b_pc;
    q.blk[1].p1_next = seq_next(s_pc);
    q.loaded_a = b_pc;
    Model::p1_checks(q, disc, at);
    CHECK(disc);
    CHECK_EQ(at, -1);

    // The same when P0 followed B: discard and override at A
    q.loaded_a = seq_next(s_pc);
    Model::p1_checks(q, disc, at);
    CHECK(disc);
    CHECK_EQ(at, 0);

    // B on A's path, B's next PC differs from the loaded A: override at B
    q.blk[1].pc = b_pc;
    q.blk[1].p1_next = a_pc;
    q.loaded_a = b_pc;
    Model::p1_checks(q, disc, at);
    CHECK(!disc);
    CHECK_EQ(at, 1);
    q.loaded_a = a_pc;
    Model::p1_checks(q, disc, at);
    CHECK(!disc);
    CHECK_EQ(at, -1);

    // A alone
    Pair r = pair_of(a, nullptr);
    r.blk[0].p1_next = b_pc;
    r.loaded_a = s_pc;
    Model::p1_checks(r, disc, at);
    CHECK(!disc);
    CHECK_EQ(at, 0);
    r.blank = true;
    Model::p1_checks(r, disc, at);
    CHECK_EQ(at, -1);
}

// -----------------------------------------------------------------------------
// Hart-mode change and PC-valid bits
// -----------------------------------------------------------------------------
static void test_hart_mode_pc() {
    current = "hart mode pc";

    // Both PCs are dropped when the mode applies at the window's end
    Model m;
    m.force_settings(LVL_LOOP, true, false, 0, 0);
    m.set_pc(0, 0x20000000);
    m.set_pc(1, 0x20001000);
    m.request_hart_mode(false);
    int cycles = 0;
    while (m.hart_change_pending() && cycles < 8) {
        m.next_cycle();
        m.apply_hart_mode(false);
        cycles++;
    }
    CHECK(!m.hart_change_pending());
    CHECK(!m.two_hart());
    CHECK(!m.pc_valid(0));
    CHECK(!m.pc_valid(1));
    CHECK(!m.eligible(0, true));

    // A redirect taken in the cycle of the change keeps its hart's PC
    Model n;
    n.force_settings(LVL_LOOP, false, false, 0, 0);
    n.set_pc(0, 0x20000000);
    n.set_pc(1, 0x20001000);
    n.request_hart_mode(true);
    cycles = 0;
    while (n.hart_change_pending() && cycles < 8) {
        n.next_cycle();
        n.set_accepted(1, true);
        n.apply_hart_mode(false);
        cycles++;
    }
    CHECK(n.two_hart());
    CHECK(!n.pc_valid(0));
    CHECK(n.pc_valid(1));

    // A STATUS read of the new mode inside the window places the change
    Model k;
    k.force_settings(LVL_LOOP, true, false, 0, 0);
    k.set_pc(0, 0x20000000);
    k.request_hart_mode(false);
    k.next_cycle();
    k.apply_hart_mode(false, true);
    CHECK(k.hart_change_pending());
    k.next_cycle();
    k.apply_hart_mode(false, true);
    CHECK(!k.hart_change_pending());
    CHECK(!k.pc_valid(0));
}

int main() {
    test_hashes();
    test_update();
    test_plru_lfsr();
    test_decisions();
    test_weight_read();
    test_btb_rule();
    test_btb_repeat();
    test_ind_rule();
    test_bfn_rules();
    test_job_work();
    test_loop_rule();
    test_l0();
    test_pair_hashes();
    test_l0_after_next();
    test_pair_credit();
    test_pair_job();
    test_pair_checks();
    test_pair_candidate();
    test_hart_mode_pc();
    test_loop_order();
    test_job_builder();
    test_sc();
    std::printf("model_tests: %d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
