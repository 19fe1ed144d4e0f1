#!/usr/bin/env bash
# Merges the coverage data of the last make test and checks it against the coverage targets
set -euo pipefail

runs=build/test/runs
out=build/coverage
known=dv/tests/known_issues.list
aim=90
mkdir -p "$out"

shopt -s nullglob
data=("$runs"/*.dat)
if ((${#data[@]} == 0)); then
  echo "COVERAGE no coverage data in $runs, run make test first"
  exit 1
fi
verilator_coverage --write "$out/merged.dat" "${data[@]}"

# Shipped RTL only. The bound checkers and the macro models are not part of the product.
rtl_records() {
  awk '
    /^SF:/ { keep = ($0 ~ /^SF:rtl\//) && ($0 !~ /^SF:rtl\/(sva|lib\/sim)\//) }
    keep' "$1"
}

status=0
for type in line branch; do
  verilator_coverage --filter-type "$type" --write-info "$out/$type.info" "$out/merged.dat"
  rtl_records "$out/$type.info" > "$out/$type.rtl.info"
  if [[ $type == line ]]; then
    counts=$(awk -F '[:,]' '/^DA:/ { total++; if ($3 > 0) hit++ } END { print hit + 0, total + 0 }' \
      "$out/$type.rtl.info")
  else
    counts=$(awk -F '[:,]' '/^BRDA:/ { total++; if ($5 > 0) hit++ } END { print hit + 0, total + 0 }' \
      "$out/$type.rtl.info")
  fi
  read -r hit total <<< "$counts"
  if ((total == 0)); then
    echo "COVERAGE no $type points in the RTL"
    status=1
    continue
  fi
  percent=$(awk -v hit="$hit" -v total="$total" 'BEGIN { printf "%.1f", 100 * hit / total }')
  if ((hit * 100 >= total * aim)); then
    echo "COVERAGE $type $percent% ($hit of $total), target $aim% met"
  else
    echo "COVERAGE $type $percent% ($hit of $total), below the target of $aim%"
    status=1
  fi
done

# Only the top-level testbench holds every RTL module, so data without it covers part of the RTL
if ! grep -qx 'SF:dv/tb/tb_top.sv' "$out/line.info"; then
  echo "COVERAGE no data of the top-level testbench, so the figures cover only part of the RTL"
  status=1
fi

# Cover points are the cover properties of the bound checkers, one per checker instance. A
# missed point fails unless its checker.point is listed as a known issue, and a listed point
# fails when every instance hits it or when the design or the data has none.
[[ -f $known ]] || known=/dev/null
awk -v known_file="$known" -v listing="$out/cover_points.txt" '
  BEGIN {
    while ((getline line < known_file) > 0) {
      if (line !~ /^cover /) continue
      if (line !~ /^cover [A-Za-z0-9_]+\.[A-Za-z0-9_]+ +[^ ]/) {
        print "COVERAGE unparsed entry in " known_file ": " line
        bad = 1
        continue
      }
      split(line, field, " ")
      listed[field[2]] = 1
    }
  }
  /^C \047/ {
    count = $0
    sub(/.* /, "", count)
    record = substr($0, 4, length($0) - 5 - length(count))
    type = file = page = name = path = ""
    fields = split(record, pairs, "\001")
    for (i = 1; i <= fields; i++) {
      split(pairs[i], pair, "\002")
      if (pair[1] == "t") type = pair[2]
      else if (pair[1] == "f") file = pair[2]
      else if (pair[1] == "page") page = pair[2]
      else if (pair[1] == "o") name = pair[2]
      else if (pair[1] == "h") path = pair[2]
    }
    if (type != "user" || file !~ /^rtl\/sva\//) next
    checker = page
    sub(/^v_user\//, "", checker)
    point = checker "." name
    total++
    instances[point]++
    print (count > 0 ? "hit    " : "missed ") count "\t" point "\t" path > listing
    if (count > 0) { hit++; hits[point]++; next }
    if (point in listed) excused = excused "COVERAGE missed as listed: " path "\n"
    else missed = missed "COVERAGE missed: " path "\n"
  }
  END {
    if (total == 0) { print "COVERAGE no cover points in the data"; exit 1 }
    printf "COVERAGE cover points %d of %d hit\n", hit, total
    printf "%s%s", missed, excused
    for (point in listed) {
      if (!(point in instances)) {
        print "COVERAGE listed point " point " is not in the data"
        bad = 1
      } else if (hits[point] == instances[point]) {
        print "COVERAGE listed point " point " is hit in every instance, remove its entry"
        bad = 1
      }
    }
    exit (missed != "" || bad)
  }' "$out/merged.dat" || status=1

# A listed point must still be declared in its checker
while read -r _ point _; do
  checker=${point%%.*} name=${point#*.}
  if ! grep -qE "^\s*$name\s*:" "rtl/sva/$checker.sv" 2> /dev/null; then
    echo "COVERAGE listed point $point is not in rtl/sva/$checker.sv"
    status=1
  fi
done < <(grep -E '^cover [A-Za-z0-9_]+\.[A-Za-z0-9_]+ ' "$known" || true)

echo "COVERAGE per-file data: $out/line.rtl.info, $out/branch.rtl.info, $out/cover_points.txt"
exit $status
