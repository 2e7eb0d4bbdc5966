#!/usr/bin/env bash
# Applies an earlier rule for each review finding to a copy of the RTL and checks that the finding's test fails.
set -u
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD_DIR:-$root/build/unit/atc}/plan_rules
source "$root/dv/common/verilator_flags.sh"

# name@test@file@original text@plan's text
rules=(
  "stale_by_page@case1_stale_region@vgd_atc_miss.sv@& page_mask(PAGE_2M) & ~snoop_mask@& page_mask(entry_key[i]) & ~snoop_mask"
  "release_all@case2_covered_waiters@vgd_atc_walk.sv@assign node_keep = !engine_usable || !node_covered;@assign node_keep = !engine_usable;"
  "count_at_completion@case3_walk_invalidate@vgd_atc_walk.sv@assign node_keep = !engine_usable || !node_covered;@assign node_keep = !node_covered;"
  "hit_ignores_permission@case5_permission_upgrade@vgd_atc_lookup.sv@&& (b_probe_req.need_write ? row[way].write : row[way].read)@&& 1'b1"
  "hint_set_only@larger_page@vgd_atc_pkg.sv@2'd1: inbound_size = (hint == PAGE_2M) ? PAGE_64K : PAGE_2M;@2'd1: inbound_size = hint;"
  "keep_disagreeing_entries@utlb_disagreeing_entries@vgd_atc_utlb.sv@install_conflict[i] = install_overlap[i] && !install_agrees[i];@install_conflict[i] = 1'b0;"
  "stale_every_set@sweep_resend@vgd_atc_miss.sv@&& (owed[i] || snoop_start)@&& 1'b1"
  "done_every_set@sweep_done_entry@vgd_atc_miss.sv@snoop_hit[i] && (owed[i] || snoop_start);@snoop_hit[i] && (owed[i] || snoop_start || (state[i] == ENTRY_DONE));"
  "rerequest_entry_size@rerequest_split@vgd_atc_rerequest.sv@assign rerequest_key = PAGE_4K;@assign rerequest_key = held_entry[held_way].size;"
)

status=0
for rule in "${rules[@]}"; do
  IFS='@' read -r name test file original replacement <<<"$rule"
  copy="$build/$name"
  rm -rf "$copy"
  mkdir -p "$copy/rtl/atc"
  cp "$root"/rtl/atc/*.sv "$root/rtl/atc/atc.f" "$copy/rtl/atc/"
  python3 -c 'import sys; p, a, b = sys.argv[1:]; t = open(p).read(); open(p, "w").write(t.replace(a, b, 1))' \
    "$copy/rtl/atc/$file" "$original" "$replacement"
  if cmp -s "$root/rtl/atc/$file" "$copy/rtl/atc/$file"; then
    echo "FAIL $name rule not applied"
    status=1
    continue
  fi
  sed "s#../../../rtl/atc/#$copy/rtl/atc/#; s#-F ../../macros#-F $root/dv/macros#; s#../../../rtl/#$root/rtl/#; s#^tb_atc_top.sv#$here/tb_atc_top.sv#" \
    "$here/atc_tb.f" >"$copy/tb.f"
  if ! $VERILATOR $VERILATOR_FLAGS -Wno-lint -Wno-style --top-module tb_atc_top -Mdir "$copy/obj" -o tb_atc \
      -F "$copy/tb.f" "$here/tb_atc.cpp" >"$copy/build.log" 2>&1; then
    echo "FAIL $name build"
    status=1
    continue
  fi
  if ATC_TEST="$test" "$copy/obj/tb_atc" | grep -q "^FAIL $test"; then
    echo "PASS $name caught by $test"
  else
    echo "FAIL $name not caught by $test"
    status=1
  fi
done
exit $status
