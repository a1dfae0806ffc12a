# =============================================================================
# bench.awk : X-check ports and output checks from a netlist header
# =============================================================================

# Inputs idle at zero, and active-low ones at one. Outputs named in data are
# left unchecked, and for those in valid (NAME*N for N structs) only the top
# bit of each struct is checked.

function check_bit(name, bit) {
  return "    if ($isunknown(" name bit ")) begin\n      unknown++;\n" \
         "      $display(\"xcheck: unknown output " name bit " at %0t\", $time);\n    end\n"
}

$1 == "input" || $1 == "output" {
  name = $NF
  sub(";", "", name)
  if (name == "clk_i" || name == "rst_ni") next
  width = (NF == 3) ? $2 : ""
  bits = width
  gsub(/[\[\]]/, "", bits)
  split(bits, range, ":")
  bits = (width == "") ? 1 : range[1] + 1

  structs = 0
  if (index(valid, "," name ",")) structs = 1
  else if (match(valid, "," name "\\*[0-9]+,"))
    structs = substr(valid, RSTART + length(name) + 2, RLENGTH - length(name) - 3)

  if ($1 == "input") {
    idle = (name ~ /_n(_i)?$|_ni$/) ? "'1" : "'0"
    decl = decl "  logic " width " " name " = " idle ";\n"
  } else {
    decl = decl "  wire " width " " name ";\n"
    if (structs > 0) {
      for (i = 1; i <= structs; i++) check = check check_bit(name, "[" i * bits / structs - 1 "]")
    } else if (!index(data, "," name ",")) {
      check = check check_bit(name, "")
    }
  }
  conn = conn ",\n      ." name "(" name ")"
}

END {
  printf "%s\n  %s u_dut (\n      .clk_i(clk),\n      .rst_ni(rst_n)%s\n  );\n\n", decl, variant, conn
  printf "  task automatic check_outputs(inout int unsigned unknown);\n%s  endtask\n", check
}
