// =============================================================================
// akb_bfn_csa.v
// Carry-save reduction tree of signed terms
// =============================================================================

module akb_bfn_csa #(
    parameter integer IN_COUNT  = 48,
    parameter integer OUT_COUNT = 4,
    parameter integer WIDTH     = 13
) (
    input wire [IN_COUNT*WIDTH-1:0] bfn_terms,
    input wire [IN_COUNT-OUT_COUNT-1:0] bfn_ones,
    output wire [OUT_COUNT*WIDTH-1:0] bfn_vectors
);

  // ---------------------------------------------------------------------------
  // Tree shape
  // ---------------------------------------------------------------------------
  // Every level feeds groups of three vectors to 3:2 compressors and passes the
  // remainder on. Each compressor reduces the count by one, so the tree holds
  // exactly IN_COUNT - OUT_COUNT compressors, one per bit of bfn_ones.

  function integer level_size;
    input integer size;
    input integer tree_level;
    integer step;
    begin
      level_size = size;
      for (step = 0; step < tree_level; step = step + 1) begin
        level_size = 2 * (level_size / 3) + level_size % 3;
      end
    end
  endfunction

  function integer level_total;
    input integer size;
    input integer target;
    integer step;
    begin
      level_total = 0;
      for (step = 0; step < 64; step = step + 1) begin
        if (level_size(size, step) > target) begin
          level_total = step + 1;
        end
      end
    end
  endfunction

  function integer vector_base;
    input integer size;
    input integer tree_level;
    integer step;
    begin
      vector_base = 0;
      for (step = 0; step < tree_level; step = step + 1) begin
        vector_base = vector_base + level_size(size, step);
      end
    end
  endfunction

  function integer group_base;
    input integer size;
    input integer tree_level;
    integer step;
    begin
      group_base = 0;
      for (step = 0; step < tree_level; step = step + 1) begin
        group_base = group_base + level_size(size, step) / 3;
      end
    end
  endfunction

  localparam integer LEVELS = level_total(IN_COUNT, OUT_COUNT);
  localparam integer VECTORS = vector_base(IN_COUNT, LEVELS + 1);

  // ---------------------------------------------------------------------------
  // Levels
  // ---------------------------------------------------------------------------
  // The carry vector of a compressor is shifted left by one, so its bit 0 is
  // free. It takes one bit of bfn_ones, which is how the +1 of every inverted
  // term enters the sum without an extra term.

  wire [VECTORS*WIDTH-1:0] bfn_tree;

  assign bfn_tree[IN_COUNT*WIDTH-1:0] = bfn_terms;

  genvar level;
  genvar group;
  genvar rest;

  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam integer SIZE = level_size(IN_COUNT, level);
      localparam integer GROUPS = SIZE / 3;
      localparam integer REST = SIZE % 3;
      localparam integer IN_BASE = vector_base(IN_COUNT, level);
      localparam integer OUT_BASE = IN_BASE + SIZE;
      localparam integer ONE_BASE = group_base(IN_COUNT, level);

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire [WIDTH-1:0] bfn_a = bfn_tree[(IN_BASE+3*group)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] bfn_b = bfn_tree[(IN_BASE+3*group+1)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] bfn_c = bfn_tree[(IN_BASE+3*group+2)*WIDTH+:WIDTH];
        wire [WIDTH-1:0] bfn_majority = (bfn_a & bfn_b) | (bfn_a & bfn_c) | (bfn_b & bfn_c);

        assign bfn_tree[(OUT_BASE+2*group)*WIDTH+:WIDTH] = bfn_a ^ bfn_b ^ bfn_c;
        assign bfn_tree[(OUT_BASE+2*group+1)*WIDTH+:WIDTH] = {
          bfn_majority[WIDTH-2:0], bfn_ones[ONE_BASE+group]
        };

        // Carry out of the top bit is dropped, the sum is exact modulo 2^WIDTH
        wire bfn_unused_carry = bfn_majority[WIDTH-1];
      end

      for (rest = 0; rest < REST; rest = rest + 1) begin : g_rest
        assign bfn_tree[(OUT_BASE+2*GROUPS+rest)*WIDTH+:WIDTH] =
            bfn_tree[(IN_BASE+3*GROUPS+rest)*WIDTH+:WIDTH];
      end
    end
  endgenerate

  assign bfn_vectors = bfn_tree[(VECTORS-OUT_COUNT)*WIDTH+:OUT_COUNT*WIDTH];

endmodule
