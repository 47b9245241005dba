#!/bin/sh
# Proves a netlist of the top equal to its RTL with eqcheck:
#   [EQUIV_ALLOW=LIST] tools/pnr_equiv.sh OUT_DIR NETLIST STAGES_DIR FILELIST [TOP]
# gatesyn writes the reference; the stages of the synthesis run that built the netlist guide
# the search. eqcheck refuses inputs in its working folder, so they go one folder below it.
# LIST names the tops whose reference may keep an unknown, one line each: the top, then the
# reason. Only exit 0 passes.
set -eu
out_dir=$1
netlist=$2
stages=$3
file_list=$4
top=${5:-vg_top}
lib_dir=${PLATFORM_DIR:?}/lib/NLDM
threads=${EQUIV_THREADS:-2}

rm -rf "$out_dir"
mkdir -p "$out_dir/in"
cp "$netlist" "$out_dir/in/net.v"
cp -r "$stages" "$out_dir/in/stages"

libs="$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
$lib_dir/fakeregfile_128x64.lib"

lib_args=""
lib_list=""
for lib in $libs; do
  lib_args="$lib_args --lib $lib"
  lib_list="$lib_list${lib_list:+, }'$lib'"
done

# shellcheck disable=SC2086
gatesyn ref --top "$top" $lib_args --ignore-assertions --threads "$threads" \
  --findings "$out_dir/in/findings.txt" -o "$out_dir/in/ref.v" -f "$file_list" \
  > "$out_dir/ref.log" 2>&1

# The netlist must agree whatever an unknown of the reference holds (golden_x: free). An
# unknown in the findings (x, z, an undriven net, a case that synthesis may complete) is taken
# out of the RTL or named with its reason in the allowance list; a top named there is proved
# with its unknowns let match any value (dont_care, which the pass line names). Without an
# allowance the run stops here, with exit 3.
golden_x=free
unknowns=$(grep -E '^(x|z|undriven|full_case|parallel_case)\b' "$out_dir/in/findings.txt" || true)
if [ -n "$unknowns" ]; then
  reason=""
  if [ -n "${EQUIV_ALLOW:-}" ]; then
    reason=$(awk -v top="$top" '$1 == top { $1 = ""; sub(/^ +/, ""); print; exit }' \
      "$EQUIV_ALLOW")
  fi
  if [ -z "$reason" ]; then
    {
      echo "unknowns in the reference of $top, and no allowance for it in ${EQUIV_ALLOW:-(none)}:"
      echo "$unknowns"
    } | tee "$out_dir/unknowns.txt" >&2
    exit 3
  fi
  golden_x=dont_care
  echo "allowance $top: $reason" | tee "$out_dir/allowance.txt"
fi

cat > "$out_dir/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
threads: $threads
budget_wall_s: ${EQUIV_WALL_S:-3600}
report_json: 'report.json'
JOB

cd "$out_dir"
eqcheck --config job.yaml > equiv.log 2>&1
