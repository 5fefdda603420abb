#!/usr/bin/env bash
# Proves the rows of the mutant table whose note begins with "equivalent", each on its own
# copy of rtl/, with the proof script dv/mutants/<id>.ys.
# Usage: dv/mutants/equiv.sh TABLE OUTDIR
# Writes OUTDIR/results.txt with one line per row: PROVED, UNPROVED, LINE-GONE or NO-PROOF.
set -u
cd "$(dirname "$0")/../.."
table=$1
out=$2
mkdir -p "$out"
: >"$out/results.txt"

while IFS=$'\t' read -r id file line old new; do
  dir="$out/$id"
  start=$SECONDS
  rm -rf "$dir"
  mkdir -p "$dir"

  # Fault on the copy
  if [ ! -f "dv/mutants/$id.ys" ]; then
    result=NO-PROOF
  elif [ "$(sed -n "${line}p" "$file")" != "$old" ]; then
    result=LINE-GONE
  else
    cp -r rtl "$dir/rtl"
    NEW_TEXT=$new awk -v n="$line" 'NR == n { print ENVIRON["NEW_TEXT"]; next } { print }' \
      "$file" >"$dir/$file"
    sed -e "s#@GOLD@#$PWD/rtl#g" -e "s#@GATE@#$PWD/$dir/rtl#g" "dv/mutants/$id.ys" >"$dir/proof.ys"

    # Proof
    if yosys -q -l "$dir/proof.log" "$dir/proof.ys" >"$dir/yosys.out" 2>&1 &&
      grep -q 'Equivalence successfully proven' "$dir/proof.log"; then
      result=PROVED
    else
      result=UNPROVED
    fi
    rm -rf "$dir/rtl"
  fi
  printf '%s %s %s:%s %ss\n' "$result" "$id" "$file" "$line" $((SECONDS - start)) |
    tee -a "$out/results.txt"
done < <(awk -F'\t' '!/^#/ && $1 != "id" && $9 ~ /^equivalent/ { print $1 "\t" $3 "\t" $4 "\t" $14 "\t" $15 }' "$table")
