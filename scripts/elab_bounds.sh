#!/usr/bin/env bash
# Each case elaborates one unit with Yosys and read_slang. A case with a message must fail with
# that bound check's error, and a case without one must elaborate.
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "${1:-$root/build/elab/bounds}"
logs=$(cd "${1:-$root/build/elab/bounds}" && pwd)
export TMPDIR=/tmp
failed=0
count=0

while IFS='|' read -r top params message; do
  [[ -z $top || $top == \#* ]] && continue
  count=$((count + 1))
  log=$logs/$count.log
  rm -f "$log"
  args=""
  for param in $params; do
    args="$args -G $param"
  done
  (cd "$root/rtl" && yosys -q -l "$log" -p "read_slang -DSYNTHESIS -F fw_ddg.f --top $top$args") \
    >/dev/null 2>&1
  status=$?
  if [[ -n $message ]]; then
    if [[ $status -eq 0 ]]; then
      echo "FAIL $top $params: elaborated, expected \"$message\""
      failed=$((failed + 1))
    elif ! grep -qF "\$error encountered: $message" "$log"; then
      echo "FAIL $top $params: failed without \"$message\" (see $log)"
      failed=$((failed + 1))
    else
      echo "ok   $top $params: $message"
    fi
  elif [[ $status -ne 0 ]]; then
    echo "FAIL $top $params: elaboration failed (see $log)"
    failed=$((failed + 1))
  else
    echo "ok   $top $params: elaborated"
  fi
done <<'EOF'
# out of range
fw_codacc|VARIANT=1 ZONES=0|fw_codacc: ZONES must be 1 to 16, not 0
fw_codacc|VARIANT=1 ZONES=17|fw_codacc: ZONES must be 1 to 16, not 17
fw_codacc|VARIANT=0 ZONES=5|fw_codacc: ZONES must be 1 to 4, not 5
fw_cond|VARIANT=1 ZONES=1|fw_cond: ZONES must be 2 to 16, not 1
fw_cond|VARIANT=1 ZONES=17|fw_cond: ZONES must be 2 to 16, not 17
fw_cond|VARIANT=0 ZONES=5|fw_cond: ZONES must be 2 to 4, not 5
fw_geom|VARIANT=1 LANES=0|fw_geom: LANES must be 1 to 2, not 0
fw_geom|VARIANT=1 LANES=3|fw_geom: LANES must be 1 to 2, not 3
fw_geom|VARIANT=0 LANES=2|fw_geom: LANES must be 1 to 1, not 2
fw_geom|VARIANT=1 ZONES=0|fw_geom: ZONES must be 1 to 16, not 0
fw_geom|VARIANT=1 ZONES=17|fw_geom: ZONES must be 1 to 16, not 17
fw_qr_ctx|VARIANT=1 CONTEXTS=1|fw_qr_ctx: CONTEXTS must be 2 to 16, not 1
fw_qr_ctx|VARIANT=1 CONTEXTS=17|fw_qr_ctx: CONTEXTS must be 2 to 16, not 17
fw_qr_ctx|VARIANT=0 CONTEXTS=5|fw_qr_ctx: CONTEXTS must be 2 to 4, not 5
fw_qr_cordic|ITERATIONS=0|fw_qr_cordic: ITERATIONS must be 1 to 24, not 0
fw_qr_cordic|ITERATIONS=25|fw_qr_cordic: ITERATIONS must be 1 to 24, not 25
fw_qr_ctx|VARIANT=1 CORDIC_ITERATIONS=25|fw_qr_cordic: ITERATIONS must be 1 to 24, not 25
fw_qrarr|VARIANT=1 CORDIC_ITERATIONS=0|fw_qr_cordic: ITERATIONS must be 1 to 24, not 0
fw_geom_rsqrt|NEWTON_STEPS=0|fw_geom_rsqrt: NEWTON_STEPS must be 1 to 2, not 0
fw_geom_rsqrt|NEWTON_STEPS=3|fw_geom_rsqrt: NEWTON_STEPS must be 1 to 2, not 3
fw_geom|VARIANT=1 NEWTON_STEPS=3|fw_geom_rsqrt: NEWTON_STEPS must be 1 to 2, not 3
# smallest sizes and the shortened pipelines
fw_geom|VARIANT=1 LANES=1 NEWTON_STEPS=1|
fw_codacc|VARIANT=1 ZONES=1|
fw_cond|VARIANT=1 ZONES=2|
fw_geom|VARIANT=1 LANES=1 ZONES=1|
fw_qr_ctx|VARIANT=1 CONTEXTS=2|
fw_qr_cordic|VECTORING=1 ITERATIONS=1|
fw_qr_cordic|VECTORING=0 ITERATIONS=1|
fw_qr_ctx|VARIANT=1 CONTEXTS=4 CORDIC_ITERATIONS=2|
fw_qrarr|VARIANT=1 CORDIC_ITERATIONS=2|
EOF

if [[ $count -eq 0 ]]; then
  echo "bounds: no case ran"
  exit 1
fi
echo "bounds: $((count - failed)) of $count cases as expected"
[[ $failed -eq 0 ]]
