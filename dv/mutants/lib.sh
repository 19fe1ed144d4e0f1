# Finding and applying one mutant row, shared by run.sh and prove.sh

# The line of a row's old text in a file: the row's own line if the text is still there,
# else the only line that holds the text, else 0
mutant_target() {
  local file=$1 line=$2 old=$3
  awk -v want="$old" -v line="$line" '
    { text = $0; sub(/^[ \t]+/, "", text) }
    text == want { hits[++count] = NR; if (NR == line) exact = NR }
    END { if (exact) print exact; else if (count == 1) print hits[1]; else print 0 }' "$file"
}

# Replaces one line by the new text, keeping its indentation
mutant_apply() {
  local file=$1 target=$2 new=$3
  MUTANT_NEW=$new awk -v target="$target" '
    NR == target { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["MUTANT_NEW"] }
    { print }' "$file" > "$file.mutant"
  mv "$file.mutant" "$file"
}
