#!/usr/bin/env bash
# Prove each named mutant equivalent to the design: prove.sh BUILD_DIR ID...
#
# A row's folder holds an eqy config (<id>.eqy), a netlist script
# (<id>.ys), or both, and every one present must pass. The netlist script
# reads the unit from rtl/ inside each copy; both copies are then elaborated,
# optimized and written without source positions, and the two netlists must
# be the same file.
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=$1
shift
jobs=${MUTANT_PROOF_JOBS:-2}
limit=${MUTANT_PROOF_TIMEOUT:-3600}

for tool in eqy yosys; do
  if ! command -v $tool > /dev/null; then
    echo "mutant-proofs: $tool is not on PATH"
    exit 1
  fi
done
if [ $# -eq 0 ]; then
  echo "mutant-proofs: no proof configured"
  exit 1
fi

failed=0
for id in "$@"; do
  folder=$build/$id
  config=$root/dv/mutant_proofs/$id/$id.eqy
  netlist=$root/dv/mutant_proofs/$id/$id.ys
  if [ ! -f "$config" ] && [ ! -f "$netlist" ]; then
    echo "FAIL   $id  no proof in dv/mutant_proofs/$id"
    failed=$((failed + 1))
    continue
  fi
  rm -rf "$folder"
  mkdir -p "$folder"

  if ! python3 "$root/dv/mutant_proofs/make_gate.py" --root "$root" --id "$id" --out "$folder" \
      > "$folder/gate.log" 2>&1; then
    echo "FAIL   $id  $(tail -n 1 "$folder/gate.log")"
    failed=$((failed + 1))
    continue
  fi
  grep 'line moved' "$folder/gate.log"

  # Same netlist: both copies elaborated and optimized alike
  if [ -f "$netlist" ]; then
    start=$(date +%s)
    same=1
    for side in gold gate; do
      if ! (cd "$folder/$side" && yosys -q -l "../$side.log" -p "script $netlist; proc; opt; \
          opt_clean -purge; setattr -unset src; setattr -mod -unset src; \
          tee -o ../$side.stat stat; write_rtlil ../$side.il") > /dev/null 2>&1; then
        same=0
      fi
    done
    elapsed=$(( $(date +%s) - start ))
    cells=$(awk '/^ *[0-9]+ +cells$/ { n = $1 } /Number of cells:/ { n = $NF } END { print n + 0 }' \
      "$folder/gold.stat" 2>/dev/null)
    cells=${cells:-0}
    if [ $same -eq 1 ] && [ "$cells" -gt 0 ] && cmp -s "$folder/gold.il" "$folder/gate.il"; then
      echo "PASS   $id  same netlist, ${cells} cells, ${elapsed} s"
    elif [ $same -eq 1 ] && [ "$cells" -gt 0 ]; then
      echo "FAIL   $id  the netlists differ, see diff $folder/gold.il $folder/gate.il"
      failed=$((failed + 1))
      continue
    else
      echo "FAIL   $id  elaboration failed or gave no cells, see $folder/gold.log"
      failed=$((failed + 1))
      continue
    fi
  fi
  [ -f "$config" ] || continue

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
