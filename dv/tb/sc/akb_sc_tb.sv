// =============================================================================
// akb_sc_tb.sv
// Self-checking testbench for the statistical corrector
// =============================================================================

module akb_sc_tb;

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_defs.vh"
  `include "akb_hash.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam int MAX_ERRORS = 20;
  localparam int ROWS = 256;
  localparam int CYCLES = 40000;

  logic        clk;
  logic        rst_n;
  logic [ 1:0] ctl_level;
  logic [31:0] ctl_key0;
  logic [31:0] ctl_key1;
  logic        ctl_sweep;
  logic [ 7:0] ctl_sweep_row;
  logic [ 1:0] pipe_valid_p1;
  logic        pipe_hart_p1;
  logic [93:0] pipe_pc_p1;
  logic        pipe_blank_p1;
  logic        bfn_wread_p1;
  logic        bfn_rd1_grant;
  logic [15:0] hist_sc_short_p1;
  logic [15:0] hist_sc_long_p1;
  logic [ 1:0] trn_sc_rvalid;
  logic [15:0] trn_sc_bias_row;
  logic [15:0] trn_sc_short_row;
  logic [15:0] trn_sc_long_row;
  logic [ 1:0] trn_sc_we;
  logic [15:0] trn_sc_wbias_row;
  logic [15:0] trn_sc_wshort_row;
  logic [15:0] trn_sc_wlong_row;
  logic [47:0] trn_sc_bias_wdata;
  logic [23:0] trn_sc_short_wdata;
  logic [23:0] trn_sc_long_wdata;
  logic        trn_sc_theta_we;
  logic [ 7:0] trn_sc_theta;
  logic [ 5:0] trn_sc_tc;
  logic [ 7:0] sc_sign_p3;
  logic [ 7:0] sc_conf_p3;
  logic [47:0] sc_bias_rdata_tr;
  logic [23:0] sc_short_rdata_tr;
  logic [23:0] sc_long_rdata_tr;
  logic [ 7:0] sc_theta;
  logic [ 5:0] sc_tc;

  akb_sc dut (
      .clk               (clk),
      .clk_tables        (clk),
      .rst_n             (rst_n),
      .ctl_level         (ctl_level),
      .ctl_key0          (ctl_key0),
      .ctl_key1          (ctl_key1),
      .ctl_sweep         (ctl_sweep),
      .ctl_sweep_row     (ctl_sweep_row),
      .pipe_valid_p1     (pipe_valid_p1),
      .pipe_hart_p1      (pipe_hart_p1),
      .pipe_pc_p1        (pipe_pc_p1),
      .pipe_blank_p1     (pipe_blank_p1),
      .bfn_wread_p1      (bfn_wread_p1),
      .bfn_rd1_grant     (bfn_rd1_grant),
      .hist_sc_short_p1  (hist_sc_short_p1),
      .hist_sc_long_p1   (hist_sc_long_p1),
      .trn_sc_rvalid     (trn_sc_rvalid),
      .trn_sc_bias_row   (trn_sc_bias_row),
      .trn_sc_short_row  (trn_sc_short_row),
      .trn_sc_long_row   (trn_sc_long_row),
      .trn_sc_we         (trn_sc_we),
      .trn_sc_wbias_row  (trn_sc_wbias_row),
      .trn_sc_wshort_row (trn_sc_wshort_row),
      .trn_sc_wlong_row  (trn_sc_wlong_row),
      .trn_sc_bias_wdata (trn_sc_bias_wdata),
      .trn_sc_short_wdata(trn_sc_short_wdata),
      .trn_sc_long_wdata (trn_sc_long_wdata),
      .trn_sc_theta_we   (trn_sc_theta_we),
      .trn_sc_theta      (trn_sc_theta),
      .trn_sc_tc         (trn_sc_tc),
      .sc_sign_p3        (sc_sign_p3),
      .sc_conf_p3        (sc_conf_p3),
      .sc_bias_rdata_tr  (sc_bias_rdata_tr),
      .sc_short_rdata_tr (sc_short_rdata_tr),
      .sc_long_rdata_tr  (sc_long_rdata_tr),
      .sc_theta          (sc_theta),
      .sc_tc             (sc_tc)
  );

  // ===========================================================================
  // Model
  // ===========================================================================

  logic [23:0] m_bias [ROWS];
  logic [11:0] m_short[ROWS];
  logic [11:0] m_long [ROWS];
  int          m_theta;
  int          m_tc;

  // Rows read in P1, by stage
  logic [ 1:0] m_read_p2;
  logic [ 1:0] m_read_p3;
  logic [23:0] m_bias_p2 [2];
  logic [11:0] m_short_p2[2];
  logic [11:0] m_long_p2 [2];
  logic [ 7:0] m_sign_p3;
  logic [ 7:0] m_conf_p3;

  // Training read of the last cycle
  logic [ 1:0] m_job_q;
  logic [23:0] m_job_bias [2];
  logic [11:0] m_job_short[2];
  logic [11:0] m_job_long [2];

  int          errors;
  int          checks;
  int          n_pred;
  int          n_job;
  int          n_bypass;
  int          n_conf;
  int          n_low;
  int          n_edge;

  task automatic fail(string what);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR %0t: %s", $time, what);
  endtask

  task automatic check(string what, logic [47:0] got, logic [47:0] exp);
    checks++;
    if (got !== exp) fail($sformatf("%s got %0h expected %0h", what, got, exp));
  endtask

  function automatic int counter(logic [5:0] value);
    return int'($signed(value));
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic logic [7:0] row_in_half(bit half);
    logic [7:0] row = 8'($urandom());
    return {row[7:1], half};
  endfunction

  // Rows of a few hot values, so that reads meet writes of the same row
  function automatic logic [7:0] hot_row(bit half);
    logic [7:0] row = ($urandom_range(0, 3) == 0) ? 8'($urandom()) : 8'($urandom_range(0, 7) << 1);
    return {row[7:1], half};
  endfunction

  // Counter values near zero and at the limits
  function automatic logic [5:0] ctr_value();
    case ($urandom_range(0, 5))
      0: return 6'h1F;
      1: return 6'h20;
      default: return 6'($urandom_range(0, 15) - 8);
    endcase
  endfunction

  task automatic drive_idle();
    pipe_valid_p1 = 2'b00;
    pipe_blank_p1 = 1'b0;
    bfn_wread_p1 = 1'b0;
    bfn_rd1_grant = 1'b0;
    trn_sc_rvalid = 2'b00;
    trn_sc_we = 2'b00;
    trn_sc_theta_we = 1'b0;
  endtask

  task automatic drive_random(bit sweep);
    bit half_a;
    bit half_b;
    logic [46:0] pc_a;
    logic [46:0] pc_b;

    // P1 pair
    pc_a = {$urandom(), 15'($urandom())};
    pc_b = {$urandom(), 15'($urandom())};
    if ($urandom_range(0, 1) != 0) begin
      pc_a[46:8] = '0;
      pc_b[46:8] = '0;
    end
    pc_b[AKB_OFF_W] = ~pc_a[AKB_OFF_W];
    pipe_pc_p1 = {pc_b, pc_a};
    pipe_valid_p1[0] = ($urandom_range(0, 9) < 8);
    pipe_valid_p1[1] = pipe_valid_p1[0] && ($urandom_range(0, 9) < 6);
    pipe_hart_p1 = 1'($urandom());
    pipe_blank_p1 = ($urandom_range(0, 9) == 0);
    hist_sc_short_p1 = {hot_row(pc_b[AKB_OFF_W]), hot_row(pc_a[AKB_OFF_W])};
    hist_sc_long_p1 = {hot_row(pc_b[AKB_OFF_W]), hot_row(pc_a[AKB_OFF_W])};
    bfn_wread_p1 = !sweep && ($urandom_range(0, 9) < 6);

    // Training read, granted only on a free port
    half_a = 1'($urandom());
    half_b = ~half_a;
    trn_sc_rvalid = 2'($urandom_range(1, 3));
    trn_sc_bias_row = {hot_row(half_b), hot_row(half_a)};
    trn_sc_short_row = {hot_row(half_b), hot_row(half_a)};
    trn_sc_long_row = {hot_row(half_b), hot_row(half_a)};
    bfn_rd1_grant = !sweep && !bfn_wread_p1 && ($urandom_range(0, 1) != 0);

    // Commit writes
    half_a = 1'($urandom());
    half_b = ~half_a;
    trn_sc_we = sweep ? 2'b00 : 2'($urandom_range(0, 3));
    trn_sc_wbias_row = {hot_row(half_b), hot_row(half_a)};
    trn_sc_wshort_row = {hot_row(half_b), hot_row(half_a)};
    trn_sc_wlong_row = {hot_row(half_b), hot_row(half_a)};
    for (int i = 0; i < 8; i++) trn_sc_bias_wdata[6*i+:6] = ctr_value();
    for (int i = 0; i < 4; i++) trn_sc_short_wdata[6*i+:6] = ctr_value();
    for (int i = 0; i < 4; i++) trn_sc_long_wdata[6*i+:6] = ctr_value();
    trn_sc_theta_we = !sweep && ($urandom_range(0, 9) == 0);
    trn_sc_theta = ($urandom_range(0, 3) == 0) ? 8'($urandom()) : 8'($urandom_range(0, 60));
    trn_sc_tc = 6'($urandom());
  endtask

  // ===========================================================================
  // Model step, at the clock edge with the inputs of the ending cycle
  // ===========================================================================

  task automatic model_step();
    logic [7:0] row;
    logic [31:0] key;
    logic [1:0] read_p1;
    int total;
    int sum;
    int magnitude;

    // P3 bits of the pair read two cycles ago
    m_read_p3 = m_read_p2;
    for (int lane = 0; lane < 2; lane++) begin
      for (int slot = 0; slot < 2; slot++) begin
        for (int dir = 0; dir < 2; dir++) begin
          total = counter(m_bias_p2[lane][12*slot+6*dir+:6]) + counter(m_short_p2[lane][6*slot+:6]) +
                  counter(m_long_p2[lane][6*slot+:6]);
          sum = 2 * total + 3;
          magnitude = (sum < 0) ? -sum : sum;
          m_sign_p3[4*lane+2*slot+dir] = (sum > 0);
          m_conf_p3[4*lane+2*slot+dir] = (magnitude >= m_theta);
          if (m_read_p2[lane]) begin
            if (magnitude >= m_theta) n_conf++;
            else n_low++;
            if (magnitude == m_theta || magnitude + 1 == m_theta || magnitude == m_theta + 1) n_edge++;
          end
        end
      end
    end

    // Writes land before the reads of the same cycle
    if (ctl_sweep) begin
      for (int half = 0; half < 2; half++) begin
        row = {ctl_sweep_row[6:0], 1'(half)};
        m_bias[row] = '0;
        m_short[row] = '0;
        m_long[row] = '0;
      end
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (trn_sc_we[lane]) begin
          m_bias[trn_sc_wbias_row[8*lane+:8]] = trn_sc_bias_wdata[24*lane+:24];
          m_short[trn_sc_wshort_row[8*lane+:8]] = trn_sc_short_wdata[12*lane+:12];
          m_long[trn_sc_wlong_row[8*lane+:8]] = trn_sc_long_wdata[12*lane+:12];
        end
      end
    end

    // P1 reads
    key = pipe_hart_p1 ? ctl_key1 : ctl_key0;
    read_p1 = pipe_valid_p1 & {2{!pipe_blank_p1 && ctl_level != AKB_LVL_BASE && bfn_wread_p1}};
    m_read_p2 = read_p1;
    for (int lane = 0; lane < 2; lane++) begin
      if (read_p1[lane]) begin
        n_pred++;
        row = akb_w2d_row(pipe_pc_p1[47*lane+:47], key, pipe_hart_p1);
        for (int write = 0; write < 2; write++) begin
          if (trn_sc_we[write] && (row == trn_sc_wbias_row[8*write+:8] ||
              hist_sc_short_p1[8*lane+:8] == trn_sc_wshort_row[8*write+:8] ||
              hist_sc_long_p1[8*lane+:8] == trn_sc_wlong_row[8*write+:8]))
            n_bypass++;
        end
        m_bias_p2[lane] = m_bias[row];
        m_short_p2[lane] = m_short[hist_sc_short_p1[8*lane+:8]];
        m_long_p2[lane] = m_long[hist_sc_long_p1[8*lane+:8]];
      end
    end

    // Training reads
    m_job_q = trn_sc_rvalid & {2{bfn_rd1_grant}};
    for (int lane = 0; lane < 2; lane++) begin
      if (m_job_q[lane]) begin
        n_job++;
        m_job_bias[lane] = m_bias[trn_sc_bias_row[8*lane+:8]];
        m_job_short[lane] = m_short[trn_sc_short_row[8*lane+:8]];
        m_job_long[lane] = m_long[trn_sc_long_row[8*lane+:8]];
      end
    end

    // Threshold
    if (ctl_sweep) begin
      m_theta = AKB_SC_THETA_INIT;
      m_tc = 0;
    end else if (trn_sc_theta_we) begin
      m_theta = int'(trn_sc_theta);
      m_tc = int'(trn_sc_tc);
    end
  endtask

  task automatic compare();
    for (int lane = 0; lane < 2; lane++) begin
      if (m_read_p3[lane]) begin
        check($sformatf("sign lane %0d", lane), 48'(sc_sign_p3[4*lane+:4]), 48'(m_sign_p3[4*lane+:4]));
        check($sformatf("conf lane %0d", lane), 48'(sc_conf_p3[4*lane+:4]), 48'(m_conf_p3[4*lane+:4]));
      end
      if (m_job_q[lane]) begin
        check($sformatf("job bias lane %0d", lane), 48'(sc_bias_rdata_tr[24*lane+:24]),
              48'(m_job_bias[lane]));
        check($sformatf("job short lane %0d", lane), 48'(sc_short_rdata_tr[12*lane+:12]),
              48'(m_job_short[lane]));
        check($sformatf("job long lane %0d", lane), 48'(sc_long_rdata_tr[12*lane+:12]),
              48'(m_job_long[lane]));
      end
    end
    check("theta", 48'(sc_theta), 48'(m_theta));
    check("tc", 48'(sc_tc), 48'(m_tc[5:0]));
  endtask

  // One cycle: inputs after the edge, compare before the next one
  task automatic cycle(bit sweep, logic [7:0] sweep_row);
    ctl_sweep = sweep;
    ctl_sweep_row = sweep_row;
    if (sweep) drive_idle();
    drive_random(sweep);
    #4;
    compare();
    model_step();
    #1 clk = 1'b1;
    #5 clk = 1'b0;
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    clk = 1'b0;
    rst_n = 1'b0;
    ctl_level = AKB_LVL_NEURAL;
    ctl_key0 = '0;
    ctl_key1 = '0;
    ctl_sweep = 1'b0;
    ctl_sweep_row = '0;
    drive_idle();
    m_read_p2 = '0;
    m_read_p3 = '0;
    m_job_q = '0;
    m_theta = AKB_SC_THETA_INIT;
    m_tc = 0;
    repeat (3) begin
      #5 clk = 1'b1;
      #5 clk = 1'b0;
    end
    rst_n = 1'b1;

    // Sweep, then traffic in rounds of keys and levels
    for (int row = 0; row < 256; row++) cycle(1'b1, 8'(row));
    for (int i = 0; i < CYCLES; i++) begin
      if (i % 5000 == 0) begin
        ctl_key0 = ($urandom_range(0, 1) != 0) ? '0 : $urandom();
        ctl_key1 = ($urandom_range(0, 1) != 0) ? '0 : $urandom();
        ctl_level = (i % 15000 == 10000) ? AKB_LVL_BASE : 2'($urandom_range(1, 2));
      end
      cycle(1'b0, 8'd0);
    end

    // Coverage of what the run claims to reach
    if (n_pred < 10000) fail($sformatf("only %0d prediction reads", n_pred));
    if (n_job < 10000) fail($sformatf("only %0d training reads", n_job));
    if (n_bypass < 1000) fail($sformatf("only %0d reads beside a write of the row", n_bypass));
    if (n_conf < 1000 || n_low < 1000) fail($sformatf("confident %0d, low %0d", n_conf, n_low));
    if (n_edge < 100) fail($sformatf("only %0d SC sums at the threshold", n_edge));

    $display("checks %0d, prediction reads %0d, training reads %0d, same-row reads %0d", checks,
             n_pred, n_job, n_bypass);
    $display("test-sc seed %0d: %0d passed, %0d failed", seed, (errors == 0) ? 1 : 0,
             (errors == 0) ? 0 : 1);
    $finish;
  end

endmodule
