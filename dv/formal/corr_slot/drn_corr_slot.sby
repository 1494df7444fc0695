[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL --top drn_corr_slot_harness drn_pkg.sv drn_ram_1r1w.sv drn_fifo.sv drn_mult.sv drn_cgen.sv drn_corr_pkg.sv drn_corr_mbox.sv drn_corr_nco.sv drn_corr_accum.sv drn_corr_meas.sv drn_corr_engine.sv drn_corr_slot_harness.sv
prep -top drn_corr_slot_harness
async2sync
opt_clean -purge

[files]
../../../rtl/pkg/drn_pkg.sv
../../../rtl/common/drn_ram_1r1w.sv
../../../rtl/common/drn_fifo.sv
../../../rtl/common/drn_mult.sv
../../../rtl/cgen/drn_cgen.sv
../../../rtl/corr/drn_corr_pkg.sv
../../../rtl/corr/drn_corr_mbox.sv
../../../rtl/corr/drn_corr_nco.sv
../../../rtl/corr/drn_corr_accum.sv
../../../rtl/corr/drn_corr_meas.sv
../../../rtl/corr/drn_corr_engine.sv
drn_corr_slot_harness.sv
