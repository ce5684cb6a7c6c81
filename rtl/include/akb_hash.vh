// =============================================================================
// akb_hash.vh : index, tag and fold functions shared by the units
// =============================================================================
// Every function takes pc[47:1] as a 47-bit value, the effective 32-bit key
// (zero in shared mode) and the hart. Include inside a module body.

// -----------------------------------------------------------------------------
// Key folds
// -----------------------------------------------------------------------------
function [7:0] akb_key_fold8;
  input [31:0] key;
  akb_key_fold8 = key[7:0] ^ key[15:8] ^ key[23:16] ^ key[31:24];
endfunction

function [8:0] akb_key_fold9;
  input [31:0] key;
  akb_key_fold9 = key[8:0] ^ key[17:9] ^ key[26:18] ^ {4'd0, key[31:27]};
endfunction

function [10:0] akb_key_fold11;
  input [31:0] key;
  akb_key_fold11 = key[10:0] ^ key[21:11] ^ {1'b0, key[31:22]};
endfunction

function [11:0] akb_key_fold12;
  input [31:0] key;
  akb_key_fold12 = key[11:0] ^ key[23:12] ^ {4'd0, key[31:24]};
endfunction

// -----------------------------------------------------------------------------
// PC and path folds
// -----------------------------------------------------------------------------
function [7:0] akb_pc_fold8;
  input [46:0] pc;
  akb_pc_fold8 = pc[7:0] ^ pc[15:8] ^ pc[23:16] ^ pc[31:24] ^ pc[39:32] ^ {1'b0, pc[46:40]};
endfunction

function [8:0] akb_pc_fold9;
  input [46:0] pc;
  akb_pc_fold9 = pc[8:0] ^ pc[17:9] ^ pc[26:18] ^ pc[35:27] ^ pc[44:36] ^ {7'd0, pc[46:45]};
endfunction

function [7:0] akb_path_fold8;
  input [31:0] path;
  akb_path_fold8 = path[7:0] ^ path[15:8] ^ path[23:16] ^ path[31:24];
endfunction

function [8:0] akb_path_fold9;
  input [31:0] path;
  akb_path_fold9 = path[8:0] ^ path[17:9] ^ path[26:18] ^ {4'd0, path[31:27]};
endfunction

// -----------------------------------------------------------------------------
// BTB set and tag (block PC)
// -----------------------------------------------------------------------------
function [8:0] akb_btb_set;
  input [46:0] pc;
  input [31:0] key;
  input        hart;
  akb_btb_set = pc[8:0] ^ pc[17:9] ^ akb_key_fold9(key) ^ {hart, 8'd0};
endfunction

function [11:0] akb_btb_tag;
  input [46:0] pc;
  input [31:0] key;
  akb_btb_tag = pc[20:9] ^ pc[32:21] ^ pc[44:33] ^ {10'd0, pc[46:45]} ^ akb_key_fold12(key);
endfunction

// -----------------------------------------------------------------------------
// Branch status row (region of the block PC) and 2D weight row (block PC)
// -----------------------------------------------------------------------------
function [7:0] akb_bst_row;
  input [46:0] pc;
  input [31:0] key;
  input        hart;
  reg   [42:0] region;
  begin
    region      = pc[46:4];
    akb_bst_row = region[7:0] ^ region[15:8] ^ region[23:16] ^ region[31:24] ^ region[39:32]
                ^ {5'd0, region[42:40]} ^ akb_key_fold8(key) ^ {hart, 7'd0};
  end
endfunction

function [7:0] akb_w2d_row;
  input [46:0] pc;
  input [31:0] key;
  input        hart;
  akb_w2d_row = akb_pc_fold8(pc) ^ akb_key_fold8(key) ^ {hart, 7'd0};
endfunction

// -----------------------------------------------------------------------------
// 1D weight row of depth 1 to 36
// -----------------------------------------------------------------------------
// w2d_row is akb_w2d_row() of the same block, so the shared terms are folded once.
function [7:0] akb_w1d_row;
  input [7:0]  w2d_row;
  input [11:0] rs_tag;
  input [7:0]  rs_pos;
  input [5:0]  depth;
  input [31:0] path;
  reg   [13:0] depth_mult;
  begin
    depth_mult  = depth * 8'd37;
    akb_w1d_row = w2d_row ^ rs_tag[7:0] ^ {rs_tag[11:8], 4'd0} ^ rs_pos ^ depth_mult[7:0]
                ^ akb_path_fold8(path);
  end
endfunction

// -----------------------------------------------------------------------------
// Indirect index and tag
// -----------------------------------------------------------------------------
function [8:0] akb_ind_idx;
  input [46:0] pc;
  input [31:0] path;
  input [31:0] key;
  input        hart;
  akb_ind_idx = akb_pc_fold9(pc) ^ akb_path_fold9(path) ^ akb_key_fold9(key) ^ {hart, 8'd0};
endfunction

function [10:0] akb_ind_tag;
  input [46:0] pc;
  input [31:0] key;
  akb_ind_tag = pc[19:9] ^ pc[30:20] ^ pc[41:31] ^ {6'd0, pc[46:42]} ^ akb_key_fold11(key);
endfunction

// -----------------------------------------------------------------------------
// Loop set and tag (branch PC)
// -----------------------------------------------------------------------------
function [3:0] akb_loop_set;
  input [46:0] pc;
  input [31:0] key;
  input        hart;
  reg   [7:0]  key_fold;
  begin
    key_fold     = akb_key_fold8(key);
    akb_loop_set = pc[3:0] ^ pc[7:4] ^ key_fold[3:0] ^ {hart, 3'd0};
  end
endfunction

function [9:0] akb_loop_tag;
  input [46:0] pc;
  input [31:0] key;
  akb_loop_tag = pc[17:8] ^ pc[27:18] ^ {2'd0, akb_key_fold8(key)};
endfunction

// -----------------------------------------------------------------------------
// History inputs of one branch (branch PC)
// -----------------------------------------------------------------------------
function [11:0] akb_rs_tag;
  input [46:0] pc;
  akb_rs_tag = pc[11:0] ^ pc[23:12];
endfunction

function [1:0] akb_path_bits;
  input [46:0] pc;
  akb_path_bits = pc[1:0] ^ pc[3:2];
endfunction
