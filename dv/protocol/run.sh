#!/bin/sh
# Rendezvous protocol model check
set -e
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/protocol}
threads=${MODEL_THREADS:-4}
mkdir -p "$out"

# Generate, build and run one configuration: name, then NAME=VALUE constants
check() {
    name=$1
    shift
    : > "$out/$name.sed"
    for setting in "$@"; do
        echo "s/^  ${setting%%=*}: .*;/  ${setting%%=*}: ${setting#*=};/" >> "$out/$name.sed"
    done
    echo "model $name: generating ($*)"
    sed -f "$out/$name.sed" "$here/rendezvous.m" > "$out/$name.m"
    rumur --deadlock-detection stuck --threads "$threads" --output "$out/$name.c" "$out/$name.m"
    echo "model $name: compiling"
    cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
    echo "model $name: checking with $threads threads"
    start=$(date +%s)
    timeout "${MODEL_LIMIT:-3600}" "$out/$name" > "$out/$name.log" 2>&1 || true
    echo "model $name: finished in $(($(date +%s) - start)) s"
    grep -E "No error found|error\(s\) found|states, .* rules fired" "$out/$name.log"
    grep -q "No error found" "$out/$name.log"
}

case "${2:-}" in
    "")
        check rendezvous SENDERS=1 SEND_SLOTS=2 RECV_SLOTS=2 GENS=4 TAGS=2
        check anysource SENDERS=2 SEND_SLOTS=1 RECV_SLOTS=2 GENS=2 TAGS=1
        ;;
    # The larger configurations run past five minutes, so they run only on request
    three)
        check rendezvous_three SENDERS=1 SEND_SLOTS=3 RECV_SLOTS=3 GENS=2 TAGS=2
        ;;
    abort)
        check rendezvous_abort SENDERS=1 SEND_SLOTS=2 RECV_SLOTS=2 GENS=4 TAGS=2 ABORTS=1
        ;;
    anysource_abort)
        check anysource_abort SENDERS=2 SEND_SLOTS=1 RECV_SLOTS=2 GENS=2 TAGS=1 ABORTS=1
        ;;
    *)
        echo "unknown configuration ${2}" >&2
        exit 2
        ;;
esac
