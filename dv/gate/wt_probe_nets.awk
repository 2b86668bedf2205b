# Writes the bind of the harness probe into the wt_top netlist: the nets on the pins of the commit
# counter's low bit and of the arm register, found by the instance names that synthesis keeps.
function pin_net(line) {
  sub(/^[^(]*\(/, "", line)
  sub(/\)[^)]*$/, "", line)
  return line " "
}

$1 ~ /^\\u_csr\.u_line\.applied\[0\]\$/ {
  target = "count"
  next
}
$1 ~ /^\\u_csr\.u_line\.arm\[[0-9]+\]\$/ {
  target = $1
  sub(/^\\u_csr\.u_line\.arm\[/, "", target)
  sub(/\].*$/, "", target)
  target = "arm" target
  next
}
$2 ~ /^\\u_csr\.u_line\.(applied\[0\]|arm\[[0-9]+\])\$/ {
  target = $2
  sub(/^\\u_csr\.u_line\./, "", target)
  if (target ~ /^applied/) {
    target = "count"
  } else {
    sub(/^arm\[/, "", target)
    sub(/\].*$/, "", target)
    target = "arm" target
  }
  next
}
target != "" && /^ *\.(QN|D|RESETN)\(/ {
  pin = $1
  sub(/^\./, "", pin)
  sub(/\(.*$/, "", pin)
  net[target, pin] = pin_net($0)
}
target != "" && /\);/ {
  target = ""
}
END {
  missing = 0
  if (!((("count", "QN") in net) && (("count", "D") in net) && (("count", "RESETN") in net))) {
    print "commit counter register u_csr.u_line.applied[0] not found with its QN, D and RESETN pins" > "/dev/stderr"
    missing = 1
  }
  arm = ""
  for (bit = rules - 1; bit >= 0; bit--) {
    if (!(("arm" bit, "QN") in net)) {
      print "arm register bit u_csr.u_line.arm[" bit "] not found" > "/dev/stderr"
      missing = 1
    }
    arm = arm net["arm" bit, "QN"] (bit > 0 ? ", " : "")
  }
  if (missing) {
    exit 1
  }
  print "bind wt_top wt_tb_probe_gate u_tb_probe ("
  print "    .clk(clk_line),"
  print "    .clear_n(" net["count", "RESETN"] "),"
  print "    .count_next(" net["count", "D"] "),"
  print "    .count_held_n(" net["count", "QN"] "),"
  print "    .arm_held_n({" arm "})"
  print ");"
}
