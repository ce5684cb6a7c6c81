// =============================================================================
// akb_train_job.vh
// Training job and retire capture layouts
// =============================================================================

// -----------------------------------------------------------------------------
// Retired block as captured, one per job lane
// -----------------------------------------------------------------------------
localparam integer AKB_TR_LEVEL_LSB      = 0;   // 2 bits
localparam integer AKB_TR_OUTCOME_LSB    = 2;   // 4 bits
localparam integer AKB_TR_PC_LSB         = 6;   // 47 bits
localparam integer AKB_TR_NEXT_LSB       = 53;  // 47 bits
localparam integer AKB_TR_BHIT_BIT       = 100;
localparam integer AKB_TR_BWAY_LSB       = 101; // 2 bits
localparam integer AKB_TR_BVLD_LSB       = 103; // 4 bits
localparam integer AKB_TR_BENT_LSB       = 107; // 64 bits
localparam integer AKB_TR_IHIT_BIT       = 171;
localparam integer AKB_TR_IENT_LSB       = 172; // 34 bits
localparam integer AKB_TR_SV_LSB         = 206; // 2 bits
localparam integer AKB_TR_STYPE_LSB      = 208; // 2 x 3 bits
localparam integer AKB_TR_SOFF_LSB       = 214; // 2 x 4 bits
localparam integer AKB_TR_SSTAT_LSB      = 222; // 2 x 2 bits
localparam integer AKB_TR_SSUM_LSB       = 226; // 2 x 13 bits
localparam integer AKB_TR_SLHIT_LSB      = 252; // 2 bits
localparam integer AKB_TR_SLID_LSB       = 254; // 2 x 6 bits
localparam integer AKB_TR_DISC_V_BIT     = 266;
localparam integer AKB_TR_DISC_OFF_LSB   = 267; // 4 bits
localparam integer AKB_TR_DISC_TYPE_LSB  = 271; // 3 bits
localparam integer AKB_TR_DISC_CMP_BIT   = 274;
localparam integer AKB_TR_LOOP_CNT_LSB   = 275; // 2 x 10 bits
localparam integer AKB_TR_SCS_LSB        = 295; // 2 bits, SC sign bit of d per slot
localparam integer AKB_TR_SCC_LSB        = 297; // 2 bits, SC confidence bit of d per slot
localparam integer AKB_TR_SC_SHORT_LSB   = 299; // 8 bits, short row at the block's own retire
localparam integer AKB_TR_SC_LONG_LSB    = 307; // 8 bits, long row at the block's own retire
localparam integer AKB_TR_DISC_TAKEN_BIT = 315;
localparam integer AKB_TR_W              = 316;

// Replica before the pair, taken at the retire of block A
localparam integer AKB_TH_GHIST_LSB     = 0;   // 11 bits, bit 0 newest
localparam integer AKB_TH_PATH_LSB      = 11;  // 32 bits
localparam integer AKB_TH_RS_VALID_LSB  = 43;
localparam integer AKB_TH_RS_OUT_LSB    = 43 + RS_DEPTH;
localparam integer AKB_TH_W1D_ROW_LSB   = 43 + 2 * RS_DEPTH;  // 8 bits per depth
localparam integer AKB_TH_W             = 43 + 10 * RS_DEPTH;

// -----------------------------------------------------------------------------
// Job lane: control and addresses
// -----------------------------------------------------------------------------
localparam integer AKB_TL_VALID_BIT     = 0;
localparam integer AKB_TL_NEED0_BIT     = 1;   // status row must be read
localparam integer AKB_TL_NEED1_BIT     = 2;   // 2D row must be read
localparam integer AKB_TL_BTB_WE_BIT    = 3;
localparam integer AKB_TL_IND_WE_BIT    = 4;
localparam integer AKB_TL_PC_LSB        = 5;   // 47 bits, block PC
localparam integer AKB_TL_BST_ROW_LSB   = 52;  // 8 bits
localparam integer AKB_TL_W2D_ROW_LSB   = 60;  // 8 bits
localparam integer AKB_TL_W1D_LANE_LSB  = 68;  // 2 bits, row of the block in the 1D word

// -----------------------------------------------------------------------------
// Job lane: status, weight and threshold work
// -----------------------------------------------------------------------------
// Sources 0 and 1 are the slots, source 2 the discovered branch
localparam integer AKB_TL_SRC_LSB       = 70;  // 3 bits, status work per source
localparam integer AKB_TL_OFF_LSB       = 73;  // 3 x 4 bits, offset per source
localparam integer AKB_TL_TAKEN_LSB     = 85;  // 3 bits, outcome per source
localparam integer AKB_TL_TRAIN_LSB     = 88;  // 2 bits, slot trains
localparam integer AKB_TL_WRONG_LSB     = 90;  // 2 bits, sign of the recorded sum was wrong
localparam integer AKB_TL_GHIST_LSB     = 92;  // 11 bits, bit 0 newest

// -----------------------------------------------------------------------------
// Job lane: loop work
// -----------------------------------------------------------------------------
localparam integer AKB_TL_LOOP_SV_LSB   = 103; // 2 bits
localparam integer AKB_TL_LOOP_HIT_LSB  = 105; // 2 bits
localparam integer AKB_TL_LOOP_ID_LSB   = 107; // 2 x 6 bits
localparam integer AKB_TL_LOOP_CNT_LSB  = 119; // 2 x 10 bits

// -----------------------------------------------------------------------------
// Job lane: BTB and indirect writes
// -----------------------------------------------------------------------------
localparam integer AKB_TL_BTB_SET_LSB    = 139; // 9 bits
localparam integer AKB_TL_BTB_WAY_LSB    = 148; // 2 bits
localparam integer AKB_TL_BTB_ALLOC_BIT  = 150;
localparam integer AKB_TL_BTB_VWAYS_LSB  = 151; // 4 bits
localparam integer AKB_TL_BTB_ENTRY_LSB  = 155; // 64 bits
localparam integer AKB_TL_BTB_S1NEW_BIT  = 219;
localparam integer AKB_TL_BTB_S1TGT_LSB  = 220; // 47 bits
localparam integer AKB_TL_IND_IDX_LSB    = 267; // 9 bits
localparam integer AKB_TL_IND_ENTRY_LSB  = 276; // 34 bits
localparam integer AKB_TL_BTB_S1NEAR_BIT = 310; // slot 1 target within the near range
localparam integer AKB_TL_BTB_S1DISP_LSB = 311; // 20 bits, near displacement of slot 1
localparam integer AKB_TL_BTB_W          = AKB_TL_IND_IDX_LSB - AKB_TL_BTB_SET_LSB;
localparam integer AKB_TL_WR_LSB         = AKB_TL_BTB_SET_LSB;
localparam integer AKB_TL_WR_W           = AKB_TL_BTB_S1DISP_LSB + 20 - AKB_TL_BTB_SET_LSB;

// -----------------------------------------------------------------------------
// Job lane: corrector work
// -----------------------------------------------------------------------------
localparam integer AKB_TL_SC_TRAIN_LSB   = 331; // 2 bits, slot trains the SC
localparam integer AKB_TL_SC_WRONG_LSB   = 333; // 2 bits, recorded SC sign bit was wrong
localparam integer AKB_TL_SC_DIR_LSB     = 335; // 2 bits, recorded neural direction d
localparam integer AKB_TL_SC_SHORT_LSB   = 337; // 8 bits
localparam integer AKB_TL_SC_LONG_LSB    = 345; // 8 bits
localparam integer AKB_TL_W              = 353;

// -----------------------------------------------------------------------------
// Job: lane l at l * AKB_TL_W, then the shared fields
// -----------------------------------------------------------------------------
localparam integer AKB_TJ_HART_BIT      = 2 * AKB_TL_W;
localparam integer AKB_TJ_BTB_SAME_BIT  = 2 * AKB_TL_W + 1;  // B's BTB write repeats A's
localparam integer AKB_TJ_NEED0_BIT     = 2 * AKB_TL_W + 2;
localparam integer AKB_TJ_NEED1_BIT     = 2 * AKB_TL_W + 3;
localparam integer AKB_TJ_FIXED_W       = 2 * AKB_TL_W + 4;
localparam integer AKB_TJ_RS_VALID_LSB  = AKB_TJ_FIXED_W;
localparam integer AKB_TJ_RS_OUT_LSB    = AKB_TJ_FIXED_W + RS_DEPTH;
localparam integer AKB_TJ_W1D_WORD_LSB  = AKB_TJ_FIXED_W + 2 * RS_DEPTH;  // 6 bits per depth
localparam integer AKB_TJ_W             = AKB_TJ_FIXED_W + 8 * RS_DEPTH;

// Write fields of both lanes, as the post registers hold them
localparam integer AKB_TP_LANE_W        = AKB_PC_W + AKB_TL_WR_W;
localparam integer AKB_TP_W             = 2 * AKB_TP_LANE_W;

// -----------------------------------------------------------------------------
// Loop fields of a job, as the oldest job's own register holds them
// -----------------------------------------------------------------------------
localparam integer AKB_TO_PC_LSB        = 0;   // 43 bits, block PC above the offset
localparam integer AKB_TO_OFF_LSB       = 43;  // 2 x 4 bits, slot offsets
localparam integer AKB_TO_TAKEN_LSB     = 51;  // 2 bits
localparam integer AKB_TO_WRONG_LSB     = 53;  // 2 bits
localparam integer AKB_TO_SV_LSB        = 55;  // 2 bits
localparam integer AKB_TO_HIT_LSB       = 57;  // 2 bits
localparam integer AKB_TO_ID_LSB        = 59;  // 2 x 6 bits
localparam integer AKB_TO_CNT_LSB       = 71;  // 2 x 10 bits
localparam integer AKB_TO_LANE_W        = 91;
localparam integer AKB_TO_HART_BIT      = 2 * AKB_TO_LANE_W;
localparam integer AKB_TO_W             = 2 * AKB_TO_LANE_W + 1;

function [AKB_TO_W-1:0] akb_loop_fields;
  input [AKB_TJ_W-1:0] job;
  integer fl;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [AKB_TL_W-1:0] rec;
  /* verilator lint_on UNUSEDSIGNAL */
  begin
    akb_loop_fields = {AKB_TO_W{1'b0}};
    for (fl = 0; fl < AKB_LANES; fl = fl + 1) begin
      rec = job[fl*AKB_TL_W+:AKB_TL_W];
      akb_loop_fields[fl*AKB_TO_LANE_W+AKB_TO_PC_LSB+:AKB_PC_W-AKB_OFF_W] =
          rec[AKB_TL_PC_LSB+AKB_OFF_W+:AKB_PC_W-AKB_OFF_W];
      akb_loop_fields[fl*AKB_TO_LANE_W+AKB_TO_OFF_LSB+:8]   = rec[AKB_TL_OFF_LSB+:8];
      akb_loop_fields[fl*AKB_TO_LANE_W+AKB_TO_TAKEN_LSB+:2] = rec[AKB_TL_TAKEN_LSB+:2];
      akb_loop_fields[fl*AKB_TO_LANE_W+AKB_TO_WRONG_LSB+:2] = rec[AKB_TL_WRONG_LSB+:2];
      akb_loop_fields[fl*AKB_TO_LANE_W+AKB_TO_SV_LSB+:2]    = rec[AKB_TL_LOOP_SV_LSB+:2];
      akb_loop_fields[fl*AKB_TO_LANE_W+AKB_TO_HIT_LSB+:2]   = rec[AKB_TL_LOOP_HIT_LSB+:2];
      akb_loop_fields[fl*AKB_TO_LANE_W+AKB_TO_ID_LSB+:12]   = rec[AKB_TL_LOOP_ID_LSB+:12];
      akb_loop_fields[fl*AKB_TO_LANE_W+AKB_TO_CNT_LSB+:20]  = rec[AKB_TL_LOOP_CNT_LSB+:20];
    end
    akb_loop_fields[AKB_TO_HART_BIT] = job[AKB_TJ_HART_BIT];
  end
endfunction

// -----------------------------------------------------------------------------
// Update buffer
// -----------------------------------------------------------------------------
localparam integer AKB_TJ_JOBS          = 16;
localparam integer AKB_TJ_JOB_IDX_W     = 4;
localparam integer AKB_TJ_CNT_W         = 5;
localparam integer AKB_TJ_WAIT_LIMIT    = 8;  // cycles a BTB or indirect write waits before the level rises
localparam integer AKB_TJ_WAIT_W        = 4;
