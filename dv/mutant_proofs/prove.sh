#!/usr/bin/env bash
# Prove each named mutant equivalent to the design: prove.sh BUILD_DIR ID...
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=$1
shift
jobs=${MUTANT_PROOF_JOBS:-2}
limit=${MUTANT_PROOF_TIMEOUT:-3600}

if ! command -v eqy > /dev/null; then
  echo "mutant-proofs: eqy is not on PATH"
  exit 1
fi
if [ $# -eq 0 ]; then
  echo "mutant-proofs: no proof configured"
  exit 1
fi

failed=0
for id in "$@"; do
  folder=$build/$id
  config=$root/dv/mutant_proofs/$id/$id.eqy
  rm -rf "$folder"
  mkdir -p "$folder"

  if ! python3 "$root/dv/mutant_proofs/make_gate.py" --root "$root" --id "$id" --out "$folder" \
      > "$folder/gate.log" 2>&1; then
    echo "FAIL   $id  $(tail -n 1 "$folder/gate.log")"
    failed=$((failed + 1))
    continue
  fi
  grep 'line moved' "$folder/gate.log"

  # Only a finished proof with every partition proved passes
  start=$(date +%s)
  (cd "$folder" && timeout --kill-after=10 "$limit" eqy -f -j "$jobs" -d work "$config" \
    > eqy.log 2>&1)
  code=$?
  elapsed=$(( $(date +%s) - start ))
  if [ $code -eq 0 ] && [ -f "$folder/work/PASS" ] && grep -q 'DONE (PASS' "$folder/eqy.log" &&
      ! grep -qE 'Could not prove|UNKNOWN|TIMEOUT' "$folder/eqy.log"; then
    echo "PASS   $id  ${elapsed} s"
  elif [ $code -eq 124 ] || [ $code -eq 137 ]; then
    echo "FAIL   $id  timeout after ${limit} s"
    failed=$((failed + 1))
  else
    echo "FAIL   $id  exit $code, see $folder/eqy.log"
    failed=$((failed + 1))
  fi
done

echo "mutant-proofs: $(( $# - failed )) of $# proved"
[ $failed -eq 0 ]
