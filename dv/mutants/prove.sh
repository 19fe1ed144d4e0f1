#!/usr/bin/env bash
# Proves mutants equivalent to the RTL with eqy, one config per row in dv/mutants/equivalence
set -euo pipefail
source dv/mutants/lib.sh

table=dv/mutants/mutants.tsv
configs=dv/mutants/equivalence
out=build/equivalence
limit=${EQY_TIMEOUT:-1800}

ids=("$@")
if ((${#ids[@]} == 0)); then
  for config in "$configs"/m*.eqy; do
    [[ -f $config ]] && ids+=("$(basename "$config" .eqy)")
  done
fi
if ((${#ids[@]} == 0)); then
  echo "EQUIV no config in $configs"
  exit 1
fi
if ! command -v eqy > /dev/null; then
  echo "EQUIV eqy is not on PATH, so no proof ran"
  exit 1
fi

status=0
for id in "${ids[@]}"; do
  config=$configs/$id.eqy
  row=$(awk -F '\t' -v id="$id" '$1 == id' "$table")
  if [[ ! -f $config || -z $row ]]; then
    echo "EQUIV $id not proved: it needs both a row in $table and $config"
    status=1
    continue
  fi
  IFS=$'\t' read -r _ file line old new _ <<< "$row"
  dir=$out/$id
  copy=$dir/$(basename "$file")
  rm -rf "$dir"
  mkdir -p "$dir"

  # The gate reads the mutated copy and the gold the file itself
  target=$(mutant_target "$file" "$line" "$old")
  if [[ $target == 0 ]]; then
    echo "EQUIV $id not proved: its line is gone from $file"
    status=1
    continue
  fi
  cp "$file" "$copy"
  mutant_apply "$copy" "$target" "$new"
  if cmp -s "$file" "$copy" || ! grep -q "^read_slang .* $copy " "$config" ||
    ! grep -q "^read_slang .* $file " "$config"; then
    echo "EQUIV $id not proved: the mutant changes nothing or $config does not read $file and $copy"
    status=1
    continue
  fi

  # Only a completed proof of every partition counts
  timeout "$limit" eqy -f -j "${EQY_JOBS:-2}" -d "$dir/work" "$config" > "$dir/eqy.log" 2>&1 || true
  if grep -q 'Successfully proved designs equivalent' "$dir/eqy.log" &&
    grep -q 'DONE (PASS, rc=0)' "$dir/eqy.log"; then
    echo "EQUIV $id proved equivalent: $file:$target, $(grep -c 'Successfully proved equivalence of partition' "$dir/eqy.log") partitions"
  else
    echo "EQUIV $id not proved, see $dir/eqy.log: $(grep -E 'DONE|ERROR|Failed' "$dir/eqy.log" | tail -n 1)"
    status=1
  fi
done
exit $status
