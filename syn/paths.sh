#!/usr/bin/env bash
set -euo pipefail

top=${1:?usage: syn/paths.sh TOP [FLOW_VARIABLE=value ...]}
shift
root=$(cd "$(dirname "$0")/.." && pwd)
work=${SYN_WORK:-$root/build/syn}
variant=base
for setting in "$@"; do
  case $setting in
    FLOW_VARIANT=*) variant=${setting#FLOW_VARIANT=} ;;
  esac
done
log=$work/logs/asap7/$top/$variant/1_4_paths.log

export TMPDIR=/tmp
if [[ ${TERM:-dumb} == dumb ]]; then
  export TERM=xterm
fi

# RUN
# The netlist of an earlier synth.sh run is timed again, so the flow
# variables must match that run.
make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" \
  WORK_HOME="$work" DESIGN_NAME="$top" "$@" \
  run RUN_SCRIPT="$root/syn/paths.tcl" RUN_LOG_NAME_STEM=1_4_paths > /dev/null

# SUMMARY
echo "$top: $log"
sed -n '/^startpoints left out\|^paths masked\|^setup endpoints/,/^$/p' "$log"
