#!/usr/bin/env bash
# ============================================================================
# run.sh : runs every proof and fails on any open result
# ============================================================================

set -uo pipefail

cd "$(dirname "$0")"

build=../build/formal
jobs=${FORMAL_JOBS:-8}
limit=${FORMAL_TIMEOUT:-280}

mkdir -p "$build"

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------

# Every proof runs at once, each task in its own folder under the build
# folder, and the slowest bounds the wall time.
pids=()
names=()
for sby_file in *.sby; do
  name=${sby_file%.sby}
  timeout --kill-after=10 "$limit" \
    sby -f -j "$jobs" --prefix "$build/$name" "$sby_file" > "$build/$name.log" 2>&1 &
  pids+=("$!")
  names+=("$name")
done

# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------

# A task counts only with a DONE (PASS) line; a time-out, an undecided
# proof or an error fails the run.
failed=0
for i in "${!pids[@]}"; do
  name=${names[$i]}
  rc=0
  wait "${pids[$i]}" || rc=$?
  tasks=$(grep -c 'DONE (' "$build/$name.log")
  passed=$(grep -c 'DONE (PASS' "$build/$name.log")
  if [ "$rc" -ne 0 ] || [ "$tasks" -eq 0 ] || [ "$passed" -ne "$tasks" ]; then
    failed=1
    printf 'FAIL  %-16s rc %s, %s of %s tasks passed, see %s\n' \
      "$name" "$rc" "$passed" "$tasks" "$build/$name.log"
    grep -h 'DONE (\|failed assertion' "$build/$name.log" | grep -v 'DONE (PASS' | sed 's/^/      /'
  else
    printf 'PASS  %-16s %s tasks\n' "$name" "$tasks"
  fi
done

exit "$failed"
