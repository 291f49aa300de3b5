#!/bin/bash
# Build and run one setting of a Murphi model.
# Usage: run_model.sh MODEL.m OUT_DIR NAME EXPECT [CONST=VALUE ...]
# EXPECT is "pass", or an extended regular expression that the checker's error must match.
set -euo pipefail

model=$1
out_dir=$2
name=$3
expect=$4
shift 4

mkdir -p "$out_dir"
edits=(-e '')
for setting in "$@"; do
  key=${setting%%=*}
  value=${setting#*=}
  grep -q "^  $key : " "$model" || { echo "$name: no constant $key in $model"; exit 2; }
  edits+=(-e "s/^  $key : [^;]*;/  $key : $value;/")
done
sed "${edits[@]}" "$model" > "$out_dir/$name.m"

# A setting that must fail runs on one thread, so its search is breadth first and the
# counterexample it reports is a shortest one, the same on every run.
# MURPHI_THREADS caps the threads of the other settings on a shared machine.
threads=()
[ -z "${MURPHI_THREADS:-}" ] || threads=(--threads "$MURPHI_THREADS")
[ "$expect" = pass ] || threads=(--threads 1)
rumur --quiet --deadlock-detection stuck --value-type int32_t "${threads[@]}" \
  --output "$out_dir/$name.c" "$out_dir/$name.m"
cc -std=c11 -O2 -mcx16 -o "$out_dir/$name" "$out_dir/$name.c" -lpthread

# The checker names a failed safety check after "error trace for", and a failed liveness
# property on a line of its own
first_error() {
  { grep -A2 'error trace for' "$out_dir/$name.log" | tail -1
    grep 'liveness property .* violated' "$out_dir/$name.log" || true; } | sed 's/^\s*//' | head -1
}

status=0
timeout 300 "$out_dir/$name" > "$out_dir/$name.log" 2>&1 || status=$?
# A run cut off by the time limit prints no count, and must still report why it failed
summary=$(grep -E '^\s+[0-9]+ states' "$out_dir/$name.log" | tail -1 | sed 's/^\s*//' || true)

if [ "$status" -eq 124 ]; then
  echo "FAIL $name: ran past five minutes"
  exit 1
fi
if [ "$expect" = pass ]; then
  if [ "$status" -ne 0 ]; then
    echo "FAIL $name: $(first_error)"
    exit 1
  fi
  echo "PASS $name: $summary"
else
  if [ "$status" -eq 0 ] || ! first_error | grep -qE "$expect"; then
    echo "FAIL $name: expected a counterexample for \"$expect\""
    exit 1
  fi
  echo "PASS $name: counterexample found ($expect), $summary"
fi
