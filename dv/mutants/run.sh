#!/usr/bin/env bash
# Applies each mutant of the table to its own copy and runs its catching test there
set -euo pipefail
source dv/mutants/lib.sh

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.txt
known=dv/mutants/known_survivors.txt
proofs=dv/mutants/equivalence
out=build/mutants
parallel=${MUTANT_PARALLEL:-4}
all_jobs=${JOBS:-$(nproc)}
jobs=$(((all_jobs + parallel - 1) / parallel))

# The copies share one compiler cache, so that a mutant's build compiles again only the
# files that its changed line reaches. Paths are hashed relative to the copies.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$PWD/$out/ccache CCACHE_BASEDIR=$PWD/$out \
    CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

# A copy of the sources, without builds or history
copy() {
  rm -rf "$1"
  mkdir -p "$1"
  tar --exclude=./build --exclude=./.git -cf - . | tar -C "$1" -xf -
}

# The state of one test after make test in a copy: fail, build, timeout, pass or missing.
# A test named without a seed runs every seed of the list, and one failing seed is enough.
test_state() {
  local dir=$1 test=$2 states
  states=$(cat "$dir/build/test/runs/$test.status" "$dir/build/test/runs/$test":*.status 2> /dev/null || true)
  for state in fail build timeout pass; do
    if grep -qx "$state" <<< "$states"; then
      echo "$state"
      return
    fi
  done
  echo missing
}

# One row, run in the background by the loop below
if [[ ${1:-} == --row ]]; then
  IFS=$'\t' read -r id file line old new test <<< "$2"
  dir=$out/$id
  start=$SECONDS
  copy "$dir"

  # The line is found by its text if edits have moved it
  target=$(mutant_target "$dir/$file" "$line" "$old")
  baseline=$(cat "$out/base/$test.baseline")
  if [[ $target == 0 ]]; then
    verdict="line gone"
  elif [[ $baseline != pass ]]; then
    verdict="not run, $test gives $baseline without the mutant"
  else
    mutant_apply "$dir/$file" "$target" "$new"
    make -C "$dir" test TESTS="$test" JOBS="$jobs" COVERAGE=0 > "$dir/test.log" 2>&1 || true
    case $(test_state "$dir" "$test") in
      fail) verdict=killed ;;
      pass) verdict=survived ;;
      timeout) verdict="wall-clock time-out, not a kill" ;;
      build) verdict="build error, not a kill" ;;
      *) verdict="no result, not a kill" ;;
    esac
  fi

  # A survivor with an equivalence config must be proved equivalent to count as such
  if [[ $verdict == survived && -f $proofs/$id.eqy ]]; then
    if bash dv/mutants/prove.sh "$id" > "$dir.proof" 2>&1; then
      verdict="equivalent, proved by eqy"
    else
      sed 's/^/  /' "$dir.proof" >&2
    fi
  fi
  if [[ $verdict == survived ]] && grep -q "^$id " "$waivers" 2> /dev/null; then
    verdict="waived, $(grep "^$id " "$waivers" | cut -d ' ' -f 2-)"
  elif [[ $verdict == survived ]] && grep -q "^$id " "$known" 2> /dev/null; then
    verdict="known survivor, $(grep "^$id " "$known" | cut -d ' ' -f 2-)"
  fi
  printf '%s\t%s:%s\t%s\t%s\t%d s\n' "$id" "$file" "$target" "$test" "$verdict" \
    $((SECONDS - start)) | tee "$dir.verdict"
  exit 0
fi

[[ -f $table ]] || { echo "MUTANT $table is missing"; exit 1; }
rows=$(awk -F '\t' '$1 ~ /^m[0-9]+$/' "$table")

# The CI share is the rows of the units listed in ci_units.txt
if [[ ${1:-} == --ci ]]; then
  units=$(grep -v '^[[:space:]]*#' dv/mutants/ci_units.txt 2> /dev/null | tr -s ' \n' ' ' || true)
  if [[ -z ${units// /} ]]; then
    echo "MUTANT no unit is listed in dv/mutants/ci_units.txt, so no mutant runs in CI"
    exit 0
  fi
  rows=$(awk -F '\t' -v units=" $units " \
    '{ split($2, part, "/"); if (index(units, " " part[2] " ")) print }' <<< "$rows")
fi

# Rows named by their ids, for a rerun of a few
if [[ ${1:-} =~ ^m[0-9]+$ ]]; then
  rows=$(awk -F '\t' -v ids=" $* " 'index(ids, " " $1 " ")' <<< "$rows")
fi
if [[ -z $rows ]]; then
  echo "MUTANT no row of $table was selected"
  exit 1
fi
if (($(cat "$waivers" 2> /dev/null | grep -c '^m[0-9]' || true) > 2)); then
  echo "MUTANT $waivers waives more than two mutants"
  exit 1
fi

# Every catching test must pass on the unmutated copy first. The baselines build and
# run together, and their builds fill the cache for the copies.
rm -rf "$out"
copy "$out/base"
tests=$(cut -f 6 <<< "$rows" | sort -u | paste -sd ' ')
start=$SECONDS
make -C "$out/base" test TESTS="$tests" JOBS="$all_jobs" COVERAGE=0 > "$out/base/test.log" 2>&1 || true
for test in $tests; do
  test_state "$out/base" "$test" > "$out/base/$test.baseline"
  echo "MUTANT baseline $test: $(cat "$out/base/$test.baseline")"
done
echo "MUTANT baselines took $((SECONDS - start)) s"

xargs -d '\n' -P "$parallel" -n 1 bash "$0" --row <<< "$rows" > /dev/null
cat "$out"/m*.verdict > "$out/report.txt" 2> /dev/null || true
sort "$out/report.txt"
if (($(wc -l < "$out/report.txt") != $(wc -l <<< "$rows"))); then
  echo "MUTANT some rows gave no verdict"
  exit 1
fi

killed=$(awk -F '\t' '$4 == "killed"' "$out/report.txt" | wc -l)
survived=$(awk -F '\t' '$4 == "survived"' "$out/report.txt" | wc -l)
waived=$(awk -F '\t' '$4 ~ /^waived/' "$out/report.txt" | wc -l)
listed=$(awk -F '\t' '$4 ~ /^known survivor/' "$out/report.txt" | wc -l)
equivalent=$(awk -F '\t' '$4 ~ /^equivalent/' "$out/report.txt" | wc -l)
other=$(awk -F '\t' '$4 != "killed" && $4 != "survived" &&
  $4 !~ /^(waived|known survivor|equivalent)/' "$out/report.txt" | wc -l)
echo "MUTANT $killed killed, $equivalent proved equivalent, $survived survived," \
  "$listed known survivors, $waived waived, $other neither killed nor survived"
((survived == 0 && other == 0))
