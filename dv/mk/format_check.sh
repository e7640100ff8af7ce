#!/usr/bin/env bash
# Fail on any listed SystemVerilog file that make format would change.
# Usage: dv/mk/format_check.sh FILE...
set -u

if ! command -v verible-verilog-format > /dev/null; then
  echo "FAIL   format check: verible-verilog-format not found"
  exit 1
fi
if [[ $# -eq 0 ]]; then
  echo "FAIL   format check: no files given"
  exit 1
fi

# One file at a time, because the formatter verifies several files only in
# place. A file it cannot parse exits 0 with a syntax error on stderr, so any
# message counts as a failure.
changed=()
broken=()
for file in "$@"; do
  if [[ ! -f $file ]]; then
    broken+=("$file (no such file)")
    continue
  fi
  messages=$(verible-verilog-format --verify "$file" 2>&1 > /dev/null)
  status=$?
  if [[ $status -eq 0 && -z $messages ]]; then
    continue
  elif [[ $status -eq 1 && $messages == "$file: Needs formatting." ]]; then
    changed+=("$file")
  else
    broken+=("$file (exit $status: ${messages%%$'\n'*})")
  fi
done

[[ ${#changed[@]} -gt 0 ]] && printf 'unformatted: %s\n' "${changed[@]}"
[[ ${#broken[@]} -gt 0 ]] && printf 'not checked: %s\n' "${broken[@]}"
if [[ ${#changed[@]} -gt 0 || ${#broken[@]} -gt 0 ]]; then
  echo "format check: ${#changed[@]} of $# files would change (make format), ${#broken[@]} not checked"
  exit 1
fi
echo "format check: $# files clean"
