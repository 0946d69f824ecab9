#!/usr/bin/env bash
# Format the RTL and checker files, or check their format

set -uo pipefail
cd "$(dirname "$0")/.."

mode="${1:-}"
shift || true
formatter="${VERIBLE_FORMAT:-verible-verilog-format}"
flags="lint/verible.flags"

if [[ "$mode" != "check" && "$mode" != "apply" ]]; then
  echo "usage: lint/format.sh check|apply [FILE...]" >&2
  exit 2
fi

# Refuse to run without the formatter or its options
if ! command -v "$formatter" > /dev/null; then
  echo "FAIL format: $formatter not found"
  exit 1
fi
if [[ ! -f "$flags" ]]; then
  echo "FAIL format: $flags not found"
  exit 1
fi

if (( $# )); then
  files=("$@")
else
  mapfile -t files < <(find rtl -name '*.sv' | LC_ALL=C sort)
fi
if (( ${#files[@]} == 0 )); then
  echo "FAIL format: no RTL files found"
  exit 1
fi

version="$("$formatter" --version 2>&1 | tr '\t' ' ' | paste -sd ' ')"
echo "format: $mode ${#files[@]} files with $flags ($version)"

scratch="$(mktemp)"
trap 'rm -f "$scratch"' EXIT
differ=0
refused=0
for file in "${files[@]}"; do
  # Format to a scratch file, so that a refused file is never touched
  if ! "$formatter" --flagfile="$flags" "$file" > "$scratch" 2> "$scratch.err"; then
    echo "FAIL format: $file refused by the formatter: $(head -3 "$scratch.err" | paste -sd ' ')"
    refused=$((refused + 1))
    continue
  fi
  if cmp -s "$file" "$scratch"; then
    continue
  fi
  differ=$((differ + 1))
  if [[ "$mode" == "apply" ]]; then
    cat "$scratch" > "$file"
    echo "format: rewrote $file"
  else
    echo "FAIL format: $file differs from the formatter's output"
  fi
done
rm -f "$scratch.err"

if [[ "$mode" == "apply" ]]; then
  echo "format: rewrote $differ of ${#files[@]} files, $refused refused"
else
  echo "format: $differ of ${#files[@]} files differ, $refused refused"
fi
(( refused == 0 )) && { [[ "$mode" == "apply" ]] || (( differ == 0 )); }
