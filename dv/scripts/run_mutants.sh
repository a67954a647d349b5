#!/usr/bin/env bash
# Apply each row of dv/mutants.tsv to a copy of the tree and run its test
set -uo pipefail
table=dv/mutants.tsv
waived=dv/mutants_waived.txt
work=${BUILD:-build}/mutants
jobs=${JOBS:-$(nproc)}
rm -rf "$work" && mkdir -p "$work"

run_one() {
  local id=$1 file=$2 old=$3 new=$4 test=$5
  local dir=$work/$id
  mkdir -p "$dir"
  cp -r rtl dv Makefile "$dir"/
  if ! python3 - "$dir/$file" "$old" "$new" <<'PY'
import sys
path, old, new = sys.argv[1:]
lines = open(path).read().split("\n")
hits = [n for n, line in enumerate(lines) if line == old]
if len(hits) != 1:
    sys.exit(3)
lines[hits[0]] = new
open(path, "w").write("\n".join(lines))
PY
  then
    echo "$id gone"; return
  fi
  if ! make -C "$dir" --no-print-directory "build/sim/$(make -C "$dir" -s print-top-$test)/V$(make -C "$dir" -s print-top-$test)" > "$dir/build.out" 2>&1; then
    echo "$id nobuild"; return
  fi
  make -C "$dir" --no-print-directory "run-$test" > "$dir/run.out" 2>&1
  if [ "$(cat "$dir/build/results/$test.status" 2>/dev/null)" = pass ]; then
    echo "$id survived"
  else
    echo "$id killed"
  fi
}
export -f run_one
export work

tail -n +2 "$table" | awk -F'\t' '{print $1"\t"$3"\t"$5"\t"$6"\t"$7}' |
  while IFS=$'\t' read -r id file old new test; do
    printf '%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$old" "$new" "$test"
  done | xargs -0 -n 5 -P "$jobs" bash -c 'run_one "$@"' _ | sort > "$work/summary.txt"

cat "$work/summary.txt"
killed=$(grep -c ' killed$' "$work/summary.txt")
survived=$(grep ' survived$' "$work/summary.txt" | cut -d' ' -f1)
unwaived=0
for id in $survived; do
  if grep -q "^$id " "$waived" 2>/dev/null; then echo "$id waived: $(grep "^$id " "$waived" | cut -d' ' -f2-)"
  else unwaived=$((unwaived + 1)); fi
done
other=$(grep -c -E ' (gone|nobuild)$' "$work/summary.txt")
echo "mutants: $killed killed, $(echo $survived | wc -w) survived ($unwaived not waived), $other gone or not building"
[ "$unwaived" = 0 ]
