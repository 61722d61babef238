# ============================================================================
# result.awk  Result lines of one routed unit
# ============================================================================

{ value[$1] = $2; line[$1] = $0 }

END {
  name = "pnr_" build "_" substr(unit, 3)
  printf "unit %s %s runtime %d s cells %d area %.1f um2 utilization %.1f %%\n",
    build, unit, value["runtime"], value["cells"], value["area"], value["utilization"]
  for (check in line)
    if (check ~ /^(setup|hold)_/)
      print line[check]
  missing = ""
  split("cells unrouted drc setup_WC setup_BC hold_WC hold_BC", needed, " ")
  for (n in needed)
    if (!(needed[n] in value))
      missing = missing " " needed[n]
  if (missing != "") {
    printf "RESULT %s FAIL missing%s\n", name, missing
    exit
  }
  printf "RESULT %s_routed %s unrouted nets %d\n", name, value["unrouted"] == 0 ? "PASS" : "FAIL", value["unrouted"]
  printf "RESULT %s_drc %s violations %d\n", name, value["drc"] == 0 ? "PASS" : "FAIL", value["drc"]
  split("setup_WC setup_BC hold_WC hold_BC", checks, " ")
  for (n = 1; n <= 4; n++)
    printf "RESULT %s_%s %s slack %.1f ps\n", name, checks[n], value[checks[n]] >= 0 ? "PASS" : "FAIL", value[checks[n]]
}
