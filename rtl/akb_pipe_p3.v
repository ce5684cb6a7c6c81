// =============================================================================
// akb_pipe_p3.v
// P3 final decision, check and commit entry of one lane
// =============================================================================

module akb_pipe_p3 (
    input  wire         pipe_valid_p3,
    input  wire         pipe_blank_p3,
    input  wire [ 46:0] pipe_pc_p3,
    input  wire [  1:0] pipe_slot_valid_p3,
    input  wire [  7:0] pipe_slot_off_p3,
    input  wire [  5:0] pipe_slot_type_p3,
    input  wire [  1:0] pipe_slot_cmp_p3,
    input  wire [  1:0] pipe_p1_reach_p3,
    input  wire [  1:0] pipe_p1_taken_p3,
    input  wire         pipe_end_p3,
    input  wire [ 46:0] pipe_target0_p3,
    input  wire [ 46:0] pipe_target1_p3,
    input  wire [ 46:0] pipe_fall_p3,
    input  wire [ 46:0] pipe_p1_next_p3,
    input  wire [ 42:0] pipe_seq_p3,
    input  wire         pipe_btb_hit_p3,
    input  wire [  1:0] pipe_btb_way_p3,
    input  wire [  3:0] pipe_btb_valid_ways_p3,
    input  wire [ 63:0] pipe_btb_entry_p3,
    input  wire [  3:0] pipe_eq_p3,
    input  wire [  7:0] pipe_last_off_p3,
    input  wire [  1:0] pipe_cross_p3,
    input  wire [  1:0] bfn_dir_p3,
    input  wire [  3:0] bfn_src_p3,
    input  wire [  3:0] bfn_status_p3,
    input  wire [ 25:0] bfn_sum_p3,
    input  wire [  1:0] bfn_scs_p3,
    input  wire [  1:0] bfn_scc_p3,
    input  wire [  1:0] bfn_scf_p3,
    input  wire [  1:0] loop_hit_p3,
    input  wire [ 11:0] loop_id_p3,
    input  wire [  1:0] loop_dir_p3,
    input  wire         ind_hit_p3,
    input  wire [ 33:0] ind_entry_p3,
    input  wire [ 46:0] ind_target_p3,
    input  wire [  4:0] ras_ckpt_ptr_p3,
    input  wire [ 46:0] ras_ckpt_top_p3,
    input  wire         l0_hit_p3,
    input  wire [  4:0] l0_idx_p3,
    output wire         pipe_fail_p3,
    output wire [ 46:0] pipe_next_pc_p3,
    output wire [341:0] pipe_blk_p3,
    output wire [ 93:0] pipe_target_p3
);

  // The shared definitions hold far more than this module uses.
  // verilator lint_off UNUSEDPARAM
  `include "akb_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer EQ_T0 = 0;
  localparam integer EQ_T1 = 1;
  localparam integer EQ_FALL = 2;
  localparam integer EQ_SEQ = 3;

  // --------------------------------------------------------------------------
  // Final directions
  // --------------------------------------------------------------------------
  wire [         2:0] pipe_type1_p3;
  wire                pipe_cond1_p3;
  wire                pipe_ind1_p3;
  wire                pipe_taken0_p3;
  wire                pipe_reach1_p3;
  wire                pipe_taken1_p3;
  wire                pipe_fall1_p3;
  wire                pipe_use_ind_p3;
  wire [AKB_PC_W-1:0] pipe_target1_final_p3;
  wire [AKB_PC_W-1:0] pipe_seq_pc_p3;

  assign pipe_type1_p3  = pipe_slot_type_p3[5:3];
  assign pipe_cond1_p3  = (pipe_type1_p3 == AKB_BR_COND);
  assign pipe_ind1_p3   = (pipe_type1_p3 == AKB_BR_IJUMP) | (pipe_type1_p3 == AKB_BR_ICALL);

  assign pipe_taken0_p3 = pipe_slot_valid_p3[0] & bfn_dir_p3[0];
  assign pipe_reach1_p3 = pipe_slot_valid_p3[1] & ~pipe_taken0_p3;
  assign pipe_taken1_p3 = pipe_reach1_p3 & (~pipe_cond1_p3 | bfn_dir_p3[1]);
  assign pipe_fall1_p3  = pipe_reach1_p3 & ~pipe_taken1_p3 & pipe_end_p3;

  // --------------------------------------------------------------------------
  // Final next PC and override
  // --------------------------------------------------------------------------
  wire pipe_eq_ind_p3;
  wire pipe_eq_t1_p3;

  assign pipe_use_ind_p3 = pipe_ind1_p3 & ind_hit_p3;
  assign pipe_target1_final_p3 = pipe_use_ind_p3 ? ind_target_p3 : pipe_target1_p3;
  assign pipe_seq_pc_p3 = {pipe_seq_p3, {AKB_OFF_W{1'b0}}};

  assign pipe_next_pc_p3 = pipe_taken0_p3 ? pipe_target0_p3
                         : pipe_taken1_p3 ? pipe_target1_final_p3
                         : pipe_fall1_p3 ? pipe_fall_p3 : pipe_seq_pc_p3;

  assign pipe_eq_ind_p3 = (ind_target_p3 == pipe_p1_next_p3);
  assign pipe_eq_t1_p3 = pipe_use_ind_p3 ? pipe_eq_ind_p3 : pipe_eq_p3[EQ_T1];

  // --------------------------------------------------------------------------
  // Check against P1
  // --------------------------------------------------------------------------
  wire [AKB_SLOTS-1:0] pipe_reach_p3;
  wire [AKB_SLOTS-1:0] pipe_taken_p3;

  assign pipe_reach_p3 = {pipe_reach1_p3, pipe_slot_valid_p3[0]};
  assign pipe_taken_p3 = {pipe_taken1_p3, pipe_taken0_p3};

  // The check is worked out for each of the four final directions, which
  // then select the result, because the directions arrive late and the lane
  // 1 commit behind the check leaves the unit.
  wire [3:0] pipe_fail_dir_p3;

  genvar dir;
  generate
    for (dir = 0; dir < 4; dir = dir + 1) begin : g_dir
      localparam [1:0] DIR = dir;
      wire pipe_dir_taken0 = pipe_slot_valid_p3[0] & DIR[0];
      wire pipe_dir_reach1 = pipe_slot_valid_p3[1] & ~pipe_dir_taken0;
      wire pipe_dir_taken1 = pipe_dir_reach1 & (~pipe_cond1_p3 | DIR[1]);
      wire pipe_dir_fall1 = pipe_dir_reach1 & ~pipe_dir_taken1 & pipe_end_p3;
      wire pipe_dir_eq = pipe_dir_taken0 ? pipe_eq_p3[EQ_T0]
          : pipe_dir_taken1 ? pipe_eq_t1_p3
          : pipe_dir_fall1 ? pipe_eq_p3[EQ_FALL] : pipe_eq_p3[EQ_SEQ];
      assign pipe_fail_dir_p3[dir] = ~pipe_dir_eq
          | ({pipe_dir_reach1, pipe_slot_valid_p3[0]} != pipe_p1_reach_p3)
          | ({pipe_dir_taken1, pipe_dir_taken0} != pipe_p1_taken_p3);
    end
  endgenerate

  assign pipe_fail_p3 = pipe_valid_p3 & ~pipe_blank_p3 & pipe_fail_dir_p3[bfn_dir_p3];

  // --------------------------------------------------------------------------
  // Block end
  // --------------------------------------------------------------------------
  wire [AKB_OFF_W-1:0] pipe_last_p3;
  wire                 pipe_cross_final_p3;

  assign pipe_last_p3 = pipe_taken0_p3 ? pipe_last_off_p3[AKB_OFF_W-1:0]
                      : (pipe_taken1_p3 | pipe_fall1_p3) ? pipe_last_off_p3[2*AKB_OFF_W-1:AKB_OFF_W]
                      : {AKB_OFF_W{1'b1}};
  assign pipe_cross_final_p3 = pipe_taken0_p3 ? pipe_cross_p3[0]
                             : (pipe_taken1_p3 | pipe_fall1_p3) & pipe_cross_p3[1];

  // --------------------------------------------------------------------------
  // Commit entry
  // --------------------------------------------------------------------------
  wire [AKB_SLOTS-1:0] pipe_cond_p3;
  reg  [ AKB_CE_W-1:0] pipe_entry_p3;

  assign pipe_cond_p3 = {pipe_cond1_p3, 1'b1};

  integer s;
  integer base;
  always @(*) begin
    pipe_entry_p3 = {AKB_CE_W{1'b0}};

    // Block
    pipe_entry_p3[AKB_CE_BLANK_BIT] = pipe_blank_p3;
    pipe_entry_p3[AKB_CE_CROSS_BIT] = pipe_cross_final_p3;
    pipe_entry_p3[AKB_CE_END_LSB+:AKB_OFF_W] = pipe_last_p3;
    pipe_entry_p3[AKB_CE_PC_LSB+:AKB_PC_W] = pipe_pc_p3;
    pipe_entry_p3[AKB_CE_NEXT_LSB+:AKB_PC_W] = pipe_next_pc_p3;
    pipe_entry_p3[AKB_CE_RPTR_LSB+:AKB_RAS_PTR_W] = ras_ckpt_ptr_p3;
    pipe_entry_p3[AKB_CE_RTOP_LSB+:AKB_PC_W] = ras_ckpt_top_p3;

    // Table reads
    if (!pipe_blank_p3) begin
      pipe_entry_p3[AKB_CE_BHIT_BIT] = pipe_btb_hit_p3;
      pipe_entry_p3[AKB_CE_BWAY_LSB+:AKB_BTB_WAY_W] = pipe_btb_way_p3;
      pipe_entry_p3[AKB_CE_BVLD_LSB+:AKB_BTB_WAYS] = pipe_btb_valid_ways_p3;
      pipe_entry_p3[AKB_CE_BENT_LSB+:AKB_BTB_ENTRY_W] = pipe_btb_entry_p3;
      pipe_entry_p3[AKB_CE_IHIT_BIT] = ind_hit_p3;
      pipe_entry_p3[AKB_CE_IENT_LSB+:AKB_IND_ENTRY_W] = ind_entry_p3;
      pipe_entry_p3[AKB_CE_L0HIT_BIT] = l0_hit_p3;
      pipe_entry_p3[AKB_CE_L0IDX_LSB+:AKB_L0_IDX_W] = l0_idx_p3;
    end

    // Slots
    for (s = 0; s < AKB_SLOTS; s = s + 1) begin
      base = AKB_CE_SLOT_LSB + s * AKB_CS_W;
      if (pipe_slot_valid_p3[s]) begin
        pipe_entry_p3[base+AKB_CS_VALID_BIT] = 1'b1;
        pipe_entry_p3[base+AKB_CS_REACH_BIT] = pipe_reach_p3[s];
        pipe_entry_p3[base+AKB_CS_TAKEN_BIT] = pipe_taken_p3[s];
        pipe_entry_p3[base+AKB_CS_CMP_BIT] = pipe_slot_cmp_p3[s];
        pipe_entry_p3[base+AKB_CS_OFF_LSB+:AKB_OFF_W] = pipe_slot_off_p3[s*AKB_OFF_W+:AKB_OFF_W];
        pipe_entry_p3[base+AKB_CS_TYPE_LSB+:3] = pipe_slot_type_p3[s*3+:3];
        pipe_entry_p3[base+AKB_CS_STAT_LSB+:2] = bfn_status_p3[s*2+:2];
        pipe_entry_p3[base+AKB_CS_SUM_LSB+:AKB_SUM_W] = bfn_sum_p3[s*AKB_SUM_W+:AKB_SUM_W];
        if (pipe_cond_p3[s]) begin
          pipe_entry_p3[base+AKB_CS_SRC_LSB+:2] = bfn_src_p3[s*2+:2];
          pipe_entry_p3[base+AKB_CS_LHIT_BIT] = loop_hit_p3[s];
          pipe_entry_p3[base+AKB_CS_LDIR_BIT] = loop_dir_p3[s];
          pipe_entry_p3[base+AKB_CS_LID_LSB+:AKB_LOOP_ID_W] =
              loop_id_p3[s*AKB_LOOP_ID_W+:AKB_LOOP_ID_W];
          pipe_entry_p3[base+AKB_CS_SCS_BIT] = bfn_scs_p3[s];
          pipe_entry_p3[base+AKB_CS_SCC_BIT] = bfn_scc_p3[s];
          pipe_entry_p3[base+AKB_CS_SCF_BIT] = bfn_scf_p3[s];
        end else begin
          pipe_entry_p3[base+AKB_CS_SRC_LSB+:2] = AKB_SRC_COUNTER;
        end
      end
    end
  end

  assign pipe_blk_p3 = pipe_entry_p3;
  assign pipe_target_p3 = {
    pipe_target1_final_p3 & {AKB_PC_W{pipe_slot_valid_p3[1]}},
    pipe_target0_p3 & {AKB_PC_W{pipe_slot_valid_p3[0]}}
  };

endmodule
