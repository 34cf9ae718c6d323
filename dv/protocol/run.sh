#!/bin/sh
# Rendezvous protocol model check
set -e
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/protocol}
threads=${MODEL_THREADS:-4}
symmetry=${MODEL_SYMMETRY:-heuristic}
limit=${MODEL_LIMIT:-3600}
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
    rumur --deadlock-detection stuck --symmetry-reduction "$symmetry" --threads "$threads" \
        --output "$out/$name.c" "$out/$name.m"
    echo "model $name: compiling"
    cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
    echo "model $name: checking with $threads threads, $symmetry symmetry reduction"
    start=$(date +%s)
    status=0
    timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1 || status=$?
    echo "model $name: finished in $(($(date +%s) - start)) s"
    if [ "$status" -eq 124 ]; then
        echo "model $name: FAILED, stopped after $limit s without a result"
        grep "explored" "$out/$name.log" | tail -1
        exit 1
    fi
    grep -E "No error found|error\(s\) found|states, .* rules fired" "$out/$name.log"
    if ! grep -q "No error found" "$out/$name.log"; then
        echo "model $name: FAILED, see $out/$name.log"
        exit 1
    fi
}

case "${2:-}" in
    "")
        check rendezvous SENDERS=1 SEND_SLOTS=2 RECV_SLOTS=2 GENS=4 TAGS=2
        check anysource SENDERS=2 SEND_SLOTS=1 RECV_SLOTS=2 GENS=2 TAGS=1
        check three_slots SENDERS=1 SEND_SLOTS=3 RECV_SLOTS=3 GENS=2 TAGS=1
        ;;
    # The larger configurations run past five minutes, so they run only on request
    three)
        check three_slots_two_tags SENDERS=1 SEND_SLOTS=3 RECV_SLOTS=3 GENS=2 TAGS=2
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
