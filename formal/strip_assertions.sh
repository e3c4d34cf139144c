#!/usr/bin/env bash
set -eu

out=$1
shift
mkdir -p "$out"

# COPIES WITHOUT ASSERTIONS
# read_slang cannot parse the units' own assertions, so each copy leaves out
# the assertion statements after the ASSERTIONS label, with their labels and
# action blocks. The logic that feeds them stays and is unused.
for source in "$@"; do
  target=$out/$(basename "$source")
  awk '
    /^  \/\/ ASSERTIONS$/ { tail = 1 }
    /^endmodule/ { tail = 0 }
    tail && !cut && /^ *[A-Za-z_][A-Za-z_0-9]* :$/ { label = $0; next }
    tail && /^ *([A-Za-z_][A-Za-z_0-9]* *: *)?(assert|assume|cover) property/ { cut = 1; depth = 0 }
    cut {
      depth += gsub(/\(/, "(") - gsub(/\)/, ")")
      if (depth == 0 && /;$/) cut = 0
      label = ""
      next
    }
    label != "" { print label; label = "" }
    { print }
  ' "$source" >"$target"

  if grep -qE '\b(assert|assume|cover) property\b' "$target"; then
    echo "$source: an assertion outside the ASSERTIONS part" >&2
    exit 1
  fi
done
