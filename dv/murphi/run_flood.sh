#!/bin/sh
set -e
model=$(dirname "$0")/agr_flood.m
build=${1:-build/murphi}
mkdir -p "$build"

check() {
  name=$1
  shift
  sed -e "" "$@" "$model" > "$build/$name.m"
  rumur --quiet --pack-state off --threads "${THREADS:-0}" "$build/$name.m" -o "$build/$name.c"
  cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread
  if timeout 300 "$build/$name" > "$build/$name.log" 2>&1; then
    echo "$name: $(grep -a 'states,' "$build/$name.log")"
  else
    echo "$name: FAILED, see $build/$name.log"
    exit 1
  fi
}

# a scope that must fail with the given message, to keep a known-bad rule on record
check_fails() {
  name=$1
  message=$2
  shift 2
  sed -e "" "$@" "$model" > "$build/$name.m"
  rumur --quiet --pack-state off --threads "${THREADS:-0}" "$build/$name.m" -o "$build/$name.c"
  cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread
  if timeout 300 "$build/$name" > "$build/$name.log" 2>&1; then
    echo "$name: passed, expected the error \"$message\""
    exit 1
  elif grep -q -a "$message" "$build/$name.log"; then
    echo "$name: fails as expected ($message)"
  else
    echo "$name: FAILED with another error, see $build/$name.log"
    exit 1
  fi
}

# each scope narrows the faults of the specified design to fit the time limit
check one_fault \
  -e 's/MAX_FAULTS: 2;/MAX_FAULTS: 1;/' \
  -e 's/MAX_NOTICES: 4;/MAX_NOTICES: 2;/' \
  -e 's/LATER_LINK: 2;/LATER_LINK: -1;/' \
  -e 's/ONE_WAY_FAULTS: false;/ONE_WAY_FAULTS: true;/' \
  -e 's/WIRE_LOSS: false;/WIRE_LOSS: true;/'
check two_faults_no_acks \
  -e 's/ACKS: true;/ACKS: false;/' \
  -e 's/LATER_LINK: 2;/LATER_LINK: -1;/' \
  -e 's/ONE_WAY_FAULTS: false;/ONE_WAY_FAULTS: true;/' \
  -e 's/WIRE_LOSS: false;/WIRE_LOSS: true;/'
check two_faults_far \
  -e 's/COMMITS: true;/COMMITS: false;/'
check two_faults_near \
  -e 's/LATER_LINK: 2;/LATER_LINK: 1;/' \
  -e 's/COMMITS: true;/COMMITS: false;/'
check two_nodes \
  -e 's/NUM_NODES: 4;/NUM_NODES: 2;/' \
  -e 's/LATER_LINK: 2;/LATER_LINK: -1;/' \
  -e 's/ONE_WAY_FAULTS: false;/ONE_WAY_FAULTS: true;/' \
  -e 's/WIRE_LOSS: false;/WIRE_LOSS: true;/' \
  -e 's/OTHER_PORT_FAULTS: false;/OTHER_PORT_FAULTS: true;/'

# commit sweeps with three faults on a pair, with the 8-bit and with the old 2-bit comparison
check commit_sweep \
  -e 's/NUM_NODES: 4;/NUM_NODES: 2;/' \
  -e 's/MAX_FAULTS: 2;/MAX_FAULTS: 3;/' \
  -e 's/MAX_NOTICES: 4;/MAX_NOTICES: 6;/' \
  -e 's/MAX_EPOCH: 2;/MAX_EPOCH: 3;/' \
  -e 's/LATER_LINK: 2;/LATER_LINK: -1;/' \
  -e 's/OTHER_PORT_FAULTS: false;/OTHER_PORT_FAULTS: true;/' \
  -e 's/ACKS: true;/ACKS: false;/'
check_fails commit_sweep_two_bit "a newer notice taken for an old one" \
  -e 's/NUM_NODES: 4;/NUM_NODES: 2;/' \
  -e 's/MAX_FAULTS: 2;/MAX_FAULTS: 3;/' \
  -e 's/MAX_NOTICES: 4;/MAX_NOTICES: 6;/' \
  -e 's/MAX_EPOCH: 2;/MAX_EPOCH: 3;/' \
  -e 's/LATER_LINK: 2;/LATER_LINK: -1;/' \
  -e 's/OTHER_PORT_FAULTS: false;/OTHER_PORT_FAULTS: true;/' \
  -e 's/ACKS: true;/ACKS: false;/' \
  -e 's/EPOCH_MOD: 256;/EPOCH_MOD: 4;/'
