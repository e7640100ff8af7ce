#!/usr/bin/env bash
# Check every Murphi model with Rumur. A missing tool, a model that does not
# build, an error found or a run past the limit fails.
# Usage: dv/mk/run_models.sh BUILD_DIR TIMEOUT_SECONDS MODEL...
set -u

build_dir=$1
limit=$2
shift 2
passed=0
failed=0

for tool in rumur cc; do
  if ! command -v "$tool" > /dev/null; then
    echo "model: $tool not found (apt-get install rumur)"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

if [[ $# -eq 0 ]]; then
  echo "model: no protocol model found"
  echo "0 passed, 1 failed"
  exit 1
fi

for model in "$@"; do
  name=$(basename "$model" .m)
  dir=$build_dir/$name
  rm -rf "$dir"
  mkdir -p "$dir"
  log=$dir/check.log
  if rumur --output "$dir/$name.c" "$model" > "$dir/rumur.log" 2>&1 &&
    cc -std=c11 -O2 -mcx16 -o "$dir/$name" "$dir/$name.c" -lpthread > "$dir/cc.log" 2>&1; then
    timeout --kill-after=10 "$limit" "$dir/$name" > "$log" 2>&1
    status=$?
    if [[ $status -eq 0 ]] && grep -q 'No error found' "$log"; then
      passed=$((passed + 1))
      echo "PASS   $name  $(grep -E 'states' "$log" | tail -n 1)"
    else
      failed=$((failed + 1))
      echo "FAIL   $name (exit $status)  $log"
      tail -n 20 "$log" | sed 's/^/       | /'
    fi
  else
    failed=$((failed + 1))
    echo "FAIL   $name does not build  $dir"
    cat "$dir/rumur.log" "$dir/cc.log" 2> /dev/null | tail -n 20 | sed 's/^/       | /'
  fi
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
