#!/usr/bin/env bash
# whole-block synthesis and timing at the ASAP7 slow corner
# usage: tools/synth_top.sh OUT_DIR FILE_LIST [SDC]
# SYNTH_STAGES=1 also writes OUT_DIR/stages, the inner stages that guide the equivalence check
# SYNTH_KEEP names the unit modules that stay apart, with the ports of the text, so that each can be
# proved alone; SYNTH_THREADS caps the threads
set -eu
root=$(cd "$(dirname "$0")/.." && pwd)
out=$1
flist=$2
sdc=${3:-$root/syn/sk_ecc.sdc}
top=sk_ecc_top
mkdir -p "$out"
out=$(cd "$out" && pwd)
flist=$(cd "$(dirname "$flist")" && pwd)/$(basename "$flist")
sdc=$(cd "$(dirname "$sdc")" && pwd)/$(basename "$sdc")

# file list: sources, include folders and parameters, nested lists relative to their own folder
srcs=()
incs=()
params=()
expand() {
  local list=$1 dir word arg
  dir=$(cd "$(dirname "$list")" && pwd)
  while read -r word arg; do
    case "$word" in
      "" | "#"* | "//"*) ;;
      -F) expand "$dir/$arg" ;;
      -f) expand "$arg" ;;
      -G*) params+=("-parameter ${word#-G}") ;;
      +incdir+*) incs+=("-include $dir/${word#+incdir+}") ;;
      *) srcs+=("$dir/$word") ;;
    esac
  done <"$list"
}
expand "$flist"

# the clock gate is read as the kit's integrated cell, the macros come from their liberty views
rtl_srcs=""
for s in "${srcs[@]}"; do
  case "$(basename "$s")" in
    sk_clock_gate.v) rtl_srcs="$rtl_srcs $root/syn/asap7/sk_clock_gate.v" ;;
    *) rtl_srcs="$rtl_srcs $s" ;;
  esac
done

# slow corner, regular threshold cells, macros last
lib=${ASAP7_LIB_DIR:-$FLOW_HOME/platforms/asap7/lib}/NLDM
libs="$lib/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
$lib/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
$lib/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
$lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
$lib/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
$lib/fakeram7_2048x39.lib \
$lib/fakeram7_256x256.lib \
$lib/fakeram7_256x32.lib \
$lib/fakeregfile_64x64.lib"

keep=""
if [ -n "${SYNTH_KEEP:-}" ]; then
  keep="set_keep_hierarchy -in_place {$SYNTH_KEEP}"
fi

stages=""
if [ "${SYNTH_STAGES:-0}" = 1 ]; then
  rm -rf "$out/stages"
  stages="-stages $out/stages"
fi

export TMPDIR=/tmp
cd "$out"
rc=0
${SYNTH:-gatesyn} -e \
  "read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*} {$libs}" \
  "read_rtl -top $top -ignore_assertions ${incs[*]} ${params[*]} $rtl_srcs" \
  "set_design_rules -same_polarity" \
  "$keep" \
  "set_layout_estimate -figures {wires 1.5 wire_lag 0.7 latency_buffers 2.6 latency_growth 0.3}" \
  "read_sdc $sdc" \
  "set_thread_count ${SYNTH_THREADS:-$(nproc)}" \
  "synthesize -effort ${SYNTH_EFFORT:-2} $stages" \
  "puts {== results}" \
  "report_results" \
  "puts {== area}" \
  "report_design_area" \
  "puts {== cells}" \
  "report_cell_usage" \
  "puts {== worst slack}" \
  "report_worst_slack -as_given" \
  "report_tns -as_given" \
  "puts {== endpoints}" \
  "report_checks -path_count 200 -format end -as_given" \
  "puts {== paths}" \
  "report_checks -path_count 20 -as_given" \
  "puts {== estimate}" \
  "report_estimate -path_count 5" \
  "write_netlist $out/$top.v" \
  >"$out/synth.log" 2>&1 || rc=$?
if [ "$rc" -ne 0 ]; then
  tail -n 40 "$out/synth.log"
  echo "synthesis failed with exit $rc"
  exit 1
fi

# summary: what was run, then cells, area, slack and the worst paths by unit
{
  echo "top $top, file list $flist, constraints $sdc"
  srcdir=$(cd "$(dirname "$flist")/.." && pwd)
  changed=$(git -C "$srcdir" status --porcelain -- . | grep -q . && echo ", with local changes" || true)
  echo "rtl $srcdir at commit $(git -C "$srcdir" rev-parse --short HEAD)$changed"
  python3 "$root/tools/synth_report.py" --netlist "$out/$top.v" "$out/synth.log" "$top" "${srcs[@]}"
} >"$out/summary.txt" || {
  cat "$out/summary.txt"
  exit 1
}
cat "$out/summary.txt"
