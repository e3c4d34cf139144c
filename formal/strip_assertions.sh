#!/usr/bin/env bash
# Copies RTL files without their ASSERTIONS sections, which read_slang cannot
# parse, into a work folder.
set -eu

out=$1
shift
mkdir -p "$out"
for source in "$@"; do
  target=$out/$(basename "$source")
  awk '/^  \/\/ ASSERTIONS$/ {skip = 1} /^endmodule/ {skip = 0} !skip' "$source" >"$target"

  # Only assertions may be dropped, never logic.
  dropped=$(awk '/^  \/\/ ASSERTIONS$/ {skip = 1} /^endmodule/ {skip = 0} skip' "$source")
  if grep -qE '\balways' <<<"$dropped"; then
    echo "$source: logic after the ASSERTIONS label" >&2
    exit 1
  fi
done
