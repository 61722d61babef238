# ============================================================================
# result.awk  Result lines of one routed unit
# ============================================================================

# Every line must parse. A format change of the flow then fails the unit
# instead of reading as zero or comparing a word as a number.

function fail(text) { errors = errors "; " text }

function verdict(pass) { return pass ? "PASS" : "FAIL" }

BEGIN {
  count = split("runtime cells area core_area utilization unrouted setup_WC hold_WC setup_BC hold_BC", needed, " ")
  for (n = 1; n <= count; n++)
    known[needed[n]] = n
  integer["runtime"] = integer["cells"] = integer["unrouted"] = 1
  first_timing = 7
  errors = ""
}

# Router summary: the count of the last iteration, closed by the end message
FILENAME == route_log {
  if ($0 ~ /\[INFO DRT-0199\] +Number of violations = /) {
    summary = $0
    sub(/.*Number of violations = /, "", summary)
    sub(/\.$/, "", summary)
    routed = 0
  } else if ($0 ~ /\[INFO DRT-0198\] Complete detail routing/) {
    routed = 1
  }
  next
}

# DRC report: one entry per violation, each opened by its type line
FILENAME == drc_report {
  if ($0 ~ /^[ \t]*violation type: /)
    entries++
  else if ($0 !~ /^[ \t]*(srcs|comment|congestion information): / && $0 !~ /^[ \t]*bbox = .* on Layer / \
           && $0 !~ /^[ \t]*$/ && !unparsed++)
    fail("DRC report line " FNR " not parsed")
  next
}

# Figures: a known key once, then a number, and for timing the two path ends
{
  key = $1
  if (!(key in known)) {
    fail("unknown key " key)
    next
  }
  if (key in value) {
    fail("key " key " given twice")
    next
  }
  fields = (known[key] >= first_timing) ? 4 : 2
  pattern = integer[key] ? "^[0-9]+$" : "^-?[0-9]+(\\.[0-9]+)?$"
  if (NF != fields || $2 !~ pattern) {
    fail("line of " key " not parsed")
    next
  }
  value[key] = $2
  line[key] = $0
}

END {
  name = "pnr_" build "_" substr(unit, 3)
  missing = ""
  for (n = 1; n <= count; n++)
    if (!(needed[n] in value))
      missing = missing " " needed[n]
  if (missing != "")
    fail("missing" missing)
  if (summary !~ /^[0-9]+$/ || !routed)
    fail("no DRC summary of the router")
  else if (entries + 0 != summary + 0)
    fail("DRC report lists " entries + 0 " violations and the router " summary)
  if (errors != "") {
    printf "RESULT %s FAIL %s\n", name, substr(errors, 3)
    exit
  }

  printf "unit %s %s runtime %d s cells %d area %.1f um2 utilization %.1f %%\n",
    build, unit, value["runtime"], value["cells"], value["area"], value["utilization"]
  for (n = first_timing; n <= count; n++)
    print line[needed[n]]
  printf "RESULT %s_routed %s unrouted nets %d\n", name, verdict(value["unrouted"] == 0), value["unrouted"]
  printf "RESULT %s_drc %s violations %d\n", name, verdict(summary + 0 == 0), summary
  for (n = first_timing; n <= count; n++)
    printf "RESULT %s_%s %s slack %.1f ps\n", name, needed[n], verdict(value[needed[n]] >= 0), value[needed[n]]
}
