// =============================================================================
// akb_reset_tb.sv
// Reset from unknown state, ready and first transfers
// =============================================================================

module akb_reset_tb;

  `include "akb_defs.vh"
  `include "akb_regs.vh"

  localparam int RESET_CYCLES = 6;
  localparam int SYNC_CYCLES = 3;
  localparam int RUN_CYCLES = 700;
  localparam int RETIRE_DELAY = 6;
  localparam logic [47:0] START_PC = 48'h0000_8000_0000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic        clk;
  logic        rst_n;
  logic        ready_o;
  logic [ 1:0] fetch_valid_o;
  logic        fetch_hart_o;
  logic [11:0] fetch_ftq_idx_o;
  logic [ 3:0] fetch_role_o;
  logic [95:0] fetch_pc_o;
  logic [ 7:0] fetch_end_o;
  logic [ 1:0] fetch_cross_o;
  logic [ 3:0] fetch_slot_valid_o;
  logic [15:0] fetch_slot_offset_o;
  logic [ 3:0] fetch_slot_taken_o;
  logic [95:0] fetch_next_pc_o;
  logic [ 1:0] fetch_stall_i;
  logic        dec_valid_i;
  logic        dec_hart_i;
  logic [ 5:0] dec_ftq_idx_i;
  logic [ 3:0] dec_offset_i;
  logic        dec_kind_i;
  logic [47:0] dec_next_pc_i;
  logic        dec_call_i;
  logic        dec_compressed_i;
  logic        exe_valid_i;
  logic        exe_hart_i;
  logic [ 5:0] exe_ftq_idx_i;
  logic [ 3:0] exe_offset_i;
  logic        exe_taken_i;
  logic [47:0] exe_next_pc_i;
  logic [ 2:0] exe_type_i;
  logic        exe_compressed_i;
  logic [ 1:0] ret_valid_i;
  logic        ret_hart_i;
  logic [11:0] ret_ftq_idx_i;
  logic [ 7:0] ret_outcome_i;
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
  logic [25:0] pmu_event_o;

  akb_top dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ready_o            (ready_o),
      .fetch_valid_o      (fetch_valid_o),
      .fetch_hart_o       (fetch_hart_o),
      .fetch_ftq_idx_o    (fetch_ftq_idx_o),
      .fetch_role_o       (fetch_role_o),
      .fetch_pc_o         (fetch_pc_o),
      .fetch_end_o        (fetch_end_o),
      .fetch_cross_o      (fetch_cross_o),
      .fetch_slot_valid_o (fetch_slot_valid_o),
      .fetch_slot_offset_o(fetch_slot_offset_o),
      .fetch_slot_taken_o (fetch_slot_taken_o),
      .fetch_next_pc_o    (fetch_next_pc_o),
      .fetch_stall_i      (fetch_stall_i),
      .dec_valid_i        (dec_valid_i),
      .dec_hart_i         (dec_hart_i),
      .dec_ftq_idx_i      (dec_ftq_idx_i),
      .dec_offset_i       (dec_offset_i),
      .dec_kind_i         (dec_kind_i),
      .dec_next_pc_i      (dec_next_pc_i),
      .dec_call_i         (dec_call_i),
      .dec_compressed_i   (dec_compressed_i),
      .exe_valid_i        (exe_valid_i),
      .exe_hart_i         (exe_hart_i),
      .exe_ftq_idx_i      (exe_ftq_idx_i),
      .exe_offset_i       (exe_offset_i),
      .exe_taken_i        (exe_taken_i),
      .exe_next_pc_i      (exe_next_pc_i),
      .exe_type_i         (exe_type_i),
      .exe_compressed_i   (exe_compressed_i),
      .ret_valid_i        (ret_valid_i),
      .ret_hart_i         (ret_hart_i),
      .ret_ftq_idx_i      (ret_ftq_idx_i),
      .ret_outcome_i      (ret_outcome_i),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .paddr_i            (paddr_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .pprot_i            (pprot_i),
      .prdata_o           (prdata_o),
      .pready_o           (pready_o),
      .pslverr_o          (pslverr_o),
      .pmu_event_o        (pmu_event_o)
  );

  initial begin
    clk = 1'b0;
    forever #10 clk = ~clk;
  end

  // The reset falls after every process has reached its first event control,
  // so the asynchronous reset of every register sees a real falling edge.
  initial begin
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  int errors = 0;
  int samples = 0;
  int cycle = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR time %0t cycle %0d: %s", $time, cycle, what);
  endtask

  // Sampled at odd times, ten times a cycle, which never meet a clock edge
  // or an input change
  initial begin
    #1;
    forever begin
      samples++;
      if ($isunknown({ready_o, fetch_valid_o, fetch_slot_valid_o, pready_o, pslverr_o, pmu_event_o}))
        fail($sformatf("control output unknown: ready %b fetch_valid %b slot_valid %b pready %b pslverr %b pmu %b",
                       ready_o, fetch_valid_o, fetch_slot_valid_o, pready_o, pslverr_o, pmu_event_o));
      for (int l = 0; l < 2; l++) begin
        if (fetch_valid_o[l] === 1'b1 &&
            $isunknown({fetch_hart_o, fetch_ftq_idx_o[6*l+:6], fetch_role_o[2*l+:2],
                        fetch_pc_o[48*l+:48], fetch_end_o[4*l+:4], fetch_cross_o[l],
                        fetch_slot_valid_o[2*l+:2], fetch_next_pc_o[48*l+:48]}))
          fail($sformatf("fetch lane %0d field unknown", l));
        for (int s = 0; s < 2; s++) begin
          if (fetch_valid_o[l] === 1'b1 && fetch_slot_valid_o[2*l+s] === 1'b1 &&
              $isunknown({fetch_slot_offset_o[8*l+4*s+:4], fetch_slot_taken_o[2*l+s]}))
            fail($sformatf("fetch lane %0d slot %0d field unknown", l, s));
        end
      end
      if (psel_i && penable_i && !pwrite_i && pready_o === 1'b1 && $isunknown(prdata_o))
        fail("APB read data unknown");
      if (ready_o !== 1'b1 && {fetch_valid_o, pready_o, pslverr_o, pmu_event_o} !== '0)
        fail($sformatf("output high before ready_o: fetch_valid %b pready %b pslverr %b pmu %h",
                       fetch_valid_o, pready_o, pslverr_o, pmu_event_o));
      if (fetch_valid_o[1] === 1'b1 && fetch_valid_o[0] !== 1'b1) fail("fetch lane 1 valid without lane 0");
      #2;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  task automatic idle_inputs();
    fetch_stall_i = 2'b00;
    dec_valid_i = 1'b0;
    exe_valid_i = 1'b0;
    ret_valid_i = 2'b00;
    psel_i = 1'b0;
    penable_i = 1'b0;
  endtask

  task automatic send_flush_all(logic [47:0] pc);
    exe_valid_i = 1'b1;
    exe_hart_i = 1'b0;
    exe_ftq_idx_i = 6'd0;
    exe_offset_i = 4'd0;
    exe_taken_i = 1'b0;
    exe_next_pc_i = pc;
    exe_type_i = AKB_RD_FLUSH_ALL;
    exe_compressed_i = 1'b0;
  endtask

  // One block a transfer on lane 0, which every role allows
  task automatic send_retire(logic [5:0] idx);
    ret_valid_i = 2'b01;
    ret_hart_i = 1'b0;
    ret_ftq_idx_i = {6'd0, idx};
    ret_outcome_i = 8'd0;
  endtask

  // Inputs change two time steps after the rising edge
  task automatic next_cycle();
    @(posedge clk);
    #2;
    cycle++;
  endtask

  int fetched[$];
  int due[$];
  int flushes = 0;
  int retires = 0;
  int fetches = 0;
  bit first_request_seen = 1'b0;

  // The first request is checked when it is offered, stalled or not. During
  // the sweep every block is blank, so lane 1 can only hold the next region.
  always @(posedge clk) begin
    if (ready_o === 1'b1 && !first_request_seen && fetch_valid_o[0] === 1'b1) begin
      first_request_seen = 1'b1;
      if (fetch_hart_o !== 1'b0) fail("first request not of hart 0");
      if (fetch_pc_o[47:0] !== START_PC)
        fail($sformatf("first request on lane 0 at %h, expected the flush-all target %h",
                       fetch_pc_o[47:0], START_PC));
      if (fetch_next_pc_o[47:0] !== START_PC + 48'd32)
        fail($sformatf("first request on lane 0 with next PC %h, expected the blank block's %h",
                       fetch_next_pc_o[47:0], START_PC + 48'd32));
      if (fetch_valid_o[1] === 1'b1 && fetch_pc_o[95:48] !== fetch_next_pc_o[47:0])
        fail($sformatf("first request on lane 1 at %h, expected the next block %h", fetch_pc_o[95:48],
                       fetch_next_pc_o[47:0]));
      $display("first request in cycle %0d: lane 0 at %h, lane 1 %s %h", cycle, fetch_pc_o[47:0],
               fetch_valid_o[1] ? "at" : "invalid, next PC", fetch_valid_o[1] ? fetch_pc_o[95:48] :
               fetch_next_pc_o[47:0]);
    end
  end

  // Taken blocks follow on from the flush-all target, lane 0 before lane 1,
  // each at the next PC of the block taken before it
  logic [47:0] expected_pc = START_PC;
  bit first_lane1_seen = 1'b0;

  always @(posedge clk) begin
    if (ready_o === 1'b1) begin
      if (pmu_event_o[AKB_EV_FLUSH]) flushes++;
      if (pmu_event_o[AKB_EV_RETIRE]) retires++;
      for (int l = 0; l < 2; l++) begin
        if (fetch_valid_o[l] && !fetch_stall_i[l] && !fetch_stall_i[0]) begin
          if (fetch_pc_o[48*l+:48] !== expected_pc)
            fail($sformatf("block taken on lane %0d at %h, expected %h", l, fetch_pc_o[48*l+:48],
                           expected_pc));
          if (l == 1 && !first_lane1_seen) begin
            first_lane1_seen = 1'b1;
            $display("first block on lane 1 taken in cycle %0d at %h", cycle, fetch_pc_o[95:48]);
          end
          expected_pc = fetch_next_pc_o[48*l+:48];
          fetches++;
          fetched.push_back(fetch_ftq_idx_o[6*l+:6]);
          due.push_back(cycle + RETIRE_DELAY);
        end
      end
    end
  end

  initial begin
    int rise;
    {dec_hart_i, dec_ftq_idx_i, dec_offset_i, dec_kind_i, dec_next_pc_i, dec_call_i,
     dec_compressed_i} = '0;
    {exe_hart_i, exe_ftq_idx_i, exe_offset_i, exe_taken_i, exe_next_pc_i, exe_type_i,
     exe_compressed_i} = '0;
    {ret_hart_i, ret_ftq_idx_i, ret_outcome_i} = '0;
    {pwrite_i, paddr_i, pwdata_i, pstrb_i, pprot_i} = '0;
    idle_inputs();

    // Reset held, with a pending APB read that must wait
    repeat (RESET_CYCLES) begin
      next_cycle();
      if (ready_o !== 1'b0) fail("ready_o high during reset");
      psel_i = 1'b1;
      penable_i = (cycle > 1);
      paddr_i = AKB_REG_STATUS;
    end
    @(negedge clk);
    rst_n = 1'b1;
    idle_inputs();

    // Synchronizer cycles: ready stays low and the ports take nothing
    for (rise = 1; rise <= SYNC_CYCLES; rise++) begin
      @(posedge clk);
      #1;
      if (rise < SYNC_CYCLES && ready_o !== 1'b0)
        fail($sformatf("ready_o high %0d edges after reset release", rise));
      if (rise == SYNC_CYCLES && ready_o !== 1'b1)
        fail($sformatf("ready_o low %0d edges after reset release", rise));
      #1;
      cycle++;
      idle_inputs();
      if (rise < SYNC_CYCLES) begin
        // Transfers before ready are ignored
        send_flush_all(48'h0000_0000_4000);
        send_retire(6'd0);
        dec_valid_i = 1'b1;
        dec_ftq_idx_i = 6'd1;
      end
      if (rise == SYNC_CYCLES - 1) begin
        // APB setup phase in the last cycle before ready
        psel_i = 1'b1;
        paddr_i = AKB_REG_ID;
        pwrite_i = 1'b0;
      end
    end

    // First cycle with ready high: APB access phase, a flush-all and a retire
    if (pready_o !== 1'b1) fail("pready_o low in the first ready cycle");
    if (fetch_valid_o !== 2'b00) fail("fetch request in the first ready cycle");
    psel_i = 1'b1;
    penable_i = 1'b1;
    send_flush_all(START_PC);
    send_retire(6'd0);
    @(negedge clk);
    if (prdata_o !== AKB_ID_VALUE) fail($sformatf("ID read %h", prdata_o));
    if (pslverr_o !== 1'b0) fail("ID read with pslverr_o");
    next_cycle();
    idle_inputs();

    // The FTQ is empty after reset, so the retire of the first ready cycle
    // is seen at the intake register only. A netlist keeps no such name, so
    // its run leaves this check out.
`ifndef AKB_NETLIST
    if (dut.u_ftq.u_retire.ftq_in_valid_q !== 1'b1) fail("retire of the first ready cycle dropped");
`else
    $display("netlist run: the intake register check of the first retire is left out");
`endif
    if (flushes != 0) fail("a redirect before ready was taken");

    // Blocks from the flush-all target, retired in order
    repeat (RUN_CYCLES) begin
      next_cycle();
      idle_inputs();
      fetch_stall_i = {($urandom_range(99) < 40), ($urandom_range(99) < 20)};
      if (due.size() != 0 && due[0] <= cycle) begin
        send_retire(fetched.pop_front());
        void'(due.pop_front());
      end
    end
    while (due.size() != 0) begin
      next_cycle();
      idle_inputs();
      fetch_stall_i = 2'b11;
      if (due[0] <= cycle) begin
        send_retire(fetched.pop_front());
        void'(due.pop_front());
      end
    end
    repeat (4) begin
      next_cycle();
      idle_inputs();
      fetch_stall_i = 2'b11;
    end

    if (!first_request_seen) fail("no fetch request after the flush-all");
    if (!first_lane1_seen) fail("no block taken on fetch lane 1");
    if (flushes != 1) fail($sformatf("%0d flush events, expected the one of the first ready cycle",
                                     flushes));
    if (fetches < RUN_CYCLES / 4) fail($sformatf("only %0d fetch requests", fetches));
    if (retires != fetches) fail($sformatf("%0d retires of %0d fetches", retires, fetches));

    $display("cycles %0d samples %0d fetches %0d retires %0d", cycle, samples, fetches, retires);
    $display("test-reset: %0d passed, %0d failed", (errors == 0) ? 1 : 0, (errors == 0) ? 0 : 1);
    if (errors != 0) $error("reset test failed");
    $finish;
  end

endmodule
