#!/bin/sh
# ============================================================================
# netlist.sh : unit netlists in a top-level test and from X
# ============================================================================
# Usage: netlist.sh BUILD
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=$1
cells=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
srams=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
top_units=${NVU_NET_TOP_UNITS:-"nvu_host nvu_seq nvu_tx"}
xstart_units=${NVU_XSTART_UNITS:-"nvu_host nvu_seq nvu_tx nvu_rfe nvu_acq nvu_cir nvu_dem nvu_sts nvu_cfo nvu_fp nvu_sfd"}
top_tests=${NVU_NET_TESTS:-'^top_(reg_access|reg_shadow|tx_full|tx_data)$'}
steps=${NVU_NET_STEPS:-"top xstart"}
top_memory=${NVU_NET_TOP_MEMORY:-12000000000}
failed=0
summary=""

mkdir -p "$build"
cd "$root" || exit 1

note() {
  summary="$summary$(printf '%-22s %s' "$1" "$2")
"
}

# Run time and peak memory of one process per line of a time file
timed_figures() {
  awk '$1 ~ /^[0-9.]+$/ { printf "%s%d s %d MB", (count++ ? ", " : ""), $1, $2 / 1024 }' "$1"
}

want() {
  case " $steps " in
    *" $1 "*) return 0 ;;
  esac
  return 1
}

# ----------------------------------------------------------------------------
# Unit synthesis
# ----------------------------------------------------------------------------
# The flow's own synthesis step, one flat netlist per unit. The flow's make
# skips a unit whose netlist is newer than its sources.
synthesize() {
  unit=$1
  mkdir -p "$build/syn/$unit"
  if (cd "$build/syn/$unit" && env -u MAKEFLAGS -u MAKELEVEL make -f "$FLOW_HOME/Makefile" \
        DESIGN_CONFIG="$root/syn/config.mk" NVU_TOP="$unit" synth > make.log 2>&1); then
    cp "$build/syn/$unit/results/ihp-sg13g2/nvu/base/1_2_yosys.v" "$build/$unit.v"
    count=$(awk '$NF == "cells" { print $1; exit }' \
      "$build/syn/$unit/reports/ihp-sg13g2/nvu/base/synth_stat.txt")
    note "$unit synthesis" "$count cells"
    return 0
  fi
  note "$unit synthesis" "FAILED, see $build/syn/$unit/make.log"
  rm -f "$build/$unit.v"
  failed=1
  return 1
}

units=""
if want top; then units="$top_units"; fi
if want xstart; then units="$units $xstart_units"; fi
units=$(printf '%s\n' $units | awk '!seen[$0]++')

# Units taken from a full hierarchical netlist instead, chain 0 of the
# two-chain units. Both chain instances of nvu_top take the same parameters.
if [ -n "${NVU_NET_FROM:-}" ] && [ -n "$units" ]; then
  for unit in $units; do
    rm -f "$build/$unit.v"
  done
  python3 syn/split_netlist.py "$NVU_NET_FROM" "$build" $units > "$build/split.log" 2>&1
  for unit in $units; do
    if line=$(grep "^$unit " "$build/split.log") && [ -f "$build/$unit.v" ]; then
      note "$unit netlist" "$(echo $line | cut -d " " -f 2-)"
    else
      note "$unit netlist" "FAILED, see $build/split.log"
      failed=1
    fi
  done
else
  for unit in $units; do
    synthesize "$unit"
  done
fi

# ----------------------------------------------------------------------------
# Top-level tests with unit netlists
# ----------------------------------------------------------------------------
if want top; then
  # The PDK cell models need two changes for Verilator, made in a copy. Verilator
  # ignores specify blocks, which leaves the delayed clock and data nets of the
  # flops undriven, so each is tied to its pin. Verilator also updates a UDP flop
  # at once on the clock edge, so a flop further on would take the new value in
  # the same edge. Each flop output is delayed by 10 ps to avoid this race.
  perl -pe '
    s/^(\s*)wire (delayed_\w+(?:,\s*delayed_\w+)*);/$&.join("", map { "\n$1assign $_ = " . substr($_, 8) . ";" } split(\/,\s*\/, $2))/e;
    s/^(\s*)(ihp_dff\w*) \((\w+), /$1wire $3_udp;\n$1assign #0.01 $3 = $3_udp;\n$1$2 ($3_udp, /;
  ' "$cells/sg13g2_stdcell.v" > "$build/sg13g2_stdcell.v"

  # The bench reads its units from the RTL and checker lists, where the folder
  # and checker of each netlisted unit give way to its netlist.
  units_f=$build/nvu_tb_top_units.f
  : > "$units_f"
  for dir in $(sh syn/flist.sh "$root" rtl/nvu_top.f incdirs); do
    echo "+incdir+$dir" >> "$units_f"
  done
  for define in $(sh syn/flist.sh "$root" rtl/nvu_top.f defines); do
    echo "+define+${define#-D}" >> "$units_f"
  done

  missing=""
  for unit in $top_units; do
    [ -f "$build/$unit.v" ] || missing="$missing $unit"
    echo "$build/$unit.v" >> "$units_f"
  done

  replaced=0
  for file in $(sh syn/flist.sh "$root" rtl/nvu_top.f files) \
              $(sh syn/flist.sh "$root" dv/checkers/checkers.f files); do
    for unit in $top_units; do
      case $file in
        "$root/rtl/${unit#nvu_}/"* | "$root/dv/checkers/${unit}_chk.sv")
          replaced=$((replaced + 1))
          continue 2
          ;;
      esac
    done
    echo "$file" >> "$units_f"
  done

  if [ $replaced = 0 ]; then
    note "top tests" "FAILED, no source of$top_units in the file lists"
    failed=1
  elif [ -n "$missing" ]; then
    note "top tests" "FAILED, no netlist of$missing"
    failed=1
  # top_tx_data needs about 20 minutes with the netlists, past the runner's
  # default time-out of 10 minutes
  elif NVU_NET_DIR=$build /usr/bin/time -o "$build/test.time" -f "%e\t%M" \
         python3 dv/run_tests.py --build "$build/test" --jobs 3 \
         --no-coverage --timeout 3600 --list dv/tests/top_tx.list --only "$top_tests" \
         --flist nvu_tb_top=dv/benches/nvu_tb_top_net.f > "$build/test.log" 2>&1; then
    note "top tests" "$(tail -n 1 "$build/test.log"), $(timed_figures "$build/test.time")"
  else
    note "top tests" "FAILED, see $build/test.log"
    failed=1
  fi
fi

# ----------------------------------------------------------------------------
# X-start checks
# ----------------------------------------------------------------------------
macros="1P_256x16 1P_256x32 1P_512x16 1P_512x32 1P_1024x16 1P_1024x32
        2P_256x16 2P_256x32 2P_512x16 2P_512x32 2P_1024x16 2P_1024x32"
macro_models="$srams/RM_IHPSG13_1P_core_behavioral_bm_bist.v
              $srams/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v"
for macro in $macros; do
  macro_models="$macro_models $srams/RM_IHPSG13_${macro}_c2_bm_bist.v"
done

# xstart MODULE NETLIST LOG [PLUSARGS]
xstart() {
  name=${1#nvu_}
  netlist=$2
  log=$3
  shift 3
  if [ ! -f "$netlist" ]; then
    echo "no netlist $netlist" > "$log"
    return 1
  fi
  : > "${log%.log}.time"
  $timed iverilog $compile_flags -g2012 -gno-specify -DFUNCTIONAL \
    -DNVU_XSTART_$(echo "$name" | tr a-z A-Z) -Irtl/include -s nvu_xstart_tb \
    -o "$build/xstart_$name.vvp" dv/tb/nvu_xstart_tb.sv "$netlist" "$cells/sg13g2_udp.v" \
    "$cells/sg13g2_stdcell.v" $macro_models > "$log" 2>&1 || return 1
  $timed vvp -n "$build/xstart_$name.vvp" "$@" >> "$log" 2>&1
}

passed() {
  grep -q "^TEST PASSED" "$1" && ! grep -q "TEST FAILED" "$1"
}

compile_flags=""
if want xstart; then
  for unit in $xstart_units; do
    log=$build/xstart_${unit#nvu_}.log
    timed="/usr/bin/time -a -o ${log%.log}.time -f %e\t%M"
    if xstart "$unit" "$build/$unit.v" "$log" && passed "$log"; then
      note "$unit X-start" "passed, $(timed_figures "${log%.log}.time")"
    else
      note "$unit X-start" "FAILED, see $log"
      failed=1
    fi
  done

  # With reset never asserted, the check must report unknown outputs.
  unit=$(echo $xstart_units | cut -d " " -f 1)
  log=$build/xstart_no_reset.log
  timed=""
  xstart "$unit" "$build/$unit.v" "$log" +no_reset
  if grep -q "^TEST FAILED: $unit: .* unknown" "$log"; then
    note "X-start, no reset" "unknown outputs found, as expected"
  else
    note "X-start, no reset" "FAILED, no unknown output reported, see $log"
    failed=1
  fi
fi

# The whole netlist runs under an address-space limit, so a compile that
# outgrows the shared machine stops with an allocation failure instead.
if want xstart_top; then
  log=$build/xstart_top.log
  timed="/usr/bin/time -a -o ${log%.log}.time -f %e\t%M prlimit --as=$top_memory"
  compile_flags="-v"
  if [ -z "${NVU_NET_FROM:-}" ]; then
    note "nvu_top X-start" "FAILED, needs NVU_NET_FROM"
    failed=1
  elif xstart nvu_top "$NVU_NET_FROM" "$log" && passed "$log"; then
    note "nvu_top X-start" "passed, $(timed_figures "${log%.log}.time")"
  elif grep -q "bad_alloc" "$log"; then
    note "nvu_top X-start" "FAILED, out of memory at $top_memory bytes after \
$(timed_figures "${log%.log}.time"), see $log"
    failed=1
  else
    note "nvu_top X-start" "FAILED, see $log"
    failed=1
  fi
fi

printf '%s' "$summary"
exit $failed
