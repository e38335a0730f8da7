#!/usr/bin/env bash
# Formal proof runner
#
# Usage: run_formal.sh BUILD_DIR PARALLEL JOB...
# Each JOB is unit/file.sby:task. Every job must end in PASS, except that a job named in
# FORMAL_KNOWN (space-separated) may end in FAIL, which is reported as a known failure.

set -u

build=$(mkdir -p "$1" && cd "$1" && pwd)
parallel=$2
shift 2
here=$(cd "$(dirname "$0")" && pwd)

# Run one job in its own folder and print its result and time
run_one() {
  local job=$1 build=$2 here=$3
  local sby=${job%%:*}
  local task=${job##*:}
  local unit=${sby%%/*}
  local name
  name=$(basename "$sby" .sby)_$task
  local dir=$build/$name
  local start end status cpu
  start=$(date +%s)
  (cd "$here/$unit" && sby -f "$(basename "$sby")" -d "$dir" "$task") >"$build/$name.log" 2>&1
  end=$(date +%s)
  status=$(awk '{print $1; exit}' "$dir/status" 2>/dev/null)
  cpu=$(sed -n 's/.*summary: Elapsed process time.*(\([0-9]*\)).*/\1/p' "$build/$name.log" | tail -n 1)
  printf '%-24s %-8s %5ss %6s cpu\n' "$name" "${status:-ERROR}" "$((end - start))" "${cpu:-?}s"
}
export -f run_one

echo "formal: ${#@} jobs, $parallel at a time, results in $build"
start=$(date +%s)
printf '%s\n' "$@" | xargs -P "$parallel" -I{} bash -c 'run_one "$@"' _ {} "$build" "$here" |
  tee "$build/summary.txt"
end=$(date +%s)

# Excuse a listed job only when its proof ran and failed; an error or time-out still counts
known=0
for job in ${FORMAL_KNOWN:-}; do
  name=$(basename "${job%%:*}" .sby)_${job##*:}
  if awk -v n="$name" '$1 == n && $2 == "FAIL"' "$build/summary.txt" | grep -q .; then
    echo "formal: $name FAIL, listed as a known issue"
    known=$((known + 1))
  elif awk -v n="$name" '$1 == n && $2 == "PASS"' "$build/summary.txt" | grep -q .; then
    echo "formal: $name is listed as a known issue but now passes"
  fi
done

total=$(wc -l <"$build/summary.txt")
passed=$(awk '$2 == "PASS"' "$build/summary.txt" | wc -l)
echo "formal: wall time $((end - start))s, solver and model CPU time $(awk '{sub(/s$/, "", $4); sum += $4} END {print sum}' "$build/summary.txt")s"
echo "$passed passed, $((total - passed - known)) failed, $known known failures"
[ "$total" -eq "$#" ] && [ "$((passed + known))" -eq "$total" ]
