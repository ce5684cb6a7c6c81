// =============================================================================
// akb_model_defs.h
// Constants, bit vectors and hashes of the model
// =============================================================================
#pragma once

#include <algorithm>
#include <cstdint>
#include <string>
#include <vector>

namespace akb {

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
constexpr int      PC_W            = 47;
constexpr uint64_t PC_MASK         = (1ull << PC_W) - 1;
constexpr int      HARTS           = 2;
constexpr int      SLOTS           = 2;
constexpr int      LANES           = 2;
constexpr int      FTQ_DEPTH       = 48;
constexpr int      SNAP_INTERVAL   = 8;
constexpr int      RS_DEPTH        = 36;
constexpr int      GHIST_W         = 16;
constexpr int      UNFILT          = 11;
constexpr int      PATH_W          = 32;
constexpr int      HST_W           = GHIST_W + PATH_W + RS_DEPTH * 22;
constexpr int      BTB_SETS        = 512;
constexpr int      BTB_WAYS        = 4;
constexpr int      FAR_ENTRIES     = 16;
constexpr int      L0_ENTRIES      = 32;
constexpr int      BST_ROWS        = 256;
constexpr int      W2D_ROWS        = 256;
constexpr int      W2D_TERMS       = 12;
constexpr int      W1D_ROWS        = 256;
constexpr int      W_MAX           = 63;
constexpr int      W_MIN           = -64;
constexpr int      THETA_INIT      = 105;
constexpr int      SC_ROWS         = 256;
constexpr int      SC_MAX          = 31;
constexpr int      SC_MIN          = -32;
constexpr int      SC_THETA_INIT   = 32;
constexpr int      LOOP_SETS       = 16;
constexpr int      LOOP_WAYS       = 4;
constexpr int      LOOP_ENTRIES    = 64;
constexpr int      LOOP_CNT_MAX    = 1023;
constexpr int      IND_ENTRIES     = 512;
constexpr int      RAS_DEPTH       = 32;
constexpr int      UPDATE_BUFFER   = 16;
constexpr int      TRAIN_SLOT_LEVEL = 12;
constexpr int      SWEEP_ROWS      = 256;
constexpr uint32_t ID_VALUE        = 0x414B4201u;

// Branch types and redirect types
constexpr int BR_NONE  = 0;
constexpr int BR_COND  = 1;
constexpr int BR_JUMP  = 2;
constexpr int BR_CALL  = 3;
constexpr int BR_RET   = 4;
constexpr int BR_IJUMP = 5;
constexpr int BR_ICALL = 6;
constexpr int RD_FLUSH     = 0;
constexpr int RD_FLUSH_ALL = 7;
constexpr int DEC_NOT_BRANCH = 0;
constexpr int DEC_JUMP       = 1;

// Outcomes, statuses, sources, levels
constexpr int OUT_UNREACHED  = 0;
constexpr int OUT_NOT_BRANCH = 1;
constexpr int OUT_NOT_TAKEN  = 2;
constexpr int OUT_TAKEN      = 3;
constexpr int ST_UNSEEN     = 0;
constexpr int ST_BIASED_NT  = 1;
constexpr int ST_BIASED_T   = 2;
constexpr int ST_NON_BIASED = 3;
constexpr int SRC_COUNTER = 0;
constexpr int SRC_BIASED  = 1;
constexpr int SRC_LOOP    = 2;
constexpr int SRC_NEURAL  = 3;
constexpr int LVL_BASE   = 0;
constexpr int LVL_NEURAL = 1;
constexpr int LVL_LOOP   = 2;

// Roles of FTQ entries and causes of a pair without B
constexpr int ROLE_ALONE  = 0;
constexpr int ROLE_FIRST  = 1;
constexpr int ROLE_SECOND = 2;
constexpr int BOUT_HALF    = 0;
constexpr int BOUT_L0      = 1;
constexpr int BOUT_CREDIT  = 2;
constexpr int BOUT_RESTART = 3;

// BTB entry fields
constexpr int BE_TAG_LSB   = 52;
constexpr int BE_END_BIT   = 51;
constexpr int BE_S0V_BIT   = 50;
constexpr int BE_S0OFF_LSB = 46;
constexpr int BE_S0TGT_LSB = 34;
constexpr int BE_S0CTR_LSB = 32;
constexpr int BE_S0CMP_BIT = 31;
constexpr int BE_S1TYP_LSB = 28;
constexpr int BE_S1OFF_LSB = 24;
constexpr int BE_S1TGT_LSB = 4;
constexpr int BE_S1FAR_BIT = 3;
constexpr int BE_S1CMP_BIT = 2;
constexpr int BE_S1CTR_LSB = 0;

// Indirect entry fields
constexpr int IE_CTR_LSB = 0;
constexpr int IE_TGT_LSB = 2;
constexpr int IE_TAG_LSB = 23;

// Commit entry slot fields
constexpr int CS_VALID_BIT = 0;
constexpr int CS_REACH_BIT = 1;
constexpr int CS_TAKEN_BIT = 2;
constexpr int CS_CMP_BIT   = 3;
constexpr int CS_OFF_LSB   = 4;
constexpr int CS_TYPE_LSB  = 8;
constexpr int CS_STAT_LSB  = 11;
constexpr int CS_SRC_LSB   = 13;
constexpr int CS_SUM_LSB   = 15;
constexpr int CS_LHIT_BIT  = 28;
constexpr int CS_LDIR_BIT  = 29;
constexpr int CS_LID_LSB   = 30;
constexpr int CS_SCS_BIT   = 36;
constexpr int CS_SCC_BIT   = 37;
constexpr int CS_SCF_BIT   = 38;
constexpr int CS_W         = 39;

// Commit entry block fields
constexpr int CE_BLANK_BIT = 0;
constexpr int CE_CROSS_BIT = 1;
constexpr int CE_END_LSB   = 2;
constexpr int CE_PC_LSB    = 6;
constexpr int CE_NEXT_LSB  = 53;
constexpr int CE_BHIT_BIT  = 100;
constexpr int CE_BWAY_LSB  = 101;
constexpr int CE_BVLD_LSB  = 103;
constexpr int CE_BENT_LSB  = 107;
constexpr int CE_IHIT_BIT  = 171;
constexpr int CE_IENT_LSB  = 172;
constexpr int CE_RPTR_LSB  = 206;
constexpr int CE_RTOP_LSB  = 211;
constexpr int CE_L0HIT_BIT = 258;
constexpr int CE_L0IDX_LSB = 259;
constexpr int CE_SLOT_LSB  = 264;
constexpr int CE_W         = 264 + 2 * CS_W;

// PMU events
constexpr int EV_P1_OVERRIDE   = 0;
constexpr int EV_P3_OVERRIDE   = 1;
constexpr int EV_DEC_REDIRECT  = 2;
constexpr int EV_EXE_REDIRECT  = 3;
constexpr int EV_FLUSH         = 4;
constexpr int EV_REPAIR_CYCLE  = 5;
constexpr int EV_FTQ_FULL      = 6;
constexpr int EV_JOB_CREATED   = 7;
constexpr int EV_JOB_DROPPED   = 8;
constexpr int EV_TRAIN_SLOT    = 9;
constexpr int EV_LOOP_OVERRIDE = 10;
constexpr int EV_IND_HIT       = 11;
constexpr int EV_FETCH         = 12;
constexpr int EV_RETIRE        = 13;
constexpr int EV_BLANK         = 14;
constexpr int EV_L0_HIT        = 15;
constexpr int EV_PAIR          = 16;
constexpr int EV_B_OUT_HALF    = 17;
constexpr int EV_B_OUT_L0      = 18;
constexpr int EV_B_OUT_CREDIT  = 19;
constexpr int EV_B_OUT_RESTART = 20;
constexpr int EV_B_DISC_P1     = 21;
constexpr int EV_B_DISC_P3     = 22;
constexpr int EV_SC_CHANGE     = 23;
constexpr int EV_SC_RIGHT      = 24;
constexpr int EV_SC_WRONG      = 25;

// -----------------------------------------------------------------------------
// Bit helpers
// -----------------------------------------------------------------------------
inline uint64_t field(uint64_t v, int lsb, int n) {
    return n >= 64 ? (v >> lsb) : ((v >> lsb) & ((1ull << n) - 1));
}

inline uint64_t put(uint64_t v, int lsb, int n, uint64_t x) {
    uint64_t m = (n >= 64 ? ~0ull : ((1ull << n) - 1)) << lsb;
    return (v & ~m) | ((x << lsb) & m);
}

inline int64_t sext(uint64_t v, int n) {
    uint64_t m = 1ull << (n - 1);
    v &= (n >= 64 ? ~0ull : ((1ull << n) - 1));
    return (int64_t)((v ^ m) - m);
}

// Wide vector in Verilator word order, word 0 holds bits 31:0
struct Bits {
    std::vector<uint32_t> words;
    int width = 0;

    Bits() = default;
    explicit Bits(int w) : words((w + 31) / 32, 0u), width(w) {}

    uint64_t get(int lsb, int n) const {
        uint64_t v = 0;
        int done = 0;
        while (done < n) {
            int b = lsb + done;
            if (b >= width) break;
            int sh = b & 31;
            int take = std::min(32 - sh, n - done);
            uint64_t w = (words[b >> 5] >> sh) & (take == 32 ? 0xffffffffull : ((1ull << take) - 1));
            v |= w << done;
            done += take;
        }
        if (lsb + n > width && width > lsb) v &= (1ull << (width - lsb)) - 1;
        return v;
    }
    void set(int lsb, int n, uint64_t v) {
        for (int i = 0; i < n; i++) {
            int b = lsb + i;
            if (b >= width) break;
            uint32_t m = 1u << (b & 31);
            if ((v >> i) & 1ull) words[b >> 5] |= m;
            else words[b >> 5] &= ~m;
        }
    }
    bool operator==(const Bits& o) const { return width == o.width && words == o.words; }
    bool operator!=(const Bits& o) const { return !(*this == o); }
    std::string hex() const;
};

std::string hex64(uint64_t v);
std::string hexw(uint64_t v, int digits);

// -----------------------------------------------------------------------------
// Hashes
// -----------------------------------------------------------------------------
inline uint32_t chunk_fold(uint64_t v, int width, int chunk) {
    uint64_t r = 0, m = (1ull << chunk) - 1;
    for (int s = 0; s < width; s += chunk) r ^= (v >> s) & m;
    return (uint32_t)r;
}

inline uint32_t key_fold8(uint32_t k)  { return chunk_fold(k, 32, 8); }
inline uint32_t key_fold9(uint32_t k)  { return chunk_fold(k, 32, 9); }
inline uint32_t key_fold11(uint32_t k) { return chunk_fold(k, 32, 11); }
inline uint32_t key_fold12(uint32_t k) { return chunk_fold(k, 32, 12); }
inline uint32_t pc_fold8(uint64_t p)   { return chunk_fold(p & PC_MASK, 47, 8); }
inline uint32_t pc_fold9(uint64_t p)   { return chunk_fold(p & PC_MASK, 47, 9); }
inline uint32_t path_fold8(uint32_t h) { return chunk_fold(h, 32, 8); }
inline uint32_t path_fold9(uint32_t h) { return chunk_fold(h, 32, 9); }

// Pair forms keep the half pc[5] in bit 0. The single-block bit 4 is folded
// into bit 0 with pc[5] taken out, so bits 3:0 of a block PC still reach the
// index one to one.
inline uint32_t half_index(uint32_t single, int width, uint64_t p) {
    uint32_t p4 = (uint32_t)field(p, 4, 1);
    uint32_t upper = ((single >> 5) << 4) | (((single >> 1) & 7u) << 1) | ((single ^ (single >> 4) ^ p4) & 1u);
    return ((upper << 1) | p4) & ((1u << width) - 1);
}

inline uint32_t btb_set_single(uint64_t p, uint32_t k, int h) {
    return (uint32_t)(field(p, 0, 9) ^ field(p, 9, 9) ^ key_fold9(k) ^ ((uint32_t)h << 8)) & 0x1ff;
}
inline uint32_t btb_set(uint64_t p, uint32_t k, int h) { return half_index(btb_set_single(p, k, h), 9, p); }
inline uint32_t btb_tag(uint64_t p, uint32_t k, int h) {
    return (uint32_t)(field(p, 9, 12) ^ field(p, 21, 12) ^ field(p, 33, 12) ^ field(p, 45, 2) ^ key_fold12(k) ^
                      ((uint32_t)h << 11)) & 0xfff;
}
inline uint32_t bst_row_single(uint64_t p, uint32_t k, int h) {
    uint64_t region = field(p, 4, 43);
    return (chunk_fold(region, 43, 8) ^ key_fold8(k) ^ ((uint32_t)h << 7)) & 0xff;
}
inline uint32_t bst_row(uint64_t p, uint32_t k, int h) { return half_index(bst_row_single(p, k, h), 8, p); }
inline uint32_t w2d_row_single(uint64_t p, uint32_t k, int h) {
    return (pc_fold8(p) ^ key_fold8(k) ^ ((uint32_t)h << 7)) & 0xff;
}
inline uint32_t w2d_row(uint64_t p, uint32_t k, int h) { return half_index(w2d_row_single(p, k, h), 8, p); }
inline uint32_t w1d_row(uint32_t w2d, uint32_t tag, uint32_t pos, int depth, uint32_t path) {
    return (w2d ^ (tag & 0xff) ^ (((tag >> 8) & 0xf) << 4) ^ pos ^ ((uint32_t)(depth * 37) & 0xff) ^
            path_fold8(path)) & 0xff;
}
inline uint32_t w1d_word(uint32_t row) { return ((row >> 2) ^ (row & 3u)) & 0x3f; }
inline uint32_t w1d_lane(uint64_t p) {
    return (uint32_t)(field(p, 0, 2) ^ field(p, 2, 2) ^ field(p, 4, 2) ^ field(p, 6, 2) ^ field(p, 8, 2));
}
inline uint32_t w1d_pair_row(uint32_t word, uint64_t p) { return (word << 2) | w1d_lane(p); }
inline uint32_t ind_idx_single(uint64_t p, uint32_t path, uint32_t k, int h) {
    return (pc_fold9(p) ^ path_fold9(path) ^ key_fold9(k) ^ ((uint32_t)h << 8)) & 0x1ff;
}
inline uint32_t ind_idx(uint64_t p, uint32_t path, uint32_t k, int h) {
    return half_index(ind_idx_single(p, path, k, h), 9, p);
}
inline uint32_t ind_tag_hash(uint64_t p, uint32_t k, int h) {
    return (uint32_t)(field(p, 9, 11) ^ field(p, 20, 11) ^ field(p, 31, 11) ^ field(p, 42, 5) ^ key_fold11(k) ^
                      ((uint32_t)h << 10)) & 0x7ff;
}
inline uint32_t ind_tag(uint64_t p, uint32_t k, int h) {
    uint32_t t = ind_tag_hash(p, k, h);
    return t == 0 ? 1 : t;
}
inline uint32_t loop_set(uint64_t q, uint32_t k, int h) {
    return (uint32_t)(field(q, 0, 4) ^ field(q, 4, 4) ^ (key_fold8(k) & 0xf) ^ ((uint32_t)h << 3)) & 0xf;
}
inline uint32_t loop_tag(uint64_t q, uint32_t k, int h) {
    return (uint32_t)(field(q, 8, 10) ^ field(q, 18, 10) ^ key_fold8(k) ^ ((uint32_t)h << 9)) & 0x3ff;
}
// Statistical corrector rows. The mix keeps bit 0 clear, so the short and
// long rows of a block lie in the half of its bias row.
inline uint32_t sc_mix8(uint32_t x) {
    return ((x & 0xe0u) | (((x >> 1) & 7u) << 2) | (((x ^ (x >> 4)) & 1u) << 1)) & 0xffu;
}
inline uint32_t sc_short_row(uint32_t row, uint32_t ghist) { return (row ^ sc_mix8((ghist & 0xfu) << 3)) & 0xff; }
inline uint32_t sc_long_row(uint32_t row, uint32_t ghist, uint32_t path) {
    uint32_t f = path_fold8(path);
    uint32_t swap = ((f & 0xfu) << 4) | ((f >> 4) & 0xfu);
    return (row ^ sc_mix8((ghist ^ (ghist >> 8) ^ swap) & 0xffu)) & 0xff;
}
inline uint32_t rs_tag(uint64_t q) { return (uint32_t)(field(q, 0, 12) ^ field(q, 12, 12)); }
inline uint32_t path_bits(uint64_t q) { return (uint32_t)(field(q, 0, 2) ^ field(q, 2, 2)); }

// -----------------------------------------------------------------------------
// PC arithmetic on pc[47:1]
// -----------------------------------------------------------------------------
inline uint64_t seq_next(uint64_t p) { return (((p >> 4) + 1) << 4) & PC_MASK; }
inline uint64_t slot_pc(uint64_t p, int off) { return ((p & ~0xfull) | (uint64_t)off) & PC_MASK; }
inline uint64_t fall_through(uint64_t q, bool cmp) { return (q + (cmp ? 1 : 2)) & PC_MASK; }
inline int      half_of(uint64_t p) { return (int)field(p, 4, 1); }

}  // namespace akb
