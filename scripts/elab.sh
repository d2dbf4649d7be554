#!/usr/bin/env bash
# Elaboration check of one shipped build of one variant
set -euo pipefail
export TMPDIR=/tmp

build=${1:?usage: elab.sh VARIANT_BUILD, for example full_default or lean_reduced}
variant=${build%%_*}
size=${build#*_}
case $variant in
  full | lean) ;;
  *)
    echo "elab $build: unknown variant $variant" >&2
    exit 1
    ;;
esac
top=wm_mbist_$variant
filelist=rtl/$build.f
params=rtl/$build.params
out=build/elab/$build

[[ -f $filelist ]] || { echo "elab $build: missing $filelist" >&2; exit 1; }
rm -rf "$out"
mkdir -p "$out"

# Read parameter overrides
overrides=""
if [[ $size != default ]]; then
  [[ -f $params ]] || { echo "elab $build: missing $params" >&2; exit 1; }
  while IFS= read -r line || [[ -n $line ]]; do
    [[ $line =~ ^[[:space:]]*(#|//|$) ]] && continue
    if [[ ! $line =~ ^[[:space:]]*([A-Za-z_][A-Za-z0-9_]*)[[:space:]]*=[[:space:]]*([^[:space:]\"]+)[[:space:]]*$ ]]; then
      echo "elab $build: cannot parse $params line: $line" >&2
      exit 1
    fi
    overrides+=" -G ${BASH_REMATCH[1]}=${BASH_REMATCH[2]}"
  done <"$params"
fi

# Write the Yosys script
# Latches count after read_slang lowers the processes. Only the clock gate and latch word
# wrappers may hold them.
cat >"$out/elab.ys" <<EOF
read_slang --std 1364-2005 --top $top -f $filelist$overrides
hierarchy -check -top $top
proc
flatten
select -set latches t:\$*latch* t:\$_DLATCH* %u t:\$sr %u t:\$_SR_* %u a:src=*wm_clk_gate.v:* %d a:src=*wm_latch_reg.v:* %d
tee -q -o $out/latches.txt select -list @latches
tee -q -o $out/latch_cells.txt dump @latches
tee -q -o $out/check.txt check
tee -q -o $out/scc.txt scc
tee -q -o $out/stat.txt stat
EOF

# Run Yosys
echo "elab $build: yosys read_slang"
if ! yosys -q -l "$out/yosys.log" "$out/elab.ys" >/dev/null; then
  grep -E "ERROR|rror:" "$out/yosys.log" | head -20 >&2 || true
  echo "elab $build: yosys failed, see $out/yosys.log" >&2
  exit 1
fi

# Parse the reports
problems=$(sed -nE 's/^Found and reported ([0-9]+) problems\.$/\1/p' "$out/check.txt")
sccs=$(sed -nE 's/^Found ([0-9]+) SCCs\.$/\1/p' "$out/scc.txt")
cells=$(sed -nE 's/^ +([0-9]+) +cells$/\1/p' "$out/stat.txt" | tail -1)
if [[ -z $problems || -z $sccs || -z $cells ]]; then
  echo "elab $build: cannot parse the Yosys reports in $out" >&2
  exit 1
fi
latches=$(grep -c . "$out/latches.txt" || true)
undriven=$(grep -c "is used but has no driver" "$out/check.txt" || true)
multiple=$(grep -c "multiple conflicting drivers" "$out/check.txt" || true)
loops=$(grep -c "found logic loop" "$out/check.txt" || true)

# Report
echo "elab $build: $cells cells, $latches latches, $sccs loops (scc), $problems check problems" \
  "($undriven undriven, $multiple multiply driven, $loops loops)"
if ((latches > 0)); then
  echo "elab $build: unintended latches:" >&2
  sed -nE 's/^ *attribute .src "(.*)"$/  \1/p' "$out/latch_cells.txt" >&2
fi
if ((problems > 0 || sccs > 0)); then
  grep -E "^Warning|^    " "$out/check.txt" | head -40 >&2 || true
fi
if ((latches > 0 || problems > 0 || sccs > 0)); then
  echo "elab $build: FAILED" >&2
  exit 1
fi
echo "elab $build: clean"
