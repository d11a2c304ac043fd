#!/bin/sh
# Proves that the default value of band_count in the band select of kg_rs_top is never
# observed: a copy with the default flipped (all zeros to all ones, or back, so the proof
# runs the same on a tree that holds either) must be equivalent to the source.
# usage: rs_band_equiv.sh YOSYS OUT
set -e
yosys_bin=$1
out=$2
rtl=rtl
mkdir -p "$out"

cp $rtl/rs/kg_rs_top.v "$out/gold_top.v"
sed -e "s/^\( *band_count = \){KG_CNT_W{1'b0}};/\1@ONES@/" \
  -e "s/^\( *band_count = \){KG_CNT_W{1'b1}};/\1{KG_CNT_W{1'b0}};/" -e "s/@ONES@/{KG_CNT_W{1'b1}};/" \
  -e 's/^module kg_rs_top /module kg_rs_top_mut /' $rtl/rs/kg_rs_top.v > "$out/mut_top.v"
changes=$(diff "$out/gold_top.v" "$out/mut_top.v" | grep -c '^>' || true)
if [ "$changes" -ne 2 ]; then
  echo "rs_band_equiv: the default assignment of band_count was not found"
  exit 1
fi

sources=""
for file in $(grep -v '^kg_rs_top.v$' $rtl/rs/rs.f); do
  sources="$sources $rtl/rs/$file"
done
includes="-I $rtl/include -I $rtl/include/large"
echo band_count > "$out/blacklist.txt"
cat > "$out/equiv.ys" <<SCRIPT
read_slang $includes --top kg_rs_top dv/units/rs/rs_equiv_ram.v $sources $out/gold_top.v
read_slang $includes --top kg_rs_top_mut dv/units/rs/rs_equiv_ram.v $sources $out/mut_top.v
proc
memory
flatten kg_rs_top kg_rs_top_mut
opt_clean
async2sync
equiv_make -blacklist $out/blacklist.txt kg_rs_top kg_rs_top_mut equiv
hierarchy -top equiv
equiv_simple -seq 1
equiv_induct
equiv_status -assert
SCRIPT
if "$yosys_bin" -q -l "$out/equiv.log" "$out/equiv.ys" > "$out/equiv.out" 2>&1; then
  grep 'proven and' "$out/equiv.log" | tail -1
  echo "rs_band_equiv: 1 passed, 0 failed"
else
  tail -5 "$out/equiv.out"
  echo "rs_band_equiv: 0 passed, 1 failed"
  exit 1
fi
