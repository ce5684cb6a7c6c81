// =============================================================================
// akb_loop_last.vh
// Last writer among the slots of a job
// =============================================================================

// The last slot of a set of pending writers wins, as at the commit
function [AKB_LANES*AKB_SLOTS-1:0] akb_loop_last;
  input [AKB_LANES*AKB_SLOTS-1:0] loop_hits;
  integer index;
  reg     later;
  begin
    akb_loop_last = {AKB_LANES * AKB_SLOTS{1'b0}};
    later         = 1'b0;
    for (index = AKB_LANES * AKB_SLOTS - 1; index >= 0; index = index - 1) begin
      akb_loop_last[index] = loop_hits[index] & ~later;
      later                = later | loop_hits[index];
    end
  end
endfunction
