#!/usr/bin/env bash
# model-check the histogram cache protocol, its increment pipeline and the digitizer ordering with rumur
set -euo pipefail
out=${1:-build/model-check}
threads=${JOBS:-2}
mkdir -p "$out"
if ! command -v rumur >/dev/null; then
  apt-get update -qq && apt-get install -y -qq rumur
fi
status=0
for model in model/*.m; do
  name=$(basename "$model" .m)
  rumur --threads "$threads" --output "$out/$name.c" "$model"
  cc -std=c11 -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  if timeout 300 "$out/$name" >"$out/$name.log" 2>&1; then
    echo "model $name: $(grep -E '^[[:space:]]+[0-9]+ states,' "$out/$name.log" | sed 's/^[[:space:]]*//')"
  else
    echo "model $name: FAILED (see $out/$name.log)"
    tail -40 "$out/$name.log"
    status=1
  fi
done
exit $status
