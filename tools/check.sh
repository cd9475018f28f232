#!/usr/bin/env bash
# Fail unless the simulator and the synthesis tool are on PATH
set -euo pipefail
for tool in poppy gatesyn; do
  command -v "$tool" >/dev/null || { echo "missing tool: $tool"; exit 1; }
done
