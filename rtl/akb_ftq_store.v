// =============================================================================
// akb_ftq_store.v
// FTQ entry array with commit and correction writes
// =============================================================================

module akb_ftq_store #(
    parameter integer FTQ_DEPTH = 48,
    parameter integer RD_PORTS  = 5,
    parameter integer NX_PORTS  = 2,
    parameter integer CK_PORTS  = 3
) (
    input wire clk,

    // Commit writes, lane l at field l
    input wire [  1:0] ftq_cmt_we,
    input wire [ 11:0] ftq_cmt_idx,
    // L0 fields are not kept
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [683:0] ftq_cmt_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // Correction writes, one per hart
    input wire [ 1:0] ftq_cor_we,
    input wire [11:0] ftq_cor_idx,
    input wire [93:0] ftq_cor_next,
    input wire [ 3:0] ftq_cor_reach,
    input wire [ 3:0] ftq_cor_taken,
    input wire [19:0] ftq_cor_disc,

    // Read ports, entry in the commit layout with the discovered branch on top
    input  wire [  RD_PORTS*6-1:0] ftq_rd_port_idx,
    output wire [RD_PORTS*352-1:0] ftq_rd_port_view,

    // Registered read ports, given the index of the next cycle
    input  wire [  NX_PORTS*6-1:0] ftq_nx_port_idx,
    output wire [NX_PORTS*352-1:0] ftq_nx_port_view,

    // Checkpoint read ports
    input  wire [ CK_PORTS*6-1:0] ftq_ck_port_idx,
    output wire [CK_PORTS*52-1:0] ftq_ck_port_view
);

  // Shared definitions, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "akb_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IDX_W = AKB_FTQ_IDX_W;
  localparam integer CE_W = AKB_CE_W;
  localparam integer PC_W = AKB_PC_W;
  localparam integer DISC_W = 10;
  localparam integer L0_W = AKB_CE_SLOT_LSB - AKB_CE_L0HIT_BIT;
  localparam integer ENT_W = CE_W - L0_W;
  localparam integer VIEW_W = CE_W + DISC_W;
  localparam integer NEXT_LO = AKB_CE_NEXT_LSB;
  localparam integer S0_LO = AKB_CE_SLOT_LSB - L0_W;
  localparam integer S1_LO = S0_LO + AKB_CS_W;
  localparam integer V0_LO = AKB_CE_SLOT_LSB;
  localparam integer V1_LO = V0_LO + AKB_CS_W;
  localparam integer CKPT_W = AKB_RAS_PTR_W + PC_W;

  localparam integer INDEXES = 1 << IDX_W;
  localparam [IDX_W:0] DEPTH_CNT = FTQ_DEPTH[IDX_W:0];

  // Indexes past the queue read zero
  wire [VIEW_W-1:0] ftq_view[0:INDEXES-1];
  wire [CKPT_W-1:0] ftq_ckpt[0:INDEXES-1];

  // ===========================================================================
  // Entries
  // ===========================================================================
  // Entry payload is datapath and carries no reset. Held entries are tracked
  // by the valid vector in akb_ftq, and every output is qualified by it.
  genvar e;
  generate
    for (e = 0; e < FTQ_DEPTH; e = e + 1) begin : g_entry
      localparam [IDX_W-1:0] ENTRY = e;

      reg [ENT_W-1:0] ent_q;
      reg [DISC_W-1:0] disc_q;

      wire hit_cmt0 = ftq_cmt_we[0] & (ftq_cmt_idx[0+:IDX_W] == ENTRY);
      wire hit_cmt1 = ftq_cmt_we[1] & (ftq_cmt_idx[IDX_W+:IDX_W] == ENTRY);
      // L0 fields are not kept
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CE_W-1:0] cmt_entry = hit_cmt1 ? ftq_cmt_entry[CE_W+:CE_W] : ftq_cmt_entry[0+:CE_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire hit_cor0 = ftq_cor_we[0] & (ftq_cor_idx[0+:IDX_W] == ENTRY);
      wire hit_cor1 = ftq_cor_we[1] & (ftq_cor_idx[IDX_W+:IDX_W] == ENTRY);

      always @(posedge clk) begin
        if (hit_cmt0 || hit_cmt1) begin
          ent_q  <= {cmt_entry[CE_W-1:AKB_CE_SLOT_LSB], cmt_entry[AKB_CE_L0HIT_BIT-1:0]};
          disc_q <= {DISC_W{1'b0}};
        end else if (hit_cor0) begin
          ent_q[NEXT_LO+:PC_W]          <= ftq_cor_next[0+:PC_W];
          ent_q[S0_LO+AKB_CS_REACH_BIT] <= ftq_cor_reach[0];
          ent_q[S0_LO+AKB_CS_TAKEN_BIT] <= ftq_cor_taken[0];
          ent_q[S1_LO+AKB_CS_REACH_BIT] <= ftq_cor_reach[1];
          ent_q[S1_LO+AKB_CS_TAKEN_BIT] <= ftq_cor_taken[1];
          disc_q                        <= ftq_cor_disc[0+:DISC_W];
        end else if (hit_cor1) begin
          ent_q[NEXT_LO+:PC_W]          <= ftq_cor_next[PC_W+:PC_W];
          ent_q[S0_LO+AKB_CS_REACH_BIT] <= ftq_cor_reach[2];
          ent_q[S0_LO+AKB_CS_TAKEN_BIT] <= ftq_cor_taken[2];
          ent_q[S1_LO+AKB_CS_REACH_BIT] <= ftq_cor_reach[3];
          ent_q[S1_LO+AKB_CS_TAKEN_BIT] <= ftq_cor_taken[3];
          disc_q                        <= ftq_cor_disc[DISC_W+:DISC_W];
        end
      end

      assign ftq_ckpt[e] = ent_q[AKB_CE_RPTR_LSB+:CKPT_W];
      assign ftq_view[e] = {
        disc_q, ent_q[ENT_W-1:AKB_CE_L0HIT_BIT], {L0_W{1'b0}}, ent_q[AKB_CE_L0HIT_BIT-1:0]
      };
    end
  endgenerate

  genvar u;
  generate
    for (u = FTQ_DEPTH; u < INDEXES; u = u + 1) begin : g_unused
      assign ftq_view[u] = {VIEW_W{1'b0}};
      assign ftq_ckpt[u] = {CKPT_W{1'b0}};
    end
  endgenerate

  // ===========================================================================
  // Read ports
  // ===========================================================================
  genvar p;
  generate
    for (p = 0; p < RD_PORTS; p = p + 1) begin : g_read
      wire [IDX_W-1:0] idx = ftq_rd_port_idx[p*IDX_W+:IDX_W];
      assign ftq_rd_port_view[p*VIEW_W+:VIEW_W] = ftq_view[idx];
    end
  endgenerate

  // The registered ports take this cycle's writes to their index, so that
  // they hold what the array will read in the next cycle. The writes must
  // match the entry writes above.
  genvar n;
  generate
    for (n = 0; n < NX_PORTS; n = n + 1) begin : g_next
      wire [IDX_W-1:0] idx = ftq_nx_port_idx[n*IDX_W+:IDX_W];
      wire held = ({1'b0, idx} < DEPTH_CNT);

      wire hit_cmt0 = held & ftq_cmt_we[0] & (ftq_cmt_idx[0+:IDX_W] == idx);
      wire hit_cmt1 = held & ftq_cmt_we[1] & (ftq_cmt_idx[IDX_W+:IDX_W] == idx);
      // L0 fields are not kept
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CE_W-1:0] cmt_entry = hit_cmt1 ? ftq_cmt_entry[CE_W+:CE_W] : ftq_cmt_entry[0+:CE_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire hit_cor0 = held & ftq_cor_we[0] & (ftq_cor_idx[0+:IDX_W] == idx);
      wire hit_cor1 = held & ftq_cor_we[1] & (ftq_cor_idx[IDX_W+:IDX_W] == idx);

      reg [VIEW_W-1:0] view_d;
      reg [VIEW_W-1:0] view_q;

      always @(*) begin
        view_d = ftq_view[idx];
        if (hit_cmt0 || hit_cmt1) begin
          view_d = {
            {DISC_W{1'b0}},
            cmt_entry[CE_W-1:AKB_CE_SLOT_LSB],
            {L0_W{1'b0}},
            cmt_entry[AKB_CE_L0HIT_BIT-1:0]
          };
        end else if (hit_cor0) begin
          view_d[NEXT_LO+:PC_W]          = ftq_cor_next[0+:PC_W];
          view_d[V0_LO+AKB_CS_REACH_BIT] = ftq_cor_reach[0];
          view_d[V0_LO+AKB_CS_TAKEN_BIT] = ftq_cor_taken[0];
          view_d[V1_LO+AKB_CS_REACH_BIT] = ftq_cor_reach[1];
          view_d[V1_LO+AKB_CS_TAKEN_BIT] = ftq_cor_taken[1];
          view_d[CE_W+:DISC_W]           = ftq_cor_disc[0+:DISC_W];
        end else if (hit_cor1) begin
          view_d[NEXT_LO+:PC_W]          = ftq_cor_next[PC_W+:PC_W];
          view_d[V0_LO+AKB_CS_REACH_BIT] = ftq_cor_reach[2];
          view_d[V0_LO+AKB_CS_TAKEN_BIT] = ftq_cor_taken[2];
          view_d[V1_LO+AKB_CS_REACH_BIT] = ftq_cor_reach[3];
          view_d[V1_LO+AKB_CS_TAKEN_BIT] = ftq_cor_taken[3];
          view_d[CE_W+:DISC_W]           = ftq_cor_disc[DISC_W+:DISC_W];
        end
      end

      // Datapath, read only with a held entry like the array
      always @(posedge clk) begin
        view_q <= view_d;
      end

      assign ftq_nx_port_view[n*VIEW_W+:VIEW_W] = view_q;
    end
  endgenerate

  genvar c;
  generate
    for (c = 0; c < CK_PORTS; c = c + 1) begin : g_ckpt
      wire [IDX_W-1:0] idx = ftq_ck_port_idx[c*IDX_W+:IDX_W];
      assign ftq_ck_port_view[c*CKPT_W+:CKPT_W] = ftq_ckpt[idx];
    end
  endgenerate

endmodule
