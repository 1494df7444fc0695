[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL --top drn_ldpc_queue_formal drn_pkg.sv drn_ram_1r1w.sv drn_ldpc_pkg.sv drn_ldpc_queue.sv drn_ldpc_stubs.sv drn_ldpc.sv drn_ldpc_queue_formal.sv
hierarchy -top drn_ldpc_queue_formal
flatten
setundef -undriven -anyseq
prep -top drn_ldpc_queue_formal
async2sync

[files]
../../../rtl/pkg/drn_pkg.sv
../../../rtl/common/drn_ram_1r1w.sv
../../../rtl/ldpc/drn_ldpc_pkg.sv
../../../rtl/ldpc/drn_ldpc_queue.sv
../../../rtl/ldpc/drn_ldpc.sv
drn_ldpc_stubs.sv
drn_ldpc_queue_formal.sv
