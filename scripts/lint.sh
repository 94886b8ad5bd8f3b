#!/usr/bin/env bash
# Lint one build with Verilator and slang. Paths in the file list are relative to the repository root.
set -euo pipefail

if [[ $# -lt 1 || $# -gt 2 ]]; then
  echo "usage: $0 FILELIST [TOP]" >&2
  exit 2
fi

root="$(cd "$(dirname "$0")/.." && pwd)"
filelist="$(cd "$(dirname "$1")" && pwd)/$(basename "$1")"
top="${2:-qdc_ddrc}"
cd "$root"

status=0

echo "verilator: $filelist"
# rtl/qdc_lint.vlt holds the Verilator waivers, each with its reason.
if ! verilator --lint-only -Wall --top-module "$top" rtl/qdc_lint.vlt -f "$filelist"; then
  status=1
fi

echo "slang: $filelist"
if ! slang --quiet -Werror --top "$top" -f "$filelist"; then
  status=1
fi

exit "$status"
