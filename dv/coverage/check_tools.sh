#!/usr/bin/env bash
# Fail unless every program the coverage run calls is installed
missing=0
for tool in verilator verilator_coverage python3 cc c++ make flock md5sum timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "coverage: $tool is not installed"
    missing=1
  fi
done
[ $missing -eq 0 ] && echo "coverage: $(verilator --version)"

# clang is optional. Without it the top-level fast-path code goes to c++ as
# well, which takes longer but builds the same model.
fast_cxx=${COV_TOP_CXX-$(compgen -c clang++ | sort -uV | tail -n 1)}
if [ -n "$fast_cxx" ] && ! command -v "$fast_cxx" > /dev/null; then
  echo "coverage: $fast_cxx is not installed"
  missing=1
fi
if [ $missing -eq 0 ]; then
  echo "coverage: C++ compiler $(c++ --version | head -n 1)"
  echo "coverage: top-level fast-path code compiled by ${fast_cxx:-c++}: $(${fast_cxx:-c++} --version | head -n 1)"
fi
exit $missing
