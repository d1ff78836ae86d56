#!/usr/bin/env bash
# A proof counts as passed only when SymbiYosys reports PASS, so FAIL, UNKNOWN,
# TIMEOUT and ERROR all fail the run. Each proof also has its own wall-clock limit.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/.." && pwd)
: "${SIM:?simulator command not set}" "${SIM_TOP_OPT:?top option not set}" "${SIM_SEED_OPT:?seed option not set}"
BUILD=${BUILD:-$root/build/formal}
mkdir -p "$BUILD"

# FORMAL_SET=ci runs the rows marked ci, FORMAL_SET=all every row
FORMAL_SET=${FORMAL_SET:-ci}

# proof file, task, folder the proof runs in, limit in seconds, and ci or release
proofs=(
  "hn_fv_trk bmc $here 900 release"
  "hn_fv_trk bmc_inv $here 600 release"
  "hn_fv_trk cover $here 600 ci"
  "hn_fv_trk prove_list $here 600 ci"
  "hn_fv_trk prove_out $here 600 ci"
  "hn_fv_trk prove_state $here 600 ci"
  "hn_fv_trk prove_count $here 900 ci"
  "hn_fv_trk prove_offer $here 600 ci"
  "hn_fv_trk ent_bmc $here 900 release"
  "hn_fv_trk ent_cover $here 600 release"
  "hn_fv_trk ent_prove_list $here 600 ci"
  "hn_fv_trk ent_prove_out $here 600 ci"
  "hn_fv_trk ent_prove_state $here 600 ci"
  "hn_fv_trk ent_prove_count $here 900 ci"
  "hn_fv_trk ent_prove_offer $here 600 ci"
  "hn_fv_trk ent_prove_md $here 600 ci"
  "hn_fv_cq cover $here 600 ci"
  "hn_fv_cq prove_write $here 600 ci"
  "hn_fv_cq prove_write_count $here 600 ci"
  "hn_fv_cq prove_ram0 $here 600 ci"
  "hn_fv_cq prove_ram1 $here 600 ci"
  "hn_fv_cq prove_ram2 $here 600 ci"
  "hn_fv_cq prove_ram3 $here 600 ci"
  "hn_fv_cq prove_model0 $here 600 ci"
  "hn_fv_cq prove_model1 $here 600 ci"
  "hn_fv_cq prove_model2 $here 600 ci"
  "hn_fv_cq prove_model3 $here 600 ci"
  "hn_fv_cq prove_b $here 600 ci"
  "hn_fv_cq prove_s $here 600 ci"
  "hn_fv_cq prove_c $here 600 ci"
  "hn_fv_cq prove_count $here 600 ci"
  "hn_fv_cq prove_rsp $here 600 ci"
  "hn_fv_cq prove_progress $here 600 ci"
  "hn_fv_cq ent_prove_write $here 600 release"
  "hn_fv_cq ent_prove_write_count $here 600 release"
  "hn_fv_cq ent_prove_b $here 600 release"
  "hn_fv_cq ent_prove_s $here 600 release"
  "hn_fv_cq ent_prove_model1 $here 600 release"
  "hn_fv_cq ent_prove_model2 $here 600 release"
  "hn_fv_cq ent_prove_model3 $here 600 release"
  "hn_fv_cq ent_prove_ram0 $here 600 release"
  "hn_fv_cq ent_prove_ram1 $here 600 release"
  "hn_fv_cq ent_prove_ram2 $here 600 release"
  "hn_fv_cq ent_prove_ram3 $here 600 release"
  "hn_fv_cq ent_prove_model0 $here 600 release"
  "hn_fv_cq ent_prove_c $here 600 release"
  "hn_fv_cq ent_prove_count $here 600 release"
  "hn_fv_cq ent_prove_rsp $here 600 release"
  "hn_fv_cq ent_prove_progress $here 600 ci"
  "hn_fv_cq list_prove_rsp $here 600 ci"
  "hn_fv_cq list_prove_walk $here 600 ci"
  "hn_fv_cq list_prove_b $here 600 ci"
  "hn_fv_cq list_prove_b_model $here 900 release"
  "hn_fv_cq list_prove_s $here 600 ci"
  "hn_fv_cq list_prove_s_model $here 600 ci"
  "hn_fv_cq list_prove_c $here 900 release"
  "hn_fv_cq list_prove_count $here 600 ci"
  "hn_fv_cq list_prove_step $here 600 ci"
  "hn_fv_cq list_prove_write_count $here 600 ci"
  "hn_fv_cq list_prove_write $here 600 ci"
  "hn_fv_cq list_prove_ram0 $here 600 ci"
  "hn_fv_cq list_prove_ram1 $here 600 ci"
  "hn_fv_cq list_prove_ram2 $here 600 ci"
  "hn_fv_cq list_prove_ram3 $here 600 ci"
  "hn_fv_cq list_prove_model0 $here 600 ci"
  "hn_fv_cq list_prove_model1 $here 600 ci"
  "hn_fv_cq list_prove_model2 $here 600 ci"
  "hn_fv_cq list_prove_model3 $here 600 ci"
  "hn_fv_cq list_prove_walk0 $here 600 ci"
  "hn_fv_cq list_prove_walk1 $here 600 ci"
  "hn_fv_cq list_prove_walk2 $here 600 ci"
  "hn_fv_cq list_prove_walk3 $here 600 ci"
  "hn_fv_cq list_cover $here 600 ci"
  "hn_eq_sgl m09 $BUILD/eq 300 ci"
  "hn_eq_sgl m12 $BUILD/eq 600 ci"
  "hn_eq_piseq m82_insert $BUILD/eq 300 ci"
  "hn_eq_piseq m82_check $BUILD/eq 300 ci"
  "hn_fv_cpl prove_ring $here 480 ci"
  "hn_fv_cpl prove_tags $here 1200 release"
  "hn_fv_cpl prove_write $here 1200 release"
  "hn_fv_cpl prove_older $here 900 ci"
  "hn_fv_cpl prove_order $here 900 ci"
  "hn_fv_cpl prove_sqhd $here 600 ci"
  "hn_fv_cpl cover_deep $here 900 release"
  "hn_fv_cpl ent_prove_ring $here 480 ci"
  "hn_fv_cpl ent_prove_tags $here 1200 release"
  "hn_fv_cpl ent_prove_write $here 1200 release"
  "hn_fv_cpl ent_prove_older $here 900 ci"
  "hn_fv_cpl ent_prove_order $here 900 ci"
  "hn_fv_cpl ent_prove_sqhd $here 600 ci"
  "hn_fv_cpl ent_prove_page $here 600 ci"
  "hn_fv_cpl ent_cover $here 900 release"
  "hn_fv_crc prove $here 300 ci"
  "hn_fv_pi glue_prove $here 300 ci"
  "hn_fv_pi lane_tb_prove $here 300 ci"
  "hn_fv_pi lane_fb_prove $here 300 ci"
  "hn_fv_pi glue_cover $here 600 ci"
  "hn_fv_pi lane_tb_cover $here 1200 release"
  "hn_fv_pi lane_fb_cover $here 1200 release"
  "hn_fv_pi lane_tb_progress $here 1800 release"
  "hn_fv_pi lane_fb_progress $here 1800 release"
)
jobs_max=${FORMAL_JOBS:-8}

# file list, top and seed of each simulation
sims=(
  "hn_fv_trk.f tb_hn_fv_trk 1"
  "hn_fv_trk.f tb_hn_fv_trk 2"
  "hn_fv_trk_ent.f tb_hn_fv_trk 1"
  "hn_fv_trk_ent.f tb_hn_fv_trk 2"
  "hn_fv_cq.f tb_hn_fv_cq 1"
  "hn_fv_cq.f tb_hn_fv_cq 2"
  "hn_fv_cq_list.f tb_hn_fv_cq_list 1"
  "hn_fv_cq_list.f tb_hn_fv_cq_list 2"
  "hn_fv_cpl.f tb_hn_fv_cpl 1"
  "hn_fv_cpl.f tb_hn_fv_cpl 2"
  "hn_fv_cpl_ent.f tb_hn_fv_cpl_ent 1"
  "hn_fv_cpl_ent.f tb_hn_fv_cpl_ent 2"
  "hn_fv_crc.f tb_hn_fv_crc 1"
  "hn_fv_crc.f tb_hn_fv_crc 2"
  "hn_fv_pi.f tb_hn_fv_pi 1"
  "hn_fv_pi.f tb_hn_fv_pi 2"
)

passed=0
failed=0

case $FORMAL_SET in
  ci | all) ;;
  *)
    echo "FAIL  FORMAL_SET is $FORMAL_SET, not ci or all"
    echo "0 passed, 1 failed"
    exit 1
    ;;
esac

# A row whose last field is neither ci nor release fails rather than being left out
selected=()
for entry in "${proofs[@]}"; do
  read -r name task dir limit set <<<"$entry"
  if [[ ${set:-} != ci && ${set:-} != release ]]; then
    echo "FAIL  $name $task has no ci or release field"
    failed=$((failed + 1))
  elif [[ $FORMAL_SET == all || $set == ci ]]; then
    selected+=("$entry")
  fi
done

# The mutant miters need the unit beside its mutated copies
rm -rf "$BUILD/eq"
if ! "$here/eq_stage.sh" "$BUILD/eq" 2 m09 m12 m82 >"$BUILD/eq_stage.log" 2>&1; then
  echo "FAIL  staging of the mutant miters, log $BUILD/eq_stage.log"
  sed 's/^/    /' "$BUILD/eq_stage.log"
  failed=$((failed + 1))
fi

# Each entry leaves its exit status, wall time and the processor time of its whole process
# tree (user and system) in one line.
TIMEFORMAT='%0R %0U %0S'
export TIMEFORMAT

# Proofs and simulations run side by side, at most FORMAL_JOBS at a time, and each is
# judged once all have ended. The proofs with the longest limits start first, so the
# longest ones do not end the run alone.
while read -r entry; do
  [[ -n $entry ]] || continue
  read -r name task dir limit _ <<<"$entry"
  out="$BUILD/${name}_$task"
  rm -f "$out.rc" "$out.time"
  while (($(jobs -rp | wc -l) >= jobs_max)); do wait -n; done
  (
    { time (cd "$dir" && timeout --kill-after=30 "$limit" sby -f -d "$out" "$name.sby" "$task" >"$out.log" 2>&1); } 2>"$out.time"
    rc=$?
    read -r wall user sys <"$out.time"
    echo "$rc $wall $((user + sys))" >"$out.rc"
  ) &
done < <(printf '%s\n' "${selected[@]}" | sort -s -n -r -k4,4)

# Runs are named by file list, because the tracker testbench runs in both builds
for entry in "${sims[@]}"; do
  read -r flist top seed <<<"$entry"
  run="${flist%.f}_$seed"
  log="$BUILD/$run.log"
  rm -f "$log.rc" "$log.time"
  while (($(jobs -rp | wc -l) >= jobs_max)); do wait -n; done
  (
    mkdir -p "$BUILD/$run"
    { time (cd "$BUILD/$run" && timeout 900 $SIM -F "$here/$flist" $SIM_TOP_OPT "$top" $SIM_SEED_OPT "$seed" \
      >"$log" 2>&1 && grep -q '^PASS' "$log"); } 2>"$log.time"
    rc=$?
    read -r wall user sys <"$log.time"
    echo "$rc $wall $((user + sys))" >"$log.rc"
  ) &
done
wait

for entry in "${selected[@]}"; do
  read -r name task dir limit _ <<<"$entry"
  out="$BUILD/${name}_$task"
  read -r rc secs cpu <"$out.rc" || { rc=255; secs=0; cpu=0; }
  if [[ $rc -eq 0 ]] && grep -q '^PASS' "$out/status" 2>/dev/null; then
    passed=$((passed + 1))
    echo "PASS  $name $task (${secs}s, cpu ${cpu}s)"
  else
    failed=$((failed + 1))
    [[ $rc -eq 124 || $rc -eq 137 ]] && rc="$rc, over the ${limit}s limit"
    echo "FAIL  $name $task (${secs}s, cpu ${cpu}s, rc $rc), log $out.log"
    grep -E 'summary:|DONE' "$out.log" | tail -n 8 | sed 's/^/    /'
  fi
done

for entry in "${sims[@]}"; do
  read -r flist top seed <<<"$entry"
  log="$BUILD/${flist%.f}_$seed.log"
  read -r rc secs cpu <"$log.rc" || { rc=255; secs=0; cpu=0; }
  if [[ $rc -eq 0 ]]; then
    passed=$((passed + 1))
    echo "PASS  $top ($flist) seed $seed (${secs}s, cpu ${cpu}s)"
  else
    failed=$((failed + 1))
    echo "FAIL  $top ($flist) seed $seed (${secs}s, cpu ${cpu}s), log $log"
    grep -E 'ERROR|Error|error' "$log" | sort | uniq -c | sort -rn | head -n 6 | sed 's/^/    /'
  fi
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
