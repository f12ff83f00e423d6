#!/usr/bin/env bash
# Prove a routed netlist equal to the RTL of its top, at the given parameters
# usage: equiv.sh TOP FOLDER NETLIST STAGES_FOLDER [NAME=VALUE ...]
set -u
tools=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$tools")
top=$1
folder=$2
netlist=$3
stages=$4
shift 4
library_folder=$FLOW_HOME/platforms/asap7/lib/NLDM

# The checker refuses links and inputs in its own folder, so the inputs go
# one folder below a real path
rm -rf "$folder"
mkdir -p "$folder/in"
folder=$(cd "$folder" && pwd -P)
cp "$netlist" "$folder/in/net.v"
[ -d "$stages" ] && cp -r "$stages" "$folder/in/stages"

libraries=()
for pattern in asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib asap7sc7p5t_INVBUF_RVT_SS_nldm_*.lib.gz \
  asap7sc7p5t_AO_RVT_SS_nldm_*.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_*.lib.gz \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz fakeram7_*.lib fakeregfile_*.lib; do
  for file in $library_folder/$pattern; do libraries+=("$file"); done
done
library_options=()
for file in "${libraries[@]}"; do library_options+=(--lib "$file"); done
parameters=()
for parameter in "$@"; do parameters+=(-G "$parameter"); done

# Reference from the RTL
gatesyn ref --top "$top" "${parameters[@]}" "${library_options[@]}" -D KN_MACROS=1 \
  -I "$root/rtl" -F "$root/rtl/kn_top.f" --findings "$folder/in/findings.txt" \
  -o "$folder/in/ref.v" > "$folder/ref.log" 2>&1 ||
  { tail -20 "$folder/ref.log"; echo "equiv $top: FAILED (reference not written)"; exit 1; }

# Job: synthesis merges and renames registers, so they are not paired by
# name. Mode replace asks that every power-up of the netlist acts as some
# power-up of the RTL, because synthesis may fix the start value of a data
# register that no reset sets.
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  separator=
  for file in "${libraries[@]}"; do printf "%s'%s'" "$separator" "$file"; separator=", "; done
  echo "]"
  echo "registers: free"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  [ -d "$folder/in/stages" ] && echo "hints: ['in/stages']"
  echo "budget_wall_s: ${EQUIV_BUDGET_S:-3600}"
  echo "threads: ${EQUIV_THREADS:-3}"
  echo "report_json: 'report.json'"
} > "$folder/job.yaml"

(cd "$folder" && eqcheck --config job.yaml) > "$folder/equiv.log" 2>&1
code=$?
grep -m1 'Verdict:' "$folder/equiv.log" | sed 's/.*Verdict: /verdict: /'
case $code in
  0) echo "equiv $top: equal (exit 0)" ;;
  1) echo "equiv $top: FAILED, not equal (exit 1; log $folder/equiv.log)" ;;
  2) echo "equiv $top: FAILED, no answer (exit 2; log $folder/equiv.log)" ;;
  *) echo "equiv $top: FAILED, could not run (exit $code; log $folder/equiv.log)" ;;
esac
echo "exit $code" > "$folder/result.txt"
exit $code
