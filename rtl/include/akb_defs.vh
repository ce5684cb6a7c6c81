// =============================================================================
// akb_defs.vh
// Shared widths, encodings and field layouts
// =============================================================================

// -----------------------------------------------------------------------------
// Addresses and blocks
// -----------------------------------------------------------------------------
localparam integer AKB_VA_W         = 48;
localparam integer AKB_PC_W         = 47;    // pc[47:1], bit 0 is always zero
localparam integer AKB_OFF_W        = 4;     // halfword offset in a 32-byte region
localparam integer AKB_REGION_W     = 43;    // pc[47:5]
localparam integer AKB_HARTS        = 2;
localparam integer AKB_HART_W       = 1;
localparam integer AKB_SLOTS        = 2;
localparam integer AKB_LANES        = 2;     // blocks of a pair, A on lane 0
localparam integer AKB_KEY_W        = 32;

// -----------------------------------------------------------------------------
// FTQ, snapshots, histories
// -----------------------------------------------------------------------------
localparam integer AKB_FTQ_DEPTH    = 48;
localparam integer AKB_FTQ_IDX_W    = 6;
localparam integer AKB_SNAP_INTERVAL = 8;
localparam integer AKB_SNAP_IDX_W   = 3;
localparam integer AKB_RS_DEPTH     = 36;    // recency stack positions
localparam integer AKB_RS_TAG_W     = 12;
localparam integer AKB_RS_POS_W     = 8;
localparam integer AKB_RS_ENTRY_W   = 22;    // valid, tag, outcome, position
localparam integer AKB_GHIST_W      = 16;
localparam integer AKB_UNFILT_W     = 11;    // unfiltered outcomes with 2D weights
localparam integer AKB_PATH_W       = 32;
localparam integer AKB_PATH_BITS    = 2;     // path bits shifted in per branch
localparam integer AKB_REPLAY_WIDTH = 2;     // FTQ entries replayed per cycle
localparam integer AKB_TRAIN_SLOT_LEVEL = 12; // update buffer level for training slots

// History state vector of one hart (H_spec, H_final, snapshot, replica)
localparam integer AKB_HST_GHIST_LSB = 0;
localparam integer AKB_HST_PATH_LSB  = AKB_GHIST_W;
localparam integer AKB_HST_RS_LSB    = AKB_GHIST_W + AKB_PATH_W;
localparam integer AKB_HST_W         = AKB_GHIST_W + AKB_PATH_W + AKB_RS_DEPTH * AKB_RS_ENTRY_W;

// Recency stack entry fields (within AKB_RS_ENTRY_W)
localparam integer AKB_RSE_POS_LSB   = 0;
localparam integer AKB_RSE_OUT_BIT   = 8;
localparam integer AKB_RSE_TAG_LSB   = 9;
localparam integer AKB_RSE_VALID_BIT = 21;

// -----------------------------------------------------------------------------
// Branch types, redirect types, outcomes
// -----------------------------------------------------------------------------
localparam [2:0] AKB_BR_NONE        = 3'd0;
localparam [2:0] AKB_BR_COND        = 3'd1;
localparam [2:0] AKB_BR_JUMP        = 3'd2;
localparam [2:0] AKB_BR_CALL        = 3'd3;
localparam [2:0] AKB_BR_RET         = 3'd4;
localparam [2:0] AKB_BR_IJUMP       = 3'd5;
localparam [2:0] AKB_BR_ICALL       = 3'd6;

// Execute redirect type: branch codes above, plus these two
localparam [2:0] AKB_RD_FLUSH       = 3'd0;
localparam [2:0] AKB_RD_FLUSH_ALL   = 3'd7;

// Decode redirect kind
localparam       AKB_DEC_NOT_BRANCH = 1'b0;
localparam       AKB_DEC_JUMP       = 1'b1;

// Retire outcome per slot
localparam [1:0] AKB_OUT_UNREACHED  = 2'd0;
localparam [1:0] AKB_OUT_NOT_BRANCH = 2'd1;
localparam [1:0] AKB_OUT_NOT_TAKEN  = 2'd2;
localparam [1:0] AKB_OUT_TAKEN      = 2'd3;

// Branch status
localparam [1:0] AKB_ST_UNSEEN      = 2'd0;
localparam [1:0] AKB_ST_BIASED_NT   = 2'd1;
localparam [1:0] AKB_ST_BIASED_T    = 2'd2;
localparam [1:0] AKB_ST_NON_BIASED  = 2'd3;

// Direction source of a conditional slot
localparam [1:0] AKB_SRC_COUNTER    = 2'd0;
localparam [1:0] AKB_SRC_BIASED     = 2'd1;
localparam [1:0] AKB_SRC_LOOP       = 2'd2;
localparam [1:0] AKB_SRC_NEURAL     = 2'd3;

// Role of an FTQ entry in its pair
localparam [1:0] AKB_ROLE_ALONE     = 2'd0;
localparam [1:0] AKB_ROLE_FIRST     = 2'd1;
localparam [1:0] AKB_ROLE_SECOND    = 2'd2;

// Cause of a pair issued without its second block
localparam [1:0] AKB_BOUT_HALF      = 2'd0;
localparam [1:0] AKB_BOUT_L0        = 2'd1;
localparam [1:0] AKB_BOUT_CREDIT    = 2'd2;
localparam [1:0] AKB_BOUT_RESTART   = 2'd3;

// Predictor level
localparam [1:0] AKB_LVL_BASE       = 2'd0;
localparam [1:0] AKB_LVL_NEURAL     = 2'd1;
localparam [1:0] AKB_LVL_LOOP       = 2'd2;

// -----------------------------------------------------------------------------
// BTB
// -----------------------------------------------------------------------------
localparam integer AKB_BTB_SETS     = 512;
localparam integer AKB_BTB_SET_W    = 9;
localparam integer AKB_BTB_WAYS     = 4;
localparam integer AKB_BTB_WAY_W    = 2;
localparam integer AKB_BTB_TAG_W    = 12;
localparam integer AKB_BTB_ENTRY_W  = 64;
localparam integer AKB_BTB_S0_TGT_W = 12;
localparam integer AKB_BTB_S1_TGT_W = 20;
localparam integer AKB_FAR_ENTRIES  = 16;
localparam integer AKB_FAR_IDX_W    = 4;
localparam integer AKB_FAR_W        = 31;    // target bits 47 to 17
localparam integer AKB_CTR_W        = 2;

// BTB entry fields
localparam integer AKB_BE_TAG_LSB   = 52;    // 12 bits
localparam integer AKB_BE_END_BIT   = 51;
localparam integer AKB_BE_S0V_BIT   = 50;
localparam integer AKB_BE_S0OFF_LSB = 46;    // 4 bits
localparam integer AKB_BE_S0TGT_LSB = 34;    // 12 bits, signed halfwords
localparam integer AKB_BE_S0CTR_LSB = 32;    // 2 bits
localparam integer AKB_BE_S0CMP_BIT = 31;
localparam integer AKB_BE_S1TYP_LSB = 28;    // 3 bits, AKB_BR_NONE when empty
localparam integer AKB_BE_S1OFF_LSB = 24;    // 4 bits
localparam integer AKB_BE_S1TGT_LSB = 4;     // 20 bits
localparam integer AKB_BE_S1FAR_BIT = 3;
localparam integer AKB_BE_S1CMP_BIT = 2;
localparam integer AKB_BE_S1CTR_LSB = 0;     // 2 bits

// -----------------------------------------------------------------------------
// L0
// -----------------------------------------------------------------------------
localparam integer AKB_L0_ENTRIES   = 32;
localparam integer AKB_L0_IDX_W     = 5;
localparam integer AKB_L0_KEY_W     = 8;     // folded key bits in the L0 tag

// -----------------------------------------------------------------------------
// Neural predictor
// -----------------------------------------------------------------------------
localparam integer AKB_BST_ROWS     = 256;   // two halves of 128, half in row bit 0
localparam integer AKB_BST_ROW_W    = 8;
localparam integer AKB_BST_ROW_BITS = 32;    // 16 offsets x 2 bits
localparam integer AKB_W_W          = 7;     // weight width
localparam integer AKB_W_MAX        = 63;
localparam integer AKB_W_MIN        = -64;
localparam integer AKB_W2D_ROWS     = 256;   // two halves of 128, half in row bit 0
localparam integer AKB_W2D_ROW_W    = 8;
localparam integer AKB_W2D_TERMS    = 12;    // bias plus 11 unfiltered outcomes
localparam integer AKB_W2D_ROW_BITS = 168;   // 2 slots x 12 x 7
localparam integer AKB_W1D_ROWS     = 256;
localparam integer AKB_W1D_ROW_W    = 8;
localparam integer AKB_W1D_ROW_BITS = 14;    // 2 slots x 7
localparam integer AKB_W1D_WORD_W   = 6;     // word of the pair, row bits 7:2
localparam integer AKB_W1D_LANE_W   = 2;     // row of the block in the word, row bits 1:0
localparam integer AKB_SUM_W        = 13;
localparam integer AKB_THETA_W      = 8;
localparam integer AKB_THETA_INIT   = 105;
localparam integer AKB_TC_W         = 6;     // threshold training counter, signed

// -----------------------------------------------------------------------------
// Statistical corrector
// -----------------------------------------------------------------------------
localparam integer AKB_SC_ROWS      = 256;   // per table, two halves of 128, half in row bit 0
localparam integer AKB_SC_ROW_W     = 8;
localparam integer AKB_SC_HALF_ROWS = 128;
localparam integer AKB_SC_WORD_W    = 7;     // row bits 7:1 within a half
localparam integer AKB_SC_CTR_W     = 6;     // signed counter, -32 to +31
localparam integer AKB_SC_CTR_MAX   = 31;
localparam integer AKB_SC_CTR_MIN   = -32;
localparam integer AKB_SC_BIAS_BITS = 24;    // 2 slots x 2 neural directions x 6
localparam integer AKB_SC_HIST_BITS = 12;    // short and long rows, 2 slots x 6
localparam integer AKB_SC_SUM_W     = 9;     // signed, -189 to +189
localparam integer AKB_SC_THETA_W   = 8;
localparam integer AKB_SC_THETA_INIT = 32;
localparam integer AKB_SC_TC_W      = 6;     // SC threshold training counter, signed

// -----------------------------------------------------------------------------
// Loop predictor
// -----------------------------------------------------------------------------
localparam integer AKB_LOOP_SETS    = 16;
localparam integer AKB_LOOP_SET_W   = 4;
localparam integer AKB_LOOP_WAYS    = 4;
localparam integer AKB_LOOP_ENTRIES = 64;
localparam integer AKB_LOOP_ID_W    = 6;
localparam integer AKB_LOOP_TAG_W   = 10;
localparam integer AKB_LOOP_CNT_W   = 10;    // trip and iteration counts to 1,023
localparam integer AKB_LOOP_CONF_W  = 2;
localparam integer AKB_LOOP_CNT_ALL = AKB_LOOP_ENTRIES * AKB_LOOP_CNT_W;

// -----------------------------------------------------------------------------
// Indirect predictor and return stack
// -----------------------------------------------------------------------------
localparam integer AKB_IND_ENTRIES  = 512;
localparam integer AKB_IND_IDX_W    = 9;
localparam integer AKB_IND_TAG_W    = 11;
localparam integer AKB_IND_TGT_W    = 21;    // target bits 21 to 1
localparam integer AKB_IND_ENTRY_W  = 34;    // tag, target, counter
localparam integer AKB_IE_CTR_LSB   = 0;
localparam integer AKB_IE_TGT_LSB   = 2;
localparam integer AKB_IE_TAG_LSB   = 23;
localparam integer AKB_RAS_DEPTH    = 32;
localparam integer AKB_RAS_PTR_W    = 5;

// -----------------------------------------------------------------------------
// Sweep
// -----------------------------------------------------------------------------
localparam integer AKB_SWEEP_ROWS   = 256;
localparam integer AKB_SWEEP_ROW_W  = 8;

// -----------------------------------------------------------------------------
// Commit bus and FTQ entry (one predicted block)
// -----------------------------------------------------------------------------
// Per-slot field group, AKB_CS_W bits, slot s at AKB_CE_SLOT_LSB + s * AKB_CS_W
localparam integer AKB_CS_VALID_BIT = 0;     // slot usable: BTB hit, present, at or after the start
localparam integer AKB_CS_REACH_BIT = 1;     // reached by the final prediction
localparam integer AKB_CS_TAKEN_BIT = 2;     // reached and taken in the final prediction
localparam integer AKB_CS_CMP_BIT   = 3;     // compressed instruction
localparam integer AKB_CS_OFF_LSB   = 4;     // 4 bits
localparam integer AKB_CS_TYPE_LSB  = 8;     // 3 bits
localparam integer AKB_CS_STAT_LSB  = 11;    // 2 bits, status read at prediction
localparam integer AKB_CS_SRC_LSB   = 13;    // 2 bits
localparam integer AKB_CS_SUM_LSB   = 15;    // 13 bits, signed neural sum
localparam integer AKB_CS_LHIT_BIT  = 28;    // loop entry hit
localparam integer AKB_CS_LDIR_BIT  = 29;    // loop entry direction
localparam integer AKB_CS_LID_LSB   = 30;    // 6 bits
localparam integer AKB_CS_SCS_BIT   = 36;    // SC sum of the neural direction is >= 0
localparam integer AKB_CS_SCC_BIT   = 37;    // SC sum of the neural direction reaches the SC threshold
localparam integer AKB_CS_SCF_BIT   = 38;    // the SC changed the final direction
localparam integer AKB_CS_W         = 39;

// Block fields
localparam integer AKB_CE_BLANK_BIT = 0;
localparam integer AKB_CE_CROSS_BIT = 1;
localparam integer AKB_CE_END_LSB   = 2;     // 4 bits, last halfword offset
localparam integer AKB_CE_PC_LSB    = 6;     // 47 bits
localparam integer AKB_CE_NEXT_LSB  = 53;    // 47 bits, predicted next PC
localparam integer AKB_CE_BHIT_BIT  = 100;
localparam integer AKB_CE_BWAY_LSB  = 101;   // 2 bits
localparam integer AKB_CE_BVLD_LSB  = 103;   // 4 bits, valid ways of the set
localparam integer AKB_CE_BENT_LSB  = 107;   // 64 bits, BTB entry as read
localparam integer AKB_CE_IHIT_BIT  = 171;
localparam integer AKB_CE_IENT_LSB  = 172;   // 34 bits, indirect entry as read
localparam integer AKB_CE_RPTR_LSB  = 206;   // 5 bits, RAS checkpoint pointer
localparam integer AKB_CE_RTOP_LSB  = 211;   // 47 bits, RAS checkpoint entry
localparam integer AKB_CE_L0HIT_BIT = 258;
localparam integer AKB_CE_L0IDX_LSB = 259;   // 5 bits
localparam integer AKB_CE_SLOT_LSB  = 264;
localparam integer AKB_CE_W         = 264 + 2 * AKB_CS_W;

// -----------------------------------------------------------------------------
// PMU events
// -----------------------------------------------------------------------------
localparam integer AKB_EV_P1_OVERRIDE   = 0;
localparam integer AKB_EV_P3_OVERRIDE   = 1;
localparam integer AKB_EV_DEC_REDIRECT  = 2;
localparam integer AKB_EV_EXE_REDIRECT  = 3;
localparam integer AKB_EV_FLUSH         = 4;
localparam integer AKB_EV_REPAIR_CYCLE  = 5;
localparam integer AKB_EV_FTQ_FULL      = 6;
localparam integer AKB_EV_JOB_CREATED   = 7;
localparam integer AKB_EV_JOB_DROPPED   = 8;
localparam integer AKB_EV_TRAIN_SLOT    = 9;
localparam integer AKB_EV_LOOP_OVERRIDE = 10;
localparam integer AKB_EV_IND_HIT       = 11;
localparam integer AKB_EV_FETCH         = 12;
localparam integer AKB_EV_RETIRE        = 13;
localparam integer AKB_EV_BLANK         = 14;
localparam integer AKB_EV_L0_HIT        = 15;
localparam integer AKB_EV_PAIR          = 16;
localparam integer AKB_EV_B_OUT_HALF    = 17;
localparam integer AKB_EV_B_OUT_L0      = 18;
localparam integer AKB_EV_B_OUT_CREDIT  = 19;
localparam integer AKB_EV_B_OUT_RESTART = 20;
localparam integer AKB_EV_B_DISC_P1     = 21;
localparam integer AKB_EV_B_DISC_P3     = 22;
localparam integer AKB_EV_SC_CHANGE     = 23;
localparam integer AKB_EV_SC_RIGHT      = 24;
localparam integer AKB_EV_SC_WRONG      = 25;
localparam integer AKB_EV_W             = 26;
