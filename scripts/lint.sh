#!/usr/bin/env bash
# Lint one shipped build of one variant
set -euo pipefail

build=${1:?usage: lint.sh VARIANT_BUILD, for example full_default or lean_reduced}
variant=${build%%_*}
size=${build#*_}
case $variant in
  full | lean) ;;
  *)
    echo "lint $build: unknown variant $variant" >&2
    exit 1
    ;;
esac
top=wm_mbist_$variant
filelist=rtl/$build.f
params=rtl/$build.params
waivers=rtl/lint_waivers.vlt

for file in "$filelist" "$waivers"; do
  [[ -f $file ]] || { echo "lint $build: missing $file" >&2; exit 1; }
done

# Read parameter overrides
overrides=()
if [[ $size != default ]]; then
  [[ -f $params ]] || { echo "lint $build: missing $params" >&2; exit 1; }
  while IFS= read -r line || [[ -n $line ]]; do
    [[ $line =~ ^[[:space:]]*(#|//|$) ]] && continue
    if [[ ! $line =~ ^[[:space:]]*([A-Za-z_][A-Za-z0-9_]*)[[:space:]]*=[[:space:]]*([^[:space:]]+)[[:space:]]*$ ]]; then
      echo "lint $build: cannot parse $params line: $line" >&2
      exit 1
    fi
    overrides+=("${BASH_REMATCH[1]}=${BASH_REMATCH[2]}")
  done <"$params"
fi
echo "lint $build: ${#overrides[@]} parameter overrides"

# Verilator
status=0
echo "lint $build: verilator -Wall"
if verilator --lint-only --quiet -Wall --default-language 1364-2005 --top-module "$top" \
  "$waivers" -f "$filelist" "${overrides[@]/#/-G}"; then
  echo "lint $build: verilator clean"
else
  echo "lint $build: verilator FAILED" >&2
  status=1
fi

# Slang
echo "lint $build: slang"
if slang --std 1364-2005 --top "$top" -f "$filelist" -Wextra -Werror --quiet \
  "${overrides[@]/#/-G}"; then
  echo "lint $build: slang clean"
else
  echo "lint $build: slang FAILED" >&2
  status=1
fi
exit $status
