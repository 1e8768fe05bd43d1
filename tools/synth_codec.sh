#!/bin/sh
# codec synthesis alone at the asap7 slow corner, encoder and decoder of one build
set -e
out=${1:-build/codec/synth}
mkdir -p "$out"
libdir=${ASAP7_LIB_DIR:-$FLOW_HOME/platforms/asap7/lib}/NLDM
rtl="rtl/sk_bch_enc.v rtl/sk_bch_syn.v rtl/sk_bch_loc.v rtl/sk_bch_chien.v rtl/sk_bch_satsum.v rtl/sk_bch_dec.v"
for top in ${CODEC_TOPS:-sk_bch_enc sk_bch_dec}; do
  script="$out/$top.tcl"
  : > "$script"
  for kind in SIMPLE INVBUF AO OA SEQ; do
    for file in "$libdir"/asap7sc7p5t_${kind}_RVT_SS_nldm_*.lib*; do
      echo "read_liberty $file" >> "$script"
    done
  done
  {
    echo "set_thread_count ${JOBS:-4}"
    echo "set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}"
    echo "set_design_rules -same_polarity"
    params=""
    for p in ${CODEC_PARAMS:-}; do params="$params -parameter $p"; done
    echo "read_rtl -top $top -include rtl/include $params $rtl"
    echo "read_sdc syn/codec.sdc"
    echo "synthesize"
    echo "report_results"
    echo "report_checks -group_count 100000 -format end"
    echo "report_checks"
    echo "report_cell_usage"
    echo "write_netlist $out/$top.v"
  } >> "$script"
  gatesyn "$script" > "$out/$top.log" 2>&1 || { tail -n 30 "$out/$top.log"; exit 1; }
  echo "$top: $(grep -E '\[FLOW-040\]' "$out/$top.log" | tail -n 1)"
  echo "$top: $(grep -E '^worst slack' "$out/$top.log" | tail -n 1) ps by report_checks"
done
