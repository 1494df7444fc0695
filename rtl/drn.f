rtl/pkg/drn_pkg.sv
rtl/common/drn_ram_sp.sv
rtl/common/drn_ram_1r1w.sv
rtl/common/drn_fifo.sv
rtl/common/drn_skid.sv
rtl/common/drn_sync2.sv
rtl/common/drn_reset_sync.sv
rtl/common/drn_mult.sv
rtl/common/drn_rr_arb.sv
rtl/cgen/drn_cgen.sv
rtl/fe/drn_fe.sv
rtl/time/drn_time.sv
rtl/snap/drn_snap.sv
rtl/acq/drn_acq.sv
rtl/corr/drn_corr.sv
rtl/trk/drn_trk.sv
rtl/fsync/drn_fsync.sv
rtl/ldpc/drn_ldpc.sv
rtl/msg/drn_msg.sv
rtl/host/drn_host.sv
rtl/top/drn_top.sv
rtl/top/drn_top_large.sv
rtl/top/drn_top_small.sv
