#!/bin/sh
set -e
model=$(dirname "$0")/agr_flood.m
build=${1:-build/murphi}
mkdir -p "$build"
status=0

build_scope() {
  name=$1
  shift
  sed -e "" "$@" "$model" > "$build/$name.m"
  rumur --quiet --pack-state off --threads "${THREADS:-0}" "$build/$name.m" -o "$build/$name.c"
  cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread
}

check() {
  name=$1
  shift
  build_scope "$name" "$@"
  start=$(date +%s)
  if timeout 300 "$build/$name" > "$build/$name.log" 2>&1; then
    echo "$name: $(grep -a 'states,' "$build/$name.log" | sed 's/ in [0-9]*s\.$//'), $(($(date +%s) - start)) s"
  else
    echo "$name: FAILED after $(($(date +%s) - start)) s, see $build/$name.log"
    status=1
  fi
}

# a scope that must fail with the given message, to keep a known-bad rule on record
check_fails() {
  name=$1
  message=$2
  shift 2
  build_scope "$name" "$@"
  if timeout 300 "$build/$name" > "$build/$name.log" 2>&1; then
    echo "$name: passed, expected the error \"$message\""
    status=1
  elif grep -q -a "$message" "$build/$name.log"; then
    echo "$name: fails as expected ($message)"
  else
    echo "$name: FAILED with another error, see $build/$name.log"
    status=1
  fi
}

# a scope that fails on a fault listed among the known issues, reported without failing the run
check_known() {
  name=$1
  shift
  build_scope "$name" "$@"
  if timeout 300 "$build/$name" > "$build/$name.log" 2>&1; then
    echo "$name: passed, but it is listed as a known failure"
    status=1
  else
    echo "$name: known failure, see $build/$name.log"
  fi
}

pair="s/NUM_NODES: 4;/NUM_NODES: 2;/"
pinned="s/LATER_LINK: 2;/LATER_LINK: -1;/"
other_ports="s/OTHER_PORT_FAULTS: false;/OTHER_PORT_FAULTS: true;/"
lost_ack="s/ACK_DROPS: 0;/ACK_DROPS: 1;/"
origin_dropped="s/ORIGIN_KEPT: true;/ORIGIN_KEPT: false;/"
idle_start="s/IDLE_STARTS: false;/IDLE_STARTS: true;/"

# a copy taken on a declared port after its entry was freed floods once more, and no more
check declared_port_copy -e "$pair" -e "$pinned" -e "$other_ports"

# full records at both ends of a link wait on each other for ever
check_known record_full_cycle -e "$pair" -e "$pinned" -e "$other_ports" \
  -e 's/RECORD_SIZE: 4;/RECORD_SIZE: 1;/'

check one_fault \
  -e 's/MAX_FAULTS: 2;/MAX_FAULTS: 1;/' \
  -e 's/MAX_NOTICES: 4;/MAX_NOTICES: 2;/' \
  -e 's/ONE_WAY_FAULTS: false;/ONE_WAY_FAULTS: true;/' \
  -e 's/WIRE_LOSS: false;/WIRE_LOSS: true;/'
check two_nodes -e "$pair" -e "$pinned" -e "$other_ports" \
  -e 's/ONE_WAY_FAULTS: false;/ONE_WAY_FAULTS: true;/' \
  -e 's/WIRE_LOSS: false;/WIRE_LOSS: true;/'
check record_full -e "$pair" -e "$pinned" -e "$other_ports" \
  -e 's/RECORD_SIZE: 4;/RECORD_SIZE: 2;/'
check lost_acknowledgment -e "$pair" -e "$pinned" -e "$lost_ack"
check start_without_window -e "$pair" -e "$other_ports" \
  -e 's/LATER_LINK: 2;/LATER_LINK: 0;/' \
  -e 's/MAX_FAULTS: 2;/MAX_FAULTS: 1;/' \
  -e 's/MAX_NOTICES: 4;/MAX_NOTICES: 2;/' \
  -e 's/MAX_EPOCH: 2;/MAX_EPOCH: 3;/' \
  -e "$idle_start"

# known-bad rules
check_fails origin_lost_in_merge "a resend of a recorded notice found unseen in the map" \
  -e "$origin_dropped" -e "$pair" -e "$pinned" -e "$other_ports" -e "$lost_ack"
check_fails start_without_raise "a commit before the flood of its epoch reached the node" \
  -e "$pair" -e "$other_ports" \
  -e 's/LATER_LINK: 2;/LATER_LINK: 0;/' \
  -e 's/MAX_FAULTS: 2;/MAX_FAULTS: 1;/' \
  -e 's/MAX_NOTICES: 4;/MAX_NOTICES: 2;/' \
  -e 's/MAX_EPOCH: 2;/MAX_EPOCH: 3;/' \
  -e "$idle_start" \
  -e '/^    raise_pending(n, sweep);$/d'
check_fails free_before_map_write "a resend of a recorded notice found unseen in the map" \
  -e "$pair" -e "$pinned" -e "$lost_ack" \
  -e 's/MAX_FAULTS: 2;/MAX_FAULTS: 1;/' \
  -e 's/MAX_NOTICES: 4;/MAX_NOTICES: 2;/' \
  -e 's/r.held\[k\] & !r.map_write\[k\] &/r.held[k] \&/' \
  -e '/^invariant "an entry is held until its map writes are done"/,/^$/d'
check_fails commit_sweep_two_bit "a fault announced with an epoch already committed" \
  -e "$pair" -e "$pinned" -e "$other_ports" \
  -e 's/MAX_FAULTS: 2;/MAX_FAULTS: 3;/' \
  -e 's/MAX_NOTICES: 4;/MAX_NOTICES: 6;/' \
  -e 's/MAX_EPOCH: 2;/MAX_EPOCH: 3;/' \
  -e 's/EPOCH_MOD: 256;/EPOCH_MOD: 4;/'

exit $status
