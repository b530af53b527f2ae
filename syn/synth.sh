#!/usr/bin/env bash
set -euo pipefail

top=${1:?usage: syn/synth.sh TOP [FLOW_VARIABLE=value ...]}
shift
root=$(cd "$(dirname "$0")/.." && pwd)
work=${SYN_WORK:-$root/build/syn}

# ABC can hang under a dumb terminal or a long TMPDIR.
export TMPDIR=/tmp
if [[ ${TERM:-dumb} == dumb ]]; then
  export TERM=xterm
fi

flow=(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk"
  WORK_HOME="$work" DESIGN_NAME="$top" "$@")

"${flow[@]}" synth
"${flow[@]}" run RUN_SCRIPT="$root/syn/timing.tcl" RUN_LOG_NAME_STEM=1_3_timing > /dev/null

echo "$top: $work/logs/asap7/$top/base/1_3_timing.log"
grep -E "^(Design area|worst slack|tns|register to register)" "$work/logs/asap7/$top/base/1_3_timing.log" || true
