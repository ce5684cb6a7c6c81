// =============================================================================
// akb_ctl_chk.sv
// Bound checker for the APB slave and mode control
// =============================================================================

module akb_ctl_chk (
    input logic clk,
    input logic rst_n,

    // APB4
    input logic        psel_i,
    input logic        penable_i,
    input logic        pwrite_i,
    input logic [11:0] paddr_i,
    input logic [31:0] pwdata_i,
    input logic [ 3:0] pstrb_i,
    input logic [ 2:0] pprot_i,
    input logic [31:0] prdata_o,
    input logic        pready_o,
    input logic        pslverr_o,

    // Unit status
    input logic ftq_nonblank,
    input logic ftq_empty,
    input logic pipe_nonblank_busy,
    input logic trn_empty,

    // Settings and control
    input logic        ctl_ready,
    input logic [ 1:0] ctl_level,
    input logic        ctl_two_hart,
    input logic        ctl_sc_en,
    input logic        ctl_keyed_q,
    input logic [31:0] ctl_key0,
    input logic [31:0] ctl_key1,
    input logic        ctl_sweep,
    input logic [ 7:0] ctl_sweep_row,
    input logic        ctl_drain,
    input logic        ctl_hart_hold,
    input logic        ctl_clk_en_neural,
    input logic        ctl_clk_en_loop,

    // PMU
    input logic [25:0] ctl_pmu_event
);

  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  `include "akb_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  default clocking chk_cb @(posedge clk);
  endclocking

  logic [67:0] chk_settings;
  logic        chk_sweep_d;
  logic [ 7:0] chk_row_d;
  logic [67:0] chk_settings_d;
  logic        chk_drain_end_d;

  assign chk_settings = {ctl_sc_en, ctl_level, ctl_two_hart, ctl_key0, ctl_key1};

  // Previous-cycle state, cleared in reset because the sweep flag itself
  // resets high
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_sweep_d     <= 1'b0;
      chk_row_d       <= 8'd0;
      chk_settings_d  <= {1'b1, 2'd2, 65'd0};
      chk_drain_end_d <= 1'b0;
    end else begin
      chk_sweep_d     <= ctl_sweep;
      chk_row_d       <= ctl_sweep_row;
      chk_settings_d  <= chk_settings;
      chk_drain_end_d <= ctl_drain & ~ftq_nonblank & ~pipe_nonblank_busy & trn_empty;
    end
  end

  // ===========================================================================
  // Reset and ready
  // ===========================================================================
  // Checked on current values at every rising edge, reset included. A
  // concurrent assertion can read power-up values at the first edge in a
  // two-state simulation, and a check on every change of rst_n would see the
  // registers before their reset has settled.
  always @(posedge clk) begin
    if (!rst_n) begin
      ap_no_ready_in_reset : assert (!ctl_ready && !pready_o)
      else $error("ready while in reset");
    end
  end

  ap_pready_before_ready :
  assert property (!ctl_ready |-> !pready_o)
  else $error("pready_o high before ready");

  ap_ready_stays :
  assert property (disable iff (!rst_n) ctl_ready |=> ctl_ready)
  else $error("ctl_ready fell without a reset");

  ap_ready_rises :
  assert property (disable iff (!rst_n) $past(rst_n) |-> ctl_ready)
  else $error("ctl_ready low one cycle after reset release");

  // ===========================================================================
  // APB4 slave
  // ===========================================================================
  ap_slverr_with_ready :
  assert property (pslverr_o |-> pready_o && psel_i && penable_i)
  else $error("pslverr_o outside the last cycle of a transfer");

  ap_rdata_idle :
  assert property (disable iff (!rst_n) !(psel_i && penable_i && pready_o) |-> prdata_o == '0)
  else $error("prdata_o driven outside a read");

  ap_unprivileged_write :
  assert property (disable iff (!rst_n)
                   psel_i && penable_i && pready_o && pwrite_i && !pprot_i[0] |-> pslverr_o)
  else $error("unprivileged write accepted");

  ap_known :
  assert property (disable iff (!rst_n) !$isunknown({pready_o, pslverr_o}))
  else $error("APB response unknown");

  // Bus rules the master must keep. A failure here is a testbench fault.
  ap_bus_enable_with_select :
  assert property (disable iff (!rst_n) penable_i |-> psel_i)
  else $error("bus: penable without psel");

  ap_bus_setup_then_access :
  assert property (disable iff (!rst_n) psel_i && !penable_i |=> psel_i && penable_i)
  else $error("bus: setup phase not followed by an access phase");

  ap_bus_stable :
  assert property (disable iff (!rst_n) psel_i && penable_i |-> $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ) && $stable(
      pstrb_i
  ) && $stable(
      pprot_i
  ))
  else $error("bus: address, data or controls changed in the access phase");

  ap_bus_end :
  assert property (disable iff (!rst_n) psel_i && penable_i && pready_o |=> !penable_i)
  else $error("bus: penable held after a completed transfer");

  // ===========================================================================
  // Settings, drain and sweep
  // ===========================================================================
  ap_level_legal :
  assert property (disable iff (!rst_n) ctl_level != 2'd3)
  else $error("reserved level applied");

  ap_apply_after_drain :
  assert property (disable iff (!rst_n) chk_settings != chk_settings_d |-> chk_drain_end_d)
  else $error("settings changed outside the end of a drain");

  ap_hart_mode_empty :
  assert property (disable iff (!rst_n) !$stable(ctl_two_hart) |-> $past(ftq_empty))
  else $error("hart mode changed with entries held");

  ap_hold_in_drain :
  assert property (disable iff (!rst_n) ctl_hart_hold |-> ctl_drain)
  else $error("hart hold outside a drain");

  ap_shared_keys :
  assert property (disable iff (!rst_n) !ctl_keyed_q |-> ctl_key0 == '0 && ctl_key1 == '0)
  else $error("nonzero effective key in shared mode");

  ap_sweep_row :
  assert property (disable iff (!rst_n)
                   ctl_sweep && chk_sweep_d |-> ctl_sweep_row == chk_row_d + 8'd1)
  else $error("sweep row skipped");

  ap_sweep_start :
  assert property (disable iff (!rst_n) ctl_sweep && !chk_sweep_d |-> ctl_sweep_row == 8'd0)
  else $error("sweep started past row 0");

  ap_sweep_stable_settings :
  assert property (disable iff (!rst_n) ctl_sweep && chk_sweep_d |-> $stable(chk_settings))
  else $error("settings changed during the sweep");

  ap_sweep_no_drain_end :
  assert property (disable iff (!rst_n) $fell(ctl_drain) |-> !$past(ctl_sweep))
  else $error("drain ended during the sweep");

  ap_clk_en_sweep :
  assert property (disable iff (!rst_n) ctl_sweep |-> ctl_clk_en_neural && ctl_clk_en_loop)
  else $error("table clocks gated during the sweep");

  ap_clk_en_base :
  assert property (disable iff (!rst_n)
                   !ctl_sweep && ctl_level == 2'd0 |-> !ctl_clk_en_neural && !ctl_clk_en_loop)
  else $error("table clocks running in BASE level");

  ap_clk_en_neural :
  assert property (disable iff (!rst_n)
                   !ctl_sweep && ctl_level == 2'd1 |-> ctl_clk_en_neural && !ctl_clk_en_loop)
  else $error("table clocks wrong in NEURAL level");

  // ===========================================================================
  // Cover points
  // ===========================================================================
  cp_error :
  cover property (disable iff (!rst_n) pslverr_o);

  cp_drain_end :
  cover property (disable iff (!rst_n) $fell(ctl_drain));

  cp_hart_change :
  cover property (disable iff (!rst_n) !$stable(ctl_two_hart));

  cp_reinit_sweep :
  cover property (disable iff (!rst_n) $rose(ctl_sweep));

  cp_write_in_drain :
  cover property (disable iff (!rst_n) ctl_drain && psel_i && penable_i && pwrite_i && pready_o);

  // Settings changes
  cp_level_change :
  cover property (disable iff (!rst_n) !$stable(ctl_level));

  cp_key_change :
  cover property (disable iff (!rst_n) ctl_keyed_q && !$stable({ctl_key0, ctl_key1}));

  // Register access errors, one class each
  logic chk_done;
  logic chk_mapped;
  logic chk_read_only;

  assign chk_done = psel_i && penable_i && pready_o;
  assign chk_read_only = paddr_i == AKB_REG_ID || paddr_i == AKB_REG_STATUS ||
                         paddr_i == AKB_REG_THRESHOLD || paddr_i == AKB_REG_DROPPED;
  assign chk_mapped = chk_read_only || paddr_i == AKB_REG_CTRL || paddr_i == AKB_REG_KEY0 ||
                      paddr_i == AKB_REG_KEY1;

  cp_error_unmapped :
  cover property (disable iff (!rst_n) chk_done && pslverr_o && !chk_mapped);

  cp_error_reserved :
  cover property (disable iff (!rst_n)
                  chk_done && pslverr_o && pwrite_i && pprot_i[0] && paddr_i == AKB_REG_CTRL &&
                  pstrb_i[0] && pwdata_i[AKB_CTRL_LEVEL_LSB+:2] == AKB_CTRL_LEVEL_RSVD);

  cp_error_read_only :
  cover property (disable iff (!rst_n)
                  chk_done && pslverr_o && pwrite_i && pprot_i[0] && chk_read_only);

  cp_error_unprivileged :
  cover property (disable iff (!rst_n)
                  chk_done && pslverr_o && pwrite_i && !pprot_i[0] && chk_mapped && !chk_read_only);

  // PMU events
  cp_event_p1_override :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_P1_OVERRIDE]);

  cp_event_p3_override :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_P3_OVERRIDE]);

  cp_event_dec_redirect :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_DEC_REDIRECT]);

  cp_event_exe_redirect :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_EXE_REDIRECT]);

  cp_event_flush :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_FLUSH]);

  cp_event_repair_cycle :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_REPAIR_CYCLE]);

  cp_event_ftq_full :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_FTQ_FULL]);

  cp_event_job_created :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_JOB_CREATED]);

  cp_event_job_dropped :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_JOB_DROPPED]);

  cp_event_train_slot :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_TRAIN_SLOT]);

  cp_event_loop_override :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_LOOP_OVERRIDE]);

  cp_sc_en_change :
  cover property (disable iff (!rst_n) !$stable(ctl_sc_en));

  cp_event_sc_change :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_SC_CHANGE]);

  cp_event_sc_right :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_SC_RIGHT]);

  cp_event_sc_wrong :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_SC_WRONG]);

  cp_event_ind_hit :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_IND_HIT]);

  cp_event_fetch :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_FETCH]);

  cp_event_retire :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_RETIRE]);

  cp_event_blank :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_BLANK]);

  cp_event_l0_hit :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_L0_HIT]);

  cp_event_pair :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_PAIR]);

  cp_event_b_out_half :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_B_OUT_HALF]);

  cp_event_b_out_l0 :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_B_OUT_L0]);

  cp_event_b_out_credit :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_B_OUT_CREDIT]);

  cp_event_b_out_restart :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_B_OUT_RESTART]);

  cp_event_b_disc_p1 :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_B_DISC_P1]);

  cp_event_b_disc_p3 :
  cover property (disable iff (!rst_n) ctl_pmu_event[AKB_EV_B_DISC_P3]);

endmodule
