#!/usr/bin/env bash
# Equivalence of one netlist with its RTL: eq_check.sh TOP FILES.f NETLIST STAGES OUT BUDGET LIB... [-- MACRO_MODEL...]
# EQ_NET_TOP names the netlist's module where it differs from TOP (a copy such as unit$1).
# EQ_BOXES lists submodules that become boxes on both sides, for a hierarchical netlist.
set -euo pipefail

top=$1
file_list=$2
netlist=$3
stages=$4
out=$5
budget=$6
shift 6
libs=()
macro_models=()
while [ $# -gt 0 ]; do
  if [ "$1" = -- ]; then
    shift
    macro_models=("$@")
    break
  fi
  libs+=("$1")
  shift
done

# eqcheck refuses inputs in its working folder and paths through links, so the
# inputs are copied one folder below a real run folder.
rm -rf "$out"
mkdir -p "$out/in"
out=$(realpath "$out")

# Reference, with each RAM macro a box named after its model file
boxes=()
for model in "${macro_models[@]}"; do
  boxes+=(--blackbox "$(basename "$model" .sv)")
done
submodules=(${EQ_BOXES:-})
hierarchical=()
for module in "${submodules[@]}"; do
  boxes+=(--blackbox "$module")
done
if [ ${#submodules[@]} -gt 0 ]; then
  hierarchical=(--hierarchical)
fi
gatesyn ref --top "$top" "${hierarchical[@]}" "${boxes[@]}" --findings "$out/in/findings.txt" -o "$out/in/ref.v" \
  -f "$file_list" "${macro_models[@]}" > "$out/ref.log" 2>&1

# Boxed submodules leave the netlist, and their numbered copies (unit$1)
# are instantiated by the name of the box.
strip_boxes() {
  awk -v names="${EQ_BOXES:-}" '
    BEGIN { count = split(names, list, " "); for (i = 1; i <= count; i++) boxed[list[i]] = 1 }
    /^module / { name = $2; sub(/\(.*/, "", name); base = name; sub(/\$[0-9]+$/, "", base); skip = (base in boxed) }
    !skip {
      for (i = 1; i <= count; i++) gsub("^  " list[i] "\\$[0-9]+ ", "  " list[i] " ")
      print
    }
    /^endmodule/ { skip = 0 }
  ' "$1"
}
strip_boxes "$netlist" > "$out/in/net.v"
if [ -d "$stages" ]; then
  cp -r "$stages" "$out/in/stages"

  # The stages name the macros without defining them, and eqcheck drops every
  # stage it cannot read, so each copy gets the box modules of the reference.
  # A packed stage is gzip text in a short form, marked by its first line, with
  # nothing allowed behind its one module. Its header holds gatesyn's stamp in
  # the comment and a bound on the unpacked text in the time field, and eqcheck
  # drops the stage without either. The boxes therefore go in after the first
  # line, and the stage is packed again under its own header, with the bound
  # raised by their length.
  if grep -q '^module' "$out/in/ref.v.boxes"; then
    for stage in "$out"/in/stages/*.v; do
      if gzip -t "$stage" 2> /dev/null; then
        python3 - "$stage" "$out/in/ref.v.boxes" <<'PACK'
import struct
import sys
import zlib

stage, boxes = sys.argv[1], sys.argv[2]
with open(stage, "rb") as handle:
    packed = handle.read()

# Header: fixed part, then the optional extra, name, comment and header CRC
flags = packed[3]
start = 10
if flags & 4:
    start += 2 + struct.unpack("<H", packed[start:start + 2])[0]
for flag in (8, 16):
    if flags & flag:
        start = packed.index(b"\0", start) + 1
if flags & 2:
    start += 2

with open(boxes, "rb") as handle:
    extra = handle.read()
header = bytearray(packed[:start])
bound = struct.unpack("<I", header[4:8])[0] + len(extra)
header[4:8] = struct.pack("<I", bound & 0xFFFFFFFF)
if flags & 2:
    header[start - 2:start] = struct.pack("<H", zlib.crc32(header[:start - 2]) & 0xFFFF)

text = zlib.decompressobj(-zlib.MAX_WBITS).decompress(packed[start:])
first, rest = text.split(b"\n", 1)
text = first + b"\n" + extra + rest
packer = zlib.compressobj(6, zlib.DEFLATED, -zlib.MAX_WBITS)
body = packer.compress(text) + packer.flush()
trailer = struct.pack("<II", zlib.crc32(text), len(text) & 0xFFFFFFFF)
with open(stage, "wb") as handle:
    handle.write(bytes(header) + body + trailer)
PACK
      else
        cat "$out/in/ref.v.boxes" >> "$stage"
      fi
    done
  fi
fi

# An x of the RTL (an out-of-range read, say) may be any value in the netlist,
# so where the reference holds one the job takes it as a don't-care.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$out/in/findings.txt"; then
  golden_x=dont_care
fi

# Job
quoted_libs=$(printf "'%s', " "${libs[@]}")
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '${EQ_NET_TOP:-$top}'"
  echo "liberty_files: [${quoted_libs%, }]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  if [ -d "$out/in/stages" ]; then
    echo "hints: ['in/stages']"
  fi
  echo "budget_wall_s: $budget"
  echo "threads: ${EQ_THREADS:-1}"
  echo "report_json: report.json"
} > "$out/job.yaml"

# Only exit 0 is a pass: 1 is a difference and 2 no answer within the budget.
# OUT/verdict holds proved, different, undecided or failed, so that a caller can
# tell a difference from a proof that never came to an answer.
cd "$out"
status=0
eqcheck --config job.yaml > eq.log 2>&1 || status=$?
case $status in
  0) verdict=proved ;;
  1) verdict=different ;;
  2) verdict=undecided ;;
  *) verdict=failed ;;
esac
echo "$verdict" > verdict
grep -m1 'Verdict' eq.log || tail -n 5 eq.log
exit $status
