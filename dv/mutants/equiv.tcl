# yosys -c dv/mutants/equiv.tcl, with DRN_GOLD and DRN_GATE naming the product
# tree and a tree carrying one mutant, and DRN_TOP the module to compare
yosys -import
source [file join [file dirname [info script]] load_pair.tcl]
yosys equiv_make gold gate equiv
yosys hierarchy -top equiv
yosys async2sync
yosys equiv_simple -seq 2
yosys equiv_induct -seq 2
yosys equiv_status -assert
