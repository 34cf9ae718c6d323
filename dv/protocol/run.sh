#!/bin/sh
# Rendezvous protocol model check
set -e
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/protocol}
mkdir -p "$out"

# Generate, build and run one configuration
check() {
    name=$1
    shift
    echo "model $name: generating"
    sed "$@" "$here/rendezvous.m" > "$out/$name.m"
    rumur --deadlock-detection stuck --output "$out/$name.c" "$out/$name.m"
    echo "model $name: compiling"
    cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
    echo "model $name: checking"
    "$out/$name" > "$out/$name.log" 2>&1 || true
    grep -E "No error found|error\(s\) found|states, .* rules fired" "$out/$name.log"
    grep -q "No error found" "$out/$name.log"
}

# The abort configuration runs past five minutes, so it is run only on request
if [ "${2:-}" = abort ]; then
    check rendezvous_abort -e 's/^  ABORTS: 0;/  ABORTS: 1;/'
else
    check rendezvous -e 's/^  ABORTS: 0;/  ABORTS: 0;/'
fi
