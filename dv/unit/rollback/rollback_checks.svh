// ============================================================================
// rollback_checks.svh  Check counting and random ranges of the rollback testbenches
// ============================================================================

  // Included after the testbench's check_e and check_name, whose names
  // carry any prefix the result lines need

  int checks[NumChecks];
  int fails[NumChecks];
  int unsigned seed;
  int cycle;

  function automatic void expect_that(check_e kind, bit ok, string what);
    checks[kind]++;
    if (!ok) begin
      fails[kind]++;
      if (fails[kind] <= 5) begin
        $display("ERROR %s_%s cycle %0d: %s", check_name[kind], BuildName, cycle, what);
      end
    end
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction
