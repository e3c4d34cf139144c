#!/usr/bin/env bash
set -eu

out=$1
shift
mkdir -p "$out"

# COPIES WITHOUT ASSERTIONS
# read_slang cannot parse the units' own assertions, so each copy ends its
# module at the ASSERTIONS label.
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
