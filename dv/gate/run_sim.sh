#!/usr/bin/env bash
# builds the top-level gate test in Verilator on the synthesized drn_top_gate
# netlist, or on its RTL when the netlist argument is "rtl", and runs it
set -uo pipefail
out=$(realpath -m "$1")
netlist=$2
root=$(pwd)
jobs=${JOBS:-2}
mkdir -p "$out"

fail() {
  echo "FAIL gate sim: $1"
  echo "0 passed, 1 failed"
  exit 1
}

# the testbench and the model are C++, so the model is built with --cc --exe
# and the same timing and unknown-value options as --binary would take
options=(--timing --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style)
tests=("$root/dv/gate/test_gate_top.cpp" "$root"/dv/model/*.cpp)
includes="-I$root/dv/model -I$root/dv/tb -I$root/include"

if [ "$netlist" = rtl ]; then
  mdir="$out/rtl"
  binary="$mdir/Vdrn_top_gate"
  sources="$(grep -v '^\s*$' rtl/drn.f | grep -v 'rtl/top/drn_top_' | tr '\n' ' ') rtl/top/drn_top_gate.sv"
  if ! verilator --cc --exe --build -j "$jobs" "${options[@]}" --assert --top-module drn_top_gate \
      --Mdir "$mdir" -o Vdrn_top_gate -CFLAGS "-O1 -std=c++17 $includes" $sources "${tests[@]}" \
      >"$mdir.build.log" 2>&1; then
    tail -20 "$mdir.build.log"
    fail "build (see $mdir.build.log)"
  fi
else
  [ -f "$netlist" ] || fail "no netlist at $netlist (make synth-gate writes it)"
  : "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
  cells="$FLOW_HOME/platforms/asap7/verilog/stdcell"
  mdir="$out/netlist"
  mkdir -p "$mdir/modules"
  rm -f "$mdir/wrappers.txt"

  # one file per netlist module, so that each Verilator run reads only the
  # modules under its own top
  awk -v dir="$mdir/modules" '
    /^module / { name = $2; sub(/\(.*/, "", name); file = dir "/" name ".v" }
    file != "" { print > file }
    /^endmodule/ { close(file); file = "" }
  ' "$netlist"
  [ -f "$mdir/modules/drn_top_gate.v" ] || fail "no module drn_top_gate in $netlist"
  library=(-y "$mdir/modules" +libext+.v)
  for model in "$cells"/*RVT*.v "$cells"/empty.v; do
    library+=(-v "$model")
  done
  # the cell models' specify blocks carry no delays and are dropped
  options+=(-Wno-SPECIFYIGN "${library[@]}" "$root/dv/gate/drn_gate_macros.v")

  # The netlist gives over a gigabyte of C++, more than one Verilator run can
  # hold in 10 GB, so the units of dv/gate/blocks.txt are verilated and
  # compiled on their own as libraries, wave by wave, each with the wrappers
  # of the waves before it. --hierarchical does the same, but its first run
  # holds the whole netlist while every block run reads all of it again.
  # Objects are compiled at -O0, and with clang where it is installed, which
  # takes about two thirds of the time of g++ on this code. Clang takes the
  # coroutines of --timing from C++20.
  cxx=${GATE_CXX:-$(command -v clang++ clang++-14 | head -1)}
  make_vars=(OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0)
  if [ -n "$cxx" ]; then
    make_vars+=("CXX=$cxx" "LINK=$cxx" "CFG_CXXFLAGS_COROUTINES=")
  fi

  # a block library is kept while the netlist, the RAM models, the options
  # and its wave stay the same
  key="$(md5sum "$netlist" "$root/dv/gate/drn_gate_macros.v" | cut -d' ' -f1 | tr '\n' ' ')"
  export KEY="$key${options[*]} ${make_vars[*]}"
  export mdir OPTIONS="${options[*]}" MAKE_VARS="${make_vars[*]}" INCLUDES="$includes"

  build_block() {
    local block=$1 wrappers stamp="$mdir/$1.key"
    if [ -f "$mdir/$block/lib$block.a" ] && [ "$(cat "$stamp" 2>/dev/null)" = "$KEY wave $WAVE" ]; then
      echo "gate sim: block $block kept"
      return 0
    fi
    rm -rf "$mdir/$block" "$stamp"
    wrappers=$(cat "$mdir/wrappers.txt" 2>/dev/null)
    # shellcheck disable=SC2086
    if verilator --cc --lib-create "$block" --top-module "$block" --Mdir "$mdir/$block" $OPTIONS \
        -CFLAGS "-std=c++20 $INCLUDES" "$mdir/modules/$block.v" $wrappers >"$mdir/$block.log" 2>&1 &&
        make -C "$mdir/$block" -f "V$block.mk" $MAKE_VARS "lib$block.a" >>"$mdir/$block.log" 2>&1; then
      echo "$KEY wave $WAVE" >"$stamp"
      echo "gate sim: block $block built"
    else
      echo "FAIL gate sim: block $block (see $mdir/$block.log)"
      return 1
    fi
  }
  export -f build_block

  archives=()
  for wave in $(awk '{ print $1 }' dv/gate/blocks.txt | sort -un); do
    export WAVE=$wave
    awk -v wave="$wave" '$1 == wave { print $2 }' dv/gate/blocks.txt |
      xargs -P "$jobs" -I{} bash -c 'build_block {}' || fail "block build"
    for block in $(awk -v wave="$wave" '$1 == wave { print $2 }' dv/gate/blocks.txt); do
      # The wrapper renames a port that is a C library name (abort becomes
      # __SYM__abort), and the C++ of a DPI call then reads the library
      # function instead of the argument. The port takes its netlist name
      # back and the DPI arguments get a name of their own.
      sed -i -e '1,/import "DPI-C"/ s/\b__SYM__//g' \
        -e '/import "DPI-C"/,$ { /\blogic\b/ s/\b__SYM__\([A-Za-z0-9_]*\)/\1__V/g }' \
        -e 's/\b__SYM__//g' "$mdir/$block/$block.sv"
      echo "$mdir/$block/$block.sv" >>"$mdir/wrappers.txt"
      archives+=("$mdir/$block/lib$block.a")
    done
  done

  # the block libraries call each other, so they are linked as one group
  # shellcheck disable=SC2046
  if ! verilator --cc --exe --build -j "$jobs" "${options[@]}" --top-module drn_top_gate \
      --Mdir "$mdir/top" -o Vdrn_top_gate -CFLAGS "-std=c++20 $includes" \
      -LDFLAGS "-Wl,--start-group ${archives[*]} -Wl,--end-group" -MAKEFLAGS "${make_vars[*]}" \
      "$mdir/modules/drn_top_gate.v" $(cat "$mdir/wrappers.txt") "${tests[@]}" \
      >"$mdir.build.log" 2>&1; then
    tail -20 "$mdir.build.log"
    fail "build (see $mdir.build.log)"
  fi
  binary="$mdir/top/Vdrn_top_gate"
fi

"$binary" +verilator+rand+reset+2 +verilator+seed+1 2>&1 | tee "$mdir.log"
status=${PIPESTATUS[0]}
if [ "$status" -ne 0 ]; then
  echo "FAIL gate sim: exit status $status"
  exit 1
fi
grep -q '^[0-9]* passed, 0 failed$' "$mdir.log"
