#!/usr/bin/env bash
# Check that the simulator and synthesis are installed, and print their versions
status=0
for tool in poppy gatesyn; do
  if command -v "$tool" > /dev/null; then
    echo "$tool: $("$tool" --version 2>&1 | tail -n 1)"
  else
    echo "CI: $tool is not installed"
    status=1
  fi
done
exit $status
