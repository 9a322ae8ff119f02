// Stimulus shared by the simulation runs of the proof harnesses
package tb_formal_pkg;

  import ksc_pkg::*;

  // Events of one round: sparse, dense or every stabilizer set
  function automatic logic [KSC_WORD_W-1:0] pick_events(input int unsigned stabilizers);
    logic [KSC_WORD_W-1:0] bits;
    int unsigned density;
    density = $urandom_range(4);
    bits = '0;
    for (int unsigned b = 0; b < stabilizers; b++) begin
      bits[b] = (density == 4) ? 1'b1 : ($urandom_range(7) < density);
    end
    return bits;
  endfunction

endpackage
