#!/usr/bin/env bash
# Link a standalone C test from its objects and run it.
# Usage: dv/mk/run_c.sh RUN_DIR SEED OBJECT...
set -eu
dir=$1
seed=$2
shift 2
mkdir -p "$dir"
gcc -o "$dir/test.bin" "$@" -lm
exec "$dir/test.bin" "$seed"
