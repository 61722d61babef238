# ============================================================================
# cells.awk  Cell count of one unit after the flow's synthesis
# ============================================================================

# The flow flattens the unit, so the last count of the report is the total
$NF == "cells" && $1 ~ /^[0-9]+$/ { cells = $1 }

END {
  name = "pnr_" build "_" substr(unit, 3) "_cells"
  if (cells == "" || depth !~ /^[0-9]+$/) {
    printf "RESULT %s FAIL no cell count or longest path\n", name
    exit
  }
  printf "unit %s %s cells %d longest path %d cells synthesis %d s\n", build, unit, cells, depth, runtime
  printf "RESULT %s %s cells %d limit %d\n", name, (cells + 0 <= limit + 0) ? "PASS" : "FAIL", cells, limit
}
