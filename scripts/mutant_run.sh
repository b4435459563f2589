#!/usr/bin/env bash
# ============================================================================
# mutant_run.sh : apply one mutant to a copy and run its test
# ============================================================================

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
table=${MUTANT_TABLE:-dv/mutants.tsv}
folder=${MUTANT_DIR:-build/mutants}
simulator=${MUTANT_SIM:-fourstate}
time_limit=${MUTANT_TIMEOUT:-600}
cd "$root"

# The slice's rows run the slice's tests, named slc:TEST to make
case $table in
  dv/slc/*) block=slc ;;
  *) block= ;;
esac

usage() {
  echo "usage: $0 ID | --summary [--record] ID.." >&2
  exit 2
}

# ============================================================================
# Summary
# ============================================================================

# Waived rows and killed mutants pass; anything else fails the summary.
summary() {
  local record=$1
  shift
  local failed=0 killed=0 waived=0 id status reason row_status
  for id in "$@"; do
    row_status=$(awk -F'\t' -v id="$id" '$1 == id { print $7 }' "$table")
    if [ -s "$folder/$id.status" ]; then
      IFS=$'\t' read -r status reason < "$folder/$id.status"
    else
      status=not-run
      reason="no result in $folder/$id.status"
    fi
    if [[ $row_status == waived* ]]; then
      waived=$(( waived + 1 ))
      reason="$row_status, run gave $status"
    elif [ "$status" = killed ]; then
      killed=$(( killed + 1 ))
    else
      failed=$(( failed + 1 ))
    fi
    printf '%-6s %-10s %s\n' "$id" "$status" "$reason"
    if [ "$record" = yes ] && [[ $row_status != waived* ]]; then
      awk -F'\t' -v OFS='\t' -v id="$id" -v status="$status" \
        '$1 == id { $7 = status } { print }' "$table" > "$table.new"
      mv "$table.new" "$table"
    fi
  done
  echo "mutants${block:+ $block}: $killed killed, $waived waived, $failed not killed"
  [ "$failed" -eq 0 ]
}

case ${1:-} in
  "") usage ;;
  --summary)
    shift
    record=no
    if [ "${1:-}" = --record ]; then
      record=yes
      shift
    fi
    summary "$record" "$@"
    exit
    ;;
esac

# ============================================================================
# One mutant
# ============================================================================

id=$1
mkdir -p "$folder"
result=$folder/$id.status
rm -f "$result"

finish() {
  printf '%s\t%s\n' "$1" "$2" > "$result"
  echo "mutant $id: $1, $2"
  exit 0
}

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "$row" ] || finish error "no row $id in $table"
IFS=$'\t' read -r _ file line old new test _ _ <<< "$row"
[ "$test" != - ] || finish error "the row names no test"

# Copy of the sources
work=$folder/$id
rm -rf "$work"
mkdir -p "$work"
cp -r rtl "$work/rtl"
for item in dv syn tools Makefile; do
  [ -e "$item" ] && ln -s "$root/$item" "$work/$item"
done

# Fault
[ -f "$work/$file" ] || finish line-gone "$file is gone"
current=$(sed -n "${line}p" "$work/$file" | sed 's/^[[:space:]]*//; s/[[:space:]]*$//')
if [ "$current" != "$old" ]; then
  # A line moved by later edits is found again by its text, taking the
  # occurrence nearest to where it was drawn
  moved=$(sed 's/^[[:space:]]*//; s/[[:space:]]*$//' "$work/$file" \
    | OLD="$old" awk -v drawn="$line" '$0 == ENVIRON["OLD"] {
        distance = NR > drawn ? NR - drawn : drawn - NR
        if (best == "" || distance < best) { best = distance; found = NR }
      } END { print found }')
  [ -n "$moved" ] || finish line-gone "$file:$line now reads: $current"
  line=$moved
fi
NEW="$new" awk -v target="$line" \
  'NR == target { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] }
   { print }' "$root/$file" > "$work/$file"

# Test run
make -C "$work" test TEST="${block:+$block:}$test" SIMS="$simulator" \
  TEST_TIMEOUT="$time_limit" > "$work/make.log" 2>&1 || true
results=$(cat "$work"/build/test/"$simulator"/*/*.result 2>/dev/null || true)
rm -rf "$work"/build/test/"$simulator"/*/*.obj

[ -n "$results" ] || finish error "no result for $test, see $work/make.log"
if grep -q $'^FAIL\t.*\t\(exit code\|no .* line\)' <<< "$results"; then
  finish killed "$test failed"
elif grep -q $'\tcould not run, build error' <<< "$results"; then
  finish no-build "see $work/build/test/$simulator"
elif grep -q $'\ttime-out' <<< "$results"; then
  finish time-out "$test ran past $time_limit s"
elif grep -q $'^FAIL' <<< "$results"; then
  finish error "$(grep $'^FAIL' <<< "$results" | head -n 1 | cut -f 6)"
fi
finish survived "$test passed"
