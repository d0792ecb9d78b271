#!/usr/bin/env bash
# =============================================================================
# check_tools.sh : team tools on PATH, with their versions
# =============================================================================

set -uo pipefail

missing=0
for tool in gatesyn poppy laypnr eqcheck; do
  if path=$(command -v "$tool"); then
    echo "found $tool at $path: $("$tool" --version 2>&1 | head -n 1)"
  else
    echo "ERROR: $tool is not on PATH" >&2
    missing=1
  fi
done
exit $missing
