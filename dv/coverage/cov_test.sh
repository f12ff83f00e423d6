#!/usr/bin/env bash
# Build one testbench under Verilator with coverage (shared by every test of the same build) and run it
# usage: cov_test.sh COVERAGE_FOLDER FILE_LIST TOP RANDOM_MODULE SEED [WORDS...]
set -u

folder=$1
file_list=$2
top=$3
random_module=$4
seed=$5
shift 5

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
verilator=${COV_VERILATOR:-verilator}
compile_jobs=${COV_COMPILE_JOBS:-2}
top_groups=${COV_TOP_GROUPS:-4}
run_timeout=${COV_RUN_TIMEOUT:-7200}
run_cpu=${COV_RUN_CPU:-3600}

build_slots=${COV_BUILD_SLOTS:-2}

# Split the extra words into defines, C sources and plusargs
defines=()
c_sources=()
plusargs=()
for word in "$@"; do
  case $word in
    +define+*) defines+=("$word") ;;
    *.c) c_sources+=("$word") ;;
    +*) plusargs+=("$word") ;;
    *) echo "coverage build failed: unknown word '$word'"; exit 2 ;;
  esac
done

# Top-level runs without the small sizes take the reduced coverage sizes
size_file=()
if [ "$file_list" = "$root/dv/tb/tb.f" ] && ! printf '%s\n' "${defines[@]}" | grep -q '^+define+TB_SMALL$'; then
  size_file=(-f "$here/top_size.f")
fi

# The top-level testbench is built with the dispatch arms of the run's listed
# tests that share this test's defines (COV_TOP_KEEP), or else per hash group
# of all tests (trim_tb.py)
test_name=
group=
trim=()
if [ "$file_list" = "$root/dv/tb/tb.f" ]; then
  for word in "${plusargs[@]}"; do
    case $word in +test=*) test_name=${word#+test=} ;; esac
  done
  if [ -n "${COV_TOP_KEEP:-}" ]; then
    trim=(--keep "$COV_TOP_KEEP" --name "${COV_TEST_NAME:-}" --rules "$root"/dv/tb/*.mk)
    if ! group=$(python3 "$here/trim_tb.py" "${trim[@]}" 2>&1); then
      echo "$group"
      echo "coverage build failed: no build list for ${COV_TEST_NAME:-this test}"
      exit 2
    fi
    group="keep $group"
  else
    trim=(--test "$test_name" --groups "$top_groups")
    group=$(python3 -c 'import sys, zlib; print(zlib.crc32(sys.argv[1].encode()) % int(sys.argv[2]))' \
      "$test_name" "$top_groups")
  fi
fi

# The model code of the top-level bench at -O1, because its runs take
# minutes. The unit benches run for seconds, so their own code is built at
# -O0 to save compiler time. The runtime library is compiled once and shared
# by every build, so it takes -O1 in both. Run-once code is never optimized.
if [ -n "$group" ]; then
  optimize=${COV_OPTIMIZE:-OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1}
else
  optimize=${COV_UNIT_OPTIMIZE:-OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1}
fi
read -r -a optimize <<< "$optimize"

# The top-level model's fast-path code goes to clang where it is installed,
# because at -O1 clang compiles it in about a third of the time g++ takes.
# At -O0 g++ is the faster one by far on the testbench's initial blocks, so
# they, the run-once code and the unit benches stay with the default
# compiler. COV_TOP_CXX set empty keeps the default compiler throughout.
fast_cxx=
if [ -n "$group" ]; then
  fast_cxx=${COV_TOP_CXX-$(compgen -c clang++ | sort -uV | tail -n 1)}
fi

# Runtime objects of one build, from the shared folder, compiled there first
# if no build has yet compiled them with the same command
share_runtime() {
  local obj=$1 top=$2
  shift 2
  local objects object command key shared
  objects=$(make -s --no-print-directory -C "$obj" -f "V$top.mk" "$@" --eval 'kn-runtime-objects: ; @echo $(VK_GLOBAL_OBJS)' \
    kn-runtime-objects) || return 1
  mkdir -p "$folder/build/runtime"
  for object in $objects; do
    command=$(make -s --no-print-directory -C "$obj" -f "V$top.mk" "$@" -n -B "$object") || return 1
    key=$(printf '%s\n' "$command" | md5sum | cut -c1-12)
    shared=$folder/build/runtime/$key
    (
      flock 7
      if [ ! -f "$shared/$object" ]; then
        mkdir -p "$shared.tmp" && cd "$shared.tmp" && echo "$command" && eval "$command" &&
          mv "$object" "$shared.$object" || exit 1
        mkdir -p "$shared" && mv "$shared.$object" "$shared/$object" && rm -rf "$shared.tmp"
      fi
    ) 7> "$shared.lock" || return 1
    cp "$shared/$object" "$obj/$object" || return 1
  done
}

# One build per file list, top, defines, C sources and test group
key=$(printf '%s\n' "$file_list" "$top" "${defines[@]}" "${c_sources[@]}" "${size_file[@]}" "$group" |
  md5sum | cut -c1-12)
build=$folder/build/$top-$key
mkdir -p "$folder/build"

(
  flock 9
  [ -f "$build/ok" ] && exit 0
  [ -f "$build/failed" ] && exit 1

  # At most COV_BUILD_SLOTS builds at once, whatever make -j allows, because
  # a top-level build takes several GB
  while :; do
    for slot in $(seq 1 "$build_slots"); do
      exec 8> "$folder/build/slot-$slot.lock"
      flock -n 8 && break 2
      exec 8>&-
    done
    sleep 2
  done
  rm -rf "$build"
  mkdir -p "$build"
  objects=()
  # C sources of the bench, compiled once for every build that names them
  mkdir -p "$folder/build/c"
  for source in "${c_sources[@]}"; do
    source_key=$(md5sum < "$source" | cut -c1-12)
    object=$folder/build/c/$(basename "$source" .c)-$source_key.o
    if ! (
      flock 7
      [ -f "$object" ] && exit 0
      cc -std=gnu99 -O2 -fPIC -I"$($verilator --getenv VERILATOR_ROOT)/include" \
        -c -o "$object.tmp" "$source" && mv "$object.tmp" "$object"
    ) 7> "$object.lock" >> "$build/build.log" 2>&1; then
      touch "$build/failed"
      exit 1
    fi
    objects+=("$object")
  done
  list=$file_list
  if [ -n "$group" ]; then
    if ! python3 "$here/trim_tb.py" --list "$file_list" --out "$build/tb" "${trim[@]}" \
      > "$build/tests" 2>> "$build/build.log"; then
      touch "$build/failed"
      exit 1
    fi
    list=$build/tb/tb.f
  fi
  if ! python3 "$here/flat_list.py" "$list" "$build/sources.f" 2>> "$build/build.log"; then
    touch "$build/failed"
    exit 1
  fi
  covers=()
  while read -r cover; do covers+=("$cover"); done < <(python3 "$here/cover_files.py" "$list")
  echo "$verilator ${size_file[*]} ${defines[*]} $build/sources.f ${covers[*]} $top" > "$build/command"
  TIMEFORMAT='verilate: %R s wall, %U s user, %S s system'
  if ! { time "$verilator" -f "$here/verilator.f" "$here/coverage.vlt" --top-module "$top" -Mdir "$build/obj" \
    "${size_file[@]}" "${defines[@]}" -f "$build/sources.f" "${covers[@]}" "${objects[@]}" >> "$build/build.log" 2>&1; } \
    2>> "$build/build.log"; then
    touch "$build/failed"
    exit 1
  fi

  # Testbench initial blocks go with the run-once code at -O0. Verilator
  # inlines every task call into them, and one such file of a top-level group
  # took over 15 minutes of compiler time at -O1.
  initial=$(grep -l '^VlCoroutine V[A-Za-z0-9_]*___eval_initial__' "$build/obj"/*.cpp |
    grep -v '__Slow\.cpp$' | xargs -r -n1 basename | sed 's/\.cpp$//' | tr '\n' ' ')
  if [ -n "$initial" ]; then
    {
      echo "VM_CLASSES_FAST := \$(filter-out $initial,\$(VM_CLASSES_FAST))"
      echo "VM_CLASSES_SLOW += $initial"
    } >> "$build/obj/V${top}_classes.mk"
  fi
  # The Verilator runtime library is compiled once for every build with the
  # same compile line, and copied in, which leaves it newer than the makefile
  if ! share_runtime "$build/obj" "$top" "${optimize[@]}" >> "$build/build.log" 2>&1; then
    touch "$build/failed"
    exit 1
  fi

  # Fast-path objects and their precompiled header by the other compiler, with
  # its own coroutine and warning flags
  fast_make=()
  if [ -n "$fast_cxx" ]; then
    {
      echo "\$(VK_OBJS_FAST) \$(VK_PCH_H).fast.gch: override CXX := $fast_cxx"
      echo "\$(VK_OBJS_FAST) \$(VK_PCH_H).fast.gch: override CPPFLAGS := \$(filter-out -fcoroutines \$(CFG_CXXFLAGS_NO_UNUSED),\$(CPPFLAGS)) -std=gnu++20 -faligned-new -Wno-everything"
    } > "$build/obj/fast_cxx.mk"
    fast_make=(-f fast_cxx.mk)
  fi

  # The initial-block files go first, largest first, because the largest alone
  # takes most of a top-level build's wall time
  first=()
  if [ -n "$initial" ]; then
    read -r -a first <<< "$(cd "$build/obj" && ls -S $(printf '%s.cpp ' $initial) | sed 's/\.cpp$/.o/' | tr '\n' ' ')"
  fi
  TIMEFORMAT='compile: %R s wall, %U s user, %S s system'
  if { time make -C "$build/obj" -f "V$top.mk" -j "$compile_jobs" "${optimize[@]}" "${fast_make[@]}" "${first[@]}" default \
    >> "$build/build.log" 2>&1; } \
    2>> "$build/build.log"; then
    touch "$build/ok"
  else
    touch "$build/failed"
    exit 1
  fi
) 9> "$build.lock"
if [ $? -ne 0 ]; then
  grep -E '^%Error|error:' "$build/build.log" | head -20
  echo "coverage build failed: $build/build.log"
  exit 2
fi

# Random start state for every variable, drawn from the seed
rm -f coverage.dat
echo "build $build"
grep -E '^(verilate|compile):' "$build/build.log"

# The run is limited in CPU time, which does not grow with the machine's
# load, and in wall time only as a last resort
(
  ulimit -S -c 0
  ulimit -S -t "$run_cpu"
  exec timeout --kill-after=10 "$run_timeout" "$build/obj/V$top" +verilator+seed+$((seed + 1)) \
    +verilator+rand+reset+2 "${plusargs[@]}"
)
code=$?
if [ $code -eq 124 ] || [ $code -eq 137 ]; then
  echo "ERROR run stopped after $run_timeout s"
  exit 1
fi
if [ $code -eq 152 ]; then
  echo "ERROR run stopped after $run_cpu CPU seconds"
  exit 1
fi
if [ $code -eq 0 ] && [ ! -s coverage.dat ]; then
  echo "ERROR no coverage.dat written"
  exit 1
fi
exit $code
