#!/bin/sh
# Build and run the tunnel receive models. Each run stops after five minutes.
set -e
root=$(cd "$(dirname "$0")/.." && pwd)
build="${MODEL_BUILD:-$root/build/model}"
mkdir -p "$build"

compile() {
  name=$1
  shift
  rumur --threads 2 --deadlock-detection stuck "$@" --output "$build/$name.c" "$build/$name.m"
  cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread
}

check() {
  name=$1
  shift
  compile "$name" "$@"
  if ! timeout 300 "$build/$name" > "$build/$name.log" 2>&1; then
    echo "$name: failed or timed out, see $build/$name.log"
    exit 1
  fi
  grep -q "No error found" "$build/$name.log" || { echo "$name: no verdict"; exit 1; }
  echo "$name: $(grep 'states,' "$build/$name.log")"
}

# a variant that must end in the given error
expect_error() {
  name=$1
  message=$2
  compile "$name"
  status=0
  timeout 300 "$build/$name" > "$build/$name.log" 2>&1 || status=$?
  if [ "$status" -ne 1 ] || ! grep -q "$message" "$build/$name.log"; then
    echo "$name: the expected counterexample was not found, see $build/$name.log"
    exit 1
  fi
  echo "$name: counterexample as expected ($message), $(grep 'states,' "$build/$name.log")"
}

# copy a model with its constants changed; every change must take effect
variant() {
  model=$1
  name=$2
  shift 2
  cp "$root/model/$model" "$build/$name.m"
  for setting in "$@"; do
    constant=${setting%%=*}
    value=${setting#*=}
    sed -i "s/^  $constant: [a-z0-9]*;/  $constant: $value;/" "$build/$name.m"
    grep -q "^  $constant: $value;" "$build/$name.m" || { echo "$name: $constant not set"; exit 1; }
  done
}

variant tun_link.m tun_link
check tun_link

# without the session compare, a lost restart frame hides the restart
variant tun_link.m tun_link_flag_only SESSION_CHECK=false
expect_error tun_link_flag_only "Assertion failed: .*unexpected continuation"

variant tun_buffer.m tun_buffer_q1 NQ=1
check tun_buffer_q1

variant tun_buffer.m tun_buffer_d16
check tun_buffer_d16 --bound 16

# orders of the read engine that lose cells or park a queue for good
variant tun_buffer.m tun_buffer_end_with_fill NQ=1 END_WITH_FILL=true
expect_error tun_buffer_end_with_fill "Assertion failed: .*reader frees a cell before it has loaded the head"

variant tun_buffer.m tun_buffer_late_start NQ=1 LATE_START=true
expect_error tun_buffer_late_start 'invariant "no cell both free and live, none leaked" failed'

variant tun_buffer.m tun_buffer_walk_keeps_head_cell NQ=1 WALK_KEEPS_HEAD_CELL=true
expect_error tun_buffer_walk_keeps_head_cell "Assertion failed: .*reader entered an uncommitted head"

variant tun_buffer.m tun_buffer_wait_misses_commit NQ=1 WAIT_MISSES_COMMIT=true
expect_error tun_buffer_wait_misses_commit 'invariant "a parked queue waits on an open reserve" failed'

variant tun_buffer.m tun_buffer_timeout_walks_read_packet NQ=1 TIMEOUT_WALKS_READ_PACKET=true
expect_error tun_buffer_timeout_walks_read_packet "Assertion failed: .*reader frees a cell before it has loaded the head"

# deliberate test bugs in copies of the model, each must be caught
mutant() {
  name=tun_buffer_$1
  sed "$2" "$root/model/tun_buffer.m" > "$build/$name.m"
  sed -i 's/^  NQ: 2;/  NQ: 1;/' "$build/$name.m"
  if cmp -s "$root/model/tun_buffer.m" "$build/$name.m" || [ "$(diff "$root/model/tun_buffer.m" "$build/$name.m" | grep -c '^>')" -ne 2 ]; then
    echo "$name: mutant not applied"
    exit 1
  fi
  expect_error "$name" "$3"
}

mutant no_refusal '/^  if !(ctx_c\[s\]\.state = OPEN/s/.*/  if true then/' \
  "Assertion failed: .*reader entered an uncommitted cell"
mutant working_reserve '/^  if !(ctx_c\[s\]\.state = OPEN/s/ctx_c/ctx_w/g' \
  "Assertion failed: .*reader entered an uncommitted cell"
mutant walk_keeps_last '/^  release(q, c);$/s/.*/  if !walk then release(q, c); end;/' \
  'invariant "no cell both free and live, none leaked" failed'
mutant head_past_reserve 's/(lane\[q\]\.state = LANE_IDLE & context\[q\]\.head_cell != q_c\[q\]\.res)/(lane[q].state = LANE_IDLE)/' \
  "Assertion failed: .*reader entered an uncommitted head"
mutant commit_keeps_wait '/^procedure commit/,/^end;/s/^    context\[q\]\.wait := false;$/    context[q].wait := context[q].wait;/' \
  'invariant "a parked queue waits on an open reserve" failed'
