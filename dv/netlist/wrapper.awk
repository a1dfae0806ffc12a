# =============================================================================
# wrapper.awk : netlist pick by parameters inside an RTL module header
# =============================================================================

# Input lines are the rows of one unit: variant, unit, build, sizes, then
# parameter names and values. Settings with = are not parameters.

{
  cond = ""
  count = 0
  for (i = 5; i <= NF; i++) if ($i !~ /=/) word[++count] = $i
  for (i = 1; i < count; i += 2) cond = cond (cond == "" ? "" : " && ") "(" word[i] " == " word[i + 1] ")"
  if (cond == "") cond = "1"
  printf "  %sif (%s) begin : g_%s\n    %s u_netlist (.*);\n  end\n", (NR > 1 ? "else " : ""), cond, $1, $1
}

END {
  printf "  else begin : g_unmatched\n    $fatal(1, \"%s: no netlist for these parameters\");\n  end\n", unit
}
