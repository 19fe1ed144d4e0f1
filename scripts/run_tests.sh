#!/usr/bin/env bash
# Runs the built testbenches in parallel and counts their RESULT lines
set -euo pipefail

out=build/test
report=${TEST_REPORT:-$out}
list=${TEST_LIST:-dv/tests/tests.list}
skip=${TEST_SKIP:-}
runs=$report/runs
limit=${TEST_TIMEOUT:-300}

# One run: id, expected name or "-", testbench stamp, binary, plusargs
if [[ ${1:-} == --one ]]; then
  id=$2 name=$3 stamp=$4 binary=$5
  shift 5
  log=$runs/$id.log
  fallback=$name
  [[ $fallback == - ]] && fallback=$id

  if [[ ! -f $stamp ]]; then
    echo "RESULT $fallback FAIL build error" > "$runs/$id.result"
    echo build > "$runs/$id.status"
    cat "$runs/$id.result"
    exit 0
  fi

  # Verilator takes a seed of zero as a request for a random one
  seed=1
  for arg in "$@"; do
    [[ $arg == +seed=* && ${arg#+seed=} != 0 ]] && seed=${arg#+seed=}
  done

  # Wall and CPU seconds of the run
  status=0
  TIMEFORMAT='%R %U %S'
  { time timeout --kill-after=10 "$limit" "$binary" "$@" +verilator+rand+reset+2 \
    "+verilator+seed+$seed" "+verilator+coverage+file+$runs/$id.dat" > "$log" 2>&1; } \
    2> "$runs/$id.clock" || status=$?
  read -r wall user kernel < "$runs/$id.clock"
  awk -v id="$id" -v wall="$wall" -v user="$user" -v kernel="$kernel" \
    'BEGIN { printf "%s %.0f %.0f\n", id, wall, user + kernel }' > "$runs/$id.time"

  # Verilator ends a run with %Error or %Fatal on a failed assertion or $fatal. A test may add
  # results for figures of its own under its name (raster_trace.stall). A test that fails in
  # more than one way gets every reason behind a count ("2 failures: ..."), which no known issue
  # excuses.
  awk -v name="$name" -v fallback="$fallback" -v status="$status" '
    /^RESULT / {
      if ($0 ~ /^RESULT [^ ]+ PASS$/ || $0 ~ /^RESULT [^ ]+ FAIL( .*)?$/) {
        verdict = $3
        reason = $0
        sub(/^RESULT [^ ]+ FAIL ?/, "", reason)
        if (verdict == "FAIL" && reason == "") reason = "no reason given"
        if (name != "-" && $2 != name && index($2, name ".") != 1) {
          add(name, "FAIL", "result for another test: " $0)
        } else {
          add($2, verdict, reason)
        }
      } else {
        add(fallback, "FAIL", "unparsed line: " $0)
      }
      next
    }
    /^(\[[^]]*\] )?%(Error|Fatal)/ && error == "" { error = $0 }
    function add(test, verdict, reason) {
      if (!(test in seen)) { seen[test] = 1; order[++count] = test; fails[test] = 0 }
      if (verdict == "FAIL") why[test] = (fails[test]++ == 0) ? reason : why[test] "; " reason
    }
    END {
      if (status == 124 || status == 137) add(fallback, "FAIL", "wall-clock time-out")
      else if (error != "") add(fallback, "FAIL", error)
      else if (status != 0) add(fallback, "FAIL", "exit status " status)
      if (name != "-" && !(name in seen)) add(name, "FAIL", "no RESULT line for " name)
      if (count == 0) add(fallback, "FAIL", "no RESULT line")
      for (i = 1; i <= count; i++) {
        test = order[i]
        if (fails[test] == 0) print "RESULT " test " PASS"
        else if (fails[test] == 1) print "RESULT " test " FAIL " why[test]
        else print "RESULT " test " FAIL " fails[test] " failures: " why[test]
      }
    }' "$log" > "$runs/$id.result"

  if ((status == 124 || status == 137)); then
    echo timeout > "$runs/$id.status"
  elif grep -q ' FAIL' "$runs/$id.result"; then
    echo fail > "$runs/$id.status"
  else
    echo pass > "$runs/$id.status"
  fi
  grep '^MEASURE ' "$log" | sed "s|^|$id\t|" > "$runs/$id.measure" || true
  cat "$runs/$id.result"
  exit 0
fi

mkdir -p "$runs"
selected=" $* "
plan=$report/plan.txt
: > "$plan"

# Unit testbenches run once each
for dir in dv/unit/*/; do
  [[ -d $dir ]] || continue
  unit=$(basename "$dir")
  compgen -G "$dir*.sv" > /dev/null || continue
  id=tb_$unit
  if [[ $selected == "  " || $selected == *" $id "* ]]; then
    echo "$id - $out/unit/$unit/built $out/unit/$unit/obj/Vtb_$unit +seed=1" >> "$plan"
  fi
done
for id in "$@"; do
  if [[ $id == tb_* && ! -d dv/unit/${id#tb_} ]]; then
    echo "RESULT $id FAIL no testbench in dv/unit/${id#tb_}" > "$runs/$id.result"
  fi
done

# Top-level tests, one run per line of the list
want_top=yes
if [[ $selected != "  " ]]; then
  want_top=no
  for test in "$@"; do [[ $test == tb_* ]] || want_top=yes; done
fi
if [[ $want_top == yes ]] && compgen -G "dv/tb/*.sv" > /dev/null; then
  if [[ -n $skip && ! -f $skip ]]; then
    echo "RESULT $(basename "$skip") FAIL $skip is missing" > "$runs/skip.list.result"
    skip=
  fi
  if [[ ! -f $list ]]; then
    echo "RESULT tests.list FAIL $list is missing" > "$runs/tests.list.result"
  else
    awk -v selected="$selected" -v out="$out" -v skip_file="$skip" '
      BEGIN {
        while (skip_file != "" && (getline line < skip_file) > 0) {
          if (line ~ /^[[:space:]]*(#|$)/) continue
          name = line
          sub(/[[:space:]].*/, "", name)
          reason = substr(line, length(name) + 1)
          sub(/^[[:space:]]+/, "", reason)
          if (reason == "") print "unparsed skip without a reason: " name
          else skipped[name] = reason
        }
      }
      /^[[:space:]]*(#|$)/ { next }
      NF < 2 || $2 !~ /^[0-9]+$/ { print "unparsed " $0; next }
      {
        plusargs = ""
        for (i = 3; i <= NF; i++) {
          if ($i !~ /^\+[^ ]+$/) { print "unparsed " $0; next }
          plusargs = plusargs " " $i
        }
      }
      selected == "  " || index(selected, " " $1 " ") || index(selected, " " $1 ":" $2 " ") ||
        index(selected, " " $1 "_gated ") {
        found[$1] = 1
        found[$1 ":" $2] = 1
        if ($1 in skipped) print "skipped " $1 ":" $2, skipped[$1]
        else print $1 ":" $2, $1, out "/top/built", out "/top/obj/Vtb_top", "+test=" $1, "+seed=" $2 plusargs
      }
      END {
        count = split(selected, names, " ")
        for (i = 1; i <= count; i++)
          if (names[i] !~ /^tb_/ && !(names[i] in found)) print "missing " names[i]
      }' "$list" >> "$plan"
  fi
fi
# Tests of the skip list are reported with its reason and counted neither way
while read -r _ id reason; do
  echo "RESULT ${id%%:*} SKIP $reason" > "$runs/$id.result"
  echo skip > "$runs/$id.status"
done < <(grep '^skipped ' "$plan" || true)
sed -i '/^skipped /d' "$plan"
while read -r _ name; do
  echo "RESULT ${name%%:*} FAIL $name is not in $list" > "$runs/$name.result"
done < <(grep '^missing ' "$plan" || true)
sed -i '/^missing /d' "$plan"
if grep -q '^unparsed ' "$plan"; then
  grep '^unparsed ' "$plan" | sed 's/^unparsed /RESULT tests.list FAIL unparsed line: /' \
    > "$runs/tests.list.result"
  sed -i '/^unparsed /d' "$plan"
fi

# Runs, the long ones first so that none of them starts near the end
long=dv/tests/long_runs.list
[[ -f $long ]] || long=/dev/null
awk -v long="$long" '
  BEGIN {
    while ((getline line < long) > 0)
      if (line !~ /^[[:space:]]*(#|$)/ && split(line, field) > 0) rank[field[1]] = ++count
  }
  { name = $1; sub(/:.*/, "", name); print (name in rank ? rank[name] : count + 1) "\t" $0 }' \
  "$plan" | sort -t $'\t' -k 1,1n -s | cut -f 2- > "$plan.sorted"
mv "$plan.sorted" "$plan"
start=$SECONDS
xargs -r -P "${JOBS:-$(nproc)}" -L 1 bash "$0" --one < "$plan"
seconds=$((SECONDS - start))

# A gated run must show exactly the port signature of its ungated run
for result in "$runs"/*_gated:*.result; do
  [[ -f $result ]] || continue
  id=$(basename "$result" .result)
  name=${id%%:*}
  base=${name%_gated}:${id#*:}
  gated=$(sed -n 's/^SIGNATURE //p' "$runs/$id.log" 2> /dev/null || true)
  ungated=$(sed -n 's/^SIGNATURE //p' "$runs/$base.log" 2> /dev/null || true)
  if [[ -z $gated || -z $ungated ]]; then
    echo "RESULT $name FAIL signature missing from $id or $base" > "$result"
  elif [[ $gated != "$ungated" ]]; then
    echo "RESULT $name FAIL signature $gated differs from $ungated of $base" > "$result"
  fi
done

# Summary
cat "$runs"/*.result > "$report/results.txt" 2> /dev/null || : > "$report/results.txt"
cat "$runs"/*.measure > "$report/measurements.txt" 2> /dev/null || : > "$report/measurements.txt"
# A known issue names a test, its seed and the FAIL reason it excuses, which may hold * for any
# text. It never excuses a run that could not finish, another seed or another reason. A case of
# a unit testbench is named after the testbench (tb_fault.fault_disabled), with seed 1.
known=dv/tests/known_issues.list
[[ -f $known ]] || known=/dev/null
unrun='^(build error|wall-clock time-out|exit status|no RESULT line|unparsed line'
unrun="$unrun|result for another test|.* is not in |[0-9]+ failures: )"
: > "$report/known.txt"
mapfile -t results < <(compgen -G "$runs/*.result" || echo /dev/null)
units=$(for dir in dv/unit/*/; do [[ -d $dir ]] && printf 'tb_%s ' "$(basename "$dir")"; done)
awk -v known_file="$known" -v suite=dv/tests/tests.list -v units=" $units" \
  -v counts="$report/counts.txt" -v excused="$report/known.txt" -v unrun="$unrun" '
  function glob(text, pattern, parts, n, i, at, position, tail) {
    n = split(pattern, parts, "*")
    if (n == 1) return text == pattern
    if (substr(text, 1, length(parts[1])) != parts[1]) return 0
    position = length(parts[1]) + 1
    for (i = 2; i < n; i++) {
      at = index(substr(text, position), parts[i])
      if (at == 0) return 0
      position += at - 1 + length(parts[i])
    }
    tail = length(text) - length(parts[n]) + 1
    return tail >= position && substr(text, tail) == parts[n]
  }
  function bad(message) { failed++; failures = failures "  " known_file ": " message "\n" }
  BEGIN {
    while ((getline line < suite) > 0) {
      if (line ~ /^[[:space:]]*(#|$)/ || split(line, field, " ") < 2) continue
      in_suite[field[1] " " field[2]] = 1
    }
    while ((getline line < known_file) > 0) {
      if (line ~ /^[[:space:]]*(#|$)/ || line ~ /^cover /) continue
      if (line !~ /^[^ ]+ [0-9]+ "[^"*][^"]*" +[^ ]/) {
        bad("unparsed entry, not honoured: " line)
        continue
      }
      split(line, field, " ")
      run = field[1] " " field[2]
      test = field[1]
      sub(/\..*/, "", test)
      if (!(test " " field[2] in in_suite) && !(index(units, " " test " ") && field[2] == 1)) {
        bad("entry for a run that is not in " suite ": " field[1] " " field[2])
        continue
      }
      text = substr(line, index(line, "\"") + 1)
      entries[run] = entries[run] SUBSEP substr(text, 1, index(text, "\"") - 1)
    }
  }
  FNR == 1 {
    id = FILENAME
    sub(/.*\//, "", id)
    sub(/\.result$/, "", id)
    seed = id ~ /:/ ? substr(id, index(id, ":") + 1) : (id ~ /^tb_/ ? 1 : "-")
  }
  {
    run = (seed == 1 && id ~ /^tb_/ && $2 != id ? id "." $2 : $2) " " seed
    reason = $0
    sub(/^RESULT [^ ]+ [^ ]+ ?/, "", reason)
  }
  $3 == "SKIP" { skipped++; skips = skips "  " $0 "\n"; next }
  $3 == "PASS" && run in entries { known_passed = known_passed "  " id "  " $0 "\n" }
  $3 == "PASS" { passed++; next }
  run in entries && reason !~ unrun {
    count = split(substr(entries[run], 2), texts, SUBSEP)
    for (i = 1; i <= count; i++) {
      if (glob(reason, texts[i])) {
        known_failed = known_failed "  " id "  " $0 "\n"
        print id, $2 > excused
        next
      }
    }
  }
  { failed++; failures = failures "  " id "  " $0 "\n" }
  END {
    if (failures != "") printf "Failures:\n%s", failures
    if (known_failed != "") printf "Known issues, failing as listed, not counted:\n%s", known_failed
    if (known_passed != "") printf "Known issues, now passing:\n%s", known_passed
    if (skips != "") printf "Skipped, not counted:\n%s", skips
    print passed + 0, failed + 0, skipped + 0 > counts
  }' "${results[@]}"

cat "$runs"/*.time 2> /dev/null | sort -k 2,2nr > "$report/times.txt" || true
echo "The runs took $seconds s"
if [[ -s $report/times.txt ]]; then
  echo "Slowest runs, wall and CPU seconds ($report/times.txt):"
  head -n 12 "$report/times.txt" | awk '{ printf "  %-28s %6d %6d\n", $1, $2, $3 }'
fi

if [[ -s $report/measurements.txt ]]; then
  echo "Measurements ($report/measurements.txt):"
  sed 's/^/  /' "$report/measurements.txt"
fi

read -r passed failed skipped < "$report/counts.txt"
total=$(wc -l < "$report/results.txt")
if ((total == skipped)); then
  echo "No test ran"
fi
echo "$passed passed, $failed failed$( ((skipped == 0)) || echo ", $skipped skipped")"
((failed == 0 && total > skipped))
