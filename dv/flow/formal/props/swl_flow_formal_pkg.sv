// Candidate slots of a key in the proofs and the property bench
package swl_flow_formal_pkg;
  import swl_flow_pkg::*;

  // Keys that agree in their two low bits share every candidate, so writes of
  // one command hit the passes of another
  function automatic index_t candidate(key_t key, way_t way);
    return index_t'(key[1:0] ^ way);
  endfunction

endpackage
