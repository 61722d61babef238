# ============================================================================
# result.awk  Result lines of one routed unit
# ============================================================================

{ value[$1] = $2; line[$1] = $0 }

function verdict(pass) { return pass ? "PASS" : "FAIL" }

END {
  name = "pnr_" build "_" substr(unit, 3)
  count = split("runtime cells area utilization unrouted drc setup_WC hold_WC setup_BC hold_BC", needed, " ")
  missing = ""
  for (n = 1; n <= count; n++)
    if (!(needed[n] in value))
      missing = missing " " needed[n]
  if (missing != "") {
    printf "RESULT %s FAIL missing%s\n", name, missing
    exit
  }

  printf "unit %s %s runtime %d s cells %d area %.1f um2 utilization %.1f %%\n",
    build, unit, value["runtime"], value["cells"], value["area"], value["utilization"]
  for (n = 7; n <= count; n++)
    print line[needed[n]]
  printf "RESULT %s_routed %s unrouted nets %d\n", name, verdict(value["unrouted"] == 0), value["unrouted"]
  printf "RESULT %s_drc %s violations %d\n", name, verdict(value["drc"] == 0), value["drc"]
  for (n = 7; n <= count; n++)
    printf "RESULT %s_%s %s slack %.1f ps\n", name, needed[n], verdict(value[needed[n]] >= 0), value[needed[n]]
}
