# ============================================================================
# power_summary.awk  Idle against traffic power of one build
# ============================================================================

# Inputs are the three testbench logs, the three replay logs and the three
# OpenSTA result files. Run with -v build=NAME -v limit=PERCENT.

/^POWER / {
  for (i = 2; i <= NF; i++) {
    split($i, pair, "=")
    field[pair[1]] = pair[2]
  }
  window = field["window"]
  seen[window] = 1
  cycles[window] = field["cycles"]
  records[window] = field["records"]
  bursts[window] = field["aw"] + field["ar"]
  beats[window] = field["w"] + field["r"]
  writes[window] = field["aw"]
  reads[window] = field["ar"]
  full[window] = field["full_cycles"]
  print build, $0
}

# Testbench checks of the recording runs
/^RESULT / && FILENAME ~ /_rtl\.log$/ {
  results[FILENAME]++
  sub(/^RESULT /, "RESULT power_run_")
  print
}

# Output compare of the replays
/^RESULT gate_replay_/ && FILENAME ~ /_replay\.log$/ {
  results[FILENAME]++
  print
}

/^(MEASURE gate_window_|RUNTIME )/ {
  print build, (FILENAME ~ /_rtl\.log$/ ? "rtl" : "replay"), $0
}

$1 == "window" {
  dynamic[$2] = $4
  print build, $0
}

$1 == "origin" || $1 == "gates" {
  print build, $0
}

$1 == "clocked" || $1 == "flops" {
  print build, $0
}

$1 == "unit" && FILENAME ~ /idle\.txt$/ {
  print build, "idle", $0
}

END {
  for (i = 1; i < ARGC; i++) {
    if (ARGV[i] ~ /(idle|dual)_rtl\.log$|_replay\.log$/ && results[ARGV[i]] == 0)
      printf "RESULT power_checks_%s FAIL no test result in %s\n", build, ARGV[i]
  }

  # Every lane of every core retires in every cycle, with AXI reads and
  # writes in the window
  busy = seen["traffic"] && full["traffic"] == cycles["traffic"] && cycles["traffic"] > 0 &&
         writes["traffic"] > 0 && reads["traffic"] > 0
  rate = 0
  if (cycles["traffic"] > 0)
    rate = records["traffic"] / cycles["traffic"]
  printf "RESULT power_full_rate_%s %s %d of %d cycles with every lane valid, %.2f records per cycle, %d AW %d AR %d W and R beats\n",
    build, (busy ? "PASS" : "FAIL"), full["traffic"], cycles["traffic"], rate,
    writes["traffic"], reads["traffic"], beats["traffic"]

  quiet = seen["idle"] && seen["dual"] && records["idle"] == 0 && bursts["idle"] == 0 &&
          records["dual"] == 0 && bursts["dual"] == 0
  printf "RESULT power_windows_%s %s idle records %d and bursts %d, dual records %d and bursts %d\n",
    build, (quiet ? "PASS" : "FAIL"), records["idle"], bursts["idle"], records["dual"], bursts["dual"]

  if (dynamic["traffic"] <= 0 || dynamic["idle"] <= 0 || dynamic["dual"] <= 0) {
    printf "RESULT power_idle_%s FAIL missing figure: traffic %s idle %s dual %s mW\n", build,
      dynamic["traffic"], dynamic["idle"], dynamic["dual"]
    exit
  }
  ratio = 100 * dynamic["idle"] / dynamic["traffic"]
  printf "RESULT power_idle_%s %s idle %.3f mW traffic %.3f mW ratio %.2f %% limit %s %%\n",
    build, (ratio < limit ? "PASS" : "FAIL"), dynamic["idle"], dynamic["traffic"], ratio, limit
  printf "INFO power_dual_%s dual idle %.3f mW ratio %.2f %% of traffic\n", build, dynamic["dual"],
    100 * dynamic["dual"] / dynamic["traffic"]
}
