// =============================================================================
// akb_train_job.vh
// Training job record layout
// =============================================================================

// -----------------------------------------------------------------------------
// Control and addresses
// -----------------------------------------------------------------------------
localparam integer AKB_TJ_HART_BIT       = 0;
localparam integer AKB_TJ_NEED0_BIT      = 1;   // status row must be read
localparam integer AKB_TJ_NEED1_BIT      = 2;   // 2D and 1D rows must be read
localparam integer AKB_TJ_BTB_WE_BIT     = 3;
localparam integer AKB_TJ_IND_WE_BIT     = 4;
localparam integer AKB_TJ_PC_LSB         = 5;   // 47 bits, block PC
localparam integer AKB_TJ_BST_ROW_LSB    = 52;  // 8 bits
localparam integer AKB_TJ_W2D_ROW_LSB    = 60;  // 8 bits

// -----------------------------------------------------------------------------
// Status, weight and threshold work
// -----------------------------------------------------------------------------
// Sources 0 and 1 are the slots, source 2 the discovered branch
localparam integer AKB_TJ_SRC_LSB        = 68;  // 3 bits, status work per source
localparam integer AKB_TJ_OFF_LSB        = 71;  // 3 x 4 bits, offset per source
localparam integer AKB_TJ_TAKEN_LSB      = 83;  // 3 bits, outcome per source
localparam integer AKB_TJ_TRAIN_LSB      = 86;  // 2 bits, slot trains
localparam integer AKB_TJ_WRONG_LSB      = 88;  // 2 bits, sign of the recorded sum was wrong
localparam integer AKB_TJ_GHIST_LSB      = 90;  // 11 bits, bit 0 newest

// -----------------------------------------------------------------------------
// Loop work
// -----------------------------------------------------------------------------
localparam integer AKB_TJ_LOOP_SV_LSB    = 101; // 2 bits
localparam integer AKB_TJ_LOOP_HIT_LSB   = 103; // 2 bits
localparam integer AKB_TJ_LOOP_ID_LSB    = 105; // 2 x 6 bits
localparam integer AKB_TJ_LOOP_CNT_LSB   = 117; // 2 x 10 bits

// -----------------------------------------------------------------------------
// BTB and indirect writes
// -----------------------------------------------------------------------------
localparam integer AKB_TJ_BTB_SET_LSB    = 137; // 9 bits
localparam integer AKB_TJ_BTB_WAY_LSB    = 146; // 2 bits
localparam integer AKB_TJ_BTB_ALLOC_BIT  = 148;
localparam integer AKB_TJ_BTB_VWAYS_LSB  = 149; // 4 bits
localparam integer AKB_TJ_BTB_ENTRY_LSB  = 153; // 64 bits
localparam integer AKB_TJ_BTB_S1NEW_BIT  = 217;
localparam integer AKB_TJ_BTB_S1TGT_LSB  = 218; // 47 bits
localparam integer AKB_TJ_IND_IDX_LSB    = 265; // 9 bits
localparam integer AKB_TJ_IND_ENTRY_LSB  = 274; // 34 bits
localparam integer AKB_TJ_BTB_S1NEAR_BIT = 308; // slot 1 target within the near range
localparam integer AKB_TJ_BTB_S1DISP_LSB = 309; // 20 bits, near displacement of slot 1
localparam integer AKB_TJ_BTB_W          = AKB_TJ_IND_IDX_LSB - AKB_TJ_BTB_SET_LSB;
localparam integer AKB_TJ_WR_LSB         = AKB_TJ_BTB_SET_LSB;
localparam integer AKB_TJ_WR_W           = AKB_TJ_BTB_S1DISP_LSB + 20 - AKB_TJ_BTB_SET_LSB;

// -----------------------------------------------------------------------------
// Replica history, sized by the stack depth
// -----------------------------------------------------------------------------
localparam integer AKB_TJ_FIXED_W        = 329;
localparam integer AKB_TJ_RS_VALID_LSB   = AKB_TJ_FIXED_W;
localparam integer AKB_TJ_RS_OUT_LSB     = AKB_TJ_FIXED_W + RS_DEPTH;
localparam integer AKB_TJ_W1D_ROW_LSB    = AKB_TJ_FIXED_W + 2 * RS_DEPTH;  // 8 bits per depth
localparam integer AKB_TJ_W              = AKB_TJ_FIXED_W + 10 * RS_DEPTH;

// -----------------------------------------------------------------------------
// Update buffer
// -----------------------------------------------------------------------------
localparam integer AKB_TJ_JOBS           = 16;
localparam integer AKB_TJ_JOB_IDX_W      = 4;
localparam integer AKB_TJ_CNT_W          = 5;
