#!/bin/sh
# Runs the elaboration check given as arguments and also fails when gatesyn
# reports an array read that can pass the end of its array (SV-276), which it
# prints as a warning only.
set -u

output=$("$@" 2>&1)
status=$?
printf '%s\n' "$output"
if [ $status -ne 0 ]; then
  exit $status
fi
if printf '%s\n' "$output" | grep -q '^Warning: \[SV-276\]'; then
  echo "elaboration check: an array read can pass the end of its array" >&2
  exit 1
fi
