#!/usr/bin/env bash
# =============================================================================
# synth.sh
# Unit and whole-encoder synthesis with slow-corner timing
# =============================================================================

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${BUILD_DIR:-$root/build/syn}
jobs=${SYNTH_JOBS:-1}
memory_kb=${SYNTH_MEMORY_KB:-8000000}
params=${SYNTH_PARAMS:-}
unit_list=(ctrl ingest dwt quant cbsched lane rate t2 cs a_rd_arb a_wr_arb b_rd_arb b_wr_arb)
units=("$@")
if [ ${#units[@]} -eq 0 ]; then
  units=("${unit_list[@]}" top)
fi

# Abc hangs where TMPDIR is long.
export TMPDIR=/tmp

fail() {
  echo "synth: $*" >&2
  exit 1
}

# Every tool run is held to one share of the machine.
ulimit -v "$memory_kb"

# -----------------------------------------------------------------------------
# Tools and libraries
# -----------------------------------------------------------------------------

for tool in yosys openroad sta python3; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
[ -n "${PDK_ROOT:-}" ] || fail "PDK_ROOT is not set"

stdcell_lib=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
sram_dir=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/lib
[ -f "$stdcell_lib" ] || fail "missing $stdcell_lib"

mapfile -t macro_libs < <(ls "$sram_dir"/RM_IHPSG13_*_slow_1p08V_125C.lib 2> /dev/null)
[ ${#macro_libs[@]} -eq 28 ] || fail "expected 28 SRAM macro libraries in $sram_dir"

stat_liberty="-liberty $stdcell_lib"
read_macros=""
for lib in "${macro_libs[@]}"; do
  stat_liberty+=" -liberty $lib"
  read_macros+="read_liberty -lib $lib; "
done

# -----------------------------------------------------------------------------
# Unit instances in the elaborated top level
# -----------------------------------------------------------------------------

declare -A instance=(
  [ctrl]='hd_ctrl$hd_top.u_ctrl'
  [ingest]='hd_ingest$hd_top.u_ingest'
  [dwt]='hd_dwt$hd_top.u_dwt'
  [quant]='hd_quant$hd_top.u_quant'
  [cbsched]='hd_cbsched$hd_top.u_cbsched'
  [lane]='hd_lane$hd_top.g_lane[0].u_lane'
  [rate]='hd_rate$hd_top.u_rate'
  [t2]='hd_t2$hd_top.u_t2'
  [cs]='hd_cs$hd_top.u_cs'
  [a_rd_arb]='hd_axi_rd_arb$hd_top.u_a_rd_arb'
  [a_wr_arb]='hd_axi_wr_arb$hd_top.u_a_wr_arb'
  [b_rd_arb]='hd_axi_rd_arb$hd_top.u_b_rd_arb'
  [b_wr_arb]='hd_axi_wr_arb$hd_top.u_b_wr_arb'
)
for unit in "${units[@]}"; do
  [ "$unit" = top ] || [ -n "${instance[$unit]:-}" ] || fail "unknown unit $unit"
done

unit_top() {
  case $1 in
    *_arb) echo "hd_axi_$1" ;;
    *) echo "hd_$1" ;;
  esac
}

# -----------------------------------------------------------------------------
# Elaboration with the macro mapping
# -----------------------------------------------------------------------------

mkdir -p "$build"
cd "$root"

# The elaborated design is reused while no source is newer than it, or on
# request so that units run apart see one source state (SYNTH_REUSE=elab),
# or when only the timing is run again (SYNTH_REUSE=netlist).
reuse=${SYNTH_REUSE:-none}
if [ "$reuse" != none ] && [ -f "$build/elab.il" ]; then
  echo "synth: reusing $build/elab.il on request"
elif [ -f "$build/elab.il" ] && [ -z "$(find rtl -newer "$build/elab.il" -print -quit)" ]; then
  echo "synth: reusing $build/elab.il"
else
  echo "synth: elaborating hd_top with HD_MACROS $params"
  yosys -q -l "$build/elab.log" -p "$read_macros \
    read_slang -D HD_MACROS $params -f rtl/hd_top.f \
      rtl/lib/hd_ram_macro_pkg.sv rtl/lib/hd_ram_1p_macro.sv rtl/lib/hd_ram_2p_macro.sv \
      --top hd_top --keep-hierarchy; \
    hierarchy -top hd_top; \
    write_rtlil $build/elab.il" > /dev/null || fail "elaboration failed, see $build/elab.log"
fi

# The memory table comes from its own elaboration, which takes seconds. Its
# exit status 1 only reports a missed macro budget, which the summary repeats.
status=0
python3 syn/memories.py $params --json "$build/memories.json" > "$build/memories.txt" 2>&1 || status=$?
[ $status -le 1 ] || fail "no memory table, see $build/memories.txt"

# -----------------------------------------------------------------------------
# Unit synthesis and timing
# -----------------------------------------------------------------------------

# Each unit but hd_dwt is flattened before mapping, so that constants and
# unread outputs of its sub-units are removed across their boundaries.
# Kogge-Stone carry trees replace the default adders before mapping.
run_unit() {
  local unit=$1
  local dir=$build/$unit
  local top
  local flatten=flatten
  top=$(unit_top "$unit")

  # Abc maps the sub-units of hd_dwt in about a minute, but had not finished
  # the flattened unit after 45 minutes, so hd_dwt keeps its hierarchy.
  [ "$unit" = dwt ] && flatten=""

  mkdir -p "$dir"
  rm -f "$dir/timing.log"

  # A netlist newer than the elaborated design is timed again as it is.
  if [ "$reuse" = netlist ] || [ "$dir/netlist.v" -nt "$build/elab.il" ]; then
    [ -s "$dir/stat.json" ] || fail "no netlist of $unit to time"
    echo "synth: reusing $dir/netlist.v"
  else
    rm -f "$dir/stat.txt" "$dir/stat.json" "$dir/netlist.v" "$dir/hier.v" "$dir/repaired.v"
    yosys -q -l "$dir/yosys.log" -p "read_rtlil $build/elab.il; \
      hierarchy -top ${instance[$unit]}; \
      rename -top $top; \
      $flatten; \
      synth -top $top -run begin:fine; \
      select t:\$mem_v2; \
      write_json -selected $dir/memories.json; \
      select -clear; \
      opt -fast -full; memory_map; opt -full; \
      techmap -map +/techmap.v -map +/choices/kogge-stone.v; \
      opt -fast; \
      dfflibmap -liberty $stdcell_lib; \
      abc -liberty $stdcell_lib -D 15625; \
      opt_clean; \
      setundef -zero; \
      hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO; \
      opt_clean -purge; \
      tee -q -o $dir/stat.txt stat -top $top $stat_liberty; \
      tee -q -o $dir/stat.json stat -json -top $top $stat_liberty; \
      write_verilog -noattr -noexpr $dir/hier.v; \
      splitnets -ports; \
      opt_clean -purge; \
      write_verilog -noattr -noexpr $dir/netlist.v" > /dev/null || {
      echo "synth: yosys failed on $unit, see $dir/yosys.log" >&2
      return 1
    }
  fi

  python3 syn/memory_check.py "$dir/memories.json" > "$dir/memories.txt" || {
    echo "synth: $unit holds a flop array over 4096 bits, see $dir/memories.txt" >&2
    return 1
  }

  TIMING_TOP=$top TIMING_NETLIST=$dir/hier.v TIMING_SDC=syn/hd_syn.sdc \
    TIMING_LIBS="$stdcell_lib ${macro_libs[*]}" TIMING_REPAIRED=$dir/repaired.v \
    openroad -no_init -no_splash -threads 1 -exit syn/timing.tcl > "$dir/timing.log" 2>&1 || {
    echo "synth: timing failed on $unit, see $dir/timing.log" >&2
    return 1
  }
  [ -s "$dir/model.lib" ] || {
    echo "synth: no timing model of $unit, see $dir/timing.log" >&2
    return 1
  }
  echo "synth: $unit done"
}

# -----------------------------------------------------------------------------
# Whole encoder from the unit netlists
# -----------------------------------------------------------------------------

# Each unit is mapped once. The glue of hd_top is mapped with every unit as
# a black box, and all sixteen lanes instantiate the one lane cell, whose
# parameters differ only in LANE_ID, which no lane logic reads. The glue is
# then timed with every unit replaced by its extracted timing model, because
# the flat netlist of about three million cells does not fit the memory of
# one tool run. Paths inside a unit are covered by the unit's own timing.
run_top() {
  local dir=$build/top
  local unit
  local map=""
  mkdir -p "$dir"
  rm -f "$dir/glue.v" "$dir/glue_models.v" "$dir/timing.log"

  local models=""
  for unit in "${unit_list[@]}"; do
    [ -s "$build/$unit/model.lib" ] || fail "top needs the timing model of $unit"
    models+=" $build/$unit/model.lib"
  done

  # Unit instance types in hd_top, each mapped to its unit cell
  local cell_type
  while read -r cell_type; do
    local mapped=""
    for unit in "${unit_list[@]}"; do
      local pattern=${instance[$unit]}
      [ "$unit" = lane ] && pattern='hd_lane$hd_top.g_lane['
      if [[ "$cell_type" == "$pattern"* ]]; then
        mapped=$(unit_top "$unit")
      fi
    done
    [ -n "$mapped" ] || fail "hd_top instance type $cell_type belongs to no unit"
    map+="chtype -map $cell_type $mapped; "
  done < <(awk '/^module \\hd_top$/ {inside = 1; next}
                inside && /^end$/ {exit}
                inside && $1 == "cell" && $2 !~ /^\$/ {sub(/^\\/, "", $2); print $2}' "$build/elab.il")

  local blackboxes=""
  for unit in "${unit_list[@]}"; do
    blackboxes+="copy ${instance[$unit]} $(unit_top "$unit"); blackbox $(unit_top "$unit"); "
  done

  yosys -q -l "$dir/yosys.log" -p "read_rtlil $build/elab.il; \
    $blackboxes \
    $map \
    hierarchy -top hd_top; \
    synth -top hd_top -flatten -run begin:fine; \
    opt -fast -full; memory_map; opt -full; \
    dfflibmap -liberty $stdcell_lib; \
    abc -liberty $stdcell_lib -D 15625; \
    opt_clean; \
    setundef -zero; \
    hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO; \
    opt_clean -purge; \
    tee -q -o $dir/stat.txt stat -top hd_top $stat_liberty; \
    tee -q -o $dir/stat.json stat -json -top hd_top $stat_liberty; \
    write_verilog -noattr -noexpr $dir/glue.v" > /dev/null || fail "yosys failed on the top glue, see $dir/yosys.log"

  # Interface array ports are renamed as in the unit models (timing.tcl).
  sed -E 's/\\([A-Za-z_][A-Za-z0-9_]*)\[([0-9]+)\]\./\\\1_\2_./g' "$dir/glue.v" > "$dir/glue_models.v"

  TIMING_TOP=hd_top TIMING_NETLIST="$dir/glue_models.v" TIMING_SDC=syn/hd_syn.sdc \
    TIMING_LIBS="$stdcell_lib ${macro_libs[*]}$models" \
    sta -no_init -no_splash -threads 1 -exit syn/timing_top.tcl > "$dir/timing.log" 2>&1 ||
    fail "timing failed on top, see $dir/timing.log"

  # A unit without its model would be timed as an empty black box.
  if grep -E "Creating black box|port .* not found" "$dir/timing.log" > /dev/null; then
    fail "a unit model did not link into hd_top, see $dir/timing.log"
  fi
  echo "synth: top done"
}

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

status=0
running=0
for unit in "${units[@]}"; do
  [ "$unit" = top ] && continue
  if [ $running -ge "$jobs" ]; then
    wait -n || status=1
    running=$((running - 1))
  fi
  run_unit "$unit" &
  running=$((running + 1))
done
while [ $running -gt 0 ]; do
  wait -n || status=1
  running=$((running - 1))
done
[ $status -eq 0 ] || fail "one or more units failed"

with_top=0
for unit in "${units[@]}"; do
  [ "$unit" = top ] && with_top=1
done
[ $with_top -eq 0 ] || run_top

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

# The layout runs take the unit netlists alone. Their budget and slack
# checks are those of make synth, so the summary is left to that target.
[ "${SYNTH_SUMMARY:-1}" = 1 ] || exit 0

python3 syn/summary.py "$build" "${units[@]}" | tee "$build/summary.txt"
