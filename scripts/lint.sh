#!/usr/bin/env bash
# Lint the library and kn_top with Verilator and slang; any warning fails
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-$root/build/lint}
mkdir -p "$out"
cd "$out" || exit 1

waivers_verilator=$root/scripts/lint/verilator.vlt
waivers_slang=$root/scripts/lint/slang.f
rtl=$root/rtl
failed=0
checked=0

# name | top | defines and parameters | file lists
configurations=(
  "lib-fifo|kn_fifo||lib"
  "lib-fifo-ram|kn_fifo|-DKN_MACROS -GWIDTH=64 -GDEPTH=100|lib macros"
  "lib-skid|kn_skid||lib"
  "lib-rr-arb|kn_rr_arb||lib"
  "lib-rr-arb-1|kn_rr_arb|-GN=1|lib"
  "lib-ram-1rw|kn_ram_1rw||lib"
  "lib-ram-1rw-macros|kn_ram_1rw|-DKN_MACROS -GWIDTH=512 -GDEPTH=512|lib macros"
  "lib-ram-1rw-deep|kn_ram_1rw|-DKN_MACROS -GWIDTH=40 -GDEPTH=3000|lib macros"
  "lib-ram-1r1w|kn_ram_1r1w||lib"
  "lib-ram-1r1w-macros|kn_ram_1r1w|-DKN_MACROS -GWIDTH=100 -GDEPTH=100|lib macros"
)
# kn_top also at the netlist test's sizes, read from its make rule
netlist_sizes=$(sed -n '/^NETLIST_PARAMETERS :=/,/[^\\]$/p' "$root/dv/netlist/netlist.mk" |
  sed 's/^NETLIST_PARAMETERS :=//; s/\\$//' | tr '\n' ' ')
netlist_options=""
for size in $netlist_sizes; do
  netlist_options+=" -G$size"
done

if grep -qs 'kn_top\.v' "$rtl/kn_top.f"; then
  configurations+=("kn_top|kn_top||top" "kn_top-macros|kn_top|-DKN_MACROS|top macros")
  if [ -z "$netlist_options" ]; then
    echo "lint kn_top-netlist: no sizes found in dv/netlist/netlist.mk"
    failed=$((failed + 1))
  else
    configurations+=("kn_top-netlist|kn_top|$netlist_options|top")
    configurations+=("kn_top-netlist-macros|kn_top|-DKN_MACROS$netlist_options|top macros")
  fi
  configurations+=("kn_loc_walk-small|kn_loc_walk|-GCONTEXTS=4 -GWALKS=4|top")
  configurations+=("kn_loc_contig|kn_loc_contig||top")
  configurations+=("kn_loc_contig-macros|kn_loc_contig|-DKN_MACROS|top macros")
  configurations+=("kn_loc_contig-small|kn_loc_contig|-GCONTIGS=2 -GCLUSTERS=1 -GDEPTH=1|top")
else
  echo "lint: kn_top is not in the shipped file list yet, so only the library is linted"
fi

for configuration in "${configurations[@]}"; do
  IFS='|' read -r name top options lists <<< "$configuration"
  files=()
  for list in $lists; do
    case $list in
      lib) files+=(-F "$rtl/lib/lib.f") ;;
      macros) files+=(-F "$rtl/lib/macros/macros.f") ;;
      top) files+=(-F "$rtl/kn_top.f") ;;
    esac
  done

  # shellcheck disable=SC2086
  verilator --lint-only -Wall -I"$rtl" --top-module "$top" $options "$waivers_verilator" \
    "${files[@]}" > "$name.verilator.log" 2>&1
  verilator_code=$?
  # shellcheck disable=SC2086
  slang --top "$top" -I"$rtl" $options -Weverything -Werror -F "$waivers_slang" "${files[@]}" \
    > "$name.slang.log" 2>&1
  slang_code=$?

  checked=$((checked + 1))
  if [ $verilator_code -ne 0 ] || grep -q '^%Warning' "$name.verilator.log"; then
    grep -E '^%' "$name.verilator.log" | head -40
    echo "lint $name: Verilator FAILED"
    failed=$((failed + 1))
  elif [ $slang_code -ne 0 ] || ! grep -q '0 errors, 0 warnings' "$name.slang.log"; then
    grep -E 'error|warning' "$name.slang.log" | head -40
    echo "lint $name: slang FAILED"
    failed=$((failed + 1))
  else
    echo "lint $name: clean"
  fi
done

# Bound checkers, with slang only, since Verilator lints the shipped RTL
library_tops=(--top kn_fifo --top kn_skid --top kn_rr_arb --top kn_ram_1rw --top kn_ram_1r1w)
checker_runs=("lib-checkers|${library_tops[*]}|-F $rtl/lib/lib.f -F $rtl/chk/lib_chk.f")
if grep -qs 'kn_top\.v' "$rtl/kn_top.f"; then
  checker_runs+=("kn_top-checkers|--top kn_top|-F $rtl/kn_top.f -F $rtl/kn_chk.f")
  if [ -n "$netlist_options" ]; then
    checker_runs+=("kn_top-netlist-checkers|--top kn_top$netlist_options|-F $rtl/kn_top.f -F $rtl/kn_chk.f")
  fi
fi
for run in "${checker_runs[@]}"; do
  IFS='|' read -r name tops files <<< "$run"
  # shellcheck disable=SC2086
  slang $tops -I"$rtl" -Weverything -Werror -F "$waivers_slang" $files > "$name.slang.log" 2>&1
  slang_code=$?
  checked=$((checked + 1))
  if [ $slang_code -ne 0 ] || ! grep -q '0 errors, 0 warnings' "$name.slang.log"; then
    grep -E 'error|warning' "$name.slang.log" | head -40
    echo "lint $name: slang FAILED"
    failed=$((failed + 1))
  else
    echo "lint $name: clean"
  fi
done

echo "lint: $checked configurations, $failed failed"
[ $failed -eq 0 ]
