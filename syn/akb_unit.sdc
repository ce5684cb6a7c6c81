# ==============================================================================
# akb_unit.sdc
# Clock and port budgets of the units under akb_top
# ==============================================================================

# ASAP7 libraries count time in picoseconds and capacitance in femtofarads
set unit         $::env(DESIGN_NAME)
set clk_period   2604
set port_load    2.0

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

# The table clock of akb_bfn and akb_loop is clk behind a clock gate in
# akb_top, so it is the same clock here.
if {$unit in {akb_bfn akb_loop}} {
  create_clock -name clk -period $clk_period [get_ports {clk clk_tables}]
} else {
  create_clock -name clk -period $clk_period [get_ports clk]
}

# ----------------------------------------------------------------------------
# Hold arrivals
# ----------------------------------------------------------------------------

# Every unit keeps its outputs from changing until its own figure below has
# passed after the port clock (set_output_delay -min), and every reader of a
# net assumes the figure of the driver (set_input_delay -min).
#
# A figure is the earliest clock arrival at the registers of the unit at the
# fast corner in its own layout (report_clock_latency), plus the 32 ps
# clock-to-output of the fastest flip-flop there, less 15 to 25 ps for the
# clock gate ahead of clk_tables and for the spread between layouts. The tree
# of akb_bfn came some 25 ps earlier once its skew was limited, so akb_bfn
# pads the few outputs that would change before its figure. The same
# figure holds at the slow corner, where the drivers are later still, so
# readers there pad for more than the chip needs. Inputs of akb_top take the
# 50 ps of akb_top.sdc, and its outputs must keep them too.
#
# rst_n comes from the reset synchronizer of akb_top, whose clock arrival is
# not known here, so it keeps 20 ps, a register's clock-to-output alone.
# unit_events takes the least figure of the four units whose events it ORs.
#
# An entry for a net is taken before that of its driver. bfn_dir_p3 is also
# driven from loop_pred_p3 through logic of some 65 ps at the fast corner, so
# it changes after 50 + 65 ps at the earliest, and the figure of akb_bfn would
# have akb_bfn pad a path that misses setup. hist_loop_cnt_p2 follows
# loop_id_p2 through the count read of akb_hist, so it takes the figure of
# akb_loop.
set hold_arrival [dict create]
dict set hold_arrival input     50
dict set hold_arrival output    50
dict set hold_arrival reset     20
dict set hold_arrival events    90
dict set hold_arrival akb_hist  150
dict set hold_arrival akb_ftq   160
dict set hold_arrival akb_train 160
dict set hold_arrival akb_bfn   130
dict set hold_arrival akb_l0    120
dict set hold_arrival akb_ras   95
dict set hold_arrival akb_loop  50
dict set hold_arrival akb_pipe  90
dict set hold_arrival akb_btb   60
dict set hold_arrival akb_ctl   45
dict set hold_arrival akb_ind   35
dict set hold_arrival bfn_dir_p3 100
dict set hold_arrival hist_loop_cnt_p2 50

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------

# Every net between two units is split where it leaves its driver. The share
# is the part of the cycle spent before that point: an output of the driver
# is given (1 - share) x period of output delay, and every reader takes
# share x period of input delay, so the two sides add up to the cycle. Port
# names are the net names of akb_top, so one entry serves both ends, and each
# entry names the driver of its net. An entry for one bit of a port (written
# name[bit]) is taken before the entry of the whole port.
#
# A share was first taken from the timing of the synthesized akb_top, as the
# arrival at the driver's border plus half the slack of the worst path through
# the net, and then moved net by net until the driver and its readers kept
# about the same slack in their own layouts. Paths that cross several units
# were spread the same way, among them the P2 loop count read (loop_id_p2,
# hist_loop_cnt_p2), the P3 direction (bfn_dir_p3, pipe_p3_override) and the
# P1 slot decode (btb_*_p1, pipe_slot_*_p1). loop_pred_p3 comes from registers
# through a few gates and takes an early share. Probes that no unit reads
# (pipe_p1_override, pipe_blank_p2, pipe_blank_p3, bfn_wread_p1) get 0.95. B
# commits only once A has passed its P3 check, so pipe_cmt_valid[1] and
# pipe_cmt_role take the share of pipe_p3_override. The next free count of the
# FTQ (ftq_free_n) comes late from the count logic, and akb_pipe only compares
# it and registers the result, so it takes a late share.
#
# Before placement the reset input is cut (see Exceptions).
#
# Every port of a unit must have an entry, or the constraints stop.

set share [dict create]

dict set share reset     rst_n                  0.10

# Inputs of akb_top, a quarter of the cycle as in akb_top.sdc
dict set share input     psel_i                 0.25
dict set share input     penable_i              0.25
dict set share input     pwrite_i               0.25
dict set share input     paddr_i                0.25
dict set share input     pwdata_i               0.25
dict set share input     pstrb_i                0.25
dict set share input     pprot_i                0.25
dict set share input     fetch_stall_i          0.25
dict set share input     dec_valid_i            0.25
dict set share input     dec_hart_i             0.25
dict set share input     dec_ftq_idx_i          0.25
dict set share input     dec_offset_i           0.25
dict set share input     dec_kind_i             0.25
dict set share input     dec_next_pc_i          0.25
dict set share input     dec_call_i             0.25
dict set share input     dec_compressed_i       0.25
dict set share input     exe_valid_i            0.25
dict set share input     exe_hart_i             0.25
dict set share input     exe_ftq_idx_i          0.25
dict set share input     exe_offset_i           0.25
dict set share input     exe_taken_i            0.25
dict set share input     exe_next_pc_i          0.25
dict set share input     exe_type_i             0.25
dict set share input     exe_compressed_i       0.25
dict set share input     ret_valid_i            0.25
dict set share input     ret_hart_i             0.25
dict set share input     ret_ftq_idx_i          0.25
dict set share input     ret_outcome_i          0.25

# Driven by akb_ctl (prdata_o, pready_o, pslverr_o and ctl_pmu_event
# leave akb_top, which keeps a quarter of the cycle for them)
dict set share akb_ctl   prdata_o               0.75
dict set share akb_ctl   pready_o               0.75
dict set share akb_ctl   pslverr_o              0.75
dict set share akb_ctl   ctl_ready              0.15
dict set share akb_ctl   ctl_level              0.25
dict set share akb_ctl   ctl_two_hart           0.19
dict set share akb_ctl   ctl_key0               0.18
dict set share akb_ctl   ctl_key1               0.18
dict set share akb_ctl   ctl_sweep              0.30
dict set share akb_ctl   ctl_sweep_row          0.40
dict set share akb_ctl   ctl_drain              0.30
dict set share akb_ctl   ctl_hart_hold          0.20
dict set share akb_ctl   ctl_clk_en_neural      0.55
dict set share akb_ctl   ctl_clk_en_loop        0.50
dict set share akb_ctl   ctl_pmu_event          0.75

# Driven by akb_pipe
dict set share akb_pipe  pipe_valid_p0          0.50
dict set share akb_pipe  pipe_hart_p0           0.46
dict set share akb_pipe  pipe_pc_p0             0.51
dict set share akb_pipe  pipe_hart_pc_p0        0.36
dict set share akb_pipe  pipe_blank_p0          0.40
dict set share akb_pipe  pipe_valid_p1          0.35
dict set share akb_pipe  pipe_hart_p1           0.22
dict set share akb_pipe  pipe_pc_p1             0.18
dict set share akb_pipe  pipe_blank_p1          0.35
dict set share akb_pipe  pipe_valid_p2          0.40
dict set share akb_pipe  pipe_hart_p2           0.40
dict set share akb_pipe  pipe_pc_p2             0.40
dict set share akb_pipe  pipe_blank_p2          0.95
dict set share akb_pipe  pipe_valid_p3          0.35
dict set share akb_pipe  pipe_hart_p3           0.12
dict set share akb_pipe  pipe_pc_p3             0.15
dict set share akb_pipe  pipe_blank_p3          0.95
dict set share akb_pipe  pipe_slot_valid_p1     0.55
dict set share akb_pipe  pipe_slot_off_p1       0.56
dict set share akb_pipe  pipe_slot_type_p1      0.55
dict set share akb_pipe  pipe_slot_cmp_p1       0.58
dict set share akb_pipe  pipe_reach_p1          0.57
dict set share akb_pipe  pipe_taken_p1          0.60
dict set share akb_pipe  pipe_p1_disc_b         0.76
dict set share akb_pipe  pipe_p1_override       0.95
dict set share akb_pipe  pipe_btb_dir_p3        0.30
dict set share akb_pipe  pipe_p3_override       0.67
dict set share akb_pipe  pipe_blk_p3            0.655
dict set share akb_pipe  pipe_cmt_valid         0.46
dict set share akb_pipe  {pipe_cmt_valid[1]}    0.67
dict set share akb_pipe  pipe_cmt_hart          0.44
dict set share akb_pipe  pipe_cmt_idx           0.51
dict set share akb_pipe  pipe_cmt_role          0.67
dict set share akb_pipe  pipe_cmt_entry         0.64
dict set share akb_pipe  pipe_cmt_target        0.68
dict set share akb_pipe  pipe_nonblank_busy     0.45
dict set share akb_pipe  pipe_events            0.87

# Driven by akb_l0
dict set share akb_l0    l0_hit_p0              0.75
dict set share akb_l0    l0_next_pc_p0          0.80
dict set share akb_l0    l0_an_valid_p0         0.80
dict set share akb_l0    l0_an_pc_p0            0.80
dict set share akb_l0    l0_hit_p1              0.40
dict set share akb_l0    l0_s0_valid_p1         0.40
dict set share akb_l0    l0_s0_off_p1           0.40
dict set share akb_l0    l0_s0_taken_p1         0.40
dict set share akb_l0    l0_s1_valid_p1         0.35
dict set share akb_l0    l0_s1_off_p1           0.30
dict set share akb_l0    l0_s1_taken_p1         0.40
dict set share akb_l0    l0_s1_target_p1        0.40
dict set share akb_l0    l0_hit_p3              0.19
dict set share akb_l0    l0_idx_p3              0.15

# Driven by akb_btb
dict set share akb_btb   btb_hit_p1             0.40
dict set share akb_btb   btb_way_p1             0.65
dict set share akb_btb   btb_valid_ways_p1      0.55
dict set share akb_btb   btb_entry_p1           0.45
dict set share akb_btb   btb_end_p1             0.50
dict set share akb_btb   btb_s0_valid_p1        0.44
dict set share akb_btb   btb_s0_off_p1          0.415
dict set share akb_btb   btb_s0_ctr_p1          0.45
dict set share akb_btb   btb_s0_cmp_p1          0.45
dict set share akb_btb   btb_s0_target_p1       0.585
dict set share akb_btb   btb_s1_type_p1         0.44
dict set share akb_btb   btb_s1_off_p1          0.41
dict set share akb_btb   btb_s1_ctr_p1          0.45
dict set share akb_btb   btb_s1_cmp_p1          0.43
dict set share akb_btb   btb_s1_target_p1       0.59
dict set share akb_btb   btb_wr_ready           0.65

# Driven by akb_bfn
dict set share akb_bfn   bfn_status_p1          0.56
dict set share akb_bfn   bfn_wread_p1           0.95
dict set share akb_bfn   bfn_dir_p3             0.51
dict set share akb_bfn   bfn_src_p3             0.50
dict set share akb_bfn   bfn_status_p3          0.35
dict set share akb_bfn   bfn_sum_p3             0.52
dict set share akb_bfn   bfn_theta              0.25
dict set share akb_bfn   bfn_tc                 0.30
dict set share akb_bfn   bfn_rd0_grant          0.68
dict set share akb_bfn   bfn_bst_rdata_tr       0.39
dict set share akb_bfn   bfn_w2d_rdata_tr       0.40
dict set share akb_bfn   bfn_rd1_grant          0.65
dict set share akb_bfn   bfn_w1d_rdata_tr       0.40

# Driven by akb_loop
dict set share akb_loop  loop_id_p2             0.30
dict set share akb_loop  loop_hit_p3            0.30
dict set share akb_loop  loop_id_p3             0.10
dict set share akb_loop  loop_dir_p3            0.30
dict set share akb_loop  loop_use_p3            0.385
dict set share akb_loop  loop_pred_p3           0.20

# Driven by akb_ind
dict set share akb_ind   ind_hit_p3             0.30
dict set share akb_ind   ind_entry_p3           0.30
dict set share akb_ind   ind_target_p3          0.30
dict set share akb_ind   ind_wr_ready           0.60

# Driven by akb_ras
dict set share akb_ras   ras_top_p1             0.545
dict set share akb_ras   ras_next_p1            0.58
dict set share akb_ras   ras_ckpt_ptr_p3        0.35
dict set share akb_ras   ras_ckpt_top_p3        0.35

# Driven by akb_hist
dict set share akb_hist  hist_w1d_row_p1        0.65
dict set share akb_hist  hist_rs_valid_p1       0.60
dict set share akb_hist  hist_rs_out_p1         0.60
dict set share akb_hist  hist_ghist_p1          0.60
dict set share akb_hist  hist_path_p1           0.45
dict set share akb_hist  hist_loop_cnt_p2       0.55
dict set share akb_hist  hist_repairing         0.24
dict set share akb_hist  hist_w1d_row_rt        0.75
dict set share akb_hist  hist_rs_valid_rt       0.65
dict set share akb_hist  hist_rs_out_rt         0.65
dict set share akb_hist  hist_ghist_rt          0.65
dict set share akb_hist  hist_path_rt           0.65
dict set share akb_hist  hist_loop_cnt_rt       0.79
dict set share akb_hist  hist_events            0.50

# Driven by akb_ftq (fetch_*_o leave akb_top)
dict set share akb_ftq   fetch_valid_o          0.75
dict set share akb_ftq   fetch_hart_o           0.75
dict set share akb_ftq   fetch_ftq_idx_o        0.75
dict set share akb_ftq   fetch_pc_o             0.75
dict set share akb_ftq   fetch_end_o            0.75
dict set share akb_ftq   fetch_cross_o          0.75
dict set share akb_ftq   fetch_slot_valid_o     0.75
dict set share akb_ftq   fetch_slot_offset_o    0.75
dict set share akb_ftq   fetch_role_o           0.75
dict set share akb_ftq   fetch_slot_taken_o     0.75
dict set share akb_ftq   fetch_next_pc_o        0.75
dict set share akb_ftq   ftq_free               0.25
dict set share akb_ftq   ftq_free_n             0.80
dict set share akb_ftq   ftq_tail_idx           0.35
dict set share akb_ftq   ftq_head_idx           0.30
dict set share akb_ftq   ftq_nonblank           0.45
dict set share akb_ftq   ftq_empty              0.45
dict set share akb_ftq   ftq_rd_valid_rd        0.34
dict set share akb_ftq   ftq_rd_exe_rd          0.35
dict set share akb_ftq   ftq_bdisc_rd           0.45
dict set share akb_ftq   ftq_rd_all_rd          0.39
dict set share akb_ftq   ftq_rd_idx_rd          0.40
dict set share akb_ftq   ftq_rd_off_rd          0.50
dict set share akb_ftq   ftq_rd_taken_rd        0.55
dict set share akb_ftq   ftq_rd_type_rd         0.45
dict set share akb_ftq   ftq_rd_next_pc_rd      0.65
dict set share akb_ftq   ftq_rd_ckpt_valid_rd   0.45
dict set share akb_ftq   ftq_rd_ras_ptr_rd      0.63
dict set share akb_ftq   ftq_rd_ras_top_rd      0.70
dict set share akb_ftq   ftq_rd_ras_op_rd       0.55
dict set share akb_ftq   ftq_rd_ras_push_rd     0.75
dict set share akb_ftq   ftq_rt_valid           0.35
dict set share akb_ftq   ftq_rt_hart            0.35
dict set share akb_ftq   ftq_rt_idx             0.35
dict set share akb_ftq   ftq_rt_role            0.40
dict set share akb_ftq   ftq_rt_outcome         0.35
dict set share akb_ftq   ftq_rt_entry           0.45
dict set share akb_ftq   ftq_rt_next_pc         0.65
dict set share akb_ftq   ftq_rt_disc_valid      0.60
dict set share akb_ftq   ftq_rt_disc_off        0.60
dict set share akb_ftq   ftq_rt_disc_type       0.60
dict set share akb_ftq   ftq_rt_disc_cmp        0.60
dict set share akb_ftq   ftq_rt_disc_taken      0.55
dict set share akb_ftq   ftq_events             0.75

# Driven by akb_train
dict set share akb_train trn_level_high         0.29
dict set share akb_train trn_empty              0.50
dict set share akb_train trn_drop               0.60
dict set share akb_train trn_bfn_rd0_valid      0.55
dict set share akb_train trn_bfn_bst_rvalid     0.55
dict set share akb_train trn_bfn_bst_row        0.56
dict set share akb_train trn_bfn_w2d_row        0.55
dict set share akb_train trn_bfn_rd1_valid      0.52
dict set share akb_train trn_bfn_w2d_rvalid     0.52
dict set share akb_train trn_bfn_w1d_word       0.55
dict set share akb_train trn_bfn_bst_we         0.55
dict set share akb_train trn_bfn_bst_wrow       0.50
dict set share akb_train trn_bfn_bst_wdata      0.80
dict set share akb_train trn_bfn_bst_wmask      0.60
dict set share akb_train trn_bfn_w2d_we         0.60
dict set share akb_train trn_bfn_w2d_wrow       0.50
dict set share akb_train trn_bfn_w2d_wdata      0.78
dict set share akb_train trn_bfn_w1d_we         0.60
dict set share akb_train trn_bfn_w1d_wword      0.50
dict set share akb_train trn_bfn_w1d_wmask      0.60
dict set share akb_train trn_bfn_w1d_wdata      0.75
dict set share akb_train trn_bfn_theta_we       0.50
dict set share akb_train trn_bfn_theta          0.75
dict set share akb_train trn_bfn_tc             0.70
dict set share akb_train trn_loop_valid         0.45
dict set share akb_train trn_loop_hart          0.30
dict set share akb_train trn_loop_slot_valid    0.45
dict set share akb_train trn_loop_pc            0.30
dict set share akb_train trn_loop_taken         0.40
dict set share akb_train trn_loop_hit           0.40
dict set share akb_train trn_loop_id            0.32
dict set share akb_train trn_loop_hot           0.28
dict set share akb_train trn_loop_cnt           0.40
dict set share akb_train trn_loop_alloc         0.40
dict set share akb_train trn_loop_next          0.55
dict set share akb_train trn_btb_valid          0.45
dict set share akb_train trn_btb_set            0.40
dict set share akb_train trn_btb_way            0.45
dict set share akb_train trn_btb_alloc          0.45
dict set share akb_train trn_btb_valid_ways     0.45
dict set share akb_train trn_btb_entry          0.45
dict set share akb_train trn_btb_pc             0.50
dict set share akb_train trn_btb_s1_new         0.40
dict set share akb_train trn_btb_s1_target      0.32
dict set share akb_train trn_btb_s1_near        0.40
dict set share akb_train trn_btb_s1_disp        0.45
dict set share akb_train trn_ind_valid          0.50
dict set share akb_train trn_ind_idx            0.40
dict set share akb_train trn_ind_entry          0.50
dict set share akb_train trn_events             0.70

# OR of the event outputs of akb_pipe, akb_hist, akb_ftq and akb_train
dict set share events    unit_events            0.87

set budget [dict create]
dict for {source entries} $share {
  dict for {name value} $entries {
    dict set budget $name [list $value $source]
  }
}

foreach direction {input output} {
  set groups [dict create]
  if {$direction eq "input"} {
    set port_list [all_inputs -no_clocks]
  } else {
    set port_list [all_outputs]
  }
  foreach port $port_list {
    set name [get_name $port]
    if {![dict exists $budget $name]} {
      regsub {\[[0-9]+\]$} $name {} name
    }
    dict lappend groups $name $port
  }
  dict for {name ports} $groups {
    if {![dict exists $budget $name]} {
      error "akb_unit.sdc: port $name of $unit has no budget"
    }
    lassign [dict get $budget $name] value source
    if {($direction eq "output") != ($source eq $unit)} {
      error "akb_unit.sdc: $direction $name of $unit is not driven by $source"
    }
    set late  [expr {$value * $clk_period}]
    if {[dict exists $hold_arrival $name]} {
      set early [dict get $hold_arrival $name]
    } else {
      set early [dict get $hold_arrival $source]
    }
    if {[string match *_o $name]} {
      set early [expr {max($early, [dict get $hold_arrival output])}]
    }
    if {$direction eq "input"} {
      set_input_delay -max $late -clock clk $ports
      set_input_delay -min $early -clock clk $ports
    } else {
      set_output_delay -max [expr {$clk_period - $late}] -clock clk $ports
      set_output_delay -min [expr {-$early}] -clock clk $ports
    }
  }
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load $port_load [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------

# rst_n comes from the reset synchronizer of akb_top and reaches only the
# asynchronous pins of the registers. Its paths mean nothing until placement
# has buffered its fan-out, so it is cut here, and pnr_time_resets.tcl takes
# the cut back at the start of clock tree synthesis.
set_false_path -from [get_ports rst_n]
