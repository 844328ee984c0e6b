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
mkdir -p "$folder"
folder=$(cd "$folder" && pwd -P)
export LC_ALL=C

box_libs=""
for lib in $EQ_MACRO_LIBS; do
  box_libs="$box_libs --lib $lib"
done
params=""
for value in ${EQ_PARAMS:-}; do
  params="$params -G $value"
done
libs=""
for lib in $EQ_LIBS $EQ_MACRO_LIBS; do
  libs="$libs${libs:+, }'$lib'"
done

# one module of a netlist
module_text() {
  awk -v name="$1" '$1 == "module" && index($2, name "(") == 1 { found = 1 }
    found { print } found && $1 == "endmodule" { exit }' "$2"
}

# $1 folder with in/ref.v and in/net.v, $2 reference top, $3 netlist top
check() {
  cp -r "$stages" "$1/in/stages"

  # an x or an undriven net of the RTL may take any value in the netlist
  golden_x=free
  if grep -Eq '^(x|undriven|full_case|parallel_case) ' "$1/in/ref.found"; then
    golden_x=dont_care
  fi
  clock="['clk']"
  if ! grep -Eq '^ *input +clk *;' "$1/in/net.v"; then
    clock="[]"
  fi

  cat > "$1/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$2'
verilog_design2_top: '$3'
liberty_files: [$libs]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: $clock
hints: ['in/stages']
threads: $EQ_THREADS
budget_wall_s: ${EQ_BUDGET:-3600}
report_json: report.json
log_file: eqcheck.log
JOB

  status=0
  (cd "$1" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
  verdict=$(grep -o 'Verdict: [A-Z_-]*' "$1/run.log" | tail -n 1)
  echo "$(basename "$1"): $3 exit $status, golden_x $golden_x, ${verdict:-no verdict}"
  if [ -z "$verdict" ]; then
    tail -n 20 "$1/run.log"
  fi
  return "$status"
}

if [ -z "${EQ_PARTS:-}" ]; then
  mkdir -p "$folder/in"
  gatesyn ref --top "$top" $box_libs $params -f "$EQ_FILES" \
    --findings "$folder/in/ref.found" -o "$folder/in/ref.v"
  cp "$netlist" "$folder/in/net.v"
  check "$folder" "$top" "$top"
  exit
fi

# In parts: the unit with the modules of EQ_PARTS as black boxes, then each
# module that the netlist kept, against its own RTL with the parameters of
# its place.
mkdir -p "$folder/top/in"
boxes=""
for part in $EQ_PARTS; do
  boxes="$boxes --blackbox $part"
done
gatesyn ref --top "$top" $box_libs $params $boxes --boxes-by-parameters -f "$EQ_FILES" \
  --findings "$folder/top/in/ref.found" -o "$folder/top/in/ref.v"

# Each instance of a part has the same name in both, so it pairs the
# netlist's module with the reference's box, whose parameters the boxes
# file gives in a comment.
pattern=$(echo $EQ_PARTS | sed 's/ /|/g')
grep -E "^  ($pattern)(__[0-9a-f]+)? " "$folder/top/in/ref.v" | awk '{print $2, $1}' \
  | sort > "$folder/ref_boxes.txt"
grep -E "^  ($pattern)(__[0-9a-f]+)? " "$netlist" | awk '{print $2, $1}' \
  | sort > "$folder/net_modules.txt"
join "$folder/ref_boxes.txt" "$folder/net_modules.txt" | awk '{print $3, $2}' \
  | sort -u > "$folder/pairs.txt"
if [ "$(wc -l < "$folder/ref_boxes.txt")" -ne "$(wc -l < "$folder/net_modules.txt")" ] ||
  [ "$(cut -d' ' -f1 "$folder/pairs.txt" | sort | uniq -d)" != "" ]; then
  echo "eqcheck: the parts of the netlist and the reference do not pair" >&2
  exit 1
fi

awk -v parts="$(cut -d' ' -f1 "$folder/pairs.txt" | tr '\n' ' ')" '
  BEGIN { split(parts, list, " "); for (i in list) drop[list[i]] = 1 }
  $1 == "module" { name = $2; sub(/\(.*/, "", name); skip = (name in drop) }
  !skip { print }
  skip && $1 == "endmodule" { skip = 0 }' "$netlist" > "$folder/top/in/net.v"
while read -r net_module ref_box; do
  sed -i "s/^  $net_module /  $ref_box /" "$folder/top/in/net.v"
done < "$folder/pairs.txt"

failed=0
check "$folder/top" "$top" "$top" || failed=1

while read -r net_module ref_box; do
  module=${ref_box%%__*}
  part_params=$params
  if [ "$module" != "$ref_box" ]; then
    values=$(grep "^// $ref_box: " "$folder/top/in/ref.v.boxes" | grep -o '\.[A-Za-z_0-9]*([^)]*)')
    part_params=""
    for value in $values; do
      name=$(echo "$value" | sed 's/^\.\([^(]*\)(.*/\1/')
      number=$(echo "$value" | sed "s/^[^(]*(\(.*\))$/\1/; s/^[0-9]*'s*h/0x/")
      part_params="$part_params -G $name=$(printf '%d' "$number")"
    done
  fi
  mkdir -p "$folder/$ref_box/in"
  gatesyn ref --top "$module" $box_libs $part_params -f "$EQ_FILES" \
    --findings "$folder/$ref_box/in/ref.found" -o "$folder/$ref_box/in/ref.v"
  module_text "$net_module" "$netlist" > "$folder/$ref_box/in/net.v"
  check "$folder/$ref_box" "$module" "$net_module" || failed=1
done < "$folder/pairs.txt"
exit "$failed"
