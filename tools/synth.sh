#!/bin/bash
# ============================================================================
# synth.sh : synthesis with some modules built apart
# ============================================================================

# Modules named by apart= are black boxes of the design, are synthesized
# alone and are appended to netlist.v. The equivalence check proves them
# alone, because a register that drives clears finds no partner in a check
# with free registers.

set -euo pipefail

here=$(dirname "$0")
apart=""
out=""
blackboxes=""
words=()
words_top=()
for word in "$@"; do
  case "$word" in
    apart=*) apart=${word#apart=} ;;
    blackboxes=*) blackboxes=${word#blackboxes=} ;;
    top=* | stages=*) words_top+=("$word") ;;
    out=*) out=${word#out=} ;;
    *) words+=("$word") ;;
  esac
done

if [ -z "$out" ]; then
  echo "synth.sh: missing setting out" >&2
  exit 2
fi

# Design
gatesyn "$here/synth.tcl" "${words[@]}" "${words_top[@]}" "out=$out" \
  "blackboxes=$blackboxes $apart"

# Modules apart, each with its own stages for the check
rm -rf "$out/apart"
for module in $apart; do
  gatesyn "$here/synth.tcl" "${words[@]}" "top=$module" \
    "out=$out/apart/$module" "stages=$out/apart/$module/stages" \
    "blackboxes=$blackboxes"
  cat "$out/apart/$module/netlist.v" >> "$out/netlist.v"
done
