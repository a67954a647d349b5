// Rounding to nearest with ties to even, shared by every block
package lh_round_pkg;

  // Increment for a value cut below its kept bits: the first dropped bit
  // (guard) rounds up unless the rest (sticky) is zero and the kept value is
  // already even
  function automatic logic round_up_even(input logic kept_lsb, input logic guard,
                                         input logic sticky);
    return guard && (sticky || kept_lsb);
  endfunction

endpackage
