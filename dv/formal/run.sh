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

prove() {
  local proof=$1 start rc result
  mkdir -p "$out/$proof"
  start=$(date +%s)
  (cd "$root/dv/formal/$proof" && timeout -k 10 "$limit" sby -f -d "$out/$proof/sby" "$proof.sby") \
    > "$out/$proof/sby.log" 2>&1
  rc=$?
  case $rc in
    0) result=PASS ;;
    2) result=FAIL ;;
    4) result=UNKNOWN ;;
    124 | 137) result=TIMEOUT ;;
    *) result=ERROR ;;
  esac
  echo "$result $(($(date +%s) - start))" > "$out/$proof/proof.result"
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

export -f prove simulate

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

for proof in "${proofs[@]}"; do
  rm -rf "${out:?}/$proof"
done
printf '%s\n' "${proofs[@]}" | xargs -P "$jobs" -I{} bash -c 'prove {}'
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
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
