#!/bin/sh
# Model-checks each Murphi model given, failing on any error or a run past the time limit
set -eu

THREADS=${MODEL_THREADS:-2}
LIMIT=${MODEL_LIMIT:-300}
OUT=build/murphi

if ! command -v rumur >/dev/null; then
  apt-get update -q
  apt-get install -y -q rumur
fi
mkdir -p "$OUT"

status=0
for model in "$@"; do
  name=$(basename "$model" .m)

  # translate and compile
  rumur --threads "$THREADS" --deadlock-detection stuck "$model" --output "$OUT/$name.c"
  cc -O2 -mcx16 "$OUT/$name.c" -o "$OUT/$name" -lpthread

  # run under the limit
  start=$(date +%s)
  rc=0
  timeout "$LIMIT" "$OUT/$name" >"$OUT/$name.log" 2>&1 || rc=$?
  seconds=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$OUT/$name.log" | tail -n 1)

  if [ "$rc" -eq 124 ]; then
    echo "$name: FAILED, still running after $LIMIT s"
    status=1
  elif [ "$rc" -ne 0 ] || ! grep -q "No error found" "$OUT/$name.log"; then
    echo "$name: FAILED (exit $rc), see $OUT/$name.log"
    grep -A 2 "error trace for" "$OUT/$name.log" || tail -n 20 "$OUT/$name.log"
    status=1
  else
    echo "$name: no error, $states states in $seconds s"
  fi
done
exit $status
