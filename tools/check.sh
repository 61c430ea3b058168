#!/usr/bin/env bash
# Fails unless the team's simulator and synthesis tools are on PATH
set -euo pipefail
for tool in poppy gatesyn; do
  command -v "$tool" >/dev/null || { echo "missing tool: $tool"; exit 1; }
done
