#!/usr/bin/env bash
# =============================================================================
# run_models.sh
# Compile and check the Murphi protocol models
# =============================================================================
set -u
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-$here/../../build/model}
mkdir -p "$out"
status=0
for model in "$here"/*.m; do
  name=$(basename "$model" .m)
  if ! rumur --output "$out/$name.c" "$model" > "$out/$name.rumur.log" 2>&1; then
    echo "FAIL $name (model does not compile)"; status=1; continue
  fi
  if ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread > "$out/$name.cc.log" 2>&1; then
    echo "FAIL $name (verifier does not build)"; status=1; continue
  fi
  timeout 300 "$out/$name" > "$out/$name.log" 2>&1
  rc=$?
  states=$(grep -Eo '[0-9]+ states' "$out/$name.log" | tail -1)
  if [ $rc -eq 0 ] && grep -q 'No error found' "$out/$name.log"; then
    echo "PASS $name ($states)"
  else
    echo "FAIL $name (exit $rc, see $out/$name.log)"; status=1
  fi
done
exit $status
