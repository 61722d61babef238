# ============================================================================
# power_summary.awk  Idle against traffic power of one build
# ============================================================================

# Inputs are the two testbench logs and the two OpenSTA result files. Run with
# -v build=NAME -v limit=PERCENT.

/^POWER / {
  for (i = 2; i <= NF; i++) {
    split($i, pair, "=")
    field[pair[1]] = pair[2]
  }
  window = field["window"]
  records[window] = field["records"]
  bursts[window] = field["aw"] + field["ar"]
  print build, $0
}

# Testbench checks of the gate-level run
/^RESULT / {
  sub(/^RESULT /, "RESULT gate_")
  print
}

$1 == "window" {
  dynamic[$2] = $4
  print build, $0
}

$1 == "clocked" || $1 == "flops" {
  print build, $0
}

$1 == "unit" && FILENAME ~ /idle\.txt$/ {
  print build, "idle", $0
}

END {
  quiet = records["idle"] == 0 && bursts["idle"] == 0 && records["traffic"] > 0
  printf "RESULT power_windows_%s %s traffic records %d, idle records %d and bursts %d\n",
    build, quiet ? "PASS" : "FAIL", records["traffic"], records["idle"], bursts["idle"]
  if (dynamic["traffic"] <= 0) {
    printf "RESULT power_idle_%s FAIL no traffic power\n", build
    exit
  }
  ratio = 100 * dynamic["idle"] / dynamic["traffic"]
  printf "RESULT power_idle_%s %s idle %.3f mW traffic %.3f mW ratio %.2f %% limit %s %%\n",
    build, ratio < limit ? "PASS" : "FAIL", dynamic["idle"], dynamic["traffic"], ratio, limit
}
