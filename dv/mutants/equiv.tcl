# yosys -c dv/mutants/equiv.tcl, with DRN_GOLD and DRN_GATE naming the product
# tree and a tree carrying one mutant, and DRN_TOP the module to compare
yosys -import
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
yosys equiv_make gold gate equiv
yosys hierarchy -top equiv
yosys async2sync
yosys equiv_simple -seq 2
yosys equiv_induct -seq 2
yosys equiv_status -assert
