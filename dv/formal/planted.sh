#!/usr/bin/env bash
# planted faults, each on a copy of one RTL file; each must fail its proof and its
# simulator run
# usage: planted.sh BUILD_DIR [FAULT ...], with SBY, SIM_RUN (the simulator command) and
# SCHED_RTL (the scheduler's files) set; the sby files written by formal.mk are in BUILD_DIR.
# Without names every fault runs.
set -uo pipefail

build=$1
shift
only=" $* "
sby=${SBY:-sby}
sim_run=${SIM_RUN:?simulator command}
sched_rtl=${SCHED_RTL:?scheduler files}
root=$(pwd)
case $build in
  /*) build_dir=$build ;;
  *) build_dir=$root/$build ;;
esac
out=$build_dir/planted
mkdir -p "$out"

queue=rtl/acq/kg_acq_queue.v
sched=rtl/corr/kg_corr_sched.v
pick=rtl/corr/kg_corr_sched_pick.v

# name|file|sby task|sed expression
faults=(
  "queue_full_push|$queue|acq_queue:bmc|s/assign push = (host_push \&\& !full)/assign push = host_push/"
  "queue_last_flushed|$queue|acq_queue:bmc|s/pop_last_flushed <= (flush_count == 1)/pop_last_flushed <= (flush_count == 2)/"
  "queue_flush_pop|$queue|acq_queue:bmc|s/flush_count <= depth - {{(DEPTH_W - 1) {1'b0}}, do_pop};/flush_count <= depth;/"
  "queue_reacq_first|$queue|acq_queue:bmc|s/assign wr_word = host_push ?/assign wr_word = !reacq_valid ?/"
  "sched_in_lane|$sched|corr_sched:one_band|s/in_lane_q\[pick\] <= 1'b1;/in_lane_q[pick] <= 1'b0;/"
  "sched_next|$sched|corr_sched:one_lane|s/next_q\[rel_index\] <= lane_next_q\[rel_slot\];/next_q[rel_index] <= lane_block_q[rel_slot];/"
  "sched_dry|$pick|corr_sched:one_band|s/(distance\[KG_BLK_W-1:2\] != {(KG_BLK_W - 2) {1'b0}})/(distance[KG_BLK_W-1:3] != {(KG_BLK_W - 3) {1'b0}})/"
  "sched_round_robin|$pick|corr_sched:one_lane|s/upper_q\[c\] <= (c > pick);/upper_q[c] <= 1'b1;/"
  "sched_prep_hold|$pick|corr_sched:one_band|s/~prep_pend\[c\];/1'b1;/"
  "sched_hand_back|$sched|corr_sched:hand_back|s/wire r1_wait = r1_start \& prep_pend\[r1_index\];/wire r1_wait = 1'b0;/"
)

caught=0
missed=0
for fault in "${faults[@]}"; do
  IFS='|' read -r name file job expr <<<"$fault"
  if [ "$only" != "  " ] && [[ $only != *" $name "* ]]; then
    continue
  fi
  sby_file=${job%%:*}
  task=${job#*:}
  dir=$out/$name
  mkdir -p "$dir"
  copy=$dir/$(basename "$file")
  sed "$expr" "$file" >"$copy"
  if cmp -s "$file" "$copy"; then
    echo "planted $name: the fault did not apply"
    missed=$((missed + 1))
    continue
  fi

  # the proof, with the copy in place of the file
  sed -e "s#^$root/$file\$#$(basename "$file") $copy#" -e "/^timeout /d" -e "s/--keep-going //" \
    "$build_dir/$sby_file.sby" >"$dir/$sby_file.sby"
  (cd "$root" && $sby -f -d "$dir/proof" "$dir/$sby_file.sby" "$task") >"$dir/proof.log" 2>&1
  proof=$(grep -o "DONE ([A-Z]*" "$dir/proof.log" | tail -1 | cut -c7-)

  # the simulator run of the concurrent assertions, with the copy
  if [ "${sby_file}" = acq_queue ]; then
    sources="+incdir+rtl/include rtl/lib/kg_lib_ram_1r1w.v $copy dv/formal/kg_acq_queue_ref.v
      dv/formal/kg_acq_queue_sva.sv dv/formal/tb_formal_acq_queue.sv +cycles=200000"
    top=tb_formal_acq_queue
  else
    sources="+incdir+rtl/include +incdir+rtl/corr +define+KG_FORMAL_NB=1
      +define+KG_FORMAL_BREAK_RACES=0 $(echo "$sched_rtl" | sed "s#$file#$copy#")
      rtl/cg/kg_cg_lfsr.v rtl/corr/kg_corr_lane_chip.v rtl/corr/kg_corr_jump.v dv/formal/kg_corr_sched_env.v
      dv/formal/kg_corr_sched_ref.v dv/formal/kg_corr_sched_sva.sv
      dv/formal/tb_formal_corr_sched.sv +cycles=200000"
    top=tb_formal_corr_sched
  fi
  # shellcheck disable=SC2086
  $sim_run --top $top --seed 5 $sources >"$dir/sim.log" 2>&1
  sim_rc=$?

  # the proof must fail with a trace from reset
  if [ "$proof" = FAIL ] && [ $sim_rc -ne 0 ]; then
    echo "planted $name: caught (proof $proof, simulator exit $sim_rc)"
    caught=$((caught + 1))
  else
    echo "planted $name: missed (proof ${proof:-no result}, simulator exit $sim_rc)"
    missed=$((missed + 1))
  fi
done

echo "formal-planted: $caught passed, $missed failed"
[ $missed -eq 0 ]
