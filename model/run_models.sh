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

# a lost restart frame hides the restart; the run must end in that counterexample
sed 's/^  RESTART_LOSS: false;/  RESTART_LOSS: true;/' "$root/model/tun_link.m" > "$build/tun_link_loss.m"
grep -q '^  RESTART_LOSS: true;' "$build/tun_link_loss.m" || { echo "tun_link_loss: model not changed"; exit 1; }
rumur --threads 2 --deadlock-detection stuck --output "$build/tun_link_loss.c" "$build/tun_link_loss.m"
cc -O2 -mcx16 -o "$build/tun_link_loss" "$build/tun_link_loss.c" -lpthread
status=0
timeout 300 "$build/tun_link_loss" > "$build/tun_link_loss.log" 2>&1 || status=$?
if [ "$status" -ne 1 ] || ! grep -q "Assertion failed: .*unexpected continuation" "$build/tun_link_loss.log"; then
  echo "tun_link_loss: the known counterexample was not found, see $build/tun_link_loss.log"
  exit 1
fi
echo "tun_link_loss: known counterexample found (restart frame lost), $(grep 'states,' "$build/tun_link_loss.log")"

sed 's/^  NQ: 2;/  NQ: 1;/' "$root/model/tun_buffer.m" > "$build/tun_buffer_q1.m"
check tun_buffer_q1

cp "$root/model/tun_buffer.m" "$build/tun_buffer_d16.m"
check tun_buffer_d16 --bound 16
