# loads the product tree (DRN_GOLD) as gold and the mutant tree (DRN_GATE) as gate,
# each flattened at DRN_TOP with its memories as flops
proc load {root name} {
  cd $root
  yosys read_slang -f rtl/drn.f --top $::env(DRN_TOP) -D SYNTHESIS
  yosys hierarchy -top $::env(DRN_TOP)
  yosys proc
  yosys flatten
  yosys memory -nomap
  yosys memory_map
  yosys opt_clean
  yosys rename $::env(DRN_TOP) $name
  yosys design -stash $name
}
load $::env(DRN_GOLD) gold
load $::env(DRN_GATE) gate
yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate
