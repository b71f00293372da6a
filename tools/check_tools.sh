#!/usr/bin/env bash
# Check that the simulator and synthesis tools are on the path
status=0
for tool in poppy gatesyn; do
  if command -v "$tool" > /dev/null 2>&1; then
    echo "tools: $tool $("$tool" --version 2>&1 | head -1)"
  else
    echo "tools: $tool missing"
    status=1
  fi
done
exit $status
