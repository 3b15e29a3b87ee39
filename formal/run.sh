#!/usr/bin/env bash

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=$root/build/formal
# the limit only stops a hung solver, and a proof past it fails
limit=${FORMAL_TIMEOUT:-600}

# sby file and task of each proof, then the cover properties of the unit that its summary must
# list as reached, so that a cover left out of the read fails too
proofs=(
  "fw_tag prove_clinical"
  "fw_tag prove_total_body"
  "fw_tag cover_clinical"
  "fw_tag cover_total_body"
  "fw_codacc ownership_clinical"
  "fw_codacc credit_clinical"
  "fw_codacc cover_clinical"
  "fw_codacc ownership_total_body"
  "fw_codacc credit_total_body"
  "fw_codacc cover_total_body"
  "fw_csr prove_clinical"
  "fw_csr prove_total_body"
  "fw_csr cover_clinical"
  "fw_csr cover_total_body"
  "fw_qrarr prove"
  "fw_qrarr prove_three"
  "fw_qrarr cover"
  "fw_qrarr cover_wait"
  "fw_qrarr cover_queue wait_two_deep wait_head_wraps grant_head_with_push"
)

mkdir -p "$build"
cd "$root/formal" || exit 1

passed=0
failed=0
for proof in "${proofs[@]}"; do
  read -r file task covers <<<"$proof"
  name=$file${task:+_$task}
  work=$build/$name
  log=$build/$name.log
  start=$SECONDS

  rm -rf "$work"
  TMPDIR=/tmp timeout --kill-after=10 "$limit" sby -f -d "$work" "$file.sby" ${task:+"$task"} >"$log" 2>&1
  rc=$?
  seconds=$((SECONDS - start))

  status=ERROR
  if [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
    status=TIMEOUT
  elif [ -f "$work/status" ]; then
    status=$(awk 'NR == 1 { print $1 }' "$work/status")
  fi

  missing=""
  if [ "$rc" -eq 0 ] && [ "$status" = PASS ]; then
    for cover in $covers; do
      if ! grep -Eq "reached cover statement [^ ]*[.]$cover at " "$work/PASS"; then
        missing="$missing $cover"
      fi
    done
    if [ -n "$missing" ]; then
      status="MISSING$missing"
    fi
  fi

  if [ "$rc" -eq 0 ] && [ "$status" = PASS ]; then
    echo "PASS $name (${seconds} s)"
    passed=$((passed + 1))
  else
    echo "FAIL $name ($status, rc $rc, ${seconds} s, log $log)"
    grep -E "failed assertion|Assert failed|ERROR" "$log" | sort -u | head -n 10
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
