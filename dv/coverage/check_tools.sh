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
exit $missing
