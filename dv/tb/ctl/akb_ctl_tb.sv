// =============================================================================
// akb_ctl_tb.sv
// Self-checking testbench for the registers and mode control
// =============================================================================

module akb_ctl_tb;

  `include "akb_defs.vh"
  `include "akb_regs.vh"

  localparam int SWEEP_CYCLES = 256;
  localparam int MAX_ERRORS = 20;

  logic        clk;
  logic        rst_n;
  logic        psel_i;
  logic        penable_i;
  logic        pwrite_i;
  logic [11:0] paddr_i;
  logic [31:0] pwdata_i;
  logic [ 3:0] pstrb_i;
  logic [ 2:0] pprot_i;
  logic [31:0] prdata_o;
  logic        pready_o;
  logic        pslverr_o;
  logic        ftq_nonblank;
  logic        ftq_empty;
  logic        pipe_nonblank_busy;
  logic        trn_empty;
  logic        trn_drop;
  logic [ 7:0] bfn_theta;
  logic [ 7:0] sc_theta;
  logic [25:0] unit_events;
  logic        ctl_ready;
  logic [ 1:0] ctl_level;
  logic        ctl_two_hart;
  logic        ctl_sc_en;
  logic [31:0] ctl_key0;
  logic [31:0] ctl_key1;
  logic        ctl_sweep;
  logic [ 7:0] ctl_sweep_row;
  logic        ctl_drain;
  logic        ctl_hart_hold;
  logic        ctl_clk_en_neural;
  logic        ctl_clk_en_loop;
  logic [25:0] ctl_pmu_event;

  akb_ctl dut (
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
      .ftq_nonblank      (ftq_nonblank),
      .ftq_empty         (ftq_empty),
      .pipe_nonblank_busy(pipe_nonblank_busy),
      .trn_empty         (trn_empty),
      .trn_drop          (trn_drop),
      .bfn_theta         (bfn_theta),
      .sc_theta          (sc_theta),
      .unit_events       (unit_events),
      .ctl_ready         (ctl_ready),
      .ctl_level         (ctl_level),
      .ctl_two_hart      (ctl_two_hart),
      .ctl_sc_en         (ctl_sc_en),
      .ctl_key0          (ctl_key0),
      .ctl_key1          (ctl_key1),
      .ctl_sweep         (ctl_sweep),
      .ctl_sweep_row     (ctl_sweep_row),
      .ctl_drain         (ctl_drain),
      .ctl_hart_hold     (ctl_hart_hold),
      .ctl_clk_en_neural (ctl_clk_en_neural),
      .ctl_clk_en_loop   (ctl_clk_en_loop),
      .ctl_pmu_event     (ctl_pmu_event)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors;
  int checks;

  task automatic fail(string what);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR %0t: %s", $time, what);
  endtask

  task automatic check(string what, logic [31:0] got, logic [31:0] exp);
    checks++;
    if (got !== exp) fail($sformatf("%s got %0h expected %0h", what, got, exp));
  endtask

  // ===========================================================================
  // APB master
  // ===========================================================================
  // One transfer: setup, then access until pready_o. Returns the read data and
  // the error flag of the completing cycle, and the number of wait cycles.
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, input logic [2:0] prot, output logic [31:0] rdata,
                     output bit err, output int waits);
    @(posedge clk);
    #1;
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = write;
    paddr_i = addr;
    pwdata_i = data;
    pstrb_i = write ? strb : 4'd0;
    pprot_i = prot;
    @(posedge clk);
    #1;
    penable_i = 1'b1;
    waits = 0;
    forever begin
      @(negedge clk);
      if (pready_o) break;
      if (pslverr_o) fail("pslverr_o without pready_o");
      waits++;
      @(posedge clk);
      #1;
    end
    rdata = prdata_o;
    err   = pslverr_o;
    @(posedge clk);
    #1;
    psel_i = 1'b0;
    penable_i = 1'b0;
  endtask

  task automatic wr(logic [11:0] addr, logic [31:0] data, bit exp_err = 1'b0,
                    logic [3:0] strb = 4'hF, logic [2:0] prot = 3'b001);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb(1'b1, addr, data, strb, prot, rdata, err, waits);
    check($sformatf("write %03h error", addr), err, exp_err);
    check($sformatf("write %03h waits", addr), waits, 0);
  endtask

  task automatic rd(logic [11:0] addr, logic [31:0] exp, logic [31:0] mask = 32'hFFFF_FFFF,
                    bit exp_err = 1'b0);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb(1'b0, addr, 32'd0, 4'd0, 3'b000, rdata, err, waits);
    check($sformatf("read %03h error", addr), err, exp_err);
    if (!exp_err) check($sformatf("read %03h data", addr), rdata & mask, exp & mask);
  endtask

  function automatic logic [31:0] status_value(bit drain, bit sweep, logic [1:0] level, bit two,
                                               bit keyed, bit sc = 1'b1);
    return {23'd0, 1'b1, 1'b0, sc, keyed, two, level, sweep, drain};
  endfunction

  // CTRL writes of the mode tests keep the corrector enabled
  localparam logic [31:0] SC_ON = 32'(1) << AKB_CTRL_SC_EN_BIT;

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  // ===========================================================================
  // Sweep monitor
  // ===========================================================================
  int sweep_len;
  int sweeps;
  logic [7:0] last_row;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ctl_sweep) begin
        if (sweep_len == 0 && ctl_sweep_row != 8'd0) fail("sweep did not start at row 0");
        if (sweep_len != 0 && ctl_sweep_row != last_row + 8'd1) fail("sweep row skipped");
        last_row = ctl_sweep_row;
        sweep_len++;
      end else if (sweep_len != 0) begin
        check("sweep length", sweep_len, SWEEP_CYCLES);
        sweeps++;
        sweep_len = 0;
      end
    end
  end

  // PMU events are the unit events one cycle later
  logic [25:0] events_d;
  always @(posedge clk) begin
    if (rst_n && ctl_ready) check("pmu event", ctl_pmu_event, events_d);
    events_d <= unit_events;
  end

  // Clock enables follow the applied level and the sweep
  always @(negedge clk) begin
    if (rst_n) begin
      check("clk_en_neural", ctl_clk_en_neural,
            ctl_sweep || ctl_level == AKB_LVL_NEURAL || ctl_level == AKB_LVL_LOOP);
      check("clk_en_loop", ctl_clk_en_loop, ctl_sweep || ctl_level == AKB_LVL_LOOP);
      check("hart hold", ctl_hart_hold, ctl_drain && (dut.ctl_req_two_hart != ctl_two_hart));
    end
  end

  always @(posedge clk) begin
    #2 unit_events = $urandom();
  end

  // ===========================================================================
  // Test
  // ===========================================================================
  initial begin
    logic [31:0] rdata;
    bit err;
    int waits;
    int t;
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    sweeps = 0;
    sweep_len = 0;
    rst_n = 1'b0;
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    paddr_i = '0;
    pwdata_i = '0;
    pstrb_i = '0;
    pprot_i = '0;
    ftq_nonblank = 1'b0;
    ftq_empty = 1'b1;
    pipe_nonblank_busy = 1'b0;
    trn_empty = 1'b1;
    trn_drop = 1'b0;
    bfn_theta = 8'd105;
    sc_theta = 8'd32;
    unit_events = '0;

    // Reset: ready low, an access started in reset waits for ready
    fork
      begin
        apb(1'b0, AKB_REG_ID, 32'd0, 4'd0, 3'b000, rdata, err, waits);
      end
    join_none
    repeat (3) @(posedge clk);
    check("ready in reset", ctl_ready, 1'b0);
    check("pready in reset", pready_o, 1'b0);
    #1 rst_n = 1'b1;
    @(negedge clk);
    check("ready in the release cycle", ctl_ready, 1'b0);
    @(posedge clk);
    #1;
    check("ready one cycle after release", ctl_ready, 1'b1);
    check("sweep after reset", ctl_sweep, 1'b1);
    wait fork;
    check("read across reset waits", waits >= 2, 1'b1);
    check("read across reset data", rdata, AKB_ID_VALUE);
    check("read across reset error", err, 1'b0);

    // Reset values, read during the sweep
    rd(AKB_REG_ID, AKB_ID_VALUE);
    rd(AKB_REG_CTRL, AKB_CTRL_RESET);
    rd(AKB_REG_STATUS, status_value(1'b0, 1'b1, AKB_LVL_LOOP, 1'b0, 1'b0));
    rd(AKB_REG_KEY0, 32'd0);
    rd(AKB_REG_KEY1, 32'd0);
    rd(AKB_REG_THRESHOLD, 32'd105);
    rd(AKB_REG_DROPPED, 32'd0);
    rd(AKB_REG_SC_THRESH, 32'd32);
    check("level at reset", ctl_level, AKB_LVL_LOOP);
    check("corrector enable at reset", ctl_sc_en, 1'b1);
    check("two-hart at reset", ctl_two_hart, 1'b0);
    check("key0 at reset", ctl_key0, 32'd0);
    wait (!ctl_sweep);
    wait_cycles(2);
    check("one sweep after reset", sweeps, 1);
    rd(AKB_REG_STATUS, status_value(1'b0, 1'b0, AKB_LVL_LOOP, 1'b0, 1'b0));

    // Errors, none of which changes a register
    rd(12'h020, 32'd0, 32'd0, 1'b1);
    rd(12'hFFC, 32'd0, 32'd0, 1'b1);
    rd(12'h006, 32'd0, 32'd0, 1'b1);
    wr(AKB_REG_ID, 32'h0, 1'b1);
    wr(AKB_REG_STATUS, 32'h0, 1'b1);
    wr(AKB_REG_THRESHOLD, 32'h0, 1'b1);
    wr(AKB_REG_DROPPED, 32'h0, 1'b1);
    wr(AKB_REG_SC_THRESH, 32'h0, 1'b1);
    wr(12'h020, 32'h0, 1'b1);
    wr(AKB_REG_CTRL, 32'h0000_0003, 1'b1);
    wr(AKB_REG_CTRL, 32'h0000_0110, 1'b1, 4'hF, 3'b000);
    wr(AKB_REG_KEY0, 32'h1234_5678, 1'b1, 4'hF, 3'b110);
    check("no drain after refused writes", ctl_drain, 1'b0);
    rd(AKB_REG_CTRL, AKB_CTRL_RESET);
    rd(AKB_REG_THRESHOLD, 32'd105);

    // A reserved level in a lane whose strobe is low is no error
    wr(AKB_REG_CTRL, SC_ON | 32'h0000_0003, 1'b0, 4'b1110);
    check("no drain on an unchanged value", ctl_drain, 1'b0);
    rd(AKB_REG_CTRL, AKB_CTRL_RESET);

    // Level change waits for the drain
    ftq_nonblank = 1'b1;
    wr(AKB_REG_CTRL, SC_ON | AKB_LVL_NEURAL);
    check("drain started", ctl_drain, 1'b1);
    rd(AKB_REG_CTRL, SC_ON | AKB_LVL_NEURAL);
    rd(AKB_REG_STATUS, status_value(1'b1, 1'b0, AKB_LVL_LOOP, 1'b0, 1'b0));
    wait_cycles(10);
    check("level held during the drain", ctl_level, AKB_LVL_LOOP);
    ftq_nonblank = 1'b0;
    pipe_nonblank_busy = 1'b1;
    wait_cycles(5);
    check("drain waits for the pipeline", ctl_drain, 1'b1);
    pipe_nonblank_busy = 1'b0;
    trn_empty = 1'b0;
    wait_cycles(5);
    check("drain waits for training", ctl_drain, 1'b1);
    // Quiet from this cycle: the drain ends at this edge, the level applies
    @(negedge clk);
    trn_empty = 1'b1;
    @(posedge clk);
    #1;
    check("drain ended", ctl_drain, 1'b0);
    check("level applied", ctl_level, AKB_LVL_NEURAL);

    // BASE level gates both table clocks
    wr(AKB_REG_CTRL, SC_ON | AKB_LVL_BASE);
    wait_cycles(2);
    check("base level", ctl_level, AKB_LVL_BASE);

    // Keys, byte lanes and keyed mode
    wr(AKB_REG_KEY0, 32'h1122_3344);
    wait_cycles(2);
    check("shared mode key0", ctl_key0, 32'd0);
    wr(AKB_REG_KEY0, 32'hAABB_CCDD, 1'b0, 4'b0010);
    wr(AKB_REG_KEY1, 32'h5566_7788);
    rd(AKB_REG_KEY0, 32'd0);
    wr(AKB_REG_CTRL, SC_ON | AKB_LVL_LOOP | (1 << AKB_CTRL_KEYED_BIT));
    wait_cycles(2);
    check("keyed key0", ctl_key0, 32'h1122_CC44);
    check("keyed key1", ctl_key1, 32'h5566_7788);
    rd(AKB_REG_STATUS, status_value(1'b0, 1'b0, AKB_LVL_LOOP, 1'b0, 1'b1));

    // Writes during a drain are applied together at its end
    trn_empty = 1'b0;
    wr(AKB_REG_KEY1, 32'h0BAD_F00D);
    wr(AKB_REG_CTRL, SC_ON | AKB_LVL_NEURAL | (1 << AKB_CTRL_KEYED_BIT));
    wr(AKB_REG_KEY0, 32'h0000_0001);
    check("drain in progress", ctl_drain, 1'b1);
    check("key1 held during the drain", ctl_key1, 32'h5566_7788);
    trn_empty = 1'b1;
    wait_cycles(2);
    check("drain done", ctl_drain, 1'b0);
    check("key0 applied", ctl_key0, 32'h0000_0001);
    check("key1 applied", ctl_key1, 32'h0BAD_F00D);
    check("level applied with keys", ctl_level, AKB_LVL_NEURAL);

    // Shared mode zeroes the effective keys
    wr(AKB_REG_CTRL, SC_ON | AKB_LVL_LOOP);
    wait_cycles(2);
    check("shared key0", ctl_key0, 32'd0);
    check("shared key1", ctl_key1, 32'd0);

    // Hart-mode change also waits for an empty FTQ
    ftq_empty = 1'b0;
    wr(AKB_REG_CTRL, SC_ON | AKB_LVL_LOOP | (1 << AKB_CTRL_TWO_HART_BIT));
    wait_cycles(4);
    check("hart change waits", ctl_two_hart, 1'b0);
    check("hart hold", ctl_hart_hold, 1'b1);
    ftq_empty = 1'b1;
    wait_cycles(2);
    check("two-hart applied", ctl_two_hart, 1'b1);
    check("hold released", ctl_hart_hold, 1'b0);
    rd(AKB_REG_STATUS, status_value(1'b0, 1'b0, AKB_LVL_LOOP, 1'b1, 1'b0));

    // Re-initialize: drain, then a 256-cycle sweep; the bit reads zero
    t = sweeps;
    ftq_nonblank = 1'b1;
    wr(AKB_REG_CTRL, SC_ON | AKB_LVL_LOOP | (1 << AKB_CTRL_TWO_HART_BIT) | (1 << AKB_CTRL_REINIT_BIT));
    rd(AKB_REG_CTRL, SC_ON | AKB_LVL_LOOP | (1 << AKB_CTRL_TWO_HART_BIT));
    check("no sweep during the drain", ctl_sweep, 1'b0);
    ftq_nonblank = 1'b0;
    wait_cycles(3);
    check("sweep after re-initialize", ctl_sweep, 1'b1);

    // A change requested during the sweep waits for its end
    wr(AKB_REG_CTRL, SC_ON | AKB_LVL_BASE | (1 << AKB_CTRL_TWO_HART_BIT));
    check("drain during the sweep", ctl_drain, 1'b1);
    check("level kept during the sweep", ctl_level, AKB_LVL_LOOP);
    wait (!ctl_sweep);
    wait_cycles(2);
    check("sweep count", sweeps, t + 1);
    check("level applied after the sweep", ctl_level, AKB_LVL_BASE);

    // Dropped-job counter
    repeat (5) begin
      @(posedge clk);
      #1 trn_drop = 1'b1;
      @(posedge clk);
      #1 trn_drop = 1'b0;
    end
    rd(AKB_REG_DROPPED, 32'd5);

    // Threshold follows the predictor
    bfn_theta = 8'd200;
    rd(AKB_REG_THRESHOLD, 32'd200);
    sc_theta = 8'd77;
    rd(AKB_REG_SC_THRESH, 32'd77);

    // Corrector enable drains like a level change and applies at its end
    trn_empty = 1'b0;
    wr(AKB_REG_CTRL, AKB_LVL_BASE | (1 << AKB_CTRL_TWO_HART_BIT));
    check("drain on a corrector change", ctl_drain, 1'b1);
    rd(AKB_REG_CTRL, AKB_LVL_BASE | (1 << AKB_CTRL_TWO_HART_BIT));
    wait_cycles(4);
    check("corrector held during the drain", ctl_sc_en, 1'b1);
    rd(AKB_REG_STATUS, status_value(1'b1, 1'b0, AKB_LVL_BASE, 1'b1, 1'b0, 1'b1));
    trn_empty = 1'b1;
    wait_cycles(2);
    check("corrector drain done", ctl_drain, 1'b0);
    check("corrector disabled", ctl_sc_en, 1'b0);
    check("level kept with the corrector", ctl_level, AKB_LVL_BASE);
    rd(AKB_REG_STATUS, status_value(1'b0, 1'b0, AKB_LVL_BASE, 1'b1, 1'b0, 1'b0));
    wr(AKB_REG_CTRL, AKB_LVL_BASE | (1 << AKB_CTRL_TWO_HART_BIT), 1'b0, 4'b1101);
    check("no drain, corrector lane not written", ctl_drain, 1'b0);
    wr(AKB_REG_CTRL, SC_ON | AKB_LVL_BASE | (1 << AKB_CTRL_TWO_HART_BIT), 1'b0, 4'b0010);
    check("drain on the corrector byte alone", ctl_drain, 1'b1);
    wait_cycles(2);
    check("corrector enabled", ctl_sc_en, 1'b1);
    rd(AKB_REG_STATUS, status_value(1'b0, 1'b0, AKB_LVL_BASE, 1'b1, 1'b0, 1'b1));

    // Back-to-back transfers
    apb(1'b0, AKB_REG_ID, 32'd0, 4'd0, 3'b000, rdata, err, waits);
    check("back-to-back read", rdata, AKB_ID_VALUE);

    // Reset in mid-operation, then an access in the first ready cycle
    ftq_nonblank = 1'b1;
    wr(AKB_REG_CTRL, SC_ON | AKB_LVL_NEURAL);
    @(posedge clk);
    #1 rst_n = 1'b0;
    ftq_nonblank = 1'b0;
    @(posedge clk);
    #1;
    check("drain cleared by reset", ctl_drain, 1'b0);
    check("level reset", ctl_level, AKB_LVL_LOOP);
    check("corrector enable reset", ctl_sc_en, 1'b1);
    rst_n = 1'b1;
    rd(AKB_REG_CTRL, AKB_CTRL_RESET);
    rd(AKB_REG_DROPPED, 32'd0);
    rd(AKB_REG_STATUS, status_value(1'b0, 1'b1, AKB_LVL_LOOP, 1'b0, 1'b0));
    wait (!ctl_sweep);
    wait_cycles(2);

    $display("checks %0d sweeps %0d", checks, sweeps);
    $display("test-ctl seed %0d: %0d passed, %0d failed", seed, (errors == 0) ? 1 : 0,
             (errors == 0) ? 0 : 1);
    $finish;
  end

endmodule
