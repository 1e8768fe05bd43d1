#!/bin/sh
# codec synthesis alone at the asap7 slow corner, encoder and decoder of the default build
set -e
out=${1:-build/codec/synth}
mkdir -p "$out"
libdir=${ASAP7_LIB_DIR:-$FLOW_HOME/platforms/asap7/lib}/NLDM
libs=""
for kind in SIMPLE INVBUF AO OA SEQ; do
  for file in "$libdir"/asap7sc7p5t_${kind}_RVT_SS_nldm_*.lib*; do
    libs="$libs --lib $file"
  done
done
rtl="rtl/sk_bch_enc.v rtl/sk_bch_syn.v rtl/sk_bch_loc.v rtl/sk_bch_chien.v rtl/sk_bch_satsum.v rtl/sk_bch_dec.v"
for top in ${CODEC_TOPS:-sk_bch_enc sk_bch_dec}; do
  # shellcheck disable=SC2086
  gatesyn --top "$top" -I rtl/include $CODEC_PARAMS $libs --sdc syn/codec.sdc --same-polarity \
    --threads "${JOBS:-4}" --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' \
    --dont-use 'ICG*' --stat "$out/$top.stat" -o "$out/$top.v" $rtl > "$out/$top.log" 2>&1 \
    || { tail -n 30 "$out/$top.log"; exit 1; }
  echo "$top:"
  grep -iE "slack|WNS|TNS|period|cells" "$out/$top.log" | tail -n 12
done
