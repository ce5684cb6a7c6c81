// =============================================================================
// akb_hash.vh
// Index, tag and fold functions shared by the units
// =============================================================================

// -----------------------------------------------------------------------------
// Key folds
// -----------------------------------------------------------------------------
function [7:0] akb_key_fold8;
  input [31:0] hash_key;
  akb_key_fold8 = hash_key[7:0] ^ hash_key[15:8] ^ hash_key[23:16] ^ hash_key[31:24];
endfunction

function [8:0] akb_key_fold9;
  input [31:0] hash_key;
  akb_key_fold9 = hash_key[8:0] ^ hash_key[17:9] ^ hash_key[26:18] ^ {4'd0, hash_key[31:27]};
endfunction

function [10:0] akb_key_fold11;
  input [31:0] hash_key;
  akb_key_fold11 = hash_key[10:0] ^ hash_key[21:11] ^ {1'b0, hash_key[31:22]};
endfunction

function [11:0] akb_key_fold12;
  input [31:0] hash_key;
  akb_key_fold12 = hash_key[11:0] ^ hash_key[23:12] ^ {4'd0, hash_key[31:24]};
endfunction

// -----------------------------------------------------------------------------
// PC and path folds
// -----------------------------------------------------------------------------
function [7:0] akb_pc_fold8;
  input [46:0] hash_pc;
  akb_pc_fold8 = hash_pc[7:0] ^ hash_pc[15:8] ^ hash_pc[23:16] ^ hash_pc[31:24] ^ hash_pc[39:32] ^ {1'b0, hash_pc[46:40]};
endfunction

function [8:0] akb_pc_fold9;
  input [46:0] hash_pc;
  akb_pc_fold9 = hash_pc[8:0] ^ hash_pc[17:9] ^ hash_pc[26:18] ^ hash_pc[35:27] ^ hash_pc[44:36] ^ {7'd0, hash_pc[46:45]};
endfunction

function [7:0] akb_path_fold8;
  input [31:0] hash_path;
  akb_path_fold8 = hash_path[7:0] ^ hash_path[15:8] ^ hash_path[23:16] ^ hash_path[31:24];
endfunction

function [8:0] akb_path_fold9;
  input [31:0] hash_path;
  akb_path_fold9 = hash_path[8:0] ^ hash_path[17:9] ^ hash_path[26:18] ^ {4'd0, hash_path[31:27]};
endfunction

// -----------------------------------------------------------------------------
// BTB set and tag (block PC)
// -----------------------------------------------------------------------------
// The index and tag functions take pc[47:1], the effective key, which is zero
// in shared mode, and the hart.
function [8:0] akb_btb_set;
  input [46:0] hash_pc;
  input [31:0] hash_key;
  input        hash_hart;
  reg   [8:0]  hash_fold;
  begin
    hash_fold   = hash_pc[8:0] ^ hash_pc[17:9] ^ akb_key_fold9(hash_key) ^ {hash_hart, 8'd0};
    akb_btb_set = {hash_fold[8:5], hash_fold[3:1], hash_fold[0] ^ hash_fold[4] ^ hash_pc[4], hash_pc[4]};
  end
endfunction

function [11:0] akb_btb_tag;
  input [46:0] hash_pc;
  input [31:0] hash_key;
  input        hash_hart;
  akb_btb_tag = hash_pc[20:9] ^ hash_pc[32:21] ^ hash_pc[44:33] ^ {10'd0, hash_pc[46:45]} ^ akb_key_fold12(hash_key)
              ^ {hash_hart, 11'd0};
endfunction

// -----------------------------------------------------------------------------
// Branch status row (region of the block PC) and 2D weight row (block PC)
// -----------------------------------------------------------------------------
function [7:0] akb_bst_row;
  input [46:0] hash_pc;
  input [31:0] hash_key;
  input        hash_hart;
  reg   [42:0] hash_region;
  reg   [7:0]  hash_fold;
  begin
    hash_region      = hash_pc[46:4];
    hash_fold   = hash_region[7:0] ^ hash_region[15:8] ^ hash_region[23:16] ^ hash_region[31:24] ^ hash_region[39:32]
                ^ {5'd0, hash_region[42:40]} ^ akb_key_fold8(hash_key) ^ {hash_hart, 7'd0};
    akb_bst_row = {hash_fold[7:5], hash_fold[3:1], hash_fold[0] ^ hash_fold[4] ^ hash_pc[4], hash_pc[4]};
  end
endfunction

function [7:0] akb_w2d_row;
  input [46:0] hash_pc;
  input [31:0] hash_key;
  input        hash_hart;
  reg   [7:0]  hash_fold;
  begin
    hash_fold   = akb_pc_fold8(hash_pc) ^ akb_key_fold8(hash_key) ^ {hash_hart, 7'd0};
    akb_w2d_row = {hash_fold[7:5], hash_fold[3:1], hash_fold[0] ^ hash_fold[4] ^ hash_pc[4], hash_pc[4]};
  end
endfunction

// -----------------------------------------------------------------------------
// 1D weight row of depth 1 to 36
// -----------------------------------------------------------------------------
// w2d_row is akb_w2d_row() of the same block, so the shared terms are folded once.
function [7:0] akb_w1d_row;
  input [7:0]  hash_row;
  input [11:0] hash_tag;
  input [7:0]  hash_pos;
  input [5:0]  hash_depth;
  input [31:0] hash_path;
  reg   [13:0] hash_depth_mult;
  begin
    hash_depth_mult  = hash_depth * 8'd37;
    akb_w1d_row = hash_row ^ hash_tag[7:0] ^ {hash_tag[11:8], 4'd0} ^ hash_pos ^ hash_depth_mult[7:0]
                ^ akb_path_fold8(hash_path);
  end
endfunction

// Word of a pair in a 1D bank, from akb_w1d_row() of block A
function [5:0] akb_w1d_word;
  input [7:0] hash_row;
  akb_w1d_word = hash_row[7:2] ^ {4'd0, hash_row[1:0]};
endfunction

// Row of a block within the word of its pair
function [1:0] akb_w1d_lane;
  input [46:0] hash_pc;
  akb_w1d_lane = hash_pc[1:0] ^ hash_pc[3:2] ^ hash_pc[5:4] ^ hash_pc[7:6] ^ hash_pc[9:8];
endfunction

// -----------------------------------------------------------------------------
// Indirect index and tag
// -----------------------------------------------------------------------------
function [8:0] akb_ind_idx;
  input [46:0] hash_pc;
  input [31:0] hash_path;
  input [31:0] hash_key;
  input        hash_hart;
  reg   [8:0]  hash_fold;
  begin
    hash_fold   = akb_pc_fold9(hash_pc) ^ akb_path_fold9(hash_path) ^ akb_key_fold9(hash_key) ^ {hash_hart, 8'd0};
    akb_ind_idx = {hash_fold[8:5], hash_fold[3:1], hash_fold[0] ^ hash_fold[4] ^ hash_pc[4], hash_pc[4]};
  end
endfunction

// Zero marks an empty entry, so a zero hash is moved to one
function [10:0] akb_ind_tag;
  input [46:0] hash_pc;
  input [31:0] hash_key;
  input        hash_hart;
  reg   [10:0] hash_raw;
  begin
    hash_raw    = hash_pc[19:9] ^ hash_pc[30:20] ^ hash_pc[41:31] ^ {6'd0, hash_pc[46:42]} ^ akb_key_fold11(hash_key)
                ^ {hash_hart, 10'd0};
    akb_ind_tag = {hash_raw[10:1], hash_raw[0] | (hash_raw == 11'd0)};
  end
endfunction

// -----------------------------------------------------------------------------
// Loop set and tag (branch PC)
// -----------------------------------------------------------------------------
function [3:0] akb_loop_set;
  input [46:0] hash_pc;
  input [31:0] hash_key;
  input        hash_hart;
  reg   [7:0]  hash_key_fold;
  begin
    hash_key_fold     = akb_key_fold8(hash_key);
    akb_loop_set = hash_pc[3:0] ^ hash_pc[7:4] ^ hash_key_fold[3:0] ^ {hash_hart, 3'd0};
  end
endfunction

function [9:0] akb_loop_tag;
  input [46:0] hash_pc;
  input [31:0] hash_key;
  input        hash_hart;
  akb_loop_tag = hash_pc[17:8] ^ hash_pc[27:18] ^ {2'd0, akb_key_fold8(hash_key)} ^ {hash_hart, 9'd0};
endfunction

// -----------------------------------------------------------------------------
// History inputs of one branch (branch PC)
// -----------------------------------------------------------------------------
function [11:0] akb_rs_tag;
  input [46:0] hash_pc;
  akb_rs_tag = hash_pc[11:0] ^ hash_pc[23:12];
endfunction

function [1:0] akb_path_bits;
  input [46:0] hash_pc;
  akb_path_bits = hash_pc[1:0] ^ hash_pc[3:2];
endfunction

// -----------------------------------------------------------------------------
// Statistical corrector rows
// -----------------------------------------------------------------------------
// hash_row is akb_w2d_row() of the same block, which is also the bias row.
// The mix keeps the half in bit 0, so each block reads the half of its own PC.
function [7:0] akb_sc_mix8;
  input [7:0] hash_fold;
  akb_sc_mix8 = {hash_fold[7:5], hash_fold[3:1], hash_fold[0] ^ hash_fold[4], 1'b0};
endfunction

function [7:0] akb_sc_short_row;
  input [7:0]  hash_row;
  input [15:0] hash_ghist;
  akb_sc_short_row = hash_row ^ akb_sc_mix8({1'b0, hash_ghist[3:0], 3'd0});
endfunction

function [7:0] akb_sc_long_row;
  input [7:0]  hash_row;
  input [15:0] hash_ghist;
  input [31:0] hash_path;
  reg   [7:0]  hash_path_fold;
  begin
    hash_path_fold  = akb_path_fold8(hash_path);
    akb_sc_long_row = hash_row ^ akb_sc_mix8(hash_ghist[7:0] ^ hash_ghist[15:8] ^
                                             {hash_path_fold[3:0], hash_path_fold[7:4]});
  end
endfunction
