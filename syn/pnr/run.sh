#!/usr/bin/env bash
set -euo pipefail

block=${1:?usage: syn/pnr/run.sh BLOCK [synth|finish]}
step=${2:-finish}
root=$(cd "$(dirname "$0")/../.." && pwd)
work=${PNR_WORK:-$root/build/pnr}
design=pfc_pnr_${block#pfc_}
logs=$work/logs/asap7/$design/base
reports=$work/reports/asap7/$design/base

[[ -f $root/syn/pnr/$design.sv ]] || { echo "pnr: no block top syn/pnr/$design.sv for $block"; exit 1; }

# ABC can hang under a dumb terminal or a long TMPDIR.
export TMPDIR=/tmp
if [[ ${TERM:-dumb} == dumb ]]; then
  export TERM=xterm
fi

flow=(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk"
  WORK_HOME="$work" DESIGN_NAME="$design")

# SYNTHESIS
# Every call starts from a clean run, so that the logs time the whole flow.
"${flow[@]}" clean_all > /dev/null
mkdir -p "$logs"
echo "pnr: $block as $design, logs in $logs"
"${flow[@]}" synth > "$logs/flow.log" 2>&1 || { tail -20 "$logs/flow.log"; exit 1; }
python3 "$root/syn/pnr/report.py" --work "$work" --synth "$block"
[[ $step == synth ]] && exit 0

# PLACE AND ROUTE
"${flow[@]}" finish >> "$logs/flow.log" 2>&1 || { tail -20 "$logs/flow.log"; exit 1; }
python3 "$root/syn/pnr/report.py" --work "$work" "$block"
