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
  cp -r rtl dv sw Makefile "$dir"/
  if ! python3 dv/scripts/apply_mutant.py "$dir/$file" "$old" "$new"
  then
    echo "$id gone"; return
  fi

  # Rows with an equivalence proof: gold/ is the design, rtl/ the mutant
  if [ -f "dv/mutants/$id.eqy" ]; then
    cp -r rtl "$dir/gold"
    # eqy drives its partitions through make, so the outer make's flags and
    # jobserver are kept away from it. Its verdict is a file named after the
    # status (eqy/PASS), and only PASS exits 0.
    local eqy_rc=0 TIMEFORMAT="%R %U %S"
    { time (cd "$dir" && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
      timeout "${EQY_TIMEOUT:-600}" eqy -f -d eqy "dv/mutants/$id.eqy" > eqy.out 2>&1); } \
      2> "$dir/eqy.time" || eqy_rc=$?
    if [ "$eqy_rc" = 0 ] && [ -f "$dir/eqy/PASS" ] &&
      grep -q "Successfully proved designs equivalent" "$dir/eqy.out"; then
      echo "$id equivalent"
    else
      echo "$id unproved"
    fi
    return
  fi
  local top
  top=$(make -C "$dir" -s BUILD=build print-top-"$test")
  local TIMEFORMAT="%R %U %S" status=0
  { time make -C "$dir" --no-print-directory BUILD=build JOBS=2 "build/sim/$top/V$top" > "$dir/build.out" 2>&1; } \
    2> "$dir/build.time" || status=$?
  if [ "$status" != 0 ]; then
    echo "$id nobuild"; return
  fi
  { time make -C "$dir" --no-print-directory BUILD=build JOBS=2 "run-$test" > "$dir/run.out" 2>&1; } 2> "$dir/run.time"
  # A wall-clock time-out is no kill; the testbench watchdog is
  if [ "$(cat "$dir/build/results/$test.rc" 2>/dev/null)" = 124 ]; then
    echo "$id timeout"
  elif [ "$(cat "$dir/build/results/$test.status" 2>/dev/null)" = pass ]; then
    echo "$id survived"
  else
    echo "$id killed"
  fi
}
export -f run_one
export work

# MUTANTS="M001 M016" runs only those rows, with the verdict on them alone
tail -n +2 "$table" | awk -F'\t' -v only="${MUTANTS:-}" \
  'BEGIN {n = split(only, ids, " "); for (i = 1; i <= n; i++) pick[ids[i]] = 1}
   n == 0 || ($1 in pick) {print $1"\t"$3"\t"$5"\t"$6"\t"$7}' |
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
timeouts=$(grep -c ' timeout$' "$work/summary.txt")
equivalent=$(grep -c ' equivalent$' "$work/summary.txt")
unproved=$(grep -c ' unproved$' "$work/summary.txt")
# CPU time of the builds and runs, the largest first
for id_dir in "$work"/M*; do
  [ -f "$id_dir/run.time" ] || continue
  awk -v id="$(basename "$id_dir")" 'FNR == 1 && NR == 1 {build = $2 + $3} FNR == 1 && NR == 2 {run = $2 + $3}
    END {printf "%s %.1f %.1f\n", id, build, run}' "$id_dir/build.time" "$id_dir/run.time"
done | sort -k2,2 -g -r > "$work/times.txt"
proofs=$(cat "$work"/M*/eqy.time 2>/dev/null | awk 'NF == 3 {cpu += $2 + $3} END {printf "%.1f", cpu / 60}')
awk -v proofs="$proofs" '{build += $2; run += $3}
  END {printf "mutants CPU time: builds %.1f min, runs %.1f min, proofs %s min\n", build / 60, run / 60, proofs}' \
  "$work/times.txt"
echo "mutants: $killed killed, $equivalent proved equivalent, $(echo $survived | wc -w) survived ($unwaived not waived), $unproved unproved, $timeouts timed out, $other gone or not building"
[ "$unwaived" = 0 ] && [ "$timeouts" = 0 ] && [ "$unproved" = 0 ]
