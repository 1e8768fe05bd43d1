#!/usr/bin/env bash
# equivalence checks of the reduced build, macros compared at their pins
# usage: tools/equiv.sh units OUT_DIR FILE_LIST NETLIST UNIT..
#        tools/equiv.sh netlists OUT_DIR GOLDEN_NETLIST CANDIDATE_NETLIST
# units: every unit module of a netlist that keeps its units against its rtl, with the parameters
# of its instances, then the top with the units as black boxes. netlists: one netlist of the whole
# build against another, flat. Only exit 0 of every job passes.
set -eu
root=$(cd "$(dirname "$0")/.." && pwd)
top=sk_ecc_top
mode=${1:-}
shift || true
wall=${EQUIV_WALL:-1800}
threads=${EQUIV_THREADS:-1}
parallel=${EQUIV_PARALLEL:-2}

lib=${ASAP7_LIB_DIR:-$FLOW_HOME/platforms/asap7/lib}/NLDM
cells="$lib/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
$lib/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
$lib/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
$lib/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
$lib/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
macros="$lib/fakeram7_2048x39.lib $lib/fakeram7_256x256.lib $lib/fakeram7_256x32.lib \
$lib/fakeregfile_64x64.lib"
lib_args=()
liberty=""
for l in $cells $macros; do
  lib_args+=(--lib "$l")
  liberty="$liberty, '$l'"
done
liberty="[${liberty#, }]"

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

# reference of a module; an x of the reference, such as a read past the end of an array, may
# take any value in the netlist, and the job then says so
reference() {
  local dir=$1 module=$2
  shift 2
  ${SYNTH:-gatesyn} ref --top "$module" "${lib_args[@]}" --ignore-assertions \
    --findings "$dir/in/findings.txt" -o "$dir/in/ref.v" "${incs[@]}" "$@" "${rtl_srcs[@]}" \
    >"$dir/ref.log" 2>&1 || {
    tail -n 30 "$dir/ref.log" >&2
    echo "eqcheck: the reference of $module was not written" >&2
    return 1
  }
  # the netlist must agree whatever value an x of the reference takes
  echo "golden_x: free" >"$dir/golden_x"
}

# job file and run; the checker refuses inputs in its working folder and paths through links
run_job() {
  local dir=$1 golden_top=$2 candidate_top=$3 extra=${4:-} rc=0 start
  cat >"$dir/job.yaml" <<JOB
input_paths:
  - $golden_files
  - $candidate_files
verilog_design1_top: '$golden_top'
verilog_design2_top: '$candidate_top'
liberty_files: $liberty
mode: replace
$(cat "$dir/golden_x")
coarse_cells: $coarse
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: 4
budget_wall_s: $wall
threads: $threads
report_json: 'report.json'
log_file: 'eqcheck.log'
$extra
JOB
  start=$(date +%s)
  (cd "$dir" && ${EQUIV:-eqcheck} --config job.yaml >run.log 2>&1) || rc=$?
  echo "$rc $(($(date +%s) - start))" >"$dir/exit"
}

case "$mode" in
units)
  [ $# -ge 4 ] || { echo "usage: tools/equiv.sh units OUT_DIR FILE_LIST NETLIST UNIT.."; exit 1; }
  out=$1 flist=$2 netlist=$3
  shift 3
  units=("$@")
  for f in "$flist" "$netlist"; do
    [ -f "$f" ] || { echo "eqcheck: no file $f"; exit 1; }
  done
  expand "$flist"
  rtl_srcs=()
  for s in "${srcs[@]}"; do
    case "$(basename "$s")" in
      sk_clock_gate.v) rtl_srcs+=("$root/syn/asap7/sk_clock_gate.v") ;;
      *) rtl_srcs+=("$s") ;;
    esac
  done
  rm -rf "$out"
  mkdir -p "$out/glue/in"
  out=$(cd "$out" && pwd -P)

  # the top's reference with the units as black boxes names each instance's parameters
  boxes=()
  for u in "${units[@]}"; do boxes+=(--blackbox "$u"); done
  reference "$out/glue" "$top" "${boxes[@]}" --boxes-by-parameters "${params[@]}"
  python3 "$root/tools/equiv_units.py" "$netlist" "$top" "$out/glue/in/ref.v" "$out" "${units[@]}"

  # the glue, then each unit module of the netlist against its rtl
  coarse=true
  golden_files="['in/ref.v', 'in/ref.v.boxes']"
  candidate_files="['in/net.v', 'in/ref.v.boxes']"
  export -f run_job
  export wall threads liberty coarse golden_files candidate_files SYNTH EQUIV
  echo "glue $top" >"$out/queue"
  while IFS=$'\t' read -r job module unit plist insts; do
    gparams=()
    for p in $plist; do gparams+=(-G "$p"); done
    reference "$out/$job" "$unit" "${gparams[@]}"
    echo "$job $unit"
  done <"$out/jobs.tsv" >>"$out/queue"
  echo "eqcheck: $(wc -l <"$out/queue") jobs, $parallel at a time, $threads threads and $wall s each"
  # In the glue the control rule finds no partner of its own for the reset synchronizer's last
  # flop, so that job drops the rule and has the checker hold every clock and clear of the netlist
  # to buffers, clock gates and synchronizers instead.
  glue_keys=$'controls: plain\ncontrol_rule: off'
  export glue_keys
  xargs -P "$parallel" -L 1 bash -c \
    'if [ "$1" = glue ]; then run_job "$0/$1" "$2" "$2" "$glue_keys"; else run_job "$0/$1" "$2" "$2"; fi' \
    "$out" <"$out/queue" || true

  # a job without an exit file did not run, and fails like any exit but 0
  failed=0
  printf '%-24s %-12s %5s %7s  %s\n' job module exit seconds instances | tee "$out/summary.txt"
  while read -r job unit; do
    insts=$(awk -F'\t' -v j="$job" '$1 == j {print $5}' "$out/jobs.tsv")
    [ "$job" = glue ] && insts="top, units as black boxes"
    read -r rc secs <"$out/$job/exit" 2>/dev/null || { rc=none; secs=-; }
    [ "$rc" = 0 ] || failed=$((failed + 1))
    printf '%-24s %-12s %5s %7s  %s\n' "$job" "$unit" "$rc" "$secs" "$insts" | tee -a "$out/summary.txt"
    [ "$rc" = 0 ] || grep -h "Verdict" "$out/$job/run.log" 2>/dev/null | tail -n 1 | sed 's/^/  /'
  done <"$out/queue"
  echo "eqcheck: $failed of $(wc -l <"$out/queue") jobs failed" | tee -a "$out/summary.txt"
  [ "$failed" -eq 0 ]
  ;;

netlists)
  [ $# -eq 3 ] || { echo "usage: tools/equiv.sh netlists OUT_DIR GOLDEN_NETLIST CANDIDATE_NETLIST"; exit 1; }
  out=$1
  for f in "$2" "$3"; do
    [ -f "$f" ] || { echo "eqcheck: no file $f"; exit 1; }
  done
  rm -rf "$out"
  mkdir -p "$out/in"
  out=$(cd "$out" && pwd -P)
  cp "$2" "$out/in/golden.v"
  cp "$3" "$out/in/candidate.v"
  echo "golden_x: free" >"$out/golden_x"
  coarse=false
  golden_files="['in/golden.v']"
  candidate_files="['in/candidate.v']"
  run_job "$out" "$top" "$top" "${EQUIV_NETLIST_KEYS:-}"
  read -r rc secs <"$out/exit"
  tail -n 5 "$out/run.log"
  echo "eqcheck exit $rc after $secs s, $2 against $3"
  exit "$rc"
  ;;

*)
  echo "usage: tools/equiv.sh units|netlists .."
  exit 1
  ;;
esac
