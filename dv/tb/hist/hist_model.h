// =============================================================================
// hist_model.h
// Reference history state and update function
// =============================================================================

#ifndef HIST_MODEL_H
#define HIST_MODEL_H

#include <array>
#include <cstdint>
#include <vector>

namespace hist_model {

// ----------------------------------------------------------------------------
// Encodings
// ----------------------------------------------------------------------------

enum BranchType { BR_NONE = 0, BR_COND = 1, BR_JUMP = 2, BR_CALL = 3, BR_RET = 4, BR_IJUMP = 5, BR_ICALL = 6 };
enum Status { ST_UNSEEN = 0, ST_BIASED_NT = 1, ST_BIASED_T = 2, ST_NON_BIASED = 3 };
enum Outcome { OUT_UNREACHED = 0, OUT_NOT_BRANCH = 1, OUT_NOT_TAKEN = 2, OUT_TAKEN = 3 };

constexpr int kGhistBits = 16;
constexpr int kPathBits = 32;
constexpr int kEntryBits = 22;
constexpr int kLoopEntries = 64;
constexpr int kCountMax = 1023;
constexpr int kPosMax = 255;

// ----------------------------------------------------------------------------
// Blocks
// ----------------------------------------------------------------------------

struct Slot {
  bool valid = false;
  bool reach = false;
  bool taken = false;
  bool cmp = false;
  bool not_branch = false;  // removed by a redirect that found no branch
  int off = 0;
  int type = BR_NONE;
  int stat = ST_UNSEEN;
  bool lhit = false;
  bool ldir = false;
  int lid = 0;
};

struct Block {
  uint64_t pc = 0;  // pc[47:1]
  bool blank = false;
  Slot slot[2];
};

inline uint64_t slot_pc(const Block& blk, int slot) {
  return (blk.pc & ~uint64_t(15)) | uint64_t(blk.slot[slot].off);
}

inline uint16_t rs_tag(uint64_t q) { return uint16_t((q ^ (q >> 12)) & 0xfff); }

inline uint8_t path_bits(uint64_t q) { return uint8_t((q ^ (q >> 2)) & 3); }

// ----------------------------------------------------------------------------
// History state of one hart
// ----------------------------------------------------------------------------

struct Entry {
  bool valid = false;
  uint16_t tag = 0;
  bool out = false;
  uint8_t pos = 0;
  bool operator==(const Entry& other) const {
    return valid == other.valid && tag == other.tag && out == other.out && pos == other.pos;
  }
};

struct State {
  uint16_t ghist = 0;
  uint32_t path = 0;
  std::vector<Entry> stack;
  std::array<uint16_t, kLoopEntries> count{};

  explicit State(int depth = 36) : stack(size_t(depth)) {}

  bool same_history(const State& other) const {
    return ghist == other.ghist && path == other.path && stack == other.stack;
  }
  bool same_counts(const State& other) const { return count == other.count; }
};

// One reached slot with direction taken
inline void update_slot(State& state, const Block& blk, int slot, bool taken, bool counts) {
  const Slot& s = blk.slot[slot];
  const uint64_t q = slot_pc(blk, slot);
  const uint16_t tag = rs_tag(q);
  const int depth = int(state.stack.size());

  if (s.type == BR_COND) {
    state.ghist = uint16_t((state.ghist << 1) | (taken ? 1 : 0));
    for (auto& entry : state.stack) {
      if (entry.valid && entry.pos < kPosMax) entry.pos++;
    }
    if (s.stat == ST_NON_BIASED) {
      int hit = -1;
      for (int d = 0; d < depth; d++) {
        if (state.stack[size_t(d)].valid && state.stack[size_t(d)].tag == tag) {
          hit = d;
          break;
        }
      }
      int last = (hit < 0) ? depth - 1 : hit;
      for (int d = last; d > 0; d--) state.stack[size_t(d)] = state.stack[size_t(d - 1)];
      state.stack[0] = Entry{true, tag, taken, 0};
    }
  }

  state.path = (state.path << 2) | path_bits(q);

  if (counts && s.lhit) {
    uint16_t& count = state.count[size_t(s.lid)];
    if (taken == s.ldir) {
      if (count < kCountMax) count++;
    } else {
      count = 0;
    }
  }
}

// A block with its own reach and direction bits
inline void update_block(State& state, const Block& blk, bool counts) {
  if (blk.blank) return;
  for (int slot = 0; slot < 2; slot++) {
    if (blk.slot[slot].valid && blk.slot[slot].reach) update_slot(state, blk, slot, blk.slot[slot].taken, counts);
  }
}

// A retired block with the retire outcomes as directions
inline void update_retired(State& state, const Block& blk, const int outcome[2]) {
  if (blk.blank) return;
  for (int slot = 0; slot < 2; slot++) {
    if (!blk.slot[slot].valid) continue;
    if (outcome[slot] == OUT_NOT_TAKEN || outcome[slot] == OUT_TAKEN)
      update_slot(state, blk, slot, outcome[slot] == OUT_TAKEN, true);
  }
}

// ----------------------------------------------------------------------------
// Index hashes
// ----------------------------------------------------------------------------

inline uint8_t fold_bytes(uint64_t value, int bits) {
  uint8_t fold = 0;
  for (int lsb = 0; lsb < bits; lsb += 8) fold ^= uint8_t((value >> lsb) & 0xff);
  return fold;
}

// Pair form, with the half of the PC in bit 0
inline uint8_t w2d_row(uint64_t pc, uint32_t key, int hart) {
  const uint8_t fold = uint8_t(fold_bytes(pc, 47) ^ fold_bytes(key, 32) ^ (hart << 7));
  const uint8_t p4 = uint8_t((pc >> 4) & 1);
  const uint8_t upper = uint8_t(((fold >> 5) << 4) | (((fold >> 1) & 7) << 1) | ((fold ^ (fold >> 4) ^ p4) & 1));
  return uint8_t((upper << 1) | p4);
}

inline uint8_t w1d_row(uint8_t w2d, const Entry& entry, int depth, uint32_t path) {
  return uint8_t(w2d ^ (entry.tag & 0xff) ^ ((entry.tag >> 8) << 4) ^ entry.pos ^ ((37 * depth) & 0xff) ^
                 fold_bytes(path, 32));
}

// Corrector rows: the 2D row with a mixed fold of the history
inline uint8_t sc_mix(uint8_t x) {
  const uint8_t top = uint8_t((x >> 5) & 7);
  const uint8_t mid = uint8_t((x >> 1) & 7);
  const uint8_t low = uint8_t((x ^ (x >> 4)) & 1);
  return uint8_t((top << 5) | (mid << 2) | (low << 1));
}

inline uint8_t sc_short_row(uint8_t w2d, uint16_t ghist) { return uint8_t(w2d ^ sc_mix(uint8_t((ghist & 15) << 3))); }

inline uint8_t sc_long_row(uint8_t w2d, uint16_t ghist, uint32_t path) {
  const uint8_t fold = fold_bytes(path, 32);
  const uint8_t swapped = uint8_t(((fold & 15) << 4) | (fold >> 4));
  return uint8_t(w2d ^ sc_mix(uint8_t((ghist & 0xff) ^ (ghist >> 8) ^ swapped)));
}

}  // namespace hist_model

#endif
