// Failure count shared by the bound checkers and the benches that read it.
package mz_check_pkg;

  int unsigned failures = 0;

  // Every assertion of a bound checker reports here, so that a bench can refuse its PASS line
  // after a failed assertion.
  function automatic void fail(input string message);
    failures++;
    $error("%s", message);
  endfunction

endpackage
