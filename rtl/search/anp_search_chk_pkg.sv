package anp_search_chk_pkg;

  // failed checker assertions, read by the unit testbenches before they pass
  int unsigned failures = 0;

  // action of every search checker assertion, which passes its name from %m
  function automatic void assertion_failed(input string name);
    failures++;
    $error("%s: assertion failed", name);
  endfunction

endpackage
