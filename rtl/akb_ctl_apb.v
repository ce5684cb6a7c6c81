// =============================================================================
// akb_ctl_apb.v
// APB4 slave and configuration registers
// =============================================================================

module akb_ctl_apb (
    input wire clk,
    input wire rst_n,

    // APB4
    input  wire        psel_i,
    input  wire        penable_i,
    input  wire        pwrite_i,
    input  wire [11:0] paddr_i,
    input  wire [31:0] pwdata_i,
    input  wire [ 3:0] pstrb_i,
    // Only the privileged bit is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [31:0] prdata_o,
    output wire        pready_o,
    output wire        pslverr_o,

    // Status for reads
    input wire       ctl_ready,
    input wire       ctl_drain,
    input wire       ctl_sweep,
    input wire [1:0] ctl_level,
    input wire       ctl_two_hart,
    input wire       ctl_keyed,
    input wire       ctl_sc_en,
    input wire [7:0] bfn_theta,
    input wire [7:0] sc_theta,
    input wire       trn_drop,

    // Requested settings
    output reg  [ 1:0] ctl_req_level_q,
    output reg         ctl_req_two_hart_q,
    output reg         ctl_req_keyed_q,
    output reg         ctl_req_sc_en_q,
    output reg  [31:0] ctl_req_key0_q,
    output reg  [31:0] ctl_req_key1_q,
    output wire        ctl_wr_change,
    output wire        ctl_wr_reinit
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  `include "akb_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Transfer capture
  // ===========================================================================
  // Address, data and controls are captured in every selected cycle, so the
  // access phase decodes from flops and no port-to-port path exists.
  reg        ctl_acc_q;
  reg [11:0] ctl_addr_q;
  reg        ctl_write_q;
  reg [31:0] ctl_wdata_q;
  reg [ 3:0] ctl_strb_q;
  reg        ctl_priv_q;
  reg [31:0] ctl_dropped_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_acc_q   <= 1'b0;
      ctl_addr_q  <= 12'd0;
      ctl_write_q <= 1'b0;
      ctl_wdata_q <= 32'd0;
      ctl_strb_q  <= 4'd0;
      ctl_priv_q  <= 1'b0;
    end else begin
      ctl_acc_q <= psel_i & (~penable_i | ~pready_o);
      if (psel_i) begin
        ctl_addr_q  <= paddr_i;
        ctl_write_q <= pwrite_i;
        ctl_wdata_q <= pwdata_i;
        ctl_strb_q  <= pstrb_i;
        ctl_priv_q  <= pprot_i[0];
      end
    end
  end

  // ===========================================================================
  // Decode
  // ===========================================================================
  wire ctl_sel_id = (ctl_addr_q == AKB_REG_ID);
  wire ctl_sel_ctrl = (ctl_addr_q == AKB_REG_CTRL);
  wire ctl_sel_status = (ctl_addr_q == AKB_REG_STATUS);
  wire ctl_sel_key0 = (ctl_addr_q == AKB_REG_KEY0);
  wire ctl_sel_key1 = (ctl_addr_q == AKB_REG_KEY1);
  wire ctl_sel_theta = (ctl_addr_q == AKB_REG_THRESHOLD);
  wire ctl_sel_drop = (ctl_addr_q == AKB_REG_DROPPED);
  wire ctl_sel_sc_theta = (ctl_addr_q == AKB_REG_SC_THRESH);

  wire ctl_mapped     = ctl_sel_id | ctl_sel_ctrl | ctl_sel_status | ctl_sel_key0 |
                        ctl_sel_key1 | ctl_sel_theta | ctl_sel_drop | ctl_sel_sc_theta;
  wire ctl_read_only = ctl_sel_id | ctl_sel_status | ctl_sel_theta | ctl_sel_drop |
                       ctl_sel_sc_theta;

  // Byte-lane merge
  function [31:0] merge_lanes;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    integer lane;
    begin
      merge_lanes = old_value;
      for (lane = 0; lane < 4; lane = lane + 1) begin
        if (strobe[lane]) merge_lanes[8*lane+:8] = new_value[8*lane+:8];
      end
    end
  endfunction

  wire [31:0] ctl_ctrl_rd;
  assign ctl_ctrl_rd = {
    19'd0, ctl_req_sc_en_q, 3'd0, ctl_req_keyed_q, 3'd0, ctl_req_two_hart_q, 2'd0, ctl_req_level_q
  };

  wire [31:0] ctl_ctrl_new = merge_lanes(ctl_ctrl_rd, ctl_wdata_q, ctl_strb_q);
  wire [1:0] ctl_new_level = ctl_ctrl_new[AKB_CTRL_LEVEL_LSB+:2];
  wire ctl_new_two_hart = ctl_ctrl_new[AKB_CTRL_TWO_HART_BIT];
  wire ctl_new_keyed = ctl_ctrl_new[AKB_CTRL_KEYED_BIT];
  wire ctl_new_sc_en = ctl_ctrl_new[AKB_CTRL_SC_EN_BIT];
  wire ctl_new_reinit = ctl_ctrl_new[AKB_CTRL_REINIT_BIT];
  wire [31:0] ctl_key0_new = merge_lanes(ctl_req_key0_q, ctl_wdata_q, ctl_strb_q);
  wire [31:0] ctl_key1_new = merge_lanes(ctl_req_key1_q, ctl_wdata_q, ctl_strb_q);

  // Error and completion
  wire ctl_err = ~ctl_mapped |
                 (ctl_write_q & ctl_read_only) |
                 (ctl_write_q & ~ctl_priv_q) |
                 (ctl_write_q & ctl_sel_ctrl & (ctl_new_level == AKB_CTRL_LEVEL_RSVD));

  wire ctl_done = ctl_acc_q & ctl_ready;
  wire ctl_wr_ok = ctl_done & ctl_write_q & ~ctl_err;

  // ===========================================================================
  // Requested settings
  // ===========================================================================
  wire ctl_wr_ctrl = ctl_wr_ok & ctl_sel_ctrl;
  wire ctl_wr_key0 = ctl_wr_ok & ctl_sel_key0;
  wire ctl_wr_key1 = ctl_wr_ok & ctl_sel_key1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_req_level_q    <= AKB_LVL_LOOP;
      ctl_req_two_hart_q <= 1'b0;
      ctl_req_keyed_q    <= 1'b0;
      ctl_req_sc_en_q    <= 1'b1;
      ctl_req_key0_q     <= AKB_KEY_RESET;
      ctl_req_key1_q     <= AKB_KEY_RESET;
    end else begin
      if (ctl_wr_ctrl) begin
        ctl_req_level_q    <= ctl_new_level;
        ctl_req_two_hart_q <= ctl_new_two_hart;
        ctl_req_keyed_q    <= ctl_new_keyed;
        ctl_req_sc_en_q    <= ctl_new_sc_en;
      end
      if (ctl_wr_key0) begin
        ctl_req_key0_q <= ctl_key0_new;
      end
      if (ctl_wr_key1) begin
        ctl_req_key1_q <= ctl_key1_new;
      end
    end
  end

  assign ctl_wr_change = (ctl_wr_ctrl & ((ctl_new_level != ctl_req_level_q) |
                                         (ctl_new_two_hart != ctl_req_two_hart_q) |
                                         (ctl_new_keyed != ctl_req_keyed_q) |
                                         (ctl_new_sc_en != ctl_req_sc_en_q))) |
                         (ctl_wr_key0 & (ctl_key0_new != ctl_req_key0_q)) |
                         (ctl_wr_key1 & (ctl_key1_new != ctl_req_key1_q));

  assign ctl_wr_reinit = ctl_wr_ctrl & ctl_new_reinit;

  // ===========================================================================
  // Dropped-job counter
  // ===========================================================================
  // A drop is added one cycle late from a register, and the register value
  // joins the count again, so DROPPED reads as if it were counted at once.
  // trn_drop arrives late in the cycle and would otherwise ripple through the
  // carry chain of the increment.
  reg         ctl_drop_pend_q;
  wire        ctl_dropped_full = (ctl_dropped_q == 32'hFFFF_FFFF);
  wire [31:0] ctl_dropped_now = ctl_dropped_q + {31'd0, ctl_drop_pend_q & ~ctl_dropped_full};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_drop_pend_q <= 1'b0;
      ctl_dropped_q   <= AKB_DROPPED_RESET;
    end else begin
      ctl_drop_pend_q <= trn_drop;
      ctl_dropped_q   <= ctl_dropped_now;
    end
  end

  // ===========================================================================
  // Read data and response
  // ===========================================================================
  wire [31:0] ctl_status_rd;
  assign ctl_status_rd = {
    23'd0, ctl_ready, 1'b0, ctl_sc_en, ctl_keyed, ctl_two_hart, ctl_level, ctl_sweep, ctl_drain
  };

  reg [31:0] ctl_rdata;

  always @(*) begin
    ctl_rdata = 32'd0;
    if (ctl_sel_id) ctl_rdata = AKB_ID_VALUE;
    if (ctl_sel_ctrl) ctl_rdata = ctl_ctrl_rd;
    if (ctl_sel_status) ctl_rdata = ctl_status_rd;
    if (ctl_sel_theta) ctl_rdata = {24'd0, bfn_theta};
    if (ctl_sel_drop) ctl_rdata = ctl_dropped_now;
    if (ctl_sel_sc_theta) ctl_rdata = {24'd0, sc_theta};
  end

  assign pready_o  = ctl_ready;
  assign pslverr_o = ctl_done & ctl_err;
  assign prdata_o  = (ctl_done & ~ctl_write_q & ~ctl_err) ? ctl_rdata : 32'd0;

endmodule
