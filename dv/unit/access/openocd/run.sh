#!/usr/bin/env bash
# ============================================================================
# run.sh : run the OpenOCD access test against the testbench
# ============================================================================
#
# Usage: run.sh BUILD_DIR SIMULATOR_COMMAND...
# The simulator command runs tb_access_openocd and passes it
# +rbb_port_file=BUILD_DIR/port.

set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
build=$1
shift
mkdir -p "$build"
rm -f "$build/port"

if ! command -v openocd > /dev/null; then
  echo "FAIL openocd not found"
  exit 1
fi

"$@" > "$build/sim.log" 2>&1 &
sim_pid=$!
trap 'kill "$sim_pid" 2> /dev/null || true' EXIT

# The testbench writes its port once it listens.
for _ in $(seq 600); do
  [ -s "$build/port" ] && break
  if ! kill -0 "$sim_pid" 2> /dev/null; then
    cat "$build/sim.log"
    echo "FAIL the testbench ended before it listened"
    exit 1
  fi
  sleep 0.5
done
if [ ! -s "$build/port" ]; then
  echo "FAIL the testbench did not listen"
  exit 1
fi
port=$(cat "$build/port")

openocd_status=0
timeout 600 openocd -f "$here/sno_tap.cfg" -c "remote_bitbang port $port" \
  -f "$here/access_test.tcl" > "$build/openocd.log" 2>&1 || openocd_status=$?

sim_status=0
wait "$sim_pid" || sim_status=$?
trap - EXIT

cat "$build/openocd.log"
cat "$build/sim.log"

verdict=0
if [ "$openocd_status" -ne 0 ]; then
  echo "FAIL OpenOCD exited with $openocd_status"
  verdict=1
fi
if ! grep -q '^PASS OpenOCD' "$build/openocd.log"; then
  echo "FAIL OpenOCD did not finish its checks"
  verdict=1
fi
# Without a target OpenOCD always warns that gdb has nothing to serve.
if grep -E '^(Error|Warn)|FAIL' "$build/openocd.log" |
  grep -vq '^Warn : gdb services need one or more targets defined'; then
  echo "FAIL OpenOCD reported an error or warning"
  verdict=1
fi
if [ "$sim_status" -ne 0 ] || ! grep -q '^PASS' "$build/sim.log" || grep -q '^FAIL' "$build/sim.log"; then
  echo "FAIL the testbench exited with $sim_status"
  verdict=1
fi
[ "$verdict" -eq 0 ] && echo "PASS access OpenOCD test"
exit "$verdict"
