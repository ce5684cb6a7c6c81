// =============================================================================
// akb_lib_tb.sv
// Self-checking testbench for the RAM, clock-gate and reset wrappers
// =============================================================================

module akb_lib_tb;

  localparam int CYCLES = 20000;
  localparam int MIN_CHECKS = 2000;
  localparam int SP_COUNT = 4;
  localparam int RF_COUNT = 8;
  localparam int RF_PACKED_FIRST = 6;

  logic clk;
  logic run;
  int   sp_checks    [SP_COUNT];
  int   sp_errors    [SP_COUNT];
  int   rf_checks    [RF_COUNT];
  int   rf_collisions[RF_COUNT];
  int   rf_neighbours[RF_COUNT];
  int   rf_lane_min  [RF_COUNT];
  int   rf_errors    [RF_COUNT];
  int   passed;
  int   failed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // RAM wrappers in both mappings
  // --------------------------------------------------------------------------

  // Flops, 2,560 bits
  akb_lib_sp_drv #(
      .DEPTH       (64),
      .WIDTH       (40),
      .ADDR_W      (6),
      .EXPECT_FLOPS(1'b1),
      .SEED        (64'h0123_4567_89ab_cdef)
  ) u_sp_flops (
      .clk   (clk),
      .run   (run),
      .checks(sp_checks[0]),
      .errors(sp_errors[0])
  );

  // 256x64 macros, three rows of two, partial last row and column
  akb_lib_sp_drv #(
      .DEPTH       (600),
      .WIDTH       (70),
      .ADDR_W      (10),
      .EXPECT_FLOPS(1'b0),
      .SEED        (64'h2545_f491_4f6c_dd1d)
  ) u_sp_wide (
      .clk   (clk),
      .run   (run),
      .checks(sp_checks[1]),
      .errors(sp_errors[1])
  );

  // 256x34 macros, two rows
  akb_lib_sp_drv #(
      .DEPTH       (512),
      .WIDTH       (30),
      .ADDR_W      (9),
      .EXPECT_FLOPS(1'b0),
      .SEED        (64'h9e37_79b9_7f4a_7c15)
  ) u_sp_narrow (
      .clk   (clk),
      .run   (run),
      .checks(sp_checks[2]),
      .errors(sp_errors[2])
  );

  // 256x64 macros, address narrower than the macro
  akb_lib_sp_drv #(
      .DEPTH       (32),
      .WIDTH       (200),
      .ADDR_W      (5),
      .EXPECT_FLOPS(1'b0),
      .SEED        (64'hd1b5_4a32_d192_ed03)
  ) u_sp_short (
      .clk   (clk),
      .run   (run),
      .checks(sp_checks[3]),
      .errors(sp_errors[3])
  );

  // Flops, 3,200 bits
  akb_lib_1r1w_drv #(
      .DEPTH       (32),
      .WIDTH       (100),
      .ADDR_W      (5),
      .EXPECT_FLOPS(1'b1),
      .SEED        (64'hbf58_476d_1ce4_e5b9)
  ) u_rf_flops (
      .clk       (clk),
      .run       (run),
      .checks    (rf_checks[0]),
      .collisions(rf_collisions[0]),
      .neighbours(rf_neighbours[0]),
      .lane_min  (rf_lane_min[0]),
      .errors    (rf_errors[0])
  );

  // 128x64 macros, three rows of two, partial last row and column
  akb_lib_1r1w_drv #(
      .DEPTH       (300),
      .WIDTH       (90),
      .ADDR_W      (9),
      .EXPECT_FLOPS(1'b0),
      .SEED        (64'h94d0_49bb_1331_11eb)
  ) u_rf_wide (
      .clk       (clk),
      .run       (run),
      .checks    (rf_checks[1]),
      .collisions(rf_collisions[1]),
      .neighbours(rf_neighbours[1]),
      .lane_min  (rf_lane_min[1]),
      .errors    (rf_errors[1])
  );

  // 128x64 macros, address narrower than the macro
  akb_lib_1r1w_drv #(
      .DEPTH       (64),
      .WIDTH       (70),
      .ADDR_W      (6),
      .EXPECT_FLOPS(1'b0),
      .SEED        (64'h2127_599b_f432_5c37)
  ) u_rf_short (
      .clk       (clk),
      .run       (run),
      .checks    (rf_checks[2]),
      .collisions(rf_collisions[2]),
      .neighbours(rf_neighbours[2]),
      .lane_min  (rf_lane_min[2]),
      .errors    (rf_errors[2])
  );

  // One 64x64 register file read as whole 56-bit words, as a 1D weight bank
  akb_lib_1r1w_drv #(
      .DEPTH       (64),
      .WIDTH       (56),
      .ADDR_W      (6),
      .EXPECT_FLOPS(1'b0),
      .PACKED      (1'b1),
      .SEED        (64'h6a09_e667_f3bc_c908)
  ) u_rf_whole (
      .clk       (clk),
      .run       (run),
      .checks    (rf_checks[3]),
      .collisions(rf_collisions[3]),
      .neighbours(rf_neighbours[3]),
      .lane_min  (rf_lane_min[3]),
      .errors    (rf_errors[3])
  );

  // One 64x64 register file of whole words, partial depth and short address
  akb_lib_1r1w_drv #(
      .DEPTH       (20),
      .WIDTH       (64),
      .ADDR_W      (5),
      .EXPECT_FLOPS(1'b0),
      .PACKED      (1'b1),
      .SEED        (64'hbb67_ae85_84ca_a73b)
  ) u_rf_whole_short (
      .clk       (clk),
      .run       (run),
      .checks    (rf_checks[4]),
      .collisions(rf_collisions[4]),
      .neighbours(rf_neighbours[4]),
      .lane_min  (rf_lane_min[4]),
      .errors    (rf_errors[4])
  );

  // Flops with late reads, as one SC half
  akb_lib_1r1w_drv #(
      .DEPTH       (128),
      .WIDTH       (24),
      .ADDR_W      (7),
      .EXPECT_FLOPS(1'b1),
      .LATE_READ   (1),
      .SEED        (64'h3c6e_f372_fe94_f82b)
  ) u_rf_late (
      .clk       (clk),
      .run       (run),
      .checks    (rf_checks[5]),
      .collisions(rf_collisions[5]),
      .neighbours(rf_neighbours[5]),
      .lane_min  (rf_lane_min[5]),
      .errors    (rf_errors[5])
  );

  // One 64x64 register file, four 14-bit rows per word
  akb_lib_1r1w_drv #(
      .DEPTH       (256),
      .WIDTH       (14),
      .ADDR_W      (8),
      .EXPECT_FLOPS(1'b0),
      .PACKED      (1'b1),
      .SEED        (64'h5851_f42d_4c95_7f2d)
  ) u_rf_packed (
      .clk       (clk),
      .run       (run),
      .checks    (rf_checks[6]),
      .collisions(rf_collisions[6]),
      .neighbours(rf_neighbours[6]),
      .lane_min  (rf_lane_min[6]),
      .errors    (rf_errors[6])
  );

  // One 64x64 register file, two rows per word, partial depth and short address
  akb_lib_1r1w_drv #(
      .DEPTH       (100),
      .WIDTH       (30),
      .ADDR_W      (7),
      .EXPECT_FLOPS(1'b0),
      .PACKED      (1'b1),
      .SEED        (64'h1405_7b7e_f767_814f)
  ) u_rf_packed_pair (
      .clk       (clk),
      .run       (run),
      .checks    (rf_checks[7]),
      .collisions(rf_collisions[7]),
      .neighbours(rf_neighbours[7]),
      .lane_min  (rf_lane_min[7]),
      .errors    (rf_errors[7])
  );

  // --------------------------------------------------------------------------
  // Reset synchronizer
  // --------------------------------------------------------------------------

  logic rst_async_n;
  logic rst_sync_n;
  int   rst_errors;

  akb_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_async_n(rst_async_n),
      .rst_sync_n (rst_sync_n)
  );

  task automatic check_reset(input int assert_at, input int hold);
    // Assert between edges, expect the output low at once
    @(posedge clk);
    repeat (assert_at) #1;
    rst_async_n = 1'b0;
    #1;
    if (rst_sync_n !== 1'b0) begin
      rst_errors++;
      $display("FAIL reset: output %b after assertion", rst_sync_n);
    end
    repeat (hold) @(posedge clk);
    repeat (assert_at) #1;
    rst_async_n = 1'b1;

    // Low through the first release edge, high from the second
    @(posedge clk);
    #1;
    if (rst_sync_n !== 1'b0) begin
      rst_errors++;
      $display("FAIL reset: released after one edge");
    end
    @(posedge clk);
    #1;
    if (rst_sync_n !== 1'b1) begin
      rst_errors++;
      $display("FAIL reset: not released after two edges");
    end
  endtask

  // --------------------------------------------------------------------------
  // Clock gate
  // --------------------------------------------------------------------------

  logic gate_en;
  logic gate_test_en;
  logic gate_clk;
  int   gate_edges;
  int   gate_errors;

  akb_clkgate u_clkgate (
      .clk_i    (clk),
      .en_i     (gate_en),
      .test_en_i(gate_test_en),
      .clk_o    (gate_clk)
  );

  always @(posedge gate_clk) gate_edges++;

  // Enable set just after a rising edge takes effect from the next edge
  task automatic check_gate(input logic enable, input logic test_enable, input int expect_edges);
    int start;
    @(posedge clk);
    #1;
    gate_en      = enable;
    gate_test_en = test_enable;
    @(posedge clk);
    start = gate_edges;
    #2;
    gate_en = ~enable;
    #6;
    gate_en = enable;
    repeat (9) @(posedge clk);
    #1;
    if (gate_edges - start != expect_edges) begin
      gate_errors++;
      $display("FAIL clock gate: en %b test %b gave %0d edges, expected %0d", enable, test_enable,
               gate_edges - start, expect_edges);
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence and summary
  // --------------------------------------------------------------------------

  task automatic count(input string name, input bit ok);
    if (ok) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  initial begin
    run          = 1'b0;
    rst_async_n  = 1'b1;
    rst_errors   = 0;
    gate_en      = 1'b0;
    gate_test_en = 1'b0;
    gate_edges   = 0;
    gate_errors  = 0;
    passed       = 0;
    failed       = 0;

    check_reset(2, 3);
    check_reset(7, 1);
    check_gate(1'b0, 1'b0, 0);
    check_gate(1'b1, 1'b0, 10);
    check_gate(1'b0, 1'b1, 10);

    run = 1'b1;
    repeat (CYCLES) @(posedge clk);
    run = 1'b0;
    repeat (4) @(posedge clk);

    for (int idx = 0; idx < SP_COUNT; idx++) begin
      $display("sp%0d: %0d checks, %0d errors", idx, sp_checks[idx], sp_errors[idx]);
      count($sformatf("ram_sp %0d", idx), sp_errors[idx] == 0 && sp_checks[idx] >= MIN_CHECKS);
    end
    for (int idx = 0; idx < RF_COUNT; idx++) begin
      $display(
          "rf%0d: %0d checks, %0d collisions, %0d neighbour writes, %0d on the least read lane, %0d errors",
          idx, rf_checks[idx], rf_collisions[idx], rf_neighbours[idx], rf_lane_min[idx],
          rf_errors[idx]);
      count($sformatf("ram_1r1w %0d", idx),
            rf_errors[idx] == 0 && rf_checks[idx] >= MIN_CHECKS &&
            rf_collisions[idx] >= MIN_CHECKS / 10 &&
            (idx < RF_PACKED_FIRST || (rf_neighbours[idx] >= MIN_CHECKS / 10 &&
                         rf_lane_min[idx] >= MIN_CHECKS / 10)));
    end
    count("rst_sync", rst_errors == 0);
    count("clkgate", gate_errors == 0);

    $display("test-lib: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "wrapper testbench failed");
    end
    $finish;
  end

endmodule
