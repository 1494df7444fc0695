#!/usr/bin/env bash
# proves that a mutant which changes a reset value is equivalent to the product
# usage: dv/mutants/reset_equiv.sh <row id> <folder>
set -euf
id=$1
out=$(realpath -m "$2")

# per row: module, kept flops, flops compared after the reset has settled (the rest are
# compared in every cycle), flops left out, further assertions and the induction depth
case $id in
  M09)
    top=drn_fe
    # what decides when the notches take a sample, and what they take in reset
    env='w:u_align.* w:u_dc.y_valid w:u_blank.stage w:u_blank.out_valid w:u_blank.out_i
      w:u_blank.out_q w:u_blank.out_blank w:clean_next w:clean_now w:blank_now w:notch_enable
      w:u_notch.*'
    kept='w:u_align.win_open w:u_align.win_age w:u_align.aligned_valid w:u_dc.y_valid
      w:u_blank.stage w:u_blank.out_valid w:u_blank.out_i w:u_blank.out_q w:u_blank.out_blank
      w:clean_next w:clean_now w:blank_now w:notch_enable w:u_notch.* w:u_notch.u_mult_* %d'
    # The multiplier registers are taken from the product copy, so their operands are
    # compared instead.
    probes='w:u_notch.op_f w:u_notch.op_b'
    # the notch outputs are what the rest of drn_fe reads of the kept flops
    always_extra='u_align.* u_dc.* u_blank.stage u_blank.out_i u_blank.out_q u_blank.out_blank
      clean_* blank_now u_notch.y_i u_notch.y_q u_notch.y_blank u_notch.coef u_notch.op_f
      u_notch.op_b'
    settled=all
    # rewritten by each sample before they are read, so compared only while a sample
    # is in the pipeline
    unchecked='u_notch.x_hold u_notch.blank_hold u_notch.sum_f_i u_notch.sum_f_q'
    # Until the first aligned sample has passed the blanker, the product's notches stay
    # idle and the mutant's run the extra sample through, on zeros.
    zero_both=
    for name in first second step_i step_q y_i y_q y_blank state coef trial pending; do
      zero_both="$zero_both \\gold_u_notch.$name == '0 && \\gate_u_notch.$name == '0 &&"
    done
    extra="if (rst_n && since_reset < 5'd12) begin
      assert (!\\gold_u_align.win_open || \\gold_u_align.win_age <= since_reset);
      assert (since_reset >= 5'd11 || !\\gold_u_align.aligned_valid );
      assert (!\\gold_u_dc.y_valid && !\\gold_u_blank.out_valid && \\gold_u_blank.stage == '0);
      assert (since_reset == '0 || !\\gate_u_blank.out_valid );
      assert (\\gold_clean_next == '0 && !\\gold_clean_now && !\\gold_blank_now );
      assert (\\gold_notch_enable == '0 && \\gate_notch_enable == '0);
      assert (\\gold_u_notch.stage == '0);
      assert (\\gate_u_notch.stage == ((since_reset >= 5'd1 && since_reset <= 5'd9) ?
          9'd1 << (since_reset - 5'd1) : 9'd0));
      assert (\\gate_u_notch.x_hold == '0 && !\\gate_u_notch.blank_hold );
      assert ($zero_both 1'b1);
      assert (\\gold_u_notch.op_f == '0 && \\gold_u_notch.op_b == '0);
      assert (since_reset < 5'd3 || (\\gold_u_notch.sum_i == '0 && \\gold_u_notch.sum_q == '0 &&
          \\gate_u_notch.sum_i == '0 && \\gate_u_notch.sum_q == '0));
    end
    if (rst_n && since_reset == 5'd12) begin
      assert (\\gold_u_notch.stage [4:0] == '0 || \\cmp_u_notch.x_hold );
      assert (\\gold_u_notch.stage [8:0] == '0 || \\cmp_u_notch.blank_hold );
      assert (\\gold_u_notch.stage [5:4] == '0 ||
          (\\cmp_u_notch.sum_f_i && \\cmp_u_notch.sum_f_q ));
    end"
    # the copies' registers without reset start apart
    same_start=
    mutated=u_blank.out_valid
    settle=12
    depth=8
    ;;
  M18)
    top=drn_acq_lanes
    kept='w:half %coe* %co2 w:* %i'
    env=
    probes=
    always_extra=all
    settled=
    unchecked=half
    # every arm clears half before a pass reads it
    extra="assert (\\gold_state == '0 || \\cmp_half );"
    # the written words have no reset, so both copies start from one power-up state
    same_start=yes
    mutated=half
    settle=1
    depth=4
    ;;
  *)
    echo "no equivalence check for $id" >&2
    exit 1
    ;;
esac

rm -rf "$out"
mkdir -p "$out/gate"
git ls-files -z rtl | xargs -0 cp --parents -t "$out/gate"

# mutant copy, on its line or else on the one line that carries its text
IFS=$'\t' read -r _ file line _ _ _ old new < <(grep -P "^$id\t" dv/mutants/mutants.tsv)
LINE=$line OLD="$old" NEW="$new" python3 - "$out/gate/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
found = [int(os.environ["LINE"]) - 1]
if lines[found[0]].strip() != os.environ["OLD"]:
    found = [n for n, text in enumerate(lines) if text.strip() == os.environ["OLD"]]
if len(found) != 1:
    sys.exit(f"{len(found)} lines carry the old text")
text = lines[found[0]]
lines[found[0]] = text[:len(text) - len(text.lstrip())] + os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PY

[ -n "$env" ] && export DRN_ENV=$env
[ -n "$probes" ] && export DRN_PROBES=$probes
TMPDIR=/tmp DRN_GOLD=$PWD DRN_GATE="$out/gate" DRN_OUT="$out" DRN_TOP=$top DRN_KEPT=$kept \
  yosys -q -l "$out/miter.log" -c dv/mutants/reset_equiv.tcl

# Outputs and the listed flops are compared in every cycle, the settled flops from
# settle cycles after the last reset on.
compared=$(sed 's#^miter/cmp_##' "$out/compared.txt")
[ "$always_extra" = all ] && always_extra='*'
always="$(sed 's#^gate/##' "$out/ports.txt") $always_extra"
[ "$settled" = all ] && settled='*'
matches() {
  local name=$1 pattern
  shift
  for pattern in "$@"; do
    case $name in $pattern) return 0 ;; esac
  done
  return 1
}
# miter ports as width and name, without the in_ prefix of the inputs
miter_ports() {
  awk -v dir="$1" -v pattern="$2" '$1 == "wire" && $(NF - 2) == dir {
    name = substr($NF, 2)
    sub(/^in_/, "", name)
    if (name ~ pattern) print ($2 == "width" ? $3 : 1), name
  }' "$out/miter.il"
}
{
  echo "\`default_nettype none"
  echo "module equiv_check ("
  miter_ports input . | while read -r width name; do
    echo "    input logic [$width-1:0] $name"
  done | sed '$!s/$/,/'
  echo ");"
  echo "  logic first = 1'b1;"
  echo "  logic [4:0] since_reset = '0;"
  miter_ports output '^(cmp_|gold_|gate_)' | while read -r width name; do
    echo "  logic [$width-1:0] \\$name ;"
  done
  echo "  miter u_miter ("
  miter_ports input . | while read -r width name; do echo "      .in_$name($name),"; done
  miter_ports output '^(cmp_|gold_|gate_)' | while read -r width name; do
    echo "      .\\$name (\\$name ),"
  done
  echo "      .trigger()"
  echo "  );"
  echo "  always_ff @(posedge clk) begin"
  echo "    first <= 1'b0;"
  echo "    if (!rst_n) since_reset <= '0;"
  echo "    else if (since_reset != 5'd$settle) since_reset <= since_reset + 1'b1;"
  echo "  end"
  echo "  always_comb if (first) assume (!rst_n);"
  if [ -n "$same_start" ]; then
    echo "  always_comb if (first) begin"
    for name in $compared; do
      [ "$name" = "$mutated" ] || echo "    assume (\\cmp_$name );"
    done
    echo "  end"
  fi
  echo "  always_comb begin"
  echo "    assert (since_reset <= 5'd$settle);"
  for name in $compared; do
    if matches "$name" $always && ! matches "$name" $unchecked; then
      echo "    assert (\\cmp_$name );"
    fi
  done
  [ -n "$extra" ] && echo "    $extra"
  echo "  end"
  echo "  always_comb if (rst_n && since_reset == 5'd$settle) begin"
  for name in $compared; do
    if matches "$name" $settled && ! matches "$name" $always $unchecked; then
      echo "    assert (\\cmp_$name );"
    fi
  done
  echo "  end"
  echo "endmodule"
} >"$out/equiv_check.sv"

cat >"$out/equiv.sby" <<SBY
[options]
mode prove
depth $depth

[engines]
smtbmc yices

[script]
read_rtlil miter.il
read_verilog -formal -sv equiv_check.sv
prep -top equiv_check

[files]
miter.il
equiv_check.sv
SBY
cd "$out" && sby -f equiv.sby
