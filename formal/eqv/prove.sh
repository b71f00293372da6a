#!/usr/bin/env bash
# Prove a planted fault equivalent to the unchanged RTL with eqy
# Usage: prove.sh CONFIG GOLD_ROOT GATE_ROOT WORKDIR

set -u

config="$(cd "$(dirname "$1")" && pwd)/$(basename "$1")"
gold="$(cd "$2" && pwd)"
gate="$(cd "$3" && pwd)"
work="$4"

rm -rf "$work"
mkdir -p "$work"
cd "$work" || exit 2
ln -s "$gold" gold
ln -s "$gate" gate

echo "eqv: $(basename "$config") in $work"
timeout "${EQV_TIMEOUT:-2700}" eqy -f -j "${EQV_JOBS:-2}" -d run "$config" > eqy.log 2>&1
rc=$?
if [ "$rc" -eq 0 ] && grep -q "DONE (PASS" eqy.log; then
  echo "eqv: PASS $(basename "$config")"
  exit 0
fi
tail -n 5 eqy.log
echo "eqv: FAIL $(basename "$config") (exit $rc)"
exit 1
