#!/usr/bin/env bash
# Simulator batch of one testbench
# Usage: sim_batch.sh OUT ROWS TIMEOUT SOURCE_OPTIONS...

set -u
out="$1"
rows="$2"
timeout="$3"
shift 3
rm -rf "$out"
mkdir -p "$out"
start=$(date +%s.%N)

# Let rows call the testbench's own C code
calls=""
for word in "$@"; do
  case "$word" in *.c) calls="--calls-out" ;; esac
done
"${SIM_EXE:-poppy}" batch --plain --threads 1 -j 1 --timeout "$timeout" $calls "$@" \
  --lanes "$rows" --out "$out/batch" > "$out/batch.log" 2>&1
echo "batch: $(tail -1 "$out/batch.log")"

# Leave the output, exit code (or timeout) and seconds of row N in OUT/N.log, .status, .seconds
previous=$start
n=0
while IFS= read -r _; do
  dir="$out/batch/rows/$n"
  cat "$dir/stdout" "$dir/stderr" > "$out/$n.log" 2> /dev/null
  record=$(awk -v n="$n" '$1 == n {print $3, $4}' "$out/batch/records.txt" 2> /dev/null)
  case "$record" in
    "EXIT status="*) echo "${record#EXIT status=}" > "$out/$n.status" ;;
    *timeout*) echo timeout > "$out/$n.status" ;;
    *) echo "no record" > "$out/$n.status"; cat "$out/batch.log" >> "$out/$n.log" ;;
  esac
  end=$(stat -c %.9Y "$dir/stdout" 2> /dev/null || date +%s.%N)
  awk -v a="$end" -v b="$previous" 'BEGIN {printf "%.1f\n", a - b}' > "$out/$n.seconds"
  previous=$end
  n=$((n + 1))
done < "$rows"
