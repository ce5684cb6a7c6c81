// =============================================================================
// akb_fv_model.svh
// History update, entry correction and return stack rules
// =============================================================================

localparam int HST_W = AKB_GHIST_W + AKB_PATH_W + RS_DEPTH * AKB_RS_ENTRY_W;
localparam int CE_W  = AKB_CE_W;
localparam int CS_W  = AKB_CS_W;
localparam int PC_W  = AKB_PC_W;

// Return stack operation codes of the redirect path
localparam logic [1:0] RAS_NONE = 2'd0;
localparam logic [1:0] RAS_PUSH = 2'd1;
localparam logic [1:0] RAS_POP  = 2'd2;

// ============================================================================
// Commit entry fields
// ============================================================================

function automatic logic [CS_W-1:0] ce_slot(input logic [CE_W-1:0] entry, input int slot);
  return entry[AKB_CE_SLOT_LSB+slot*CS_W+:CS_W];
endfunction

function automatic logic [PC_W-1:0] ce_pc(input logic [CE_W-1:0] entry);
  return entry[AKB_CE_PC_LSB+:PC_W];
endfunction

function automatic logic [PC_W-1:0] ce_slot_pc(input logic [CE_W-1:0] entry, input int slot);
  logic [PC_W-1:0] pc;
  pc = ce_pc(entry);
  return {pc[PC_W-1:4], ce_slot(entry, slot)[AKB_CS_OFF_LSB+:4]};
endfunction

// Return address of a call at offset off, in halfwords
function automatic logic [PC_W-1:0] ret_addr(input logic [PC_W-1:0] pc, input logic [3:0] off, input logic cmp);
  return {pc[PC_W-1:4], off} + (cmp ? 47'd1 : 47'd2);
endfunction

// ============================================================================
// Update function
// ============================================================================

// One slot: global outcome, recency stack, path
function automatic logic [HST_W-1:0] hist_slot(input logic [HST_W-1:0] hist, input logic cond,
                                               input logic dir, input logic [1:0] status,
                                               input logic [PC_W-1:0] pc);
  return hist_step(hist, cond, dir, status == AKB_ST_NON_BIASED, akb_rs_tag(pc), akb_path_bits(pc));
endfunction

// One slot from its tag and path bits
function automatic logic [HST_W-1:0] hist_step(input logic [HST_W-1:0] hist, input logic cond,
                                               input logic dir, input logic non_biased,
                                               input logic [AKB_RS_TAG_W-1:0] tag,
                                               input logic [AKB_PATH_BITS-1:0] path_bits);
  logic [AKB_GHIST_W-1:0]    ghist;
  logic [AKB_PATH_W-1:0]     path;
  logic [AKB_RS_ENTRY_W-1:0] stack[1:RS_DEPTH];
  logic [AKB_RS_POS_W-1:0]   pos;
  logic                      found;
  int                        last;

  ghist = hist[AKB_HST_GHIST_LSB+:AKB_GHIST_W];
  path  = hist[AKB_HST_PATH_LSB+:AKB_PATH_W];
  for (int depth = 1; depth <= RS_DEPTH; depth++)
    stack[depth] = hist[AKB_HST_RS_LSB+(depth-1)*AKB_RS_ENTRY_W+:AKB_RS_ENTRY_W];

  if (cond) begin
    ghist = {ghist[AKB_GHIST_W-2:0], dir};

    // Age every valid entry
    for (int depth = 1; depth <= RS_DEPTH; depth++) begin
      pos = stack[depth][AKB_RSE_POS_LSB+:AKB_RS_POS_W];
      if (stack[depth][AKB_RSE_VALID_BIT] && pos != 8'hFF)
        stack[depth][AKB_RSE_POS_LSB+:AKB_RS_POS_W] = pos + 8'd1;
    end

    // Move to the front
    if (non_biased) begin
      found = 1'b0;
      last  = RS_DEPTH;
      for (int depth = 1; depth <= RS_DEPTH; depth++)
        if (!found && stack[depth][AKB_RSE_VALID_BIT]
            && stack[depth][AKB_RSE_TAG_LSB+:AKB_RS_TAG_W] == tag) begin
          found = 1'b1;
          last  = depth;
        end
      for (int depth = RS_DEPTH; depth >= 2; depth--)
        if (depth <= last) stack[depth] = stack[depth-1];
      stack[1] = '0;
      stack[1][AKB_RSE_VALID_BIT] = 1'b1;
      stack[1][AKB_RSE_TAG_LSB+:AKB_RS_TAG_W] = tag;
      stack[1][AKB_RSE_OUT_BIT] = dir;
    end
  end

  path = {path[AKB_PATH_W-3:0], path_bits};

  hist_step[AKB_HST_GHIST_LSB+:AKB_GHIST_W] = ghist;
  hist_step[AKB_HST_PATH_LSB+:AKB_PATH_W]   = path;
  for (int depth = 1; depth <= RS_DEPTH; depth++)
    hist_step[AKB_HST_RS_LSB+(depth-1)*AKB_RS_ENTRY_W+:AKB_RS_ENTRY_W] = stack[depth];
endfunction

// Loop count of one watched entry
function automatic logic [AKB_LOOP_CNT_W-1:0] cnt_slot(input logic [AKB_LOOP_CNT_W-1:0] cnt,
                                                      input logic [CS_W-1:0] slot, input logic dir,
                                                      input logic [AKB_LOOP_ID_W-1:0] watch);
  if (slot[AKB_CS_LHIT_BIT] && slot[AKB_CS_LID_LSB+:AKB_LOOP_ID_W] == watch) begin
    if (dir != slot[AKB_CS_LDIR_BIT]) return '0;
    if (cnt != '1) return cnt + 1'b1;
  end
  return cnt;
endfunction

// Slot s takes part in the update, with direction dir. The commit bus and
// replay use the reach and taken bits, the replica the retire outcome.
function automatic logic slot_part(input logic [CE_W-1:0] entry, input int slot, input logic by_outcome,
                                   input logic [3:0] outcome);
  logic [1:0] out;
  out = outcome[2*slot+:2];
  if (by_outcome) return (out == AKB_OUT_NOT_TAKEN) || (out == AKB_OUT_TAKEN);
  return ce_slot(entry, slot)[AKB_CS_REACH_BIT];
endfunction

function automatic logic slot_dir(input logic [CE_W-1:0] entry, input int slot, input logic by_outcome,
                                  input logic [3:0] outcome);
  if (by_outcome) return outcome[2*slot+:2] == AKB_OUT_TAKEN;
  return ce_slot(entry, slot)[AKB_CS_TAKEN_BIT];
endfunction

function automatic logic [HST_W-1:0] hist_block(input logic [HST_W-1:0] hist, input logic [CE_W-1:0] entry,
                                                input logic by_outcome, input logic [3:0] outcome);
  logic [CS_W-1:0] slot;
  for (int index = 0; index < AKB_SLOTS; index++) begin
    slot = ce_slot(entry, index);
    if (!entry[AKB_CE_BLANK_BIT] && slot_part(entry, index, by_outcome, outcome))
      hist = hist_slot(hist, slot[AKB_CS_TYPE_LSB+:3] == AKB_BR_COND,
                       slot_dir(entry, index, by_outcome, outcome), slot[AKB_CS_STAT_LSB+:2],
                       ce_slot_pc(entry, index));
  end
  return hist;
endfunction

function automatic logic [AKB_LOOP_CNT_W-1:0] cnt_block(input logic [AKB_LOOP_CNT_W-1:0] cnt,
                                                       input logic [CE_W-1:0] entry, input logic by_outcome,
                                                       input logic [3:0] outcome,
                                                       input logic [AKB_LOOP_ID_W-1:0] watch);
  for (int index = 0; index < AKB_SLOTS; index++)
    if (!entry[AKB_CE_BLANK_BIT] && slot_part(entry, index, by_outcome, outcome))
      cnt = cnt_slot(cnt, ce_slot(entry, index), slot_dir(entry, index, by_outcome, outcome), watch);
  return cnt;
endfunction

// ============================================================================
// Correction of a redirected entry
// ============================================================================

// A type of zero marks no branch at the offset
function automatic logic [CE_W-1:0] ce_correct(input logic [CE_W-1:0] entry, input logic [3:0] off,
                                               input logic [2:0] btype, input logic taken);
  logic [CS_W-1:0] slot;
  for (int index = 0; index < AKB_SLOTS; index++) begin
    slot = ce_slot(entry, index);
    if (slot[AKB_CS_VALID_BIT]) begin
      if (slot[AKB_CS_OFF_LSB+:4] > off || (slot[AKB_CS_OFF_LSB+:4] == off && btype == AKB_RD_FLUSH)) begin
        slot[AKB_CS_REACH_BIT] = 1'b0;
        slot[AKB_CS_TAKEN_BIT] = 1'b0;
      end else if (slot[AKB_CS_OFF_LSB+:4] == off) begin
        // The entry now ends at this instruction, so its slot is reached even
        // when an earlier redirect had removed it
        slot[AKB_CS_REACH_BIT] = 1'b1;
        slot[AKB_CS_TAKEN_BIT] = taken;
      end
    end
    entry[AKB_CE_SLOT_LSB+index*CS_W+:CS_W] = slot;
  end
  return entry;
endfunction

// ============================================================================
// Return stack
// ============================================================================

// Final operation of a block, from slot 1
function automatic logic [1:0] ce_ras_op(input logic [CE_W-1:0] entry);
  logic [CS_W-1:0] slot;
  slot = ce_slot(entry, 1);
  if (entry[AKB_CE_BLANK_BIT] || !slot[AKB_CS_REACH_BIT] || !slot[AKB_CS_TAKEN_BIT]) return RAS_NONE;
  if (slot[AKB_CS_TYPE_LSB+:3] == AKB_BR_CALL || slot[AKB_CS_TYPE_LSB+:3] == AKB_BR_ICALL) return RAS_PUSH;
  if (slot[AKB_CS_TYPE_LSB+:3] == AKB_BR_RET) return RAS_POP;
  return RAS_NONE;
endfunction

function automatic logic [PC_W-1:0] ce_ras_push(input logic [CE_W-1:0] entry);
  return ret_addr(ce_pc(entry), ce_slot(entry, 1)[AKB_CS_OFF_LSB+:4], ce_slot(entry, 1)[AKB_CS_CMP_BIT]);
endfunction

function automatic logic [4:0] ras_inc(input logic [4:0] ptr);
  return (ptr == 5'(RAS_DEPTH - 1)) ? 5'd0 : ptr + 5'd1;
endfunction

function automatic logic [4:0] ras_dec(input logic [4:0] ptr);
  return (ptr == 5'd0) ? 5'(RAS_DEPTH - 1) : ptr - 5'd1;
endfunction

function automatic logic [4:0] ras_ptr_op(input logic [4:0] ptr, input logic [1:0] op);
  if (op == RAS_PUSH) return ras_inc(ptr);
  if (op == RAS_POP) return ras_dec(ptr);
  return ptr;
endfunction
