// =============================================================================
// akb_ctl.v
// Modes, drain, sweep, clock enables and PMU events
// =============================================================================

module akb_ctl (
    input wire clk,
    input wire rst_n,

    // APB4
    input  wire        psel_i,
    input  wire        penable_i,
    input  wire        pwrite_i,
    input  wire [11:0] paddr_i,
    input  wire [31:0] pwdata_i,
    input  wire [ 3:0] pstrb_i,
    input  wire [ 2:0] pprot_i,
    output wire [31:0] prdata_o,
    output wire        pready_o,
    output wire        pslverr_o,

    // Unit status
    input wire        ftq_nonblank,
    input wire        ftq_empty,
    input wire        pipe_nonblank_busy,
    input wire        trn_empty,
    input wire        trn_drop,
    input wire [ 7:0] bfn_theta,
    input wire [ 7:0] sc_theta,
    input wire [25:0] unit_events,

    // Settings and control
    output wire        ctl_ready,
    output wire [ 1:0] ctl_level,
    output wire        ctl_two_hart,
    output wire        ctl_sc_en,
    output wire [31:0] ctl_key0,
    output wire [31:0] ctl_key1,
    output wire        ctl_sweep,
    output wire [ 7:0] ctl_sweep_row,
    output wire        ctl_drain,
    output wire        ctl_hart_hold,
    output wire        ctl_clk_en_neural,
    output wire        ctl_clk_en_loop,
    output wire [25:0] ctl_pmu_event
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  `include "akb_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  reg                        ctl_ready_q;
  reg                        ctl_drain_q;
  reg                        ctl_reinit_q;
  reg                        ctl_sweep_q;
  reg  [AKB_SWEEP_ROW_W-1:0] ctl_row_q;
  reg  [                1:0] ctl_level_q;
  reg                        ctl_two_hart_q;
  reg                        ctl_keyed_q;
  reg                        ctl_sc_en_q;
  reg  [      AKB_KEY_W-1:0] ctl_key0_q;
  reg  [      AKB_KEY_W-1:0] ctl_key1_q;
  reg  [       AKB_EV_W-1:0] ctl_event_q;

  wire [                1:0] ctl_req_level;
  wire                       ctl_req_two_hart;
  wire                       ctl_req_keyed;
  wire                       ctl_req_sc_en;
  wire [      AKB_KEY_W-1:0] ctl_req_key0;
  wire [      AKB_KEY_W-1:0] ctl_req_key1;
  wire                       ctl_wr_change;
  wire                       ctl_wr_reinit;

  // ===========================================================================
  // Registers
  // ===========================================================================
  akb_ctl_apb u_apb (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .prdata_o          (prdata_o),
      .pready_o          (pready_o),
      .pslverr_o         (pslverr_o),
      .ctl_ready         (ctl_ready_q),
      .ctl_drain         (ctl_drain_q),
      .ctl_sweep         (ctl_sweep_q),
      .ctl_level         (ctl_level_q),
      .ctl_two_hart      (ctl_two_hart_q),
      .ctl_keyed         (ctl_keyed_q),
      .ctl_sc_en         (ctl_sc_en_q),
      .bfn_theta         (bfn_theta),
      .sc_theta          (sc_theta),
      .trn_drop          (trn_drop),
      .ctl_req_level_q   (ctl_req_level),
      .ctl_req_two_hart_q(ctl_req_two_hart),
      .ctl_req_keyed_q   (ctl_req_keyed),
      .ctl_req_sc_en_q   (ctl_req_sc_en),
      .ctl_req_key0_q    (ctl_req_key0),
      .ctl_req_key1_q    (ctl_req_key1),
      .ctl_wr_change     (ctl_wr_change),
      .ctl_wr_reinit     (ctl_wr_reinit)
  );

  // ===========================================================================
  // Ready
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_ready_q <= 1'b0;
    end else begin
      ctl_ready_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Drain and apply
  // ===========================================================================
  wire ctl_hart_change = (ctl_req_two_hart != ctl_two_hart_q);

  // A drain requested during a sweep waits for the sweep to finish, so the
  // sweep always runs under one set of settings.
  wire ctl_quiet = ~ftq_nonblank & ~pipe_nonblank_busy & trn_empty & ~ctl_sweep_q &
                   (~ctl_hart_change | ftq_empty);

  wire ctl_drain_end = ctl_drain_q & ctl_quiet;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_drain_q    <= 1'b0;
      ctl_reinit_q   <= 1'b0;
      ctl_level_q    <= AKB_LVL_LOOP;
      ctl_two_hart_q <= 1'b0;
      ctl_keyed_q    <= 1'b0;
      ctl_sc_en_q    <= 1'b1;
      ctl_key0_q     <= AKB_KEY_RESET;
      ctl_key1_q     <= AKB_KEY_RESET;
    end else begin
      ctl_drain_q  <= ctl_wr_change | ctl_wr_reinit | (ctl_drain_q & ~ctl_quiet);
      ctl_reinit_q <= ctl_wr_reinit | (ctl_reinit_q & ~ctl_drain_end);
      if (ctl_drain_end) begin
        ctl_level_q    <= ctl_req_level;
        ctl_two_hart_q <= ctl_req_two_hart;
        ctl_keyed_q    <= ctl_req_keyed;
        ctl_sc_en_q    <= ctl_req_sc_en;
        ctl_key0_q     <= ctl_req_keyed ? ctl_req_key0 : {AKB_KEY_W{1'b0}};
        ctl_key1_q     <= ctl_req_keyed ? ctl_req_key1 : {AKB_KEY_W{1'b0}};
      end
    end
  end

  // ===========================================================================
  // Sweep
  // ===========================================================================
  // The sweep flag resets high, so the tables are cleared once after every
  // reset without a command.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_sweep_q <= 1'b1;
      ctl_row_q   <= {AKB_SWEEP_ROW_W{1'b0}};
    end else if (ctl_sweep_q) begin
      ctl_row_q <= ctl_row_q + 1'b1;
      if (&ctl_row_q) begin
        ctl_sweep_q <= 1'b0;
      end
    end else if (ctl_drain_end && ctl_reinit_q) begin
      ctl_sweep_q <= 1'b1;
      ctl_row_q   <= {AKB_SWEEP_ROW_W{1'b0}};
    end
  end

  // ===========================================================================
  // PMU events
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_event_q <= {AKB_EV_W{1'b0}};
    end else begin
      ctl_event_q <= unit_events;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign ctl_ready = ctl_ready_q;
  assign ctl_level = ctl_level_q;
  assign ctl_two_hart = ctl_two_hart_q;
  assign ctl_sc_en = ctl_sc_en_q;
  assign ctl_key0 = ctl_key0_q;
  assign ctl_key1 = ctl_key1_q;
  assign ctl_sweep = ctl_sweep_q;
  assign ctl_sweep_row = ctl_row_q;
  assign ctl_drain = ctl_drain_q;
  assign ctl_hart_hold = ctl_drain_q & ctl_hart_change;
  assign ctl_clk_en_neural = (ctl_level_q == AKB_LVL_NEURAL) | (ctl_level_q == AKB_LVL_LOOP) |
                             ctl_sweep_q;
  assign ctl_clk_en_loop = (ctl_level_q == AKB_LVL_LOOP) | ctl_sweep_q;
  assign ctl_pmu_event = ctl_event_q;

endmodule
