// =============================================================================
// akb_btb_decode.v
// Slot target decode of one BTB way
// =============================================================================

module akb_btb_decode (
    input  wire [ 63:0] btb_entry_p1,
    input  wire [ 42:0] btb_region_p1,
    input  wire [ 26:0] btb_upper_inc_p1,
    input  wire [ 26:0] btb_upper_dec_p1,
    input  wire [495:0] btb_far_table,
    input  wire [ 39:0] btb_ref_low_p1,
    input  wire [  5:0] btb_upper_eq_p1,
    input  wire [  5:0] btb_mid_eq_p1,
    input  wire [ 31:0] btb_far_eq_p1,
    output wire [ 46:0] btb_s0_target_p1,
    output wire [ 46:0] btb_s1_target_p1,
    output wire [  1:0] btb_s0_eq_p1,
    output wire [  1:0] btb_s1_eq_p1
);

  // The shared definitions hold names for every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NEAR_W = AKB_BTB_S1_TGT_W;
  localparam integer UPPER_W = AKB_PC_W - NEAR_W;
  localparam integer REGION_LSB = AKB_PC_W - AKB_FAR_W;
  localparam integer PAD_W = NEAR_W - AKB_BTB_S0_TGT_W;

  // ---------------------------------------------------------------------------
  // Entry fields
  // ---------------------------------------------------------------------------
  wire [AKB_OFF_W-1:0] btb_s0_off_p1 = btb_entry_p1[AKB_BE_S0OFF_LSB+:AKB_OFF_W];
  wire [AKB_BTB_S0_TGT_W-1:0] btb_s0_disp_p1 = btb_entry_p1[AKB_BE_S0TGT_LSB+:AKB_BTB_S0_TGT_W];
  wire [AKB_OFF_W-1:0] btb_s1_off_p1 = btb_entry_p1[AKB_BE_S1OFF_LSB+:AKB_OFF_W];
  wire [NEAR_W-1:0] btb_s1_disp_p1 = btb_entry_p1[AKB_BE_S1TGT_LSB+:NEAR_W];
  wire btb_s1_far_p1 = btb_entry_p1[AKB_BE_S1FAR_BIT];
  wire btb_s0_sign_p1 = btb_s0_disp_p1[AKB_BTB_S0_TGT_W-1];

  // ---------------------------------------------------------------------------
  // Near targets
  // ---------------------------------------------------------------------------
  // Only the low 20 bits are added. The carry out and the offset sign pick the
  // upper bits unchanged, incremented or decremented, which keeps the P1 path
  // to a 20-bit adder. The adder is built as four 5-bit carry-select chunks,
  // because synthesis made ripple chains of wider parts, and the chain behind
  // the RAM data then missed the clock on the way to the return stacks.
  localparam integer CHUNK_W = 5;
  localparam integer CHUNKS = NEAR_W / CHUNK_W;

  function [NEAR_W:0] near_sum;
    input [NEAR_W-1:0] base;
    input [NEAR_W-1:0] disp;
    integer chunk;
    reg carry;
    reg [CHUNK_W:0] sum;
    reg [CHUNK_W:0] sum_carry;
    begin
      near_sum = {(NEAR_W + 1) {1'b0}};
      carry    = 1'b0;
      for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) begin
        sum = {1'b0, base[chunk*CHUNK_W+:CHUNK_W]} + {1'b0, disp[chunk*CHUNK_W+:CHUNK_W]};
        sum_carry = {1'b0, base[chunk*CHUNK_W+:CHUNK_W]} + {1'b0, disp[chunk*CHUNK_W+:CHUNK_W]}
                  + 1'b1;
        near_sum[chunk*CHUNK_W+:CHUNK_W] = carry ? sum_carry[CHUNK_W-1:0] : sum[CHUNK_W-1:0];
        carry = carry ? sum_carry[CHUNK_W] : sum[CHUNK_W];
      end
      near_sum[NEAR_W] = carry;
    end
  endfunction

  // Slot 0 adds its 12-bit displacement to the low 12 bits alone. The sign
  // and that carry then step the next 8 bits and the upper bits, whose steps
  // come from the region flops, instead of the sign extended over the adder.
  wire [NEAR_W-1:0] btb_base_p1 = {btb_region_p1[NEAR_W-1-AKB_OFF_W:0], btb_s0_off_p1};
  wire [NEAR_W:0] btb_s0_sum_p1 = near_sum(
      {{PAD_W{1'b0}}, btb_base_p1[AKB_BTB_S0_TGT_W-1:0]}, {{PAD_W{1'b0}}, btb_s0_disp_p1}
  );
  wire btb_s0_carry_p1 = btb_s0_sum_p1[AKB_BTB_S0_TGT_W];
  wire [PAD_W-1:0] btb_mid_p1 = btb_base_p1[NEAR_W-1:AKB_BTB_S0_TGT_W];
  wire [PAD_W-1:0] btb_mid_inc_p1 = btb_mid_p1 + 1'b1;
  wire [PAD_W-1:0] btb_mid_dec_p1 = btb_mid_p1 - 1'b1;
  wire btb_s0_up_p1 = btb_s0_carry_p1 & ~btb_s0_sign_p1;
  wire btb_s0_down_p1 = ~btb_s0_carry_p1 & btb_s0_sign_p1;
  wire [PAD_W-1:0] btb_s0_mid_p1 = btb_s0_up_p1 ? btb_mid_inc_p1
                                 : btb_s0_down_p1 ? btb_mid_dec_p1 : btb_mid_p1;
  wire [NEAR_W:0] btb_s1_low_p1 = near_sum(
      {btb_region_p1[NEAR_W-1-AKB_OFF_W:0], btb_s1_off_p1}, btb_s1_disp_p1
  );

  reg [UPPER_W-1:0] btb_s0_upper_p1;
  reg [UPPER_W-1:0] btb_s1_upper_p1;

  always @* begin
    if (btb_s0_up_p1 && (&btb_mid_p1)) begin
      btb_s0_upper_p1 = btb_upper_inc_p1;
    end else if (btb_s0_down_p1 && ~|btb_mid_p1) begin
      btb_s0_upper_p1 = btb_upper_dec_p1;
    end else begin
      btb_s0_upper_p1 = btb_region_p1[AKB_REGION_W-1:NEAR_W-AKB_OFF_W];
    end
  end

  always @* begin
    case ({
      btb_s1_low_p1[NEAR_W], btb_s1_disp_p1[NEAR_W-1]
    })
      2'b10:   btb_s1_upper_p1 = btb_upper_inc_p1;
      2'b01:   btb_s1_upper_p1 = btb_upper_dec_p1;
      default: btb_s1_upper_p1 = btb_region_p1[AKB_REGION_W-1:NEAR_W-AKB_OFF_W];
    endcase
  end

  // ---------------------------------------------------------------------------
  // Far target
  // ---------------------------------------------------------------------------
  wire [AKB_FAR_IDX_W-1:0] btb_far_idx_p1 = btb_s1_disp_p1[NEAR_W-1-:AKB_FAR_IDX_W];
  wire [AKB_FAR_W-1:0] btb_far_region_p1 = btb_far_table[btb_far_idx_p1*AKB_FAR_W+:AKB_FAR_W];
  wire [AKB_PC_W-1:0] btb_s1_far_target_p1 = {btb_far_region_p1, btb_s1_disp_p1[REGION_LSB-1:0]};

  // ---------------------------------------------------------------------------
  // Target compares
  // ---------------------------------------------------------------------------
  // Each target is compared with two PCs part by part, the low 20 bits here
  // (btb_ref_low_p1). The upper, middle and far-region candidates come from
  // flops and arrive compared (three bits per PC for region, increment and
  // decrement, one per far entry).
  //
  // The low bits are compared with the sum without the adder. When the bits
  // below bit i of base plus displacement match the PC, the carry into bit i
  // is maj(base, disp, ~pc) of bit i-1, so every bit is checked against that
  // carry at once, and the carry out on a match is the same term of the top
  // bit. A compare behind the adder put its carry chain ahead of the override.
  localparam integer REFS = 2;
  localparam integer S0_W = AKB_BTB_S0_TGT_W;

  wire [NEAR_W-1:0] btb_s1_base_p1 = {btb_region_p1[NEAR_W-1-AKB_OFF_W:0], btb_s1_off_p1};

  genvar r;
  generate
    for (r = 0; r < REFS; r = r + 1) begin : g_ref
      wire [NEAR_W-1:0] ref_pc = btb_ref_low_p1[r*NEAR_W+:NEAR_W];
      wire [2:0] upper_eq = btb_upper_eq_p1[r*3+:3];
      wire [2:0] mid_eq = btb_mid_eq_p1[r*3+:3];
      wire [AKB_FAR_ENTRIES-1:0] far_eq = btb_far_eq_p1[r*AKB_FAR_ENTRIES+:AKB_FAR_ENTRIES];
      wire [S0_W-1:0] s0_base = btb_base_p1[S0_W-1:0];
      wire [S0_W-1:0] s0_pc = ref_pc[S0_W-1:0];
      wire [S0_W-1:0] s0_carries = (s0_base & btb_s0_disp_p1) | (s0_base & ~s0_pc)
                                 | (btb_s0_disp_p1 & ~s0_pc);
      wire [S0_W-1:0] s0_match = ~(s0_base ^ btb_s0_disp_p1 ^ s0_pc ^ {s0_carries[S0_W-2:0], 1'b0});
      wire [NEAR_W-1:0] s1_carries = (btb_s1_base_p1 & btb_s1_disp_p1) | (btb_s1_base_p1 & ~ref_pc)
                                   | (btb_s1_disp_p1 & ~ref_pc);
      wire [NEAR_W-1:0] s1_match = ~(btb_s1_base_p1 ^ btb_s1_disp_p1 ^ ref_pc
                                     ^ {s1_carries[NEAR_W-2:0], 1'b0});
      wire s0_low_eq = &s0_match;
      wire s0_carry = s0_carries[S0_W-1];
      wire s0_up = s0_carry & ~btb_s0_sign_p1;
      wire s0_down = ~s0_carry & btb_s0_sign_p1;
      wire s1_low_eq = &s1_match;
      wire s1_carry = s1_carries[NEAR_W-1];
      wire s1_up = s1_carry & ~btb_s1_disp_p1[NEAR_W-1];
      wire s1_down = ~s1_carry & btb_s1_disp_p1[NEAR_W-1];
      wire s1_disp_eq = (btb_s1_disp_p1[REGION_LSB-1:0] == ref_pc[REGION_LSB-1:0]);
      wire s0_mid_eq = s0_up ? mid_eq[1] : s0_down ? mid_eq[2] : mid_eq[0];
      wire s0_upper_eq = (s0_up && (&btb_mid_p1)) ? upper_eq[1]
                       : (s0_down && ~|btb_mid_p1) ? upper_eq[2] : upper_eq[0];
      wire s1_upper_eq = s1_up ? upper_eq[1] : s1_down ? upper_eq[2] : upper_eq[0];

      assign btb_s0_eq_p1[r] = s0_low_eq & s0_mid_eq & s0_upper_eq;
      assign btb_s1_eq_p1[r] = btb_s1_far_p1 ? (far_eq[btb_far_idx_p1] & s1_disp_eq)
                                             : (s1_low_eq & s1_upper_eq);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign btb_s0_target_p1 = {
    btb_s0_upper_p1, btb_s0_mid_p1, btb_s0_sum_p1[AKB_BTB_S0_TGT_W-1:0]
  };
  assign btb_s1_target_p1 = btb_s1_far_p1 ? btb_s1_far_target_p1
                                          : {btb_s1_upper_p1, btb_s1_low_p1[NEAR_W-1:0]};

endmodule
