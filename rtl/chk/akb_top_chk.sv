// =============================================================================
// akb_top_chk.sv
// Bound checker of the loop prediction across units
// =============================================================================

module akb_top_chk (
    input logic          clk,
    input logic          rst_n,
    input logic [   1:0] pipe_valid_p2,
    input logic          pipe_hart_p2,
    input logic [   1:0] pipe_valid_p3,
    input logic          pipe_hart_p3,
    input logic          pipe_p3_override,
    input logic [   1:0] pipe_park_commit,
    input logic [   1:0] hist_flush,
    input logic [   1:0] hist_base_we,
    input logic [   1:0] hist_final_we,
    input logic [1279:0] hist_final_cnt_q,
    input logic [  39:0] loop_trip_sel_p2,
    input logic [   3:0] loop_hit_p3,
    input logic [  23:0] loop_id_p3,
    input logic [   3:0] loop_dir_p3,
    input logic [   3:0] loop_pred_p3
);

  /* verilator lint_off UNUSEDPARAM */
  /* verilator lint_off UNUSEDSIGNAL */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

  localparam int CNT_W = AKB_LOOP_CNT_W;
  localparam int CNT_ALL = AKB_LOOP_CNT_ALL;
  localparam int ID_W = AKB_LOOP_ID_W;

  default clocking chk_cb @(posedge clk);
  endclocking

  // Reset enters the checker as a sampled disable as well as an async reset
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // ---------------------------------------------------------------------------
  // Reference prediction from H_final in P3
  // ---------------------------------------------------------------------------

  // The compare of the trip count read in P2 with the count that H_final
  // holds in P3, before the commit of the same cycle
  logic [39:0] chk_trip_p3;
  logic [ 3:0] chk_pred_p3;

  always_ff @(posedge clk) chk_trip_p3 <= loop_trip_sel_p2;

  always_comb begin
    for (int slot = 0; slot < 4; slot++) begin
      logic [ ID_W-1:0] id;
      logic [CNT_W-1:0] cnt;
      id = loop_id_p3[slot*ID_W+:ID_W];
      cnt = hist_final_cnt_q[pipe_hart_p3*CNT_ALL+id*CNT_W+:CNT_W];
      chk_pred_p3[slot] = loop_hit_p3[slot]
          & (loop_dir_p3[slot] ^ (cnt == chk_trip_p3[slot*CNT_W+:CNT_W]));
    end
  end

  for (genvar slot = 0; slot < 4; slot++) begin : g_slot
    ap_pred_ref :
    assert property (pipe_valid_p3[slot/2] |-> loop_pred_p3[slot] == chk_pred_p3[slot])
    else
      $error(
          "slot %0d: loop prediction %0d differs from the compare with H_final (%0d)",
          slot,
          loop_pred_p3[slot],
          chk_pred_p3[slot]
      );
  end

  // ---------------------------------------------------------------------------
  // Writes of H_final between P2 and P3
  // ---------------------------------------------------------------------------

  // Only the commit of the older pair moves the counts of a pair between its
  // P2 and P3 cycles. A redirect kills every stage of its hart, and the first
  // pair after it reaches P2 only after the flush load or the last replay
  // step. A parked block has no block of its hart behind it, and a P3
  // override kills the P2 pair of its hart. H_spec, which an override loads,
  // holds no counts.
  for (genvar h = 0; h < 2; h++) begin : g_hart
    ap_p3_no_repair_write :
    assert property (pipe_valid_p3[0] && pipe_hart_p3 == h |-> $past(
        !hist_flush[h] && !hist_base_we[h] && !hist_final_we[h]
    ))
    else $error("hart %0d: H_final loaded by a repair between P2 and P3 of a pair", h);

    ap_p3_no_park_commit :
    assert property (pipe_valid_p3[0] && pipe_hart_p3 == h |-> $past(!pipe_park_commit[h]))
    else $error("hart %0d: park register committed between P2 and P3 of a pair", h);

    ap_p2_override_kill :
    assert property (pipe_p3_override && pipe_hart_p3 == h && pipe_valid_p2[0]
                     && pipe_hart_p2 == h |=> !(pipe_valid_p3[0] && pipe_hart_p3 == h))
    else $error("hart %0d: P2 pair survives a P3 override of its hart", h);
  end

endmodule
