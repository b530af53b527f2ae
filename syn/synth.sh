#!/usr/bin/env bash
set -euo pipefail

top=${1:?usage: syn/synth.sh TOP [FLOW_VARIABLE=value ...]}
shift
root=$(cd "$(dirname "$0")/.." && pwd)
work=${SYN_WORK:-$root/build/syn}
variant=base
for setting in "$@"; do
  case $setting in
    FLOW_VARIANT=*) variant=${setting#FLOW_VARIANT=} ;;
  esac
done
logs=$work/logs/asap7/$top/$variant
reports=$work/reports/asap7/$top/$variant

# ABC can hang under a dumb terminal or a long TMPDIR.
export TMPDIR=/tmp
if [[ ${TERM:-dumb} == dumb ]]; then
  export TERM=xterm
fi

flow=(make --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk"
  WORK_HOME="$work" DESIGN_NAME="$top" "$@")

# RUN
# Earlier results are removed, so that every call is a complete and timed run.
"${flow[@]}" clean_synth > /dev/null
mkdir -p "$logs"
/usr/bin/time -v -o "$logs/synth_time.txt" "${flow[@]}" synth
"${flow[@]}" run RUN_SCRIPT="$root/syn/timing.tcl" RUN_LOG_NAME_STEM=1_3_timing > /dev/null

# SUMMARY
echo "$top: $logs/1_3_timing.log"
grep -E "^(Design area|worst slack|tns|WC max|BC min|worst path)" "$logs/1_3_timing.log"
python3 "$root/syn/unit_cells.py" "$reports/synth_stat.txt" "$top"
grep -E "Elapsed \(wall clock\)|Maximum resident" "$logs/synth_time.txt" | sed 's/^\s*/synth /'
