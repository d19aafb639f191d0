#!/usr/bin/env bash
# Check the tools of the machine image

set -u

status=0
for tool in gatesyn laypnr poppy eqcheck verilator slang; do
  if command -v "$tool" >/dev/null 2>&1; then
    echo "$tool: $(command -v "$tool")"
  else
    echo "ERROR: $tool is not on PATH; it comes with the machine image and cannot be installed by this script"
    status=1
  fi
done
if [ "$status" -ne 0 ]; then
  exit 1
fi

# Print each version
verilator --version
slang --version
poppy --version
gatesyn --version
laypnr -version
eqcheck --version
