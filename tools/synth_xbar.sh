#!/usr/bin/env bash
# crossbar with its windows, synthesized at the ASAP7 slow corner
# usage: tools/synth_xbar.sh [OUT_DIR] [-Gname=value ...]
set -eu
root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-$root/build/xbar/syn}
shift || true
mkdir -p "$out"
out=$(cd "$out" && pwd)

lib=${ASAP7_LIB_DIR:-$FLOW_HOME/platforms/asap7/lib}/NLDM
libs="$lib/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
$lib/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
$lib/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
$lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
$lib/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"

params=""
for g in "$@"; do
  params="$params -parameter ${g#-G}"
done

export TMPDIR=/tmp
cd "$out"
gatesyn -e \
  "read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {$libs}" \
  "read_rtl -top sk_xbar_syn_top -include $root/rtl/include $params \
     $root/rtl/sk_lowest.v $root/rtl/sk_oldest.v $root/rtl/sk_xbar_win.v $root/rtl/sk_xbar_wrr.v $root/rtl/sk_xbar.v \
     $root/syn/sk_xbar_syn_top.v" \
  "set_design_rules -same_polarity" \
  "set_layout_estimate -figures {wires 1.5 wire_lag 0.7 latency_buffers 2.6 latency_growth 0.3}" \
  "read_sdc $root/syn/xbar.sdc" \
  "set_thread_count $(nproc)" \
  "synthesize -effort 2" \
  "report_results" \
  "report_checks -path_count 40 -format end" \
  "report_checks -path_count 1" \
  "report_checks -path_count 1 -to [get_cells bk_in_code_q*]" \
  "report_checks -path_count 1 -to [get_cells -hierarchical *wrr_gnt_q*]" \
  "write_netlist $out/sk_xbar_syn_top.v" \
  > "$out/synth.log" 2>&1 || { tail -n 30 "$out/synth.log"; exit 1; }
grep -E -i "slack|worst|cells|area" "$out/synth.log" | head -n 40
