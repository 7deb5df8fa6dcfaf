#!/bin/sh
# Build and run the tunnel receive models. Each run stops after five minutes.
set -e
root=$(cd "$(dirname "$0")/.." && pwd)
build="${MODEL_BUILD:-$root/build/model}"
mkdir -p "$build"

check() {
  name=$1
  shift
  rumur --threads 2 --deadlock-detection stuck "$@" --output "$build/$name.c" "$build/$name.m"
  cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread
  if ! timeout 300 "$build/$name" > "$build/$name.log" 2>&1; then
    echo "$name: failed or timed out, see $build/$name.log"
    exit 1
  fi
  grep -q "No error found" "$build/$name.log" || { echo "$name: no verdict"; exit 1; }
  echo "$name: $(grep 'states,' "$build/$name.log")"
}

cp "$root/model/tun_link.m" "$build/tun_link.m"
check tun_link

# without the session compare, a lost restart frame hides the restart; the
# run must end in that counterexample
sed 's/^  SESSION_CHECK: true;/  SESSION_CHECK: false;/' "$root/model/tun_link.m" > "$build/tun_link_flag_only.m"
grep -q '^  SESSION_CHECK: false;' "$build/tun_link_flag_only.m" || { echo "tun_link_flag_only: model not changed"; exit 1; }
rumur --threads 2 --deadlock-detection stuck --output "$build/tun_link_flag_only.c" "$build/tun_link_flag_only.m"
cc -O2 -mcx16 -o "$build/tun_link_flag_only" "$build/tun_link_flag_only.c" -lpthread
status=0
timeout 300 "$build/tun_link_flag_only" > "$build/tun_link_flag_only.log" 2>&1 || status=$?
if [ "$status" -ne 1 ] || ! grep -q "Assertion failed: .*unexpected continuation" "$build/tun_link_flag_only.log"; then
  echo "tun_link_flag_only: the counterexample without the session compare was not found, see $build/tun_link_flag_only.log"
  exit 1
fi
echo "tun_link_flag_only: counterexample found without the session compare (restart frame lost), $(grep 'states,' "$build/tun_link_flag_only.log")"

sed 's/^  NQ: 2;/  NQ: 1;/' "$root/model/tun_buffer.m" > "$build/tun_buffer_q1.m"
check tun_buffer_q1

cp "$root/model/tun_buffer.m" "$build/tun_buffer_d16.m"
check tun_buffer_d16 --bound 16
