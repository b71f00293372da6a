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

# List each design's sources as the build lists them, so that a split file is read too
for side in gold gate; do
  if ! sed -e "s#^+incdir+rtl/#+incdir+$side/rtl/#" -e "s#^rtl/#$side/rtl/#" \
    "$side/rtl/chn_dmc.f" > "$side.f"; then
    echo "eqv: FAIL $(basename "$config") (no source list in $side)"
    exit 2
  fi
done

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
