# Lists the flip-flops of a netlist dump whose output is x: one line a register, with its bits.
# Indices are folded, so the lines name registers as the source does.
/^\$scope/ {
  depth++
  scope[depth] = $3
}
/^\$upscope/ {
  depth--
}
/^\$var/ && ($5 == "QN" || $5 == "Q") {
  path = scope[1]
  for (level = 2; level <= depth; level++) {
    path = path "." scope[level]
  }
  sub(/^\\/, "", path)
  flops[$4] = flops[$4] " " path
}
/^\$dumpvars/ {
  reading = 1
  next
}
reading && /^\$end/ {
  reading = 0
  done = 1
}
reading && /^[xX]/ {
  id = substr($0, 2)
  if (id in flops) {
    count = split(flops[id], paths, " ")
    for (index_ = 1; index_ <= count; index_++) {
      name = paths[index_]
      sub(/\$_[A-Z0-9_]+_?$/, "", name)
      gsub(/\\/, "", name)
      gsub(/\[[0-9]+\]/, "[]", name)
      bits[name]++
      total++
    }
  }
}
END {
  if (!done) {
    print "no dump of the initial values found"
    exit 1
  }
  for (name in bits) {
    printf "%8d %s\n", bits[name], name
  }
  printf "%8d flip-flop bits unknown in all\n", total
}
