// =============================================================================
// akb_fv_rs.svh
// Recency stack checks on one history state vector
// =============================================================================

function automatic logic [AKB_RS_ENTRY_W-1:0] rs_entry(input logic [HST_W-1:0] hist, input int depth);
  return hist[AKB_HST_RS_LSB+(depth-1)*AKB_RS_ENTRY_W+:AKB_RS_ENTRY_W];
endfunction

// Valid entries fill the stack from depth 1
function automatic logic rs_prefix(input logic [HST_W-1:0] hist);
  logic ok;
  ok = 1'b1;
  for (int depth = 1; depth < RS_DEPTH; depth++)
    if (rs_entry(hist, depth + 1)[AKB_RSE_VALID_BIT] && !rs_entry(hist, depth)[AKB_RSE_VALID_BIT]) ok = 1'b0;
  return ok;
endfunction

// No tag twice among valid entries
function automatic logic rs_unique(input logic [HST_W-1:0] hist);
  logic ok;
  ok = 1'b1;
  for (int upper = 1; upper <= RS_DEPTH; upper++)
    for (int lower = upper + 1; lower <= RS_DEPTH; lower++)
      if (rs_entry(hist, upper)[AKB_RSE_VALID_BIT] && rs_entry(hist, lower)[AKB_RSE_VALID_BIT]
          && rs_entry(hist, upper)[AKB_RSE_TAG_LSB+:AKB_RS_TAG_W]
             == rs_entry(hist, lower)[AKB_RSE_TAG_LSB+:AKB_RS_TAG_W])
        ok = 1'b0;
  return ok;
endfunction

// Positions grow with depth. Every conditional slot ages all entries before a
// new one enters at position 0, so two valid neighbours differ unless both
// have saturated, which is stronger than the order never falling.
function automatic logic rs_order(input logic [HST_W-1:0] hist);
  logic ok;
  logic [AKB_RS_POS_W-1:0] upper;
  logic [AKB_RS_POS_W-1:0] lower;
  ok = 1'b1;
  for (int depth = 1; depth < RS_DEPTH; depth++) begin
    upper = rs_entry(hist, depth)[AKB_RSE_POS_LSB+:AKB_RS_POS_W];
    lower = rs_entry(hist, depth + 1)[AKB_RSE_POS_LSB+:AKB_RS_POS_W];
    if (rs_entry(hist, depth + 1)[AKB_RSE_VALID_BIT] && rs_entry(hist, depth)[AKB_RSE_VALID_BIT]
        && !(lower > upper || (lower == 8'hFF && upper == 8'hFF)))
      ok = 1'b0;
  end
  return ok;
endfunction
