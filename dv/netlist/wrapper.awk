# =============================================================================
# wrapper.awk : netlist pick by parameters inside an RTL module header
# =============================================================================

# Input lines are the rows of one unit: variant, unit, build, sizes, then
# parameter names and values. Settings with = are not parameters.
# arrays names the unpacked array ports of the header as direction:name.
# A netlist holds each such port as one vector with element 0 at the top,
# the order of a streaming concatenation, so the wrapper packs it there.

BEGIN {
  conns = ""
  n = split(arrays, port, /[ \t\n]+/)
  for (k = 1; k <= n; k++) {
    if (port[k] == "") continue
    split(port[k], part, ":")
    printf "  logic [$bits(%s)-1:0] %s_flat;\n", part[2], part[2]
    if (part[1] == "output") printf "  assign {>>{%s}} = %s_flat;\n", part[2], part[2]
    else printf "  assign %s_flat = {>>{%s}};\n", part[2], part[2]
    conns = conns "." part[2] "(" part[2] "_flat), "
  }
}

{
  cond = ""
  count = 0
  for (i = 5; i <= NF; i++) if ($i !~ /=/) word[++count] = $i
  for (i = 1; i < count; i += 2) cond = cond (cond == "" ? "" : " && ") "(" word[i] " == " word[i + 1] ")"
  if (cond == "") cond = "1"
  printf "  %sif (%s) begin : g_%s\n    %s u_netlist (%s.*);\n  end\n", (NR > 1 ? "else " : ""), cond, $1, $1, conns
}

END {
  printf "  else begin : g_unmatched\n    $fatal(1, \"%s: no netlist for these parameters\");\n  end\n", unit
}
