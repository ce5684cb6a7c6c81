// =============================================================================
// akb_regs.vh
// APB register offsets, fields and reset values
// =============================================================================

// -----------------------------------------------------------------------------
// Byte offsets
// -----------------------------------------------------------------------------
localparam [11:0] AKB_REG_ID              = 12'h000;
localparam [11:0] AKB_REG_CTRL            = 12'h004;
localparam [11:0] AKB_REG_STATUS          = 12'h008;
localparam [11:0] AKB_REG_KEY0            = 12'h00C;
localparam [11:0] AKB_REG_KEY1            = 12'h010;
localparam [11:0] AKB_REG_THRESHOLD       = 12'h014;
localparam [11:0] AKB_REG_DROPPED         = 12'h018;
localparam [11:0] AKB_REG_SC_THRESH       = 12'h01C;

// -----------------------------------------------------------------------------
// ID
// -----------------------------------------------------------------------------
localparam [31:0] AKB_ID_VALUE            = 32'h414B_4201;

// -----------------------------------------------------------------------------
// CTRL
// -----------------------------------------------------------------------------
localparam integer AKB_CTRL_LEVEL_LSB     = 0;     // 2 bits
localparam integer AKB_CTRL_TWO_HART_BIT  = 4;
localparam integer AKB_CTRL_KEYED_BIT     = 8;
localparam integer AKB_CTRL_SC_EN_BIT     = 12;
localparam integer AKB_CTRL_REINIT_BIT    = 16;    // write 1, reads 0
localparam [1:0]   AKB_CTRL_LEVEL_RSVD    = 2'd3;
localparam [31:0]  AKB_CTRL_MASK          = 32'h0001_1113;
localparam [31:0]  AKB_CTRL_RESET         = 32'h0000_1002;

// -----------------------------------------------------------------------------
// STATUS
// -----------------------------------------------------------------------------
localparam integer AKB_STATUS_DRAIN_BIT    = 0;
localparam integer AKB_STATUS_SWEEP_BIT    = 1;
localparam integer AKB_STATUS_LEVEL_LSB    = 2;    // 2 bits
localparam integer AKB_STATUS_TWO_HART_BIT = 4;
localparam integer AKB_STATUS_KEYED_BIT    = 5;
localparam integer AKB_STATUS_SC_EN_BIT    = 6;
localparam integer AKB_STATUS_READY_BIT    = 8;
localparam [31:0]  AKB_STATUS_MASK         = 32'h0000_017F;
localparam [31:0]  AKB_STATUS_RESET        = 32'h0000_004A;

// -----------------------------------------------------------------------------
// KEY0, KEY1, THRESHOLD, DROPPED, SC_THRESH
// -----------------------------------------------------------------------------
localparam [31:0]  AKB_KEY_RESET          = 32'h0000_0000;
localparam integer AKB_THRESHOLD_LSB      = 0;     // 8 bits
localparam [31:0]  AKB_THRESHOLD_MASK     = 32'h0000_00FF;
localparam [31:0]  AKB_THRESHOLD_RESET    = 32'h0000_0069;
localparam [31:0]  AKB_DROPPED_RESET      = 32'h0000_0000;
localparam integer AKB_SC_THRESH_LSB      = 0;     // 8 bits
localparam [31:0]  AKB_SC_THRESH_MASK     = 32'h0000_00FF;
localparam [31:0]  AKB_SC_THRESH_RESET    = 32'h0000_0020;
