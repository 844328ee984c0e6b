#!/bin/sh
set -eu

top=$1
netlist=$2
stages=$3
folder=$4

for file in "$netlist" "$EQ_FILES"; do
  if [ ! -f "$file" ]; then
    echo "eqcheck: $file is missing" >&2
    exit 1
  fi
done
if [ ! -d "$stages" ]; then
  echo "eqcheck: no synthesis stages in $stages" >&2
  exit 1
fi

# the checker refuses inputs in its own folder and paths through links
rm -rf "$folder"
mkdir -p "$folder/in"
folder=$(cd "$folder" && pwd -P)

box_libs=""
for lib in $EQ_MACRO_LIBS; do
  box_libs="$box_libs --lib $lib"
done
params=""
for value in ${EQ_PARAMS:-}; do
  params="$params -G $value"
done
gatesyn ref --top "$top" $box_libs $params -f "$EQ_FILES" \
  --findings "$folder/in/ref.found" -o "$folder/in/ref.v"
cp "$netlist" "$folder/in/net.v"
cp -r "$stages" "$folder/in/stages"

# an x or an undriven net of the RTL may take any value in the netlist
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$folder/in/ref.found"; then
  golden_x=dont_care
fi

libs=""
for lib in $EQ_LIBS $EQ_MACRO_LIBS; do
  libs="$libs${libs:+, }'$lib'"
done

cat > "$folder/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: $EQ_THREADS
budget_wall_s: 3600
report_json: report.json
log_file: eqcheck.log
EOF

cd "$folder"
eqcheck --config job.yaml > run.log 2>&1 || status=$?
grep -E 'Verdict' run.log || tail -n 20 run.log
exit "${status:-0}"
