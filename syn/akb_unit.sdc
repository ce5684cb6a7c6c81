# ==============================================================================
# akb_unit.sdc
# Clock and port budgets of the units under akb_top
# ==============================================================================

# ASAP7 libraries count time in picoseconds and capacitance in femtofarads
set unit         $::env(DESIGN_NAME)
set clk_period   2604
set port_load    2.0

# ----------------------------------------------------------------------------
# Readings
# ----------------------------------------------------------------------------

# The min delays of akb_hist apply from clock tree synthesis on. Set before
# placement, they changed the netlist of the early setup repair, and with it
# the placement and a clock tree some 30 ps later or earlier, whenever a
# clock arrival row moved. The flow reads these constraints a second time at
# the start of that step in hold mode (AKB_SDC_HOLD), which sets the min
# delays alone.
set hold_from_cts {akb_hist}
set hold_mode [info exists ::env(AKB_SDC_HOLD)]
set set_max   [expr {!$hold_mode}]
set set_min   [expr {$hold_mode || $unit ni $hold_from_cts}]

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

# The table clock of akb_bfn, akb_sc and akb_loop is clk behind a clock gate
# in akb_top, so it is the same clock here.
if {$hold_mode} {
  # The clock stands from the first reading
} elseif {$unit in {akb_bfn akb_sc akb_loop}} {
  create_clock -name clk -period $clk_period [get_ports {clk clk_tables}]
} else {
  create_clock -name clk -period $clk_period [get_ports clk]
}

# ----------------------------------------------------------------------------
# Hold arrivals
# ----------------------------------------------------------------------------

# A port delay applies at both corners, while each unit's clock tree is
# some 1.7 times as late at WC as at BC. The min delays between units are
# therefore referred to one flip-flop of the unit's own tree (the reference
# pin, the first on the clk port in name order), whose arrival the tree
# sets in each corner. clock_arrival gives per unit and corner the earliest
# register arrival and the reference arrival of its own layout.
#
# A driver keeps each output until its earliest arrival plus the fastest
# clock-to-output, less the margin, after its reference pin. A reader counts
# on that figure shifted by the difference of the two reference arrivals.
# Each figure is the smaller over the corners, so it is exact in one corner
# and safe in the other. Each end allows the tolerance for its own reference
# arrival, and pnr-report fails a layout whose reference arrival leaves its
# row by more, since the holds between units would then be checked short.
#
# Outputs that follow inputs through logic (hold_through) keep only the
# earliest budget of those inputs plus the least path, so that their driver
# does not pad a path that misses setup, and their readers take the same
# figure. Late outputs such as macro read data keep the earliest change of
# the driver's layout less 15 ps (hold_after, from 6_port_slack.rpt).
# unit_events is the OR of four units' events, so it takes the earliest.
#
# Inputs of akb_top keep the absolute 50 ps of akb_top.sdc, and its outputs
# must keep them too. rst_n comes from the reset synchronizer of akb_top,
# whose clock arrival is not known here, so it keeps 20 ps, a register's
# clock-to-output alone.
set clk_to_q     {WC 68 BC 32}
set hold_margin  10
set arrival_tol  10
set hold_input   50
set hold_output  50
set hold_reset   20

# Early and reference arrival per corner. The reference arrival of akb_ras
# moved with its own row between two layouts (WC 134 and 149 ps, BC 81 and
# 92 ps), so its row lies between the two and holds for either. The row of
# akb_sc is taken from its layout with the late read of the SC tables, whose
# clock tree reached the reference pin at 48.1 ps (WC) and 35.9 ps (BC).
# With its min delays from the clock tree on, akb_hist gave the same tree
# under four rows from 270 to 330 ps at WC, and reference arrivals of 285.6
# to 289.8 ps (WC) and 171.5 to 174.8 ps (BC). Its early arrivals stay those
# of the earlier tree, up to 15 ps later than this one, and its layout pads
# its outputs to the figures that its readers count on.
set clock_arrival [dict create]
dict set clock_arrival akb_hist  {WC {292 290} BC {169 172}}
dict set clock_arrival akb_ftq   {WC {265 272} BC {156 166}}
dict set clock_arrival akb_train {WC {273 277} BC {168 171}}
dict set clock_arrival akb_bfn   {WC {161 176} BC {96 112}}
dict set clock_arrival akb_l0    {WC {211 215} BC {125 127}}
dict set clock_arrival akb_ras   {WC {140 142} BC {83 87}}
dict set clock_arrival akb_loop  {WC {91 93} BC {58 60}}
dict set clock_arrival akb_pipe  {WC {129 132} BC {73 78}}
dict set clock_arrival akb_btb   {WC {92 132} BC {58 79}}
dict set clock_arrival akb_ctl   {WC {67 68} BC {36 37}}
dict set clock_arrival akb_ind   {WC {35 92} BC {22 47}}
dict set clock_arrival akb_sc    {WC {47 48} BC {34 36}}

# Nets driven through logic from inputs: least path, inputs
set hold_through [dict create]
dict set hold_through bfn_dir_p3 {30 loop_pred_p3 sc_sign_p3 sc_conf_p3 ctl_sc_en}
dict set hold_through bfn_src_p3 {0 ctl_level loop_use_p3}
dict set hold_through bfn_scs_p3 {0 ctl_level sc_sign_p3}
dict set hold_through bfn_scc_p3 {0 ctl_level sc_conf_p3}
dict set hold_through bfn_scf_p3 {0 ctl_level ctl_sc_en loop_use_p3 sc_sign_p3 sc_conf_p3}
dict set hold_through ftq_free_cmt_n {0 pipe_cmt_hart}
dict set hold_through hist_sc_short_p1 {0 pipe_slot_valid_p1 pipe_slot_off_p1 pipe_slot_type_p1 pipe_reach_p1 pipe_taken_p1}
dict set hold_through hist_sc_long_p1 {0 pipe_slot_valid_p1 pipe_slot_off_p1 pipe_slot_type_p1 pipe_reach_p1 pipe_taken_p1}
dict set hold_through hist_loop_cnt_p2 {0 loop_id_p2}

# The SC bits of each slot pass from bfn_scs_p3, bfn_scc_p3 and bfn_scf_p3
# through one gate of akb_pipe to the P3 block and the commit bus. Under a
# register budget the pad they need at BC (about 110 ps) did not fit in the
# window that the setup shares leave, so they take the budget of their input
# plus 30 ps. The layout of akb_pipe keeps at least 35.8 ps on these paths
# without a hold buffer (bfn_scf_p3[2] to pipe_blk_p3[644]). Of the readers
# only akb_ftq stores the bits, and its layout keeps at least 31 ps of hold
# slack on them against this earlier figure.
dict set hold_through {pipe_blk_p3[300]} {30 bfn_scs_p3}
dict set hold_through {pipe_blk_p3[301]} {30 bfn_scc_p3}
dict set hold_through {pipe_blk_p3[302]} {30 bfn_scf_p3}
dict set hold_through {pipe_blk_p3[339]} {30 bfn_scs_p3}
dict set hold_through {pipe_blk_p3[340]} {30 bfn_scc_p3}
dict set hold_through {pipe_blk_p3[341]} {30 bfn_scf_p3}
dict set hold_through {pipe_blk_p3[642]} {30 bfn_scs_p3}
dict set hold_through {pipe_blk_p3[643]} {30 bfn_scc_p3}
dict set hold_through {pipe_blk_p3[644]} {30 bfn_scf_p3}
dict set hold_through {pipe_blk_p3[681]} {30 bfn_scs_p3}
dict set hold_through {pipe_blk_p3[682]} {30 bfn_scc_p3}
dict set hold_through {pipe_blk_p3[683]} {30 bfn_scf_p3}
dict set hold_through {pipe_cmt_entry[300]} {30 bfn_scs_p3}
dict set hold_through {pipe_cmt_entry[301]} {30 bfn_scc_p3}
dict set hold_through {pipe_cmt_entry[302]} {30 bfn_scf_p3}
dict set hold_through {pipe_cmt_entry[339]} {30 bfn_scs_p3}
dict set hold_through {pipe_cmt_entry[340]} {30 bfn_scc_p3}
dict set hold_through {pipe_cmt_entry[341]} {30 bfn_scf_p3}
dict set hold_through {pipe_cmt_entry[642]} {30 bfn_scs_p3}
dict set hold_through {pipe_cmt_entry[643]} {30 bfn_scc_p3}
dict set hold_through {pipe_cmt_entry[644]} {30 bfn_scf_p3}
dict set hold_through {pipe_cmt_entry[681]} {30 bfn_scs_p3}
dict set hold_through {pipe_cmt_entry[682]} {30 bfn_scc_p3}
dict set hold_through {pipe_cmt_entry[683]} {30 bfn_scf_p3}

# Measured earliest changes after the driver's reference pin
set hold_after [dict create]
dict set hold_after bfn_bst_rdata_tr       145
dict set hold_after bfn_rd0_grant          90
dict set hold_after bfn_rd1_grant          120
dict set hold_after bfn_sum_p3             90
dict set hold_after bfn_w1d_rdata_tr       120
dict set hold_after bfn_w2d_rdata_tr       140
dict set hold_after trn_bfn_bst_row        80
dict set hold_after trn_bfn_bst_rvalid     90
dict set hold_after trn_bfn_bst_we         120
dict set hold_after trn_bfn_bst_wmask      140
dict set hold_after trn_bfn_bst_wrow       85
dict set hold_after trn_bfn_rd0_valid      95
dict set hold_after trn_bfn_rd1_valid      90
dict set hold_after trn_bfn_theta_we       185
dict set hold_after trn_bfn_w1d_we         90
dict set hold_after trn_bfn_w1d_wmask      170
dict set hold_after trn_bfn_w1d_word       70
dict set hold_after trn_bfn_w1d_wword      75
dict set hold_after trn_bfn_w2d_row        95
dict set hold_after trn_bfn_w2d_rvalid     80
dict set hold_after trn_bfn_w2d_we         170
dict set hold_after trn_bfn_w2d_wrow       90
dict set hold_after trn_btb_alloc          85
dict set hold_after trn_btb_pc             65
dict set hold_after trn_btb_s1_near        75
dict set hold_after trn_btb_s1_new         70
dict set hold_after trn_btb_set            75
dict set hold_after trn_btb_valid          110
dict set hold_after trn_btb_valid_ways     90
dict set hold_after trn_btb_way            85
dict set hold_after trn_drop               115
dict set hold_after trn_empty              110
dict set hold_after trn_events             140
dict set hold_after trn_ind_idx            75
dict set hold_after trn_ind_valid          105
dict set hold_after trn_level_high         80
dict set hold_after trn_loop_valid         55
dict set hold_after ftq_bdisc_rd           105
dict set hold_after ftq_empty              65
dict set hold_after ftq_events             65
dict set hold_after ftq_head_idx           85
dict set hold_after ftq_nonblank           115
dict set hold_after ftq_rd_all_rd          85
dict set hold_after ftq_rd_ckpt_valid_rd   60
dict set hold_after ftq_rd_exe_rd          90
dict set hold_after ftq_rd_idx_rd          90
dict set hold_after ftq_rd_off_rd          115
dict set hold_after ftq_rd_ras_op_rd       110
dict set hold_after ftq_rd_ras_ptr_rd      100
dict set hold_after ftq_rd_ras_push_rd     80
dict set hold_after ftq_rd_ras_top_rd      90
dict set hold_after ftq_rd_taken_rd        105
dict set hold_after ftq_rd_type_rd         115
dict set hold_after ftq_rd_valid_rd        70
dict set hold_after ftq_rt_disc_cmp        60
dict set hold_after ftq_rt_disc_off        55
dict set hold_after ftq_rt_disc_taken      60
dict set hold_after ftq_rt_disc_type       55
dict set hold_after ftq_rt_disc_valid      55
dict set hold_after ftq_rt_hart            70
dict set hold_after ftq_rt_role            90
dict set hold_after ftq_rt_valid           75
dict set hold_after ftq_tail_idx           75

set hold_merged [dict create]
dict set hold_merged unit_events {pipe_events hist_events ftq_events trn_events}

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
# about the same slack in their own layouts. The SC ports took the shares of
# the nets they run beside, and bfn_wread_p1, which akb_sc now reads, the
# share of the grant that it gates. Paths that cross several units
# were spread the same way, among them the P2 loop count read (loop_id_p2,
# hist_loop_cnt_p2), the P3 direction (bfn_dir_p3, pipe_p3_override) and the
# P1 slot decode (btb_*_p1, pipe_slot_*_p1). loop_pred_p3 comes from registers
# through a few gates and takes an early share. Probes that no unit reads
# (pipe_p1_override, pipe_blank_p2, pipe_blank_p3) get 0.95. B
# commits only once A has passed its P3 check, so pipe_cmt_valid[1] and
# pipe_cmt_role take the share of pipe_p3_override. The next free counts of
# the FTQ for no, one and two commits (ftq_free_cmt_n) do not depend on the
# commit valids, which pick among the credit results in akb_pipe, so they take
# 0.66. Their layouts (make pnr-layout-akb_ftq, pnr-layout-akb_pipe) keep 83
# ps of WC setup slack on them in akb_ftq and 271 ps in akb_pipe. The SC rows
# of B (hist_sc_*_p1) are formed from A's P1 slot bits in akb_hist, and
# akb_sc only picks the row of each half and registers it for the array read
# in P2, so akb_hist takes 0.90 of the cycle on them.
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
dict set share akb_ctl   ctl_sc_en              0.20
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
# The next A that P0 expects, a register read by the BTB for its P1 compares
dict set share akb_pipe  pipe_expect_p1         0.18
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
dict set share akb_pipe  {pipe_blk_p3[300]}      0.655
dict set share akb_pipe  {pipe_blk_p3[301]}      0.655
dict set share akb_pipe  {pipe_blk_p3[302]}      0.655
dict set share akb_pipe  {pipe_blk_p3[339]}      0.655
dict set share akb_pipe  {pipe_blk_p3[340]}      0.655
dict set share akb_pipe  {pipe_blk_p3[341]}      0.655
dict set share akb_pipe  {pipe_blk_p3[642]}      0.655
dict set share akb_pipe  {pipe_blk_p3[643]}      0.655
dict set share akb_pipe  {pipe_blk_p3[644]}      0.655
dict set share akb_pipe  {pipe_blk_p3[681]}      0.655
dict set share akb_pipe  {pipe_blk_p3[682]}      0.655
dict set share akb_pipe  {pipe_blk_p3[683]}      0.655
dict set share akb_pipe  pipe_park_valid        0.20
dict set share akb_pipe  pipe_park_load         0.50
dict set share akb_pipe  pipe_cmt_valid         0.46
dict set share akb_pipe  {pipe_cmt_valid[1]}    0.67
dict set share akb_pipe  pipe_cmt_hart          0.44
dict set share akb_pipe  pipe_cmt_idx           0.51
dict set share akb_pipe  pipe_cmt_role          0.67
dict set share akb_pipe  pipe_cmt_entry         0.64
dict set share akb_pipe  {pipe_cmt_entry[300]}   0.64
dict set share akb_pipe  {pipe_cmt_entry[301]}   0.64
dict set share akb_pipe  {pipe_cmt_entry[302]}   0.64
dict set share akb_pipe  {pipe_cmt_entry[339]}   0.64
dict set share akb_pipe  {pipe_cmt_entry[340]}   0.64
dict set share akb_pipe  {pipe_cmt_entry[341]}   0.64
dict set share akb_pipe  {pipe_cmt_entry[642]}   0.64
dict set share akb_pipe  {pipe_cmt_entry[643]}   0.64
dict set share akb_pipe  {pipe_cmt_entry[644]}   0.64
dict set share akb_pipe  {pipe_cmt_entry[681]}   0.64
dict set share akb_pipe  {pipe_cmt_entry[682]}   0.64
dict set share akb_pipe  {pipe_cmt_entry[683]}   0.64
dict set share akb_pipe  pipe_cmt_target        0.68
dict set share akb_pipe  pipe_nonblank_busy     0.45
dict set share akb_pipe  pipe_events            0.87

# Driven by akb_l0
dict set share akb_l0    l0_hit_p0              0.75
dict set share akb_l0    l0_next_pc_p0          0.80
dict set share akb_l0    l0_an_valid_p0         0.80
dict set share akb_l0    l0_an_pc_p0            0.80
dict set share akb_l0    l0_a_leave_p0          0.75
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
# The slot targets compared in the BTB with the next A and B's PC. Every
# way is compared beside the tag compare and the hit picks the result, so
# they settle ahead of the targets and leave akb_pipe its P1 checks.
dict set share akb_btb   btb_s0_eq_p1           0.55
dict set share akb_btb   btb_s1_eq_p1           0.55
dict set share akb_btb   btb_s0_eq_b_p1         0.55
dict set share akb_btb   btb_s1_eq_b_p1         0.55
dict set share akb_btb   btb_wr_ready           0.65

# Driven by akb_bfn
dict set share akb_bfn   bfn_status_p1          0.56
dict set share akb_bfn   bfn_wread_p1           0.64
dict set share akb_bfn   bfn_dir_p3             0.51
dict set share akb_bfn   bfn_src_p3             0.50
dict set share akb_bfn   bfn_status_p3          0.35
dict set share akb_bfn   bfn_sum_p3             0.52
dict set share akb_bfn   bfn_scs_p3             0.54
dict set share akb_bfn   bfn_scc_p3             0.54
dict set share akb_bfn   bfn_scf_p3             0.56
dict set share akb_bfn   bfn_theta              0.25
dict set share akb_bfn   bfn_tc                 0.30
dict set share akb_bfn   bfn_rd0_grant          0.68
dict set share akb_bfn   bfn_bst_rdata_tr       0.39
dict set share akb_bfn   bfn_w2d_rdata_tr       0.40
dict set share akb_bfn   bfn_rd1_grant          0.65
dict set share akb_bfn   bfn_w1d_rdata_tr       0.40

# Driven by akb_sc
dict set share akb_sc    sc_sign_p3             0.20
dict set share akb_sc    sc_conf_p3             0.20
dict set share akb_sc    sc_bias_rdata_tr       0.30
dict set share akb_sc    sc_short_rdata_tr      0.30
dict set share akb_sc    sc_long_rdata_tr       0.30
dict set share akb_sc    sc_theta               0.20
dict set share akb_sc    sc_tc                  0.25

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
dict set share akb_hist  hist_sc_short_p1       0.90
dict set share akb_hist  hist_sc_long_p1        0.90
dict set share akb_hist  hist_repairing         0.24
dict set share akb_hist  hist_w1d_row_rt        0.75
dict set share akb_hist  hist_rs_valid_rt       0.65
dict set share akb_hist  hist_rs_out_rt         0.65
dict set share akb_hist  hist_ghist_rt          0.65
dict set share akb_hist  hist_path_rt           0.65
dict set share akb_hist  hist_loop_cnt_rt       0.79
dict set share akb_hist  hist_sc_short_rt       0.75
dict set share akb_hist  hist_sc_long_rt        0.75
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
dict set share akb_ftq   ftq_free_cmt_n         0.66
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
dict set share akb_train trn_sc_rvalid          0.52
dict set share akb_train trn_sc_bias_row        0.55
dict set share akb_train trn_sc_short_row       0.55
dict set share akb_train trn_sc_long_row        0.55
dict set share akb_train trn_sc_we              0.60
dict set share akb_train trn_sc_wbias_row       0.50
dict set share akb_train trn_sc_wshort_row      0.50
dict set share akb_train trn_sc_wlong_row       0.50
dict set share akb_train trn_sc_bias_wdata      0.78
dict set share akb_train trn_sc_short_wdata     0.78
dict set share akb_train trn_sc_long_wdata      0.78
dict set share akb_train trn_sc_theta_we        0.50
dict set share akb_train trn_sc_theta           0.75
dict set share akb_train trn_sc_tc              0.70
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

# Reference pin. Synthesis times ideal clocks, on which a reference pin adds
# nothing, and reads these constraints before it has made the flip-flops, so
# it is given none (AKB_IDEAL_CLOCKS) and the same figures count from the
# port clock.
set reference {}
if {![info exists ::env(AKB_IDEAL_CLOCKS)]} {
  foreach pin [get_pins -of_objects [get_nets clk] -filter "direction == input"] {
    set cell [get_property [get_property $pin instance] ref_name]
    if {[string match DFF* $cell]} {
      lappend reference [get_full_name $pin]
    }
  }
  if {$reference eq {}} {
    error "akb_unit.sdc: $unit has no flip-flop on clk"
  }
  set reference [list -reference_pin [get_pins [lindex [lsort $reference] 0]]]
}

# Earliest change of an output after the reference pin of its driver
proc akb_hold_out {name source} {
  global clock_arrival clk_to_q hold_margin arrival_tol hold_output hold_through hold_after budget
  if {[dict exists $hold_through $name]} {
    set inputs [lassign [dict get $hold_through $name] path]
    set hold {}
    foreach input $inputs {
      lappend hold [akb_hold_in $input [lindex [dict get $budget $input] 1] $source]
    }
    return [expr {[tcl::mathfunc::min {*}$hold] + $path}]
  }
  set hold {}
  set top {}
  dict for {corner row} [dict get $clock_arrival $source] {
    lassign $row early ref
    lappend hold [expr {$early + [dict get $clk_to_q $corner] - $hold_margin - $ref + $arrival_tol}]
    lappend top [expr {$hold_output - $ref + $arrival_tol}]
  }
  set hold [tcl::mathfunc::min {*}$hold]
  if {[string match *_o $name]} {
    set hold [tcl::mathfunc::max $hold {*}$top]
  }
  if {[dict exists $hold_after $name]} {
    set hold [expr {max($hold, [dict get $hold_after $name])}]
  }
  return $hold
}

# Earliest change of an input after the reference pin of its reader
proc akb_hold_in {name source reader} {
  global clock_arrival arrival_tol hold_merged budget
  if {[dict exists $hold_merged $name]} {
    set hold {}
    foreach net [dict get $hold_merged $name] {
      lappend hold [akb_hold_in $net [lindex [dict get $budget $net] 1] $reader]
    }
    return [tcl::mathfunc::min {*}$hold]
  }
  set hold {}
  dict for {corner row} [dict get $clock_arrival $source] {
    set ref_source [lindex $row 1]
    set ref_reader [lindex [dict get $clock_arrival $reader $corner] 1]
    lappend hold [expr {$ref_source - $ref_reader - 2 * $arrival_tol}]
  }
  return [expr {[akb_hold_out $name $source] + [tcl::mathfunc::min {*}$hold]}]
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
    set late [expr {$value * $clk_period}]
    if {$set_max && $direction eq "output"} {
      set_output_delay -max [expr {$clk_period - $late}] -clock clk $ports
    } elseif {$set_max} {
      set_input_delay -max $late -clock clk $ports
    }
    if {!$set_min} {
      continue
    }
    if {$direction eq "output"} {
      set_output_delay -min [expr {-[akb_hold_out $name $source]}] -clock clk \
        {*}$reference $ports
    } elseif {$source eq "input"} {
      set_input_delay -min $hold_input -clock clk $ports
    } elseif {$source eq "reset"} {
      set_input_delay -min $hold_reset -clock clk $ports
    } else {
      set_input_delay -min [akb_hold_in $name $source $unit] -clock clk \
        {*}$reference $ports
    }
  }
}

if {!$hold_mode} {
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
  set_load $port_load [all_outputs]
}

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------

# rst_n comes from the reset synchronizer of akb_top and reaches only the
# asynchronous pins of the registers. Its paths mean nothing until placement
# has buffered its fan-out, so it is cut here, and pnr_time_resets.tcl takes
# the cut back at the start of clock tree synthesis.
if {!$hold_mode} {
  set_false_path -from [get_ports rst_n]
}
