#!/usr/bin/env bash
# Build a standalone C test and run it.
# Usage: dv/mk/run_c.sh RUN_DIR SEED SOURCE...
set -eu
dir=$1
seed=$2
shift 2
mkdir -p "$dir"
gcc -O2 -Wall -Wextra -std=gnu11 -Idv/model -o "$dir/test.bin" "$@" -lm
exec "$dir/test.bin" "$seed"
