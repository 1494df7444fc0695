[tasks]
order
once
overwrite
count
bus
progress
cover

[options]
order: mode bmc
once: mode bmc
overwrite: mode bmc
count: mode bmc
bus: mode prove
progress: mode prove
cover: mode cover
order: depth 12
once: depth 12
overwrite: depth 12
count: depth 12
bus: depth 6
progress: depth 10
cover: depth 20

[engines]
order: smtbmc boolector
once: smtbmc boolector
overwrite: smtbmc boolector
count: smtbmc boolector
cover: smtbmc boolector
bus: smtbmc yices
progress: smtbmc yices

[script]
order: read_slang -D SYNTHESIS -D FORMAL -D CHECK_ORDER --top drn_host_ring_formal drn_pkg.sv drn_fifo.sv drn_rr_arb.sv drn_host_pkg.sv drn_host_ring.sv drn_host_axi.sv drn_host_ring_writer.sv drn_host_ring_formal.sv
once: read_slang -D SYNTHESIS -D FORMAL -D CHECK_ONCE --top drn_host_ring_formal drn_pkg.sv drn_fifo.sv drn_rr_arb.sv drn_host_pkg.sv drn_host_ring.sv drn_host_axi.sv drn_host_ring_writer.sv drn_host_ring_formal.sv
overwrite: read_slang -D SYNTHESIS -D FORMAL -D CHECK_OVERWRITE --top drn_host_ring_formal drn_pkg.sv drn_fifo.sv drn_rr_arb.sv drn_host_pkg.sv drn_host_ring.sv drn_host_axi.sv drn_host_ring_writer.sv drn_host_ring_formal.sv
count: read_slang -D SYNTHESIS -D FORMAL -D CHECK_COUNT --top drn_host_ring_formal drn_pkg.sv drn_fifo.sv drn_rr_arb.sv drn_host_pkg.sv drn_host_ring.sv drn_host_axi.sv drn_host_ring_writer.sv drn_host_ring_formal.sv
progress: read_slang -D SYNTHESIS -D FORMAL -D CHECK_PROGRESS --top drn_host_ring_formal drn_pkg.sv drn_fifo.sv drn_rr_arb.sv drn_host_pkg.sv drn_host_ring.sv drn_host_axi.sv drn_host_ring_writer.sv drn_host_ring_formal.sv
bus: read_slang -D SYNTHESIS -D FORMAL -D CHECK_BUS --top drn_host_ring_formal drn_pkg.sv drn_fifo.sv drn_rr_arb.sv drn_host_pkg.sv drn_host_ring.sv drn_host_axi.sv drn_host_ring_writer.sv drn_host_ring_formal.sv
cover: read_slang -D SYNTHESIS -D FORMAL --top drn_host_ring_formal drn_pkg.sv drn_fifo.sv drn_rr_arb.sv drn_host_pkg.sv drn_host_ring.sv drn_host_axi.sv drn_host_ring_writer.sv drn_host_ring_formal.sv
prep -top drn_host_ring_formal
flatten
memory_map
opt -fast
opt_clean

[files]
../../../rtl/pkg/drn_pkg.sv
../../../rtl/common/drn_fifo.sv
../../../rtl/common/drn_rr_arb.sv
../../../rtl/host/drn_host_pkg.sv
../../../rtl/host/drn_host_ring.sv
../../../rtl/host/drn_host_axi.sv
../../../rtl/host/drn_host_ring_writer.sv
drn_host_ring_formal.sv
