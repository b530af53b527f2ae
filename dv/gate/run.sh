#!/usr/bin/env bash
set -euo pipefail

out=${1:?usage: dv/gate/run.sh OUTPUT_DIR [SCENARIO]}
scenario=${2:-}
root=$(cd "$(dirname "$0")/../.." && pwd)
top=pfc_top_layout
work=${SYN_WORK:-$root/build/syn}
netlist=$work/results/asap7/$top/base/1_2_yosys.v
# A NO_DESC scenario of about 40,000 cycles takes about an hour at the
# 10 to 12 cycles per second of a loaded machine.
limit=${GATE_TIMEOUT:-10800}
if [[ -n $scenario ]]; then
  check=gate-scenario
  tb=tb_pfc_gate_scenario
  case_dir=$root/dv/tests/cases/$scenario
else
  check=gate-reset
  tb=tb_pfc_gate_reset
fi

fail() {
  echo "$check: FAIL: $*"
  exit 1
}

# INPUTS
# The netlist is taken from the synthesis results and is never copied.
[[ -s $netlist ]] || fail "no netlist at $netlist (run make synth-layout first)"
cells=${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}/platforms/asap7/verilog/stdcell
models=("$cells"/*RVT*.v "$cells"/empty.v)
for model in "${models[@]}"; do
  [[ -s $model ]] || fail "missing cell model $model"
done
command -v iverilog > /dev/null || fail "iverilog not found"
plusargs=()
if [[ -n $scenario ]]; then
  [[ -s $case_dir/host.txt ]] || fail "no scenario folder $case_dir"
  build=$(awk -v name="$scenario" '$1 == name { print $2 }' "$root/dv/tests/scenarios.txt")
  [[ $build == 4,2,32,16 ]] || fail "$scenario is not a scenario of the layout build 4,2,32,16"
  if [[ -f $case_dir/args ]]; then
    read -r -a plusargs < "$case_dir/args" || true
  fi
  plusargs+=("+SCENARIO=$case_dir" "+TRACE=$out/trace.txt")
fi

echo "$check: netlist $netlist ($(date -u -r "$netlist" '+%F %T UTC'))"
newer=$(find "$root/rtl" -name '*.sv' -newer "$netlist" | wc -l)
if ((newer > 0)); then
  echo "$check: warning: $newer RTL files are newer than the netlist"
fi

# BUILD
mkdir -p "$out"
start=$SECONDS
iverilog -g2012 -o "$out/sim" -s "$tb" \
  "$root/dv/gate/$tb.sv" "$root"/dv/macros/*.sv "${models[@]}" "$netlist" \
  > "$out/build.log" 2>&1 || { tail -20 "$out/build.log"; fail "iverilog build, see $out/build.log"; }
# Icarus cannot use the conditional edge paths of the flop models. They are
# delays, which a zero-delay run ignores, so only those messages are allowed.
if grep -v "sorry: ifnone with an edge-sensitive path is not supported" "$out/build.log" | grep -q .; then
  cat "$out/build.log"
  fail "unexpected iverilog messages, see $out/build.log"
fi
echo "$check: built in $((SECONDS - start)) s"

# RUN
# A run that times out or ends without its verdict line fails.
start=$SECONDS
rc=0
timeout "$limit" vvp -n "$out/sim" "${plusargs[@]}" > "$out/run.log" 2>&1 || rc=$?
elapsed=$((SECONDS - start))
grep -E "^(X |ERROR|cycles|samples|data|  |first|ID|BUILD0|LAT_|CTRL|PASS|FAIL)" "$out/run.log" | head -60 || true
((rc != 124)) || fail "simulation timed out after $limit s"
((rc == 0)) || fail "simulation exited with $rc after $elapsed s, see $out/run.log"
known=${check/-/_}
if ! grep -q "^PASS $tb" "$out/run.log"; then
  grep "^$known " "$root/dv/tests/known_issues.txt" | sed "s/^$known /$check: known issue: /" || true
  fail "after $elapsed s, see $out/run.log"
fi
echo "$check: simulation passed in $elapsed s"

# MODEL CHECK
if [[ -n $scenario ]]; then
  python3 "$root/dv/gate/check_gate_trace.py" "$case_dir" "$out/trace.txt" --cfg 4,2,32,16 \
    > "$out/check.log" 2>&1 || { tail -5 "$out/check.log"; fail "trace check, see $out/check.log"; }
  cat "$out/check.log"
fi
echo "$check: passed"
