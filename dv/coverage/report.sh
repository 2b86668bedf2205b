#!/usr/bin/env bash
set -euo pipefail

if [ $# -lt 1 ]; then
  echo "usage: $0 COVERAGE_DIR [MINIMUM_PERCENT]" >&2
  exit 2
fi
root=$(cd "$(dirname "$0")/../.." && pwd)
dir=$(cd "$1" && pwd)
minimum=${2:-90}
cd "$root"

shopt -s nullglob
inputs=("$dir"/data/*.dat)
if [ ${#inputs[@]} -eq 0 ]; then
  echo "FAIL coverage: no data in $dir/data"
  exit 1
fi

# MERGE
verilator_coverage --write "$dir/merged.dat" "${inputs[@]}"
verilator_coverage --write-info "$dir/merged.info" "$dir/merged.dat"
rm -rf "$dir/annotated"
verilator_coverage --annotate "$dir/annotated" --annotate-points "$dir/merged.dat" > /dev/null
rm -f "$dir/uncovered.txt"

# ASSERTION SECTIONS
# Each design file ends with its assertions and the checker state they read. Points from the
# ASSERTIONS comment down are left out.
for file in rtl/wt_*.sv; do
  echo "$file $(grep -n '^ *// ASSERTIONS' "$file" | head -1 | cut -d: -f1)"
done > "$dir/sections.txt"

# EXCLUSIONS
# Lines move when the design is edited, so the first excluded line must still start with the
# text the entry gives.
stale=0
: > "$dir/excluded.txt"
echo "excluded ranges (dv/coverage/exclusions.txt):" > "$dir/excluded.log"
while read -r file range expected; do
  first=$(sed -n "${range%%-*}p" "$file" 2>/dev/null | sed -E 's/^ +//')
  if [ -n "$expected" ] && [[ "$first" == "$expected"* ]]; then
    echo "  $file:$range: $first" >> "$dir/excluded.log"
    echo "$file ${range%%-*} ${range##*-}" >> "$dir/excluded.txt"
  else
    echo "  $file:$range: out of date, line ${range%%-*} reads '$first', not '$expected'" >> "$dir/excluded.log"
    stale=1
  fi
done < <(grep -Ev '^[[:space:]]*(#|$)' dv/coverage/exclusions.txt)

# LINES AND BRANCHES
# Lines are the DA records of the info file. Branches come from the merged data, because the
# info file lists a branch only on a line that holds two or more points. A branch is one arm of
# an if, else if, else, case item or ?: and counts once for all instances of its module.
awk -v info="$dir/merged.info" -v sections="$dir/sections.txt" -v excluded="$dir/excluded.txt" -v minimum="$minimum" \
  -v uncovered="$dir/uncovered.txt" '
  function design(path) {
    if (path !~ /(^|\/)rtl\/wt_[A-Za-z0-9_]+\.sv$/) return ""
    sub(/^.*\/rtl\//, "rtl/", path)
    return path
  }
  function checker(file, line) { return (file in assertions) && assertions[file] != "" && line + 0 >= assertions[file] + 0 }
  function waived(file, line,    i) {
    for (i = 1; i <= count_ranges; i++)
      if (range_file[i] == file && line + 0 >= range_low[i] && line + 0 <= range_high[i]) return 1
    return 0
  }
  function percent(hit, total) { return total ? sprintf("%5.1f%%", 100 * hit / total) : "    -" }
  BEGIN {
    while ((getline text < sections) > 0) {
      split(text, field, " ")
      assertions[field[1]] = field[2]
    }
    while ((getline text < excluded) > 0) {
      split(text, field, " ")
      count_ranges++
      range_file[count_ranges] = field[1]; range_low[count_ranges] = field[2] + 0; range_high[count_ranges] = field[3] + 0
    }
    while ((getline text < info) > 0) {
      if (text ~ /^SF:/) file = design(substr(text, 4))
      else if (file != "" && text ~ /^DA:/) {
        split(substr(text, 4), field, ",")
        files[file] = 1
        if (checker(file, field[1])) { checker_lines[file SUBSEP field[1]] = 1; continue }
        if (waived(file, field[1])) { waived_lines[file SUBSEP field[1]] = 1; continue }
        key = file SUBSEP field[1]
        if (!(key in line_count)) line_count[key] = 0
        if (field[2] + 0 > line_count[key]) line_count[key] = field[2] + 0
      }
    }
    arms["if"]; arms["elsif"]; arms["else"]; arms["case"]; arms["cond_then"]; arms["cond_else"]
  }
  /^C \047/ {
    count = $NF
    key = substr($0, 4, length($0) - length(count) - 5)
    n = split(key, parts, "\001")
    delete point
    for (i = 1; i <= n; i++) {
      cut = index(parts[i], "\002")
      if (cut) point[substr(parts[i], 1, cut - 1)] = substr(parts[i], cut + 1)
    }
    file = design(point["f"])
    if (file == "" || !(point["o"] in arms)) next
    arm = file SUBSEP point["l"] SUBSEP point["n"] SUBSEP point["o"]
    if (checker(file, point["l"])) { checker_arms[arm] = 1; next }
    if (waived(file, point["l"])) { waived_arms[arm] = 1; next }
    branch_count[arm] += count
  }
  END {
    for (key in line_count) {
      split(key, part, SUBSEP)
      line_total[part[1]]++
      if (line_count[key] > 0) line_hit[part[1]]++
      else print part[1] ":" part[2] ": line" > uncovered
    }
    for (arm in branch_count) {
      split(arm, part, SUBSEP)
      branch_total[part[1]]++
      if (branch_count[arm] > 0) branch_hit[part[1]]++
      else print part[1] ":" part[2] ": " part[4] " arm not taken" > uncovered
    }
    for (key in checker_lines) left_lines++
    for (arm in checker_arms) left_arms++
    for (key in waived_lines) excluded_lines++
    for (arm in waived_arms) excluded_arms++
    printf "%-26s %15s %8s %15s %8s\n", "file", "lines", "", "branches", ""
    count_files = 0
    for (file in files) names[++count_files] = file
    for (i = 2; i <= count_files; i++)
      for (j = i; j > 1 && names[j - 1] > names[j]; j--) { swap = names[j]; names[j] = names[j - 1]; names[j - 1] = swap }
    for (i = 1; i <= count_files; i++) {
      file = names[i]
      printf "%-26s %7d / %5d %8s %7d / %5d %8s\n", substr(file, 5), line_hit[file], line_total[file],
        percent(line_hit[file], line_total[file]), branch_hit[file], branch_total[file],
        percent(branch_hit[file], branch_total[file])
      all_line_hit += line_hit[file]; all_line_total += line_total[file]
      all_branch_hit += branch_hit[file]; all_branch_total += branch_total[file]
    }
    printf "\n%-26s %15s %8s %15s %8s\n", "unit", "lines", "", "branches", ""
    for (i = 1; i <= count_files; i++) {
      unit = names[i]
      sub(/^rtl\/wt_/, "", unit)
      sub(/_.*$/, "", unit)
      sub(/\.sv$/, "", unit)
      if (!(unit in unit_seen)) { unit_seen[unit] = 1; units[++count_units] = unit }
      unit_line_hit[unit] += line_hit[names[i]]; unit_line_total[unit] += line_total[names[i]]
      unit_branch_hit[unit] += branch_hit[names[i]]; unit_branch_total[unit] += branch_total[names[i]]
    }
    for (i = 1; i <= count_units; i++) {
      unit = units[i]
      printf "%-26s %7d / %5d %8s %7d / %5d %8s\n", unit, unit_line_hit[unit], unit_line_total[unit],
        percent(unit_line_hit[unit], unit_line_total[unit]), unit_branch_hit[unit], unit_branch_total[unit],
        percent(unit_branch_hit[unit], unit_branch_total[unit])
    }
    printf "%-26s %7d / %5d %8s %7d / %5d %8s\n", "overall", all_line_hit, all_line_total,
      percent(all_line_hit, all_line_total), all_branch_hit, all_branch_total,
      percent(all_branch_hit, all_branch_total)
    printf "left out as assertion code: %d lines, %d branches\n", left_lines, left_arms
    printf "left out by the exclusions: %d lines, %d branches\n", excluded_lines, excluded_arms
    missing = ""
    for (file in assertions) if (!(file in files)) missing = missing " " substr(file, 5)
    if (missing != "") print "design files without coverage points:" missing
    passed = all_line_total && all_branch_total && 100 * all_line_hit >= minimum * all_line_total \
      && 100 * all_branch_hit >= minimum * all_branch_total
    exit passed ? 0 : 3
  }
' "$dir/merged.dat" && status=0 || status=$?
if [ -f "$dir/uncovered.txt" ]; then
  sort -t: -k1,1 -k2,2n -o "$dir/uncovered.txt" "$dir/uncovered.txt"
fi

cat "$dir/excluded.log"
echo "inputs: ${#inputs[@]} data files; uncovered lines and arms in $dir/uncovered.txt, annotated sources in $dir/annotated"
if [ "$stale" -ne 0 ]; then
  echo "FAIL coverage: an exclusion no longer matches its design file"
  exit 1
elif [ "$status" -eq 3 ]; then
  echo "FAIL coverage: under ${minimum}% of lines or branches"
  exit 1
elif [ "$status" -ne 0 ]; then
  echo "FAIL coverage: report error $status"
  exit 1
fi
echo "PASS coverage: at least ${minimum}% of lines and branches"
