#!/usr/bin/env bash
# ============================================================================
# run.sh : formal proofs and their simulation twins
# ============================================================================

set -u

root=$(pwd)
jobs=${FORMAL_JOBS:-$(nproc)}
limit=${FORMAL_TIMEOUT:-120}
seed=${FORMAL_SEED:-1}
build=${BUILD_DIR:-build}
case $build in
  /*) out=$build/formal ;;
  *) out=$root/$build/formal ;;
esac
export root limit seed out
export OBJCACHE=${OBJCACHE:-$(command -v ccache)}

# ============================================================================
# One proof and one simulation
# ============================================================================

# A job file with tasks runs as one job per task in sby_<task>, each with
# its own time limit, and passes only when every task passes.
tasks_of() {
  awk '/^\[/ { section = $0; next }
    section == "[tasks]" && NF && $1 !~ /^#/ { print $1 }' "$1"
}

job_result() {
  case $1 in
    0) echo PASS ;;
    2) echo FAIL ;;
    4) echo UNKNOWN ;;
    124 | 137) echo TIMEOUT ;;
    *) echo ERROR ;;
  esac
}

prove_task() {
  local proof=${1%%:*} task=${1#*:} start rc
  start=$(date +%s)
  (cd "$root/dv/formal/$proof" && timeout -k 10 "$limit" sby -f -d "$out/$proof/sby_$task" "$proof.sby" "$task") \
    > "$out/$proof/sby_$task.log" 2>&1
  rc=$?
  echo "$(job_result $rc) $(($(date +%s) - start))" > "$out/$proof/task_$task.result"
}

prove() {
  local proof=$1 start rc
  start=$(date +%s)
  (cd "$root/dv/formal/$proof" && timeout -k 10 "$limit" sby -f -d "$out/$proof/sby" "$proof.sby") \
    > "$out/$proof/sby.log" 2>&1
  rc=$?
  echo "$(job_result $rc) $(($(date +%s) - start))" > "$out/$proof/proof.result"
}

# a proof with tasks takes its worst task and its longest time
gather() {
  local proof=$1 task result seconds worst=PASS longest=0
  for task in $(tasks_of "dv/formal/$proof/$proof.sby"); do
    result=ERROR
    seconds=0
    read -r result seconds < "$out/$proof/task_$task.result"
    [ "$result" = PASS ] || worst=$result
    [ "${seconds:-0}" -gt "$longest" ] && longest=$seconds
    echo "$task $result ${seconds:-0}"
  done > "$out/$proof/tasks.result"
  echo "$worst $longest" > "$out/$proof/proof.result"
}

simulate() {
  local proof=$1 start result=FAIL
  mkdir -p "$out/$proof"
  start=$(date +%s)
  if timeout -k 10 "$limit" verilator --binary --timing --assert -j 1 -f "dv/formal/$proof/sim.f" \
       --Mdir "$out/$proof/sim" -o sim > "$out/$proof/sim_build.log" 2>&1 \
     && timeout -k 10 "$limit" "$out/$proof/sim/sim" "+seed=$seed" > "$out/$proof/sim.log" 2>&1; then
    result=PASS
  fi
  echo "$result $(($(date +%s) - start))" > "$out/$proof/sim.result"
}

export -f tasks_of job_result prove_task prove simulate

# ============================================================================
# Discovery, proofs, then simulations
# ============================================================================

proofs=()
for sby_file in dv/formal/*/*.sby; do
  [ -e "$sby_file" ] || continue
  proof=$(basename "$(dirname "$sby_file")")
  if [ "$sby_file" != "dv/formal/$proof/$proof.sby" ]; then
    echo "formal: $sby_file does not follow dv/formal/<proof>/<proof>.sby" >&2
    exit 1
  fi
  proofs+=("$proof")
done
[ ${#proofs[@]} -gt 0 ] || { echo "formal: no proof found" >&2; exit 1; }

# one job per task, or per file without tasks
units=()
for proof in "${proofs[@]}"; do
  rm -rf "${out:?}/$proof"
  mkdir -p "$out/$proof"
  tasks=$(tasks_of "dv/formal/$proof/$proof.sby")
  if [ -n "$tasks" ]; then
    for task in $tasks; do
      units+=("$proof:$task")
    done
  else
    units+=("$proof")
  fi
done
printf '%s\n' "${units[@]}" | xargs -P "$jobs" -I{} bash -c \
  'case {} in *:*) prove_task {} ;; *) prove {} ;; esac'
for proof in "${proofs[@]}"; do
  [ -z "$(tasks_of "dv/formal/$proof/$proof.sby")" ] || gather "$proof"
done
printf '%s\n' "${proofs[@]}" | xargs -P "$jobs" -I{} bash -c 'simulate {}'

# ============================================================================
# Report
# ============================================================================

# engine and kind come from the job file: prove with smtbmc is k-induction
option() {
  awk -v key="$2" '/^\[/ { section = $0; next }
    section == "[options]" && $1 == key { print $2; exit }' "$1"
}

passed=0
failed=0
for proof in "${proofs[@]}"; do
  sby_file=dv/formal/$proof/$proof.sby
  engine=$(awk '/^\[/ { section = $0; next } section == "[engines]" && NF { $1 = $1; print; exit }' "$sby_file")
  mode=$(option "$sby_file" mode)
  if [ "$mode" = bmc ]; then
    kind="bmc depth $(option "$sby_file" depth)"
  elif [ "$mode" = prove ] && [ "${engine%% *}" = smtbmc ]; then
    kind=k-induction
  elif [ "$mode" = prove ] && [ "$engine" = "abc pdr" ]; then
    kind=pdr
  else
    kind="mode ${mode:-none}"
  fi
  read -r result seconds < "$out/$proof/proof.result" || result=ERROR
  read -r sim_result sim_seconds < "$out/$proof/sim.result" || sim_result=ERROR
  case $kind in
    k-induction | pdr | "bmc depth "[0-9]*) ;;
    *) result=ERROR ;;
  esac
  if [ "$result" = PASS ] && [ "$sim_result" = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  printf '%-16s %-16s %-14s %-8s %5s s   sim %-4s %4s s\n' \
    "$proof" "$engine" "$kind" "$result" "${seconds:-0}" "$sim_result" "${sim_seconds:-0}"
  if [ -s "$out/$proof/tasks.result" ] && [ "$result" != PASS ]; then
    awk '$2 != "PASS" { printf "  task %-11s %-8s %4s s\n", $1, $2, $3 }' "$out/$proof/tasks.result"
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
