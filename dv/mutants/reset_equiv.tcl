# yosys -c dv/mutants/reset_equiv.tcl, run by dv/mutants/reset_equiv.sh
yosys -import
source [file join [file dirname [info script]] load_pair.tcl]

# The mutant copy keeps only the flops named in DRN_KEPT, which hold the mutated line and
# everything its value reaches before it is compared. Its other flops are cut and driven
# from the product copy. That is sound because the mutant changes none of their logic and
# the check asserts equal, in every cycle, each kept flop that other logic reads.
yosys cd gate
yosys select -set kept {*}$::env(DRN_KEPT)
yosys select -set ports o:*
yosys cd ..
yosys tee -q -o $::env(DRN_OUT)/ports.txt select -list @ports
# Where DRN_ENV is set, the product copy keeps only the flops named there and its outputs,
# and its other flops become free inputs of both copies. That widens what the two copies
# can see alike, so a proof still holds for the design.
if {[info exists ::env(DRN_ENV)]} {
  yosys cd gold
  yosys select -set env {*}$::env(DRN_ENV) o:*
  yosys cd ..
  yosys expose -dff -input gold/w:* @env %d
}
yosys expose -dff gold
yosys expose -dff @kept
if {[info exists ::env(DRN_PROBES)]} {
  foreach name {gold gate} {
    yosys cd $name
    yosys expose {*}$::env(DRN_PROBES)
    yosys cd ..
  }
}
yosys expose -dff -input gate/w:* @kept %d @ports %d
yosys opt_clean

yosys miter -equiv -cross -flatten -make_outputs -make_outcmp gold gate miter
yosys hierarchy -top miter
yosys opt_clean
yosys write_rtlil $::env(DRN_OUT)/miter.il
yosys tee -q -o $::env(DRN_OUT)/compared.txt select -list miter/o:cmp_*
