package anp_search_chk_pkg;

  // failed checker assertions, read by the unit testbenches before they pass
  int unsigned failures = 0;

endpackage
