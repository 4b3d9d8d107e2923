#!/bin/sh
set -e
dir=$1
rm -rf "$dir/rtl"
mkdir -p "$dir"
cp -r rtl "$dir/rtl"
sed "s|^rtl/|$dir/rtl/|" rtl/flm_top.f > "$dir/rtl/flm_top.f"

# bit 3 of the RETIRE slice compare stuck at 0
sed -i 's/^\( *diff = main_vec ^ (chk_vec ^ flip);\)$/\1 diff[SLICE_RETIRE][3] = 1'"'"'b0;/' \
  "$dir/rtl/flm_comparator.sv"
changed=$(diff rtl/flm_comparator.sv "$dir/rtl/flm_comparator.sv" | grep -c '^>' || true)
if [ "$changed" != 1 ]; then
  echo "stuck_copy.sh: the compare line of flm_comparator.sv was not found exactly once" >&2
  exit 1
fi
echo "RETIRE 3" > "$dir/stuck.txt"
