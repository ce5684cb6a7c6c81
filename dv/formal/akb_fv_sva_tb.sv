// =============================================================================
// akb_fv_sva_tb.sv
// Random legal stimulus for the proof tops in simulation
// =============================================================================

// ============================================================================
// Repair top driver
// ============================================================================

module akb_fv_repair_stim #(
    parameter bit TWO_HART = 1'b1,
    parameter int CYCLES   = 4000
) (
    input  logic clk,
    output logic finished
);

  `include "akb_defs.vh"

  localparam int FTQ_DEPTH = 4;
  localparam int HALF      = FTQ_DEPTH / 2;
  localparam int SIZE      = TWO_HART ? HALF : FTQ_DEPTH;
  localparam int CS_W      = AKB_CS_W;
  localparam int CE_W      = AKB_CE_W;
  localparam int WATCH     = 37;

  logic        rst_n;
  logic [ 1:0] in_p1_valid;
  logic        in_p1_hart;
  logic [93:0] in_p1_pc;
  logic        in_p1_blank;
  logic [ 3:0] in_p1_slot_valid;
  logic [15:0] in_p1_slot_off;
  logic [ 5:0] in_p1_s1_type;
  logic [ 3:0] in_p1_cmp;
  logic [ 3:0] in_p1_dir;
  logic [ 7:0] in_p1_status;
  logic        in_p1_disc_b;
  logic [ 3:0] in_p3_dir;
  logic [ 1:0] in_p3_extra;
  logic [ 3:0] in_p3_lhit;
  logic [ 3:0] in_p3_ldir;
  logic [23:0] in_p3_lid;
  logic [ 1:0] in_rd_valid;
  logic [ 1:0] in_rd_all;
  logic [11:0] in_rd_idx;
  logic [ 7:0] in_rd_off;
  logic [ 1:0] in_rd_taken;
  logic [ 5:0] in_rd_type;
  logic [ 1:0] in_rd_cmp;
  logic [ 1:0] in_rt_valid;
  logic        in_rt_hart;
  logic [ 7:0] in_rt_outcome;

  akb_fv_repair_top u_top (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_two_hart    (TWO_HART),
      .in_p1_valid     (in_p1_valid),
      .in_p1_hart      (in_p1_hart),
      .in_p1_pc        (in_p1_pc),
      .in_p1_blank     (in_p1_blank),
      .in_p1_slot_valid(in_p1_slot_valid),
      .in_p1_slot_off  (in_p1_slot_off),
      .in_p1_s1_type   (in_p1_s1_type),
      .in_p1_cmp       (in_p1_cmp),
      .in_p1_dir       (in_p1_dir),
      .in_p1_status    (in_p1_status),
      .in_p1_disc_b    (in_p1_disc_b),
      .in_p3_dir       (in_p3_dir),
      .in_p3_extra     (in_p3_extra),
      .in_p3_lhit      (in_p3_lhit),
      .in_p3_ldir      (in_p3_ldir),
      .in_p3_lid       (in_p3_lid),
      .in_rd_valid     (in_rd_valid),
      .in_rd_all       (in_rd_all),
      .in_rd_idx       (in_rd_idx),
      .in_rd_off       (in_rd_off),
      .in_rd_taken     (in_rd_taken),
      .in_rd_type      (in_rd_type),
      .in_rd_cmp       (in_rd_cmp),
      .in_rt_valid     (in_rt_valid),
      .in_rt_hart      (in_rt_hart),
      .in_rt_outcome   (in_rt_outcome)
  );

  // --------------------------------------------------------------------------
  // State of the stand-ins
  // --------------------------------------------------------------------------

  function automatic logic [5:0] head(input int hart);
    return hart ? u_top.u_env.g_hart[1].head_q : u_top.u_env.g_hart[0].head_q;
  endfunction

  function automatic int count(input int hart);
    return hart ? u_top.u_env.g_hart[1].count_q : u_top.u_env.g_hart[0].count_q;
  endfunction

  // Room for a pair of the given number of blocks
  function automatic logic may_issue(input int hart, input int blocks);
    logic [2:0] quiet;
    logic       started;
    int         inflight;
    quiet    = hart ? u_top.u_env.g_hart[1].quiet_q : u_top.u_env.g_hart[0].quiet_q;
    started  = hart ? u_top.u_env.g_hart[1].started_q : u_top.u_env.g_hart[0].started_q;
    inflight = (u_top.hart_p2_q == hart ? $countones(u_top.valid_p2_q) : 0)
             + (u_top.hart_p3_q == hart ? $countones(u_top.valid_p3_q) : 0);
    return started && !quiet[0] && !u_top.override_q[hart] && count(hart) + inflight + blocks <= SIZE;
  endfunction

  function automatic logic started(input int hart);
    return hart ? u_top.u_env.g_hart[1].started_q : u_top.u_env.g_hart[0].started_q;
  endfunction

  function automatic logic [5:0] ring(input int hart, input int step);
    int base;
    base = (TWO_HART && hart == 1) ? HALF : 0;
    return 6'(base + (int'(head(hart)) - base + step) % SIZE);
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  logic [46:0] pc_pool[6];
  int          cycle;

  initial begin
    for (int index = 0; index < 6; index++) pc_pool[index] = {$urandom, $urandom} & 47'h7fff_ffff_fff0;
    pc_pool[1] = pc_pool[0] ^ 47'h1000;
    finished = 1'b0;
    cycle    = 0;
    rst_n    = 1'b0;
    idle();
  end

  task automatic idle();
    in_p1_valid      = '0;
    in_p1_hart       = 1'b0;
    in_p1_pc         = '0;
    in_p1_blank      = 1'b0;
    in_p1_slot_valid = '0;
    in_p1_slot_off   = '0;
    in_p1_s1_type    = '0;
    in_p1_cmp        = '0;
    in_p1_dir        = '0;
    in_p1_status     = '0;
    in_p1_disc_b     = 1'b0;
    in_p3_dir        = '0;
    in_p3_extra      = '0;
    in_p3_lhit       = '0;
    in_p3_ldir       = '0;
    in_p3_lid        = '0;
    in_rd_valid      = '0;
    in_rd_all        = '0;
    in_rd_idx        = '0;
    in_rd_off        = '0;
    in_rd_taken      = '0;
    in_rd_type       = '0;
    in_rd_cmp        = '0;
    in_rt_valid      = '0;
    in_rt_hart       = 1'b0;
    in_rt_outcome    = '0;
  endtask

  // One block of a P1 pair
  task automatic block(input int lane);
    logic [3:0] start;
    logic [3:0] off0;
    logic [3:0] off1;
    start = 4'($urandom_range(7));
    in_p1_pc[lane*47+:47] = pc_pool[$urandom_range(5)] | 47'(start);
    if (in_p1_blank) return;
    in_p1_slot_valid[lane*2+:2] = 2'($urandom);
    off0 = start + 4'($urandom_range(6));
    off1 = in_p1_slot_valid[lane*2] ? off0 + 4'($urandom_range(1, 15 - int'(off0)))
                                    : start + 4'($urandom_range(15 - int'(start)));
    if (in_p1_slot_valid[lane*2] && off0 == 4'd15) in_p1_slot_valid[lane*2+1] = 1'b0;
    in_p1_slot_off[lane*8+:8] = {off1, off0};
    in_p1_s1_type[lane*3+:3]  = 3'($urandom_range(1, 6));
    in_p1_cmp[lane*2+:2]      = 2'($urandom);
    in_p1_dir[lane*2+:2]      = 2'($urandom);
    in_p1_status[lane*4+:4]   = 4'($urandom);
  endtask

  task automatic drive();
    int hart;
    int pick;
    int lanes;
    logic [CS_W-1:0] slot;
    logic [CE_W-1:0] entry;

    idle();
    rst_n = !(cycle < 3 || (cycle >= CYCLES / 2 && cycle < CYCLES / 2 + 2));
    if (!rst_n) return;

    // Redirects, and a flush-all to start each hart
    for (hart = 0; hart < (TWO_HART ? 2 : 1); hart++) begin
      if (!started(hart)) begin
        in_rd_valid[hart] = 1'b1;
        in_rd_all[hart]   = 1'b1;
      end else if ($urandom_range(99) < 7) begin
        in_rd_valid[hart] = 1'b1;
        if (count(hart) == 0 || $urandom_range(99) < 15) begin
          in_rd_all[hart] = 1'b1;
        end else begin
          pick = ring(hart, $urandom_range(count(hart) - 1));
          in_rd_idx[hart*6+:6] = 6'(pick);
          in_rd_off[hart*4+:4] = 4'($urandom_range(int'(u_top.lim_q[pick])));
          in_rd_type[hart*3+:3] = 3'($urandom_range(6));
          in_rd_cmp[hart] = 1'($urandom);
          if (in_rd_type[hart*3+:3] == AKB_RD_FLUSH) in_rd_taken[hart] = 1'b0;
          else if (in_rd_type[hart*3+:3] == AKB_BR_COND) in_rd_taken[hart] = 1'($urandom);
          else in_rd_taken[hart] = 1'b1;
        end
      end
    end

    // Retire of the head, alone or with the entry after it, with the
    // outcomes of the entries as corrected
    hart  = TWO_HART ? $urandom_range(1) : 0;
    lanes = (count(hart) >= 2 && $urandom_range(1)) ? 2 : 1;
    for (int lane = 0; lane < lanes; lane++)
      if (in_rd_valid[hart] && !in_rd_all[hart] && in_rd_idx[hart*6+:6] == ring(hart, lane)) lanes = lane;
    if (count(hart) != 0 && lanes != 0 && $urandom_range(99) < 35) begin
      in_rt_hart = 1'(hart);
      for (int lane = 0; lane < lanes; lane++) begin
        in_rt_valid[lane] = 1'b1;
        entry = u_top.rec_q[ring(hart, lane)];
        for (int index = 0; index < 2; index++) begin
          slot = entry[AKB_CE_SLOT_LSB+index*CS_W+:CS_W];
          if (!slot[AKB_CS_REACH_BIT]) in_rt_outcome[(lane*2+index)*2+:2] = AKB_OUT_UNREACHED;
          else if (slot[AKB_CS_TAKEN_BIT]) in_rt_outcome[(lane*2+index)*2+:2] = AKB_OUT_TAKEN;
          else if ($urandom_range(99) < 15) in_rt_outcome[(lane*2+index)*2+:2] = AKB_OUT_NOT_BRANCH;
          else in_rt_outcome[(lane*2+index)*2+:2] = AKB_OUT_NOT_TAKEN;
        end
      end
    end

    // Pair entering P1
    hart = TWO_HART ? $urandom_range(1) : 0;
    if (may_issue(hart, 1) && $urandom_range(99) < 70) begin
      in_p1_valid[0] = 1'b1;
      in_p1_valid[1] = may_issue(hart, 2) && $urandom_range(99) < 60;
      in_p1_hart     = 1'(hart);
      in_p1_blank    = $urandom_range(99) < 5;
      block(0);
      if (in_p1_valid[1]) block(1);
      in_p1_disc_b = in_p1_valid[1] && $urandom_range(99) < 10;
    end

    // Final prediction in P3
    in_p3_dir   = 4'($urandom);
    in_p3_extra = {$urandom_range(99) < 10, $urandom_range(99) < 10};
    in_p3_lhit  = 4'($urandom) & 4'($urandom);
    in_p3_ldir  = 4'($urandom);
    for (int index = 0; index < 4; index++)
      in_p3_lid[index*6+:6] = 6'($urandom_range(1) ? WATCH : $urandom_range(63));

    // First hit per loop entry, as the loop unit filters a pair
    for (int later = 1; later < 4; later++)
      for (int earlier = 0; earlier < later; earlier++)
        if (in_p3_lhit[earlier] && in_p3_lhit[later]
            && in_p3_lid[earlier*6+:6] == in_p3_lid[later*6+:6])
          in_p3_lhit[later] = 1'b0;
  endtask

  always @(negedge clk) begin
    if (cycle < CYCLES) begin
      drive();
      cycle <= cycle + 1;
    end else begin
      idle();
      finished <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // What the run reached
  // --------------------------------------------------------------------------

  localparam int RS_VALID = AKB_HST_RS_LSB + 3 * AKB_RS_ENTRY_W + AKB_RSE_VALID_BIT;

  int n_checked;
  int n_partial;
  int n_flush;
  int n_override;
  int n_pair_cmt;
  int n_pair_rt;
  int n_not_branch;
  int n_rs_full;

  initial begin
    n_checked    = 0;
    n_partial    = 0;
    n_flush      = 0;
    n_override   = 0;
    n_pair_cmt   = 0;
    n_pair_rt    = 0;
    n_not_branch = 0;
    n_rs_full    = 0;
  end

  always @(posedge clk) begin
    if (rst_n && !finished) begin
      for (int hart = 0; hart < 2; hart++) begin
        if (u_top.u_prop.pend_q[hart] && !u_top.hist_repairing[hart]) n_checked++;
        if (in_rd_valid[hart] && !in_rd_all[hart]) n_partial++;
        if (in_rd_valid[hart] && in_rd_all[hart]) n_flush++;
      end
      if (u_top.override_p3) n_override++;
      if (u_top.cmt_valid == 2'b11) n_pair_cmt++;
      if (in_rt_valid == 2'b11) n_pair_rt++;
      for (int index = 0; index < 4; index++)
        if (in_rt_valid[index/2] && in_rt_outcome[index*2+:2] == AKB_OUT_NOT_BRANCH) n_not_branch++;
      if (u_top.u_hist.hist_spec_q[RS_VALID]) n_rs_full++;
    end
  end

  always @(posedge finished)
    $display("%m: two_hart %0d cycles %0d, repairs checked %0d, partial redirects %0d, flush-alls %0d, P3 overrides %0d, pair commits %0d, pair retires %0d, NOT_BRANCH outcomes %0d, cycles with a full recency stack %0d",
             TWO_HART, CYCLES, n_checked, n_partial, n_flush, n_override, n_pair_cmt, n_pair_rt, n_not_branch,
             n_rs_full);

endmodule

// ============================================================================
// Repair top, directed case
// ============================================================================

module akb_fv_repair_case #(
    parameter string CASE = "dv/tests/cases/formal/repair_loop_id.txt"
) (
    input  logic clk,
    output logic finished
);

  logic        rst_n;
  logic        two_hart;
  logic [ 1:0] in_p1_valid;
  logic [ 3:0] in_p1_slot_valid;
  logic [ 5:0] in_p1_s1_type;
  logic [15:0] in_p1_slot_off;
  logic [ 3:0] in_p3_dir;
  logic [ 3:0] in_p3_lhit;
  logic [23:0] in_p3_lid;
  logic [ 1:0] in_rd_valid;
  logic [ 1:0] in_rd_all;
  logic [11:0] in_rd_idx;
  logic [ 7:0] in_rd_off;
  logic [ 1:0] in_rd_taken;
  logic [ 5:0] in_rd_type;
  logic [ 1:0] in_rt_valid;
  logic        in_rt_hart;
  logic [ 7:0] in_rt_outcome;

  // Fields the case leaves at zero: PCs, hart, blank, discard, compressed
  // bits, P1 directions, status, P3 extra and loop directions
  akb_fv_repair_top u_top (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_two_hart    (two_hart),
      .in_p1_valid     (in_p1_valid),
      .in_p1_hart      (1'b0),
      .in_p1_pc        (94'd0),
      .in_p1_blank     (1'b0),
      .in_p1_slot_valid(in_p1_slot_valid),
      .in_p1_slot_off  (in_p1_slot_off),
      .in_p1_s1_type   (in_p1_s1_type),
      .in_p1_cmp       (4'd0),
      .in_p1_dir       (4'd0),
      .in_p1_status    (8'd0),
      .in_p1_disc_b    (1'b0),
      .in_p3_dir       (in_p3_dir),
      .in_p3_extra     (2'd0),
      .in_p3_lhit      (in_p3_lhit),
      .in_p3_ldir      (4'd0),
      .in_p3_lid       (in_p3_lid),
      .in_rd_valid     (in_rd_valid),
      .in_rd_all       (in_rd_all),
      .in_rd_idx       (in_rd_idx),
      .in_rd_off       (in_rd_off),
      .in_rd_taken     (in_rd_taken),
      .in_rd_type      (in_rd_type),
      .in_rd_cmp       (2'd0),
      .in_rt_valid     (in_rt_valid),
      .in_rt_hart      (in_rt_hart),
      .in_rt_outcome   (in_rt_outcome)
  );

  // --------------------------------------------------------------------------
  // Stimulus, one line of the case per cycle
  // --------------------------------------------------------------------------

  int n_checked;

  task automatic idle();
    {in_p1_valid, in_p1_slot_valid, in_p1_s1_type, in_p1_slot_off} = '0;
    {in_p3_dir, in_p3_lhit, in_p3_lid}                              = '0;
    {in_rd_valid, in_rd_all, in_rd_idx, in_rd_off, in_rd_taken, in_rd_type} = '0;
    {in_rt_valid, in_rt_hart, in_rt_outcome}                        = '0;
  endtask

  initial begin
    int    file;
    int    fields;
    int    lines;
    int    cycle;
    string line;

    finished = 1'b0;
    rst_n    = 1'b0;
    two_hart = 1'b1;
    idle();

    file = $fopen(CASE, "r");
    if (file == 0) $fatal(1, "%m: cannot open %s", CASE);
    lines = 0;
    while ($fgets(line, file) != 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      @(negedge clk);
      fields = $sscanf(line, "%d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h", cycle, rst_n,
                       two_hart, in_p1_valid, in_p1_slot_valid, in_p1_s1_type, in_p1_slot_off, in_p3_dir,
                       in_p3_lhit, in_p3_lid, in_rd_valid, in_rd_all, in_rd_idx, in_rd_off, in_rd_taken,
                       in_rd_type, in_rt_valid, in_rt_hart, in_rt_outcome);
      if (fields != 19) $fatal(1, "%m: cannot parse line %0d of %s: %s", lines + 1, CASE, line);
      lines++;
    end
    $fclose(file);

    @(negedge clk);
    idle();
    repeat (2) @(negedge clk);
    $display("%m: %s, cycles %0d, repairs checked %0d", CASE, lines, n_checked);
    if (n_checked == 0) $error("%m: no repair of the case reached its check");
    finished = 1'b1;
  end

  initial n_checked = 0;

  always @(posedge clk)
    for (int hart = 0; hart < 2; hart++)
      if (rst_n && u_top.u_prop.pend_q[hart] && u_top.u_prop.last_q[hart]) n_checked++;

endmodule

// ============================================================================
// Train top driver
// ============================================================================

module akb_fv_train_stim #(
    parameter bit         TWO_HART = 1'b1,
    parameter logic [1:0] LEVEL    = 2'd1,
    parameter int         CYCLES   = 4000
) (
    input  logic clk,
    output logic finished
);

  `include "akb_defs.vh"

  localparam int FTQ_DEPTH = 4;
  localparam int HALF      = FTQ_DEPTH / 2;
  localparam int SIZE      = TWO_HART ? HALF : FTQ_DEPTH;
  localparam int CS_W      = AKB_CS_W;
  localparam int CE_W      = AKB_CE_W;

  logic         rst_n;
  logic [  1:0] fetch_stall_i;
  logic         dec_valid_i;
  logic         dec_hart_i;
  logic [  5:0] dec_ftq_idx_i;
  logic [  3:0] dec_offset_i;
  logic         dec_kind_i;
  logic [ 47:0] dec_next_pc_i;
  logic         dec_call_i;
  logic         dec_compressed_i;
  logic         exe_valid_i;
  logic         exe_hart_i;
  logic [  5:0] exe_ftq_idx_i;
  logic [  3:0] exe_offset_i;
  logic         exe_taken_i;
  logic [ 47:0] exe_next_pc_i;
  logic [  2:0] exe_type_i;
  logic         exe_compressed_i;
  logic [  1:0] ret_valid_i;
  logic         ret_hart_i;
  logic [ 11:0] ret_ftq_idx_i;
  logic [  7:0] ret_outcome_i;
  logic [  1:0] pipe_cmt_valid;
  logic         pipe_cmt_hart;
  logic [683:0] pipe_cmt_entry;
  logic         bfn_rd0_grant;
  logic         bfn_rd1_grant;
  logic         btb_wr_ready;
  logic         ind_wr_ready;
  logic [ 63:0] bfn_bst_rdata_tr;
  logic [335:0] bfn_w2d_rdata_tr;
  logic [223:0] bfn_w1d_rdata_tr;

  akb_fv_train_top u_top (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_two_hart    (TWO_HART),
      .ctl_level       (LEVEL),
      .fetch_stall_i   (fetch_stall_i),
      .dec_valid_i     (dec_valid_i),
      .dec_hart_i      (dec_hart_i),
      .dec_ftq_idx_i   (dec_ftq_idx_i),
      .dec_offset_i    (dec_offset_i),
      .dec_kind_i      (dec_kind_i),
      .dec_next_pc_i   (dec_next_pc_i),
      .dec_call_i      (dec_call_i),
      .dec_compressed_i(dec_compressed_i),
      .exe_valid_i     (exe_valid_i),
      .exe_hart_i      (exe_hart_i),
      .exe_ftq_idx_i   (exe_ftq_idx_i),
      .exe_offset_i    (exe_offset_i),
      .exe_taken_i     (exe_taken_i),
      .exe_next_pc_i   (exe_next_pc_i),
      .exe_type_i      (exe_type_i),
      .exe_compressed_i(exe_compressed_i),
      .ret_valid_i     (ret_valid_i),
      .ret_hart_i      (ret_hart_i),
      .ret_ftq_idx_i   (ret_ftq_idx_i),
      .ret_outcome_i   (ret_outcome_i),
      .pipe_cmt_valid  (pipe_cmt_valid),
      .pipe_cmt_hart   (pipe_cmt_hart),
      .pipe_cmt_entry  (pipe_cmt_entry),
      .hist_w1d_row_rt (32'h1234_5678),
      .hist_rs_valid_rt(4'b0111),
      .hist_rs_out_rt  (4'b0101),
      .hist_ghist_rt   (11'h2a5),
      .hist_path_rt    (32'h0f0f_3c3c),
      .hist_loop_cnt_rt(40'd3),
      .bfn_theta       (8'd105),
      .bfn_tc          (6'd0),
      .bfn_rd0_grant   (bfn_rd0_grant),
      .bfn_bst_rdata_tr(bfn_bst_rdata_tr),
      .bfn_w2d_rdata_tr(bfn_w2d_rdata_tr),
      .bfn_rd1_grant   (bfn_rd1_grant),
      .bfn_w1d_rdata_tr(bfn_w1d_rdata_tr),
      .btb_wr_ready    (btb_wr_ready),
      .ind_wr_ready    (ind_wr_ready)
  );

  function automatic logic may_commit(input int hart, input int blocks);
    return u_top.started_q[hart] && int'(u_top.ftq_free[hart*6+:6]) >= blocks && !u_top.ftq_rd_valid_rd[hart]
           && u_top.accept_q[hart] == 3'd0;
  endfunction

  int cycle;
  int grant_pct;

  initial begin
    finished = 1'b0;
    cycle    = 0;
    rst_n    = 1'b0;
    idle();
  end

  task automatic idle();
    fetch_stall_i    = '0;
    dec_valid_i      = 1'b0;
    dec_hart_i       = 1'b0;
    dec_ftq_idx_i    = '0;
    dec_offset_i     = '0;
    dec_kind_i       = 1'b0;
    dec_next_pc_i    = '0;
    dec_call_i       = 1'b0;
    dec_compressed_i = 1'b0;
    exe_valid_i      = 1'b0;
    exe_hart_i       = 1'b0;
    exe_ftq_idx_i    = '0;
    exe_offset_i     = '0;
    exe_taken_i      = 1'b0;
    exe_next_pc_i    = '0;
    exe_type_i       = '0;
    exe_compressed_i = 1'b0;
    ret_valid_i      = '0;
    ret_hart_i       = 1'b0;
    ret_ftq_idx_i    = '0;
    ret_outcome_i    = '0;
    pipe_cmt_valid   = '0;
    pipe_cmt_hart    = 1'b0;
    pipe_cmt_entry   = '0;
    bfn_rd0_grant    = 1'b0;
    bfn_rd1_grant    = 1'b0;
    btb_wr_ready     = 1'b0;
    ind_wr_ready     = 1'b0;
  endtask

  // Redirect at an entry of the hart, behind its slot 0
  task automatic redirect(input int hart, output logic valid, output logic [5:0] idx, output logic [3:0] off);
    int base;
    base  = (TWO_HART && hart == 1) ? HALF : 0;
    idx   = 6'(base + $urandom_range(SIZE - 1));
    valid = 1'b1;
    off   = 4'($urandom);

    // An entry never written since reset is not held, and the redirect is dropped
    if (!$isunknown(u_top.u_prop.blank_q[idx]) && !u_top.u_prop.blank_q[idx]) begin
      valid = u_top.u_prop.off0_q[idx] != 4'd15;
      off   = 4'($urandom_range(int'(u_top.u_prop.off0_q[idx]) + 1, 15));
    end
  endtask

  // One committed block, blank or with status work at slot 0
  function automatic logic [CE_W-1:0] commit_entry(input logic blank);
    logic [CE_W-1:0] entry;
    logic [CS_W-1:0] slot0;
    logic [CS_W-1:0] slot1;
    entry = '0;
    entry[AKB_CE_PC_LSB+:47] = {$urandom, $urandom} & 47'h7fff_ffff_fff0;
    if (blank) begin
      entry[AKB_CE_BLANK_BIT] = 1'b1;
      return entry;
    end
    slot0 = '0;
    slot1 = '0;
    slot0[AKB_CS_VALID_BIT]    = 1'b1;
    slot0[AKB_CS_REACH_BIT]    = 1'b1;
    slot0[AKB_CS_TAKEN_BIT]    = 1'($urandom);
    slot0[AKB_CS_CMP_BIT]      = 1'($urandom);
    slot0[AKB_CS_OFF_LSB+:4]   = 4'($urandom_range(14));
    slot0[AKB_CS_TYPE_LSB+:3]  = AKB_BR_COND;
    slot0[AKB_CS_STAT_LSB+:2]  = $urandom_range(1) ? AKB_ST_UNSEEN
                               : slot0[AKB_CS_TAKEN_BIT] ? AKB_ST_BIASED_NT : AKB_ST_BIASED_T;
    slot0[AKB_CS_SUM_LSB+:13]  = 13'($urandom);
    if ($urandom_range(1)) begin
      slot1[AKB_CS_VALID_BIT]   = 1'b1;
      slot1[AKB_CS_OFF_LSB+:4]  = 4'($urandom_range(int'(slot0[AKB_CS_OFF_LSB+:4]) + 1, 15));
      slot1[AKB_CS_TYPE_LSB+:3] = 3'($urandom_range(1, 6));
      slot1[AKB_CS_REACH_BIT]   = !slot0[AKB_CS_TAKEN_BIT];
      slot1[AKB_CS_TAKEN_BIT]   = slot1[AKB_CS_REACH_BIT]
                                  && (slot1[AKB_CS_TYPE_LSB+:3] != AKB_BR_COND || 1'($urandom));
      slot1[AKB_CS_STAT_LSB+:2] = 2'($urandom);
    end
    entry[AKB_CE_SLOT_LSB+:CS_W]      = slot0;
    entry[AKB_CE_SLOT_LSB+CS_W+:CS_W] = slot1;
    return entry;
  endfunction

  task automatic drive();
    int hart;
    int lanes;
    logic valid;
    logic blank;
    logic [5:0] idx;
    logic [5:0] head;
    logic [3:0] off;
    logic [6:0] slot1_state;

    idle();
    rst_n = !(cycle < 3 || (cycle >= CYCLES / 2 && cycle < CYCLES / 2 + 2));
    if (!rst_n) return;

    // Phases of scarce and plentiful table ports fill and drain the buffer
    grant_pct     = ((cycle / 400) % 2) ? 90 : 8;
    bfn_rd0_grant = $urandom_range(99) < grant_pct;
    bfn_rd1_grant = $urandom_range(99) < grant_pct;
    btb_wr_ready  = $urandom_range(99) < grant_pct;
    ind_wr_ready  = $urandom_range(99) < grant_pct;
    bfn_bst_rdata_tr = {$urandom, $urandom};
    bfn_w2d_rdata_tr = {11{$urandom}};
    bfn_w1d_rdata_tr = {7{$urandom}};
    fetch_stall_i    = {$urandom_range(99) < 20, $urandom_range(99) < 20};

    // Execute port: a flush-all starts each hart
    hart = TWO_HART ? $urandom_range(1) : 0;
    if (!u_top.started_q[hart]) begin
      exe_valid_i = 1'b1;
      exe_hart_i  = 1'(hart);
      exe_type_i  = AKB_RD_FLUSH_ALL;
    end else if ($urandom_range(99) < 8) begin
      redirect(hart, valid, idx, off);
      exe_valid_i   = valid;
      exe_hart_i    = 1'(hart);
      exe_ftq_idx_i = idx;
      exe_offset_i  = off;
      exe_type_i    = ($urandom_range(99) < 10) ? AKB_RD_FLUSH_ALL : 3'($urandom_range(6));
      exe_taken_i   = 1'($urandom);
      exe_next_pc_i = {$urandom, 16'h0} & 48'hffff_ffff_fffe;
    end

    // Decode port
    hart = TWO_HART ? $urandom_range(1) : 0;
    if (u_top.started_q[hart] && $urandom_range(99) < 4) begin
      redirect(hart, valid, idx, off);
      dec_valid_i   = valid;
      dec_hart_i    = 1'(hart);
      dec_ftq_idx_i = idx;
      dec_offset_i  = off;
      dec_kind_i    = 1'($urandom);
      dec_call_i    = 1'($urandom);
      dec_next_pc_i = {$urandom, 16'h0} & 48'hffff_ffff_fffe;
    end

    // Retire of the head, with its SECOND when the head is a FIRST, one
    // transfer of a hart at a time
    hart = TWO_HART ? $urandom_range(1) : 0;
    head = u_top.u_prop.head_q[hart];
    if (u_top.u_prop.count_rd[hart] != 0
        && !(u_top.u_prop.port_v_q[0] && u_top.u_prop.port_hart_q == hart) && $urandom_range(99) < 45) begin
      lanes = (u_top.u_prop.role_fix[head] == AKB_ROLE_FIRST && u_top.u_prop.count_rd[hart] >= 2
               && $urandom_range(99) < 60) ? 2 : 1;
      ret_hart_i = 1'(hart);
      for (int lane = 0; lane < lanes; lane++) begin
        idx = (lane == 0) ? head : u_top.u_prop.ring_add(hart, head, 4'd1);
        ret_valid_i[lane] = 1'b1;
        ret_ftq_idx_i[lane*6+:6] = idx;
        slot1_state = u_top.u_prop.slot1_fix[idx];
        ret_outcome_i[lane*4+:2] = u_top.u_prop.taken0_q[idx] ? AKB_OUT_TAKEN : AKB_OUT_NOT_TAKEN;
        if (!slot1_state[6] || !slot1_state[5]) ret_outcome_i[lane*4+2+:2] = AKB_OUT_UNREACHED;
        else if (slot1_state[4]) ret_outcome_i[lane*4+2+:2] = AKB_OUT_TAKEN;
        else ret_outcome_i[lane*4+2+:2] = $urandom_range(3) ? AKB_OUT_NOT_TAKEN : AKB_OUT_NOT_BRANCH;
        if (u_top.u_prop.blank_q[idx]) ret_outcome_i[lane*4+:4] = '0;

      end

      // The back end retires an entry after, never with, a redirect at it
      for (int lane = 1; lane >= 0; lane--) begin
        idx = ret_ftq_idx_i[lane*6+:6];
        if (ret_valid_i[lane]
            && ((dec_valid_i && dec_hart_i == ret_hart_i && dec_ftq_idx_i == idx)
                || (exe_valid_i && exe_hart_i == ret_hart_i && exe_ftq_idx_i == idx
                    && exe_type_i != AKB_RD_FLUSH_ALL)))
          ret_valid_i = (lane == 0) ? 2'b00 : 2'b01;
      end
      if (!ret_valid_i[1]) begin
        ret_ftq_idx_i[11:6] = '0;
        ret_outcome_i[7:4]  = '0;
      end
    end

    // Commit bus, one block or a pair
    hart  = TWO_HART ? $urandom_range(1) : 0;
    lanes = (may_commit(hart, 2) && $urandom_range(99) < 50) ? 2 : 1;
    if (may_commit(hart, lanes) && $urandom_range(99) < 60) begin
      blank = $urandom_range(99) < 10;
      pipe_cmt_hart = 1'(hart);
      for (int lane = 0; lane < lanes; lane++) begin
        pipe_cmt_valid[lane] = 1'b1;
        pipe_cmt_entry[lane*CE_W+:CE_W] = commit_entry(blank);
      end
    end
  endtask

  always @(negedge clk) begin
    if (cycle < CYCLES) begin
      drive();
      cycle <= cycle + 1;
    end else begin
      idle();
      finished <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // What the run reached
  // --------------------------------------------------------------------------

  int n_retire;
  int n_pair_rt;
  int n_split;
  int n_orphan;
  int n_commit;
  int n_pair_job;
  int n_drop;
  int n_fix;
  int n_flush_retire;

  initial begin
    n_retire       = 0;
    n_pair_rt      = 0;
    n_split        = 0;
    n_orphan       = 0;
    n_commit       = 0;
    n_pair_job     = 0;
    n_drop         = 0;
    n_fix          = 0;
    n_flush_retire = 0;
  end

  always @(posedge clk) begin
    if (rst_n && !finished) begin
      if (u_top.ftq_rt_valid[0]) n_retire++;
      if (u_top.ftq_rt_valid == 2'b11) n_pair_rt++;
      if (u_top.u_prop.rt_job && u_top.u_prop.role0 == AKB_ROLE_SECOND) n_split++;
      if (u_top.u_prop.orphan_job) n_orphan++;
      if (u_top.u_train.trn_commit_valid) n_commit++;
      if (u_top.u_train.trn_commit_valid && u_top.u_prop.front.lanes == 2'b11) n_pair_job++;
      if (u_top.trn_drop) n_drop++;
      if (u_top.ftq_rt_valid[0] && u_top.ftq_rd_valid_rd[u_top.ftq_rt_hart] && u_top.ftq_rd_all_rd[u_top.ftq_rt_hart])
        n_flush_retire++;
      if (u_top.ret_valid_i[0] && u_top.ftq_rd_valid_rd[u_top.ret_hart_i] && !u_top.ftq_rd_all_rd[u_top.ret_hart_i]
          && u_top.ftq_rd_idx_rd[u_top.ret_hart_i*6+:6] == u_top.ret_ftq_idx_i[5:0])
        n_fix++;
    end
  end

  always @(posedge finished)
    $display("%m: two_hart %0d cycles %0d, retires %0d, pair retires %0d, SECONDs joining a held FIRST %0d, held parts formed alone %0d, job commits %0d, pair job commits %0d, drops %0d, retires in the cycle after a redirect of their entry %0d, retires beside a flush-all %0d",
             TWO_HART, CYCLES, n_retire, n_pair_rt, n_split, n_orphan, n_commit, n_pair_job, n_drop, n_fix,
             n_flush_retire);

endmodule

// ============================================================================
// Progress top driver
// ============================================================================

module akb_fv_progress_stim #(
    parameter bit TWO_HART = 1'b0,
    parameter int CYCLES   = 4000
) (
    input  logic clk,
    output logic finished
);

  logic        rst_n;
  logic        ctl_sweep;
  logic        ctl_drain;
  logic        ctl_hart_hold;
  logic [11:0] ftq_free_n;
  logic [ 1:0] ftq_rd_valid_rd;
  logic [ 1:0] ftq_rd_all_rd;
  logic [ 1:0] ftq_rd_exe_rd;
  logic [11:0] ftq_rd_idx_rd;
  logic [11:0] ftq_head_idx;
  logic [ 1:0] ftq_rt_valid;
  logic        ftq_rt_hart;
  logic [11:0] ftq_rt_idx;
  logic        trn_level_high;
  logic [ 1:0] l0_hit_p0;
  logic [ 1:0] l0_an_valid_p0;
  logic [ 1:0] pipe_early_p1_d;
  logic        pipe_hart_p1;
  logic [ 1:0] pipe_early_p2_d;
  logic        pipe_hart_p2;
  logic [ 1:0] pipe_early_p3_d;
  logic        pipe_hart_p3;
  logic        pipe_p1_override;
  logic        pipe_p1_disc_b;
  logic        pipe_p3_override;
  logic [ 1:0] pipe_park_valid;
  logic [ 1:0] pipe_park_ready;

  akb_fv_progress_top #(
      .SNAP_INTERVAL(8),
      .TWO_HART     (TWO_HART)
  ) u_top (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_sweep        (ctl_sweep),
      .ctl_drain        (ctl_drain),
      .ctl_hart_hold    (ctl_hart_hold),
      .ftq_free_n       (ftq_free_n),
      .ftq_rd_valid_rd  (ftq_rd_valid_rd),
      .ftq_rd_all_rd    (ftq_rd_all_rd),
      .ftq_rd_exe_rd    (ftq_rd_exe_rd),
      .ftq_rd_idx_rd    (ftq_rd_idx_rd),
      .ftq_rd_next_pc_rd('0),
      .ftq_head_idx     (ftq_head_idx),
      .ftq_rt_valid     (ftq_rt_valid),
      .ftq_rt_hart      (ftq_rt_hart),
      .ftq_rt_idx       (ftq_rt_idx),
      .trn_level_high   (trn_level_high),
      .l0_hit_p0        (l0_hit_p0),
      .l0_next_pc_p0    ('0),
      .l0_an_valid_p0   (l0_an_valid_p0),
      .l0_an_pc_p0      ('0),
      .pipe_early_p1_d  (pipe_early_p1_d),
      .pipe_hart_p1     (pipe_hart_p1),
      .pipe_early_p2_d  (pipe_early_p2_d),
      .pipe_hart_p2     (pipe_hart_p2),
      .pipe_early_p3_d  (pipe_early_p3_d),
      .pipe_hart_p3     (pipe_hart_p3),
      .pipe_p1_override (pipe_p1_override),
      .pipe_p1_disc_b   (pipe_p1_disc_b),
      .pipe_next_pc_p1  ('0),
      .pipe_p3_override (pipe_p3_override),
      .pipe_next_pc_p3  ('0),
      .pipe_park_valid  (pipe_park_valid),
      .pipe_park_ready  (pipe_park_ready)
  );

  localparam int HARTS = TWO_HART ? 2 : 1;
  localparam int SIZE  = TWO_HART ? 24 : 48;

  int cycle;
  int n_redirect;
  int n_both;
  int n_limit;

  initial begin
    finished   = 1'b0;
    cycle      = 0;
    n_redirect = 0;
    n_both     = 0;
    n_limit    = 0;
  end

  // The park register and the mode hold only while no hart waits to restart
  always @(negedge clk) begin
    logic [1:0] waiting;
    logic [5:0] head[2];
    int         base;

    if (cycle < CYCLES) begin
      rst_n = !(cycle < 3 || (cycle >= CYCLES / 2 && cycle < CYCLES / 2 + 2));
      for (int hart = 0; hart < 2; hart++) begin
        base                     = TWO_HART ? hart * SIZE : 0;
        ftq_rd_valid_rd[hart]    = hart < HARTS && $urandom_range(99) < 12;
        ftq_rd_all_rd[hart]      = $urandom_range(99) < 20;
        ftq_rd_exe_rd[hart]      = ftq_rd_valid_rd[hart] && 1'($urandom);
        head[hart]               = 6'(base + $urandom_range(SIZE - 1));
        ftq_head_idx[hart*6+:6]  = head[hart];
        ftq_rd_idx_rd[hart*6+:6] = 6'($urandom_range(int'(head[hart]), base + SIZE - 1));
        ftq_free_n[hart*6+:6]    = 6'($urandom_range(SIZE));
        waiting[hart]            = u_top.wait_q[hart] || ftq_rd_valid_rd[hart];
      end
      ctl_sweep        = $urandom_range(99) < 5;
      ctl_drain        = $urandom_range(99) < 5;
      ctl_hart_hold    = waiting == 2'b00 && $urandom_range(99) < 10;
      ftq_rt_valid[0]  = $urandom_range(99) < 30;
      ftq_rt_valid[1]  = ftq_rt_valid[0] && 1'($urandom);
      ftq_rt_hart      = TWO_HART ? 1'($urandom) : 1'b0;
      ftq_rt_idx       = {u_top.half_next(ftq_rt_hart, head[ftq_rt_hart]), head[ftq_rt_hart]};
      trn_level_high   = $urandom_range(99) < 50;
      l0_hit_p0        = 2'($urandom);
      l0_an_valid_p0   = 2'($urandom);
      pipe_early_p1_d  = 2'($urandom_range(3) == 3 ? 3 : $urandom_range(1));
      pipe_hart_p1     = TWO_HART ? 1'($urandom) : 1'b0;
      pipe_early_p2_d  = 2'($urandom_range(3) == 3 ? 3 : $urandom_range(1));
      pipe_hart_p2     = TWO_HART ? 1'($urandom) : 1'b0;
      pipe_early_p3_d  = 2'($urandom_range(3) == 3 ? 3 : $urandom_range(1));
      pipe_hart_p3     = TWO_HART ? 1'($urandom) : 1'b0;
      pipe_p1_override = $urandom_range(99) < 5;
      pipe_p1_disc_b   = pipe_early_p2_d[1] && $urandom_range(99) < 10;
      pipe_p3_override = $urandom_range(99) < 5;
      pipe_park_valid  = {TWO_HART && waiting == 2'b00 && $urandom_range(99) < 20,
                          waiting == 2'b00 && $urandom_range(99) < 20};
      pipe_park_ready  = 2'b00;
      cycle <= cycle + 1;
    end else begin
      finished <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !finished) begin
      for (int hart = 0; hart < 2; hart++) begin
        if (ftq_rd_valid_rd[hart]) n_redirect++;
        if (u_top.wait_q[hart] && u_top.age_q[hart] == 3'd6 && u_top.issue[hart]) n_limit++;
      end
      if (u_top.wait_q == 2'b11 && u_top.issue != 2'b00) n_both++;
    end
  end

  always @(posedge finished)
    $display("%m: two_hart %0d cycles %0d, accepted redirects %0d, restarts with both harts waiting %0d, restarts issued at the limit %0d",
             TWO_HART, CYCLES, n_redirect, n_both, n_limit);

endmodule

// ============================================================================
// Testbench
// ============================================================================

module akb_fv_sva_tb;

  logic       clk;
  logic [6:0] finished;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  akb_fv_repair_stim #(.TWO_HART(1'b0)) u_repair_one (.clk(clk), .finished(finished[0]));
  akb_fv_repair_stim #(.TWO_HART(1'b1)) u_repair_two (.clk(clk), .finished(finished[1]));
  akb_fv_repair_case u_repair_case (.clk(clk), .finished(finished[6]));
  akb_fv_train_stim #(.TWO_HART(1'b0), .LEVEL(2'd1)) u_train_one (.clk(clk), .finished(finished[2]));
  akb_fv_train_stim #(.TWO_HART(1'b1), .LEVEL(2'd2)) u_train_two (.clk(clk), .finished(finished[3]));

  akb_fv_progress_stim #(.TWO_HART(1'b0)) u_progress_one (.clk(clk), .finished(finished[4]));
  akb_fv_progress_stim #(.TWO_HART(1'b1)) u_progress_two (.clk(clk), .finished(finished[5]));

  // Watchdog
  initial begin
    repeat (20000) @(posedge clk);
    $error("watchdog: stimulus did not finish");
    $finish;
  end

  initial begin
    wait (&finished);
    repeat (4) @(posedge clk);
    $display("akb_fv_sva_tb: done");
    $finish;
  end

endmodule
