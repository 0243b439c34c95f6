// Selector of the mutant planted in a copy of the design, 0 for none
package bz_mutant_pkg;

  function automatic int unsigned selected();
    int unsigned value = 0;
    void'($value$plusargs("mutant=%d", value));
    return value;
  endfunction

  int unsigned sel = selected();

endpackage
