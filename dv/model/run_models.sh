#!/bin/sh
# Ordering model runs

set -u

src_dir=$(cd "$(dirname "$0")" && pwd)
out_dir=${MODEL_DIR:-build/model}
threads=${MODEL_THREADS:-2}
limit=${MODEL_LIMIT:-300}
cflags=${MODEL_CFLAGS:--O2 -mcx16}

mkdir -p "$out_dir" || exit 2
passed=0
failed=0
lost='AXI ordering forbids|inserted before it|in DRAM or queued|last write when idle'

# run NAME MODEL EXPECT [CONSTANT=VALUE ...]
# EXPECT is "pass", or an extended regular expression that the error must match.
run() {
  name=$1
  model=$2
  expect=$3
  shift 3
  file="$out_dir/$name"

  # write the variant with its constants
  cp "$src_dir/$model.m" "$file.m" || exit 2
  for setting in "$@"; do
    key=${setting%%=*}
    value=${setting#*=}
    if ! grep -q "^  $key *:" "$file.m"; then
      echo "$name: $model.m has no constant $key"
      exit 2
    fi
    sed -i "s/^\(  $key *:\).*;/\1 $value;/" "$file.m"
  done

  # deadlock is a stuck state in the message model, the pipeline has its own invariant
  if [ "$model" = ard_order_msg ]; then deadlock=stuck; else deadlock=off; fi
  if [ "$expect" = pass ]; then run_threads=$threads; else run_threads=1; fi

  # generate, compile and check
  printf '%-28s ' "$name"
  if ! rumur --threads "$run_threads" --deadlock-detection "$deadlock" \
       --set-capacity 1073741824 --pack-state off \
       --output "$file.c" "$file.m" > "$file.gen.log" 2>&1; then
    echo "FAIL (rumur, see $file.gen.log)"
    failed=$((failed + 1))
    return
  fi
  if ! cc $cflags -o "$file" "$file.c" -lpthread > "$file.cc.log" 2>&1; then
    echo "FAIL (compile, see $file.cc.log)"
    failed=$((failed + 1))
    return
  fi
  start=$(date +%s)
  timeout "$limit" "$file" > "$file.log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' "$file.log")
  error=$(awk '/error trace for the error/ { getline; getline; sub(/^[[:space:]]+/, ""); print; exit }' "$file.log")

  # judge the result
  if [ "$status" -eq 124 ]; then
    result="FAIL (ran past ${limit} s)"
  elif [ "$expect" = pass ]; then
    if [ "$status" -eq 0 ] && grep -q "No error found" "$file.log"; then
      result=ok
    else
      result="FAIL: ${error:-verifier exit $status}"
    fi
  elif [ -n "$error" ] && printf '%s\n' "$error" | grep -Eq "$expect"; then
    result="ok, counterexample: $error"
  else
    result="FAIL: expected a counterexample matching '$expect', got '${error:-none}'"
  fi
  printf '%10s states %5s s  %s\n' "${states:-?}" "$seconds" "$result"
  case $result in
    ok*) passed=$((passed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
}

echo "Message model, rules as decided"
run order_msg_ecc ard_order_msg pass
run order_msg_scrub ard_order_msg pass \
  WRITES=2 READS=1 SCRUBS=1 SBE_FAULTS=1 DBE_FAULTS=1
run order_msg_plain ard_order_msg pass \
  ECC_ON=false WRITES=4 PORT_LINES=4

echo "Message model, each decision reversed"
run order_msg_merge_older ard_order_msg "$lost" \
  ECC_ON=false WRITES=4 PORT_LINES=4 MERGE_YOUNGEST_ONLY=false
run order_msg_fill_after ard_order_msg 'deadlock' \
  FILL_BEFORE_PARENT=false
run order_msg_reserve_shared ard_order_msg 'deadlock' \
  ECC_RESERVE_PRIVATE=false
run order_msg_wb_clear_late ard_order_msg 'check bytes|stale check byte' \
  WB_CLEARS_AT_COPY=false
run order_msg_wb_free_dirty ard_order_msg 'check bytes|stale check byte' \
  WB_FREES_IF_CLEAN=false
run order_msg_scrub_blind ard_order_msg "$lost" \
  WRITES=2 READS=1 SCRUBS=1 SBE_FAULTS=1 SCRUB_CHECKS_WRITES=false

echo "Pipeline model, rules as decided"
run txq_pipe_writes ard_txq_pipe pass READS=1
run txq_pipe_reads ard_txq_pipe pass WRITES=3

echo "Pipeline model, each decision reversed"
run txq_pipe_merge_older ard_txq_pipe "$lost" \
  READS=1 MERGE_YOUNGEST_ONLY=false
run txq_pipe_no_new_bypass ard_txq_pipe "$lost" \
  WRITES=3 READS=0 NEW_ENTRY_BYPASS=false
run txq_pipe_no_confirm_bypass ard_txq_pipe 'can move while work is pending' \
  WRITES=3 CONFIRM_BYPASS=false
run txq_pipe_no_recheck ard_txq_pipe "merge copy had not written|$lost" \
  WRITES=3 PICK_RECHECK=false

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
