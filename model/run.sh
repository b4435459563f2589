#!/bin/sh
# ============================================================================
# run.sh
# Generate, build and run the protocol models
# ============================================================================

set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${BUILD_DIR:-$here/../build/model}
limit=${MODEL_TIME_LIMIT:-300}
mkdir -p "$build"
rm -f "$build/run.failed"

# name model rumur-options constants
configs='
msg_line  cghn_msg    -         ADDRS=1 VALUES=2 SCRUB_ON=false
msg_pair  cghn_msg    --bound=34 CLUSTERS=2 FENCE_CL=1 ADDRS=2 WAYS=2 VALUES=2 WRITES=1 EVICT_ON=false CS_ON=false CI_ON=false MI_ON=false ROGUE_ON=false SCRUB_ON=false LIVE_ON=false
msg_set   cghn_msg    --bound=32 CLUSTERS=2 FENCE_CL=1 ADDRS=2 WAYS=1 VALUES=2 WRITES=1 UP_ON=false EVICT_ON=false CS_ON=false CI_ON=false ROGUE_ON=false SCRUB_ON=false LIVE_ON=false
sfpipe_1  cghn_sfpipe -         WAYS=1
sfpipe_2  cghn_sfpipe -         WAYS=2 TOKENS=2
sflost_1  cghn_sfpipe -         WAYS=1 TOKENS=2 POISON_ON=true SHARERS_ON=true LOST_CLEAR_ON=true LIVE_ON=false
sflost_2  cghn_sfpipe -         WAYS=2 TOKENS=1 POISON_ON=true SHARERS_ON=true LOST_CLEAR_ON=true LIVE_ON=false
slc_req   cghn_slc_line -       ENTRIES=3 IDS=2 PARTIAL_ON=false FAIL_ON=false WALK_ON=false LIVE_ON=false
slc_part  cghn_slc_line -       ENTRIES=2 IDS=1 FAIL_ON=false WALK_ON=false
slc_fill  cghn_slc_line -       ENTRIES=2 IDS=1 PARTIAL_ON=false WALK_ON=false
slc_walk  cghn_slc_line -       ENTRIES=1 IDS=1
slc_all   cghn_slc_line -       ENTRIES=2 IDS=1 LIVE_ON=false
'

run_config() {
  name=$1 model=$2 opts=$3
  shift 3
  src=$build/$name.m
  cp "$here/$model.m" "$src"
  for setting in "$@"; do
    key=${setting%%=*}
    value=${setting#*=}
    sed -i "s/^\(  $key *: \)[^;]*;/\1$value;/" "$src"
    grep -q "^  $key *: $value;" "$src" || { echo "$name: no constant $key"; return 1; }
  done
  [ "$opts" = "-" ] && opts=
  rumur $opts --output "$build/$name.c" "$src" > "$build/$name.gen.log" 2>&1 || { echo "$name: rumur failed"; return 1; }
  cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread 2> "$build/$name.cc.log" || { echo "$name: cc failed"; return 1; }
  start=$(date +%s)
  timeout "$limit" "$build/$name" > "$build/$name.log" 2>&1
  rc=$?
  took=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$build/$name.log")
  if [ $rc -eq 0 ] && grep -q "No error found" "$build/$name.log"; then
    echo "$name: pass, ${states} states, ${took} s"
    return 0
  fi
  if [ $rc -eq 124 ]; then
    echo "$name: FAIL, time limit of $limit s reached"
  else
    echo "$name: FAIL, see $build/$name.log"
  fi
  return 1
}

status=0
echo "$configs" | while read -r name model opts settings; do
  [ -z "$name" ] && continue
  if [ $# -gt 0 ]; then
    case " $* " in *" $name "*) ;; *) continue ;; esac
  fi
  # shellcheck disable=SC2086
  run_config "$name" "$model" "$opts" $settings || echo fail >> "$build/run.failed"
done
if [ -e "$build/run.failed" ]; then
  rm -f "$build/run.failed"
  exit 1
fi
exit 0
