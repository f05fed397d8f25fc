// Failure count of the checkers, which every testbench takes into its verdict
package smo_chk_pkg;

  int unsigned failures;

  // Called beside the $error of every failed check
  function automatic void failed();
    failures++;
  endfunction

endpackage
