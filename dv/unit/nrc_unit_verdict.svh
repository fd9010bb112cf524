// =============================================================================
// nrc_unit_verdict.svh : pass and fail lines of the unit benches
// =============================================================================

// Included inside a bench module that declares finished and test_name
function automatic void fail(string reason);
  if (finished) return;
  finished = 1'b1;
  $display("TEST FAILED %s: %s", test_name, reason);
  $fatal(1);
endfunction

function automatic void pass();
  if (finished) return;
  finished = 1'b1;
  $display("TEST PASSED %s", test_name);
  $finish;
endfunction
