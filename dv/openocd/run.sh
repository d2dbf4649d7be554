#!/bin/bash
# OpenOCD against the simulation over remote_bitbang

set -u
simulator=$1
shift
here=$(cd "$(dirname "$0")" && pwd)
work=$(mktemp -d)
trap 'kill $sim_pid 2>/dev/null; rm -rf "$work"' EXIT

# Start the simulation and wait for its port
timeout 120 "$simulator" +TEST=openocd "$@" > "$work/sim.log" 2>&1 &
sim_pid=$!
port=""
for _ in $(seq 1 300); do
  port=$(sed -n 's/^RBB_PORT \([0-9]*\)$/\1/p' "$work/sim.log")
  [ -n "$port" ] && break
  kill -0 $sim_pid 2>/dev/null || break
  sleep 0.2
done
if [ -z "$port" ]; then
  cat "$work/sim.log"
  echo "TEST FAILED: openocd (simulation gave no port)"
  exit 1
fi
echo "simulation listens on port $port"

# Take the SEGSEL length from the cluster count that the simulation reports
clusters=$(sed -n 's/.* start, \([0-9]*\) clusters.*/\1/p' "$work/sim.log" | head -n 1)
if [ -z "$clusters" ]; then
  cat "$work/sim.log"
  echo "TEST FAILED: openocd (simulation gave no cluster count)"
  exit 1
fi
echo "simulation has $clusters clusters"

# Read IDCODE, write and read back SEGSEL, shift BYPASS
WM_RBB_PORT=$port WM_CLUSTERS=$clusters timeout 90 openocd -f "$here/wm.cfg" -f "$here/scans.tcl" > "$work/openocd.log" 2>&1
openocd_rc=$?
wait $sim_pid
sim_rc=$?
cat "$work/openocd.log"
cat "$work/sim.log"

if [ $openocd_rc -ne 0 ] || ! grep -q "^SCANS PASSED" "$work/openocd.log"; then
  echo "TEST FAILED: openocd (OpenOCD exit $openocd_rc)"
  exit 1
fi
if [ $sim_rc -ne 0 ]; then
  echo "TEST FAILED: openocd (simulation exit $sim_rc)"
  exit 1
fi
exit 0
