#!/usr/bin/env bash
# equivalence of a netlist of a whole build against its rtl, macros compared at their pins
# usage: tools/equiv.sh OUT_DIR FILE_LIST NETLIST [HINTS_DIR]
set -eu
root=$(cd "$(dirname "$0")/.." && pwd)
out=$1
flist=$2
netlist=$3
hints=${4:-}
top=sk_ecc_top
for f in "$flist" "$netlist"; do
  [ -f "$f" ] || { echo "eqcheck: no file $f"; exit 1; }
done
if [ -n "$hints" ] && [ ! -d "$hints" ]; then
  echo "eqcheck: no hints folder $hints"
  exit 1
fi

# file list as synth_top.sh reads it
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
      -G*) params+=("-G" "${word#-G}") ;;
      +incdir+*) incs+=("-I" "$dir/${word#+incdir+}") ;;
      *) srcs+=("$dir/$word") ;;
    esac
  done <"$list"
}
expand "$flist"
rtl_srcs=()
for s in "${srcs[@]}"; do
  case "$(basename "$s")" in
    sk_clock_gate.v) rtl_srcs+=("$root/syn/asap7/sk_clock_gate.v") ;;
    *) rtl_srcs+=("$s") ;;
  esac
done

lib=${ASAP7_LIB_DIR:-$FLOW_HOME/platforms/asap7/lib}/NLDM
cells="$lib/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
$lib/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
$lib/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
$lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
$lib/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
macros="$lib/fakeram7_2048x39.lib $lib/fakeram7_256x256.lib $lib/fakeram7_256x32.lib \
$lib/fakeregfile_64x64.lib"

# the checker refuses inputs in its working folder and paths through links, so the inputs are
# copied one folder below a real working folder
rm -rf "$out"
mkdir -p "$out/in"
out=$(cd "$out" && pwd -P)
cp "$netlist" "$out/in/net.v"
hint_line=""
if [ -n "$hints" ]; then
  cp -r "$hints" "$out/in/hints"
  hint_line="hints: ['in/hints']"
fi

# the macros come from their liberty views, as in synthesis and its stages
lib_args=()
for l in $cells $macros; do lib_args+=(--lib "$l"); done
${SYNTH:-gatesyn} ref --top "$top" "${lib_args[@]}" --ignore-assertions \
  --findings "$out/in/findings.txt" -o "$out/in/ref.v" \
  "${incs[@]}" "${params[@]}" "${rtl_srcs[@]}" >"$out/ref.log" 2>&1 || {
  tail -n 30 "$out/ref.log"
  echo "eqcheck: the reference was not written"
  exit 1
}

# an x of the reference, such as a read past the end of an array, may take any value in the netlist
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$out/in/findings.txt"; then
  golden_x=dont_care
  echo "eqcheck: the reference holds x values (in/findings.txt), so the job takes golden_x: dont_care"
  grep -E '^(x|undriven|full_case|parallel_case) ' "$out/in/findings.txt" | sed 's/^/  /'
fi

liberty=""
for l in $cells $macros; do liberty="$liberty, '$l'"; done
cat >"$out/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${liberty#, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: 4
budget_wall_s: ${EQUIV_WALL:-3600}
threads: ${EQUIV_THREADS:-2}
report_json: 'report.json'
log_file: 'eqcheck.log'
$hint_line
JOB

cd "$out"
rc=0
/usr/bin/time -f "eqcheck wall %e s" ${EQUIV:-eqcheck} --config job.yaml >run.log 2>&1 || rc=$?
tail -n 15 run.log
echo "eqcheck exit $rc on $netlist"
exit "$rc"
