#!/usr/bin/env bash
# ============================================================================
# selftest.sh : plants faults in a copy of the model to test the testbench
# ============================================================================
#
# Usage: selftest.sh [BUILD_DIR [FAULT ...]]
# A copy of the cycle model, moved to namespace dk_dut, stands in for the
# design. Each fault below is applied to that copy only. The clean copy must
# pass every case, and every fault must fail at least one case.

set -uo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
repo="$(cd "$here/../../.." && pwd)"
build="${1:-$repo/build}/thp_selftest"
mkdir -p "$build"
shift || true
only=" $* "

# name | file | sed expression
faults=(
  "none|-|"
  "ready_after_63|thp_unit_model.h|s/since_\[pair\] >= 64/since_[pair] >= 63/"
  "underrun_data_only|thp_unit_model.cpp|s/!in.tx_valid \&\& mode != kModeOff/!in.tx_valid \&\& mode == kModeData/"
  "duplicate_taken|thp_unit_model.cpp|s/if (out_of_range || valid_\[pair\]\[tap\]) {/if (out_of_range) {/"
  "b1_range_open|thp_unit_model.cpp|s/in.ld_coef >= 16384/in.ld_coef > 16384/g"
  "new_set_keeps_valid|thp_unit_model.cpp|s/if (new_set_) std::memset(valid_, 0, sizeof(valid_));//"
  "load_in_data|thp_unit_model.cpp|s/if (in.ld_valid \&\& in.mode != kModeData) {\$/if (in.ld_valid) {/"
  "flush_keeps_flight|thp_unit_model.cpp|s/    pending_.clear();\$/    ;/"
  "dac_delay_4|thp_unit_model.h|s/rate == 2 ? 8 : 4/rate == 2 ? 4 : 4/"
  "retrain_kept_quiet|thp_unit_model.cpp|s/mode == kModeOff || mode == kModeQuiet/mode == kModeOff/"
  "live_set_in_data|thp_unit_model.cpp|s/if (mode == kModeData \&\& in.mode != kModeData) {/if (mode == kModeData) {/"
  "rdata_zero_extend|thp_unit_model.cpp|s/uint32_t(int32_t(shadow_/uint32_t(uint16_t(shadow_/"
  "hist_latency_5|thp_unit_model.cpp|s/pending_.push_back({now_ + 4, false, vec});/pending_.push_back({now_ + 5, false, vec});/"
  "tx_ready_in_reset|thp_unit_model.cpp|s/if (!in.rst_n) return ThpOut();/if (!in.rst_n) { ThpOut o; o.tx_ready = in.strobe; return o; }/"
  "first_word_dropped|thp_unit_model.cpp|s/if (in.ld_valid \&\& in.mode != kModeData) {\$/if (in.ld_valid \&\& in.mode != kModeData \&\& now_ > 0) {/"
  "reset_keeps_shadow|thp_unit_model.cpp|s/std::memset(shadow_, 0, sizeof(shadow_));//"
  "reset_keeps_bus_write|thp_unit_model.cpp|/^void ThpUnit::reset/,/^}/s/stage_[a-z]*_ = .*;//"
  "ready_in_change_cycle|thp_unit_model.cpp|s/return uint8_t(mask \& ~touched(in));/return mask;/"
  "flush_reports_events|thp_unit_model.cpp|s/    out.evt = 0;//"
  "flush_cycle_output|thp_unit_model.cpp|s/    out.dac_valid = false;//"
  "round_down_ties|thp_model.cpp|s/shift_floor(u + 4096, 13)/shift_floor(u + 4095, 13)/"
  "fold_without_r9|thp_model.cpp|s/((r_bits >> 10) \& 0xF) + ((r_bits >> 9) \& 1)/((r_bits >> 10) \& 0xF)/"
  "n2_truncated|thp_model.cpp|s/(b1 \* b1 + (int64_t(1) << 14)) >> 15/(b1 * b1) >> 15/"
  "u_wraps_26|thp_model.cpp|s/u = wrap(u, 27);/u = wrap(u, 26);/"
)

status=0
declare -A failed_any
for ap in 0 1; do
  for entry in "${faults[@]}"; do
    IFS='|' read -r name file expr <<< "$entry"
    if [ "$only" != "  " ] && [ "$name" != none ] && [[ "$only" != *" $name "* ]]; then continue; fi
    dir="$build/ap$ap-$name"
    rm -rf "$dir"
    mkdir -p "$dir"

    # copy of the model in namespace dk_dut
    for src in "$here/thp_unit_model.h" "$here/thp_unit_model.cpp" \
               "$repo/dv/model/thp_model.h" "$repo/dv/model/thp_model.cpp"; do
      sed -e 's/namespace dk {/namespace dk_dut {/' \
          -e 's/THP_UNIT_MODEL_H/THP_UNIT_DUT_H/; s/THP_MODEL_H/THP_MODEL_DUT_H/' \
          -e 's/"thp_unit_model.h"/"thp_unit_dut.h"/; s/"thp_model.h"/"thp_model_dut.h"/' \
          "$src" > "$dir/$(basename "$src" | sed 's/thp_unit_model/thp_unit_dut/; s/thp_model/thp_model_dut/')"
    done
    if [ "$file" != "-" ]; then
      target="$dir/$(echo "$file" | sed 's/thp_unit_model/thp_unit_dut/; s/thp_model/thp_model_dut/')"
      cp "$target" "$target.orig"
      sed -i -e "$expr" "$target"
      if cmp -s "$target" "$target.orig"; then
        echo "fault $name did not apply"
        status=1
        continue
      fi
    fi

    if ! g++ -O1 -std=c++17 -DTHP_SELF_TEST -DTHP_AP_BUILD=$ap -I"$dir" -I"$repo/dv/model" -I"$here" \
         -o "$dir/tb" "$here/tb_thp.cpp" "$here/thp_unit_model.cpp" "$repo/dv/model/thp_model.cpp" \
         "$repo/dv/model/thp_ref.cpp" "$dir/thp_unit_dut.cpp" "$dir/thp_model_dut.cpp" 2> "$dir/build.log"; then
      echo "fault $name (ap $ap): build failed, see $dir/build.log"
      status=1
      continue
    fi
    "$dir/tb" > "$dir/run.log" 2>&1
    fails="$(grep '^FAIL' "$dir/run.log" | awk '{print $2}' | sed 's/^[^.]*\.//' | tr '\n' ' ')"
    if [ "$name" = none ]; then
      if [ -n "$fails" ]; then
        echo "clean copy (ap $ap) fails: $fails"
        status=1
      else
        echo "clean copy (ap $ap) passes every case"
      fi
    elif [ -z "$fails" ]; then
      echo "fault $name (ap $ap): not detected"
      status=1
    else
      echo "fault $name (ap $ap): $fails"
      for case_name in $fails; do failed_any[$case_name]=1; done
    fi
  done
done

if [ "$only" = "  " ]; then
  for case_name in $("$build/ap0-none/tb" --list | sed 's/^[^.]*\.//'); do
    [ -n "${failed_any[$case_name]:-}" ] || { echo "case $case_name failed under no fault"; status=1; }
  done
fi
exit $status
