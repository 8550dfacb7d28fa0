#!/bin/sh
set -e
model=$(dirname "$0")/agr_flood.m
build=${1:-build/murphi}
mkdir -p "$build"
status=0

build_scope() {
  name=$1
  threads=$2
  shift 2
  sed -e "" "$@" "$model" > "$build/$name.m"
  rumur --quiet --pack-state off --threads "$threads" "$build/$name.m" -o "$build/$name.c"
  cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread
}

check() {
  name=$1
  shift
  build_scope "$name" "${THREADS:-0}" "$@"
  start=$(date +%s)
  if timeout 300 "$build/$name" > "$build/$name.log" 2>&1; then
    echo "$name: $(grep -a 'states,' "$build/$name.log" | sed 's/ in [0-9]*s\.$//'), $(($(date +%s) - start)) s"
  else
    echo "$name: FAILED after $(($(date +%s) - start)) s, see $build/$name.log"
    status=1
  fi
}

# a scope that must fail with the given message, to keep a known-bad rule on record. It runs on
# one thread, so that the search is breadth first and finds the shortest counterexample whatever
# the machine.
check_fails() {
  name=$1
  message=$2
  shift 2
  build_scope "$name" 1 "$@"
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

pair="s/NUM_NODES: 4;/NUM_NODES: 2;/"
pinned="s/LATER_LINK: 2;/LATER_LINK: -1;/"
other_ports="s/OTHER_PORT_FAULTS: false;/OTHER_PORT_FAULTS: true;/"
lost_ack="s/ACK_DROPS: 0;/ACK_DROPS: 1;/"
origin_dropped="s/ORIGIN_KEPT: true;/ORIGIN_KEPT: false;/"
idle_start="s/IDLE_STARTS: false;/IDLE_STARTS: true;/"
smallest_record="s/RECORD_SIZE: 4;/RECORD_SIZE: 1;/"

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
check record_full_cycle -e "$pair" -e "$pinned" -e "$other_ports" -e "$smallest_record"
check lost_acknowledgment -e "$pair" -e "$pinned" -e "$lost_ack"
check start_without_window -e "$pair" -e "$other_ports" \
  -e 's/LATER_LINK: 2;/LATER_LINK: 0;/' \
  -e 's/MAX_FAULTS: 2;/MAX_FAULTS: 1;/' \
  -e 's/MAX_NOTICES: 4;/MAX_NOTICES: 2;/' \
  -e 's/MAX_EPOCH: 2;/MAX_EPOCH: 3;/' \
  -e "$idle_start"

# known-bad rules
check_fails declared_port_copy "a first copy of a notice the node has taken missed the record" \
  -e "$pair" -e "$pinned" -e "$other_ports" \
  -e 's/DECLARED_PORT_HOLD: true;/DECLARED_PORT_HOLD: false;/'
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

check_fails first_copy_unchecked "a first copy of a notice the node has taken missed the record" \
  -e "$pair" -e "$pinned" -e "$other_ports" -e "$smallest_record" \
  -e 's/FIRST_COPY_LOOKUP: true;/FIRST_COPY_LOOKUP: false;/'
check_fails stale_owed_clear "a deferred notice is recorded again before flood-busy clears" \
  -e "$pair" -e "$pinned" -e "$other_ports" -e "$smallest_record" \
  -e 's/OWED_CLEAR_FORWARDED: true;/OWED_CLEAR_FORWARDED: false;/'
check_fails far_end_origin_write "a deferred notice is recorded again before flood-busy clears" \
  -e "$pair" -e "$pinned" -e "$other_ports" -e "$smallest_record" \
  -e 's/ORIGIN_PART_OWN: true;/ORIGIN_PART_OWN: false;/'
check_fails lookup_before_deferral_write "a resend of a recorded notice found unseen in the map" \
  -e "$pair" -e "$pinned" -e "$other_ports" -e "$smallest_record" \
  -e 's/ = UNREAD & defer_count(n) = 0$/ = UNREAD/'
check_fails owed_forward_first_copy "a first copy of a notice the node has taken missed the record" \
  -e "$pair" -e "$pinned" -e "$other_ports" -e "$smallest_record" \
  -e 's/r.resent\[k\] := true;/r.resent[k] := false;/'

exit $status
