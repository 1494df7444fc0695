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
rtl/fe/drn_fe_align.sv
rtl/fe/drn_fe_dc.sv
rtl/fe/drn_fe_stats.sv
rtl/fe/drn_fe_blank.sv
rtl/fe/drn_fe_notch.sv
rtl/fe/drn_fe_snap.sv
rtl/fe/drn_fe.sv
rtl/time/drn_time_mod.sv
rtl/time/drn_time_event.sv
rtl/time/drn_time.sv
rtl/snap/drn_snap_mem.sv
rtl/snap/drn_snap_replay.sv
rtl/snap/drn_snap.sv
rtl/acq/drn_acq_pkg.sv
rtl/acq/drn_acq_code.sv
rtl/acq/drn_acq_lanes.sv
rtl/acq/drn_acq_pbuf.sv
rtl/acq/drn_acq_fft_stage.sv
rtl/acq/drn_acq_fft.sv
rtl/acq/drn_acq_ncoh.sv
rtl/acq/drn_acq_detect.sv
rtl/acq/drn_acq_regs.sv
rtl/acq/drn_acq_eval.sv
rtl/acq/drn_acq_prop.sv
rtl/acq/drn_acq_pass.sv
rtl/acq/drn_acq_refine.sv
rtl/acq/drn_acq_ctrl.sv
rtl/acq/drn_acq.sv
rtl/corr/drn_corr_pkg.sv
rtl/corr/drn_corr_mbox.sv
rtl/corr/drn_corr_nco.sv
rtl/corr/drn_corr_accum.sv
rtl/corr/drn_corr_meas.sv
rtl/corr/drn_corr_engine.sv
rtl/corr/drn_corr_regs.sv
rtl/corr/drn_corr.sv
rtl/trk/drn_trk_pkg.sv
rtl/trk/drn_trk_cordic.sv
rtl/trk/drn_trk_sqrt.sv
rtl/trk/drn_trk_regs.sv
rtl/trk/drn_trk_ops.sv
rtl/trk/drn_trk_lock.sv
rtl/trk/drn_trk_loop.sv
rtl/trk/drn_trk_handover.sv
rtl/trk/drn_trk_chan.sv
rtl/trk/drn_trk_input.sv
rtl/trk/drn_trk_seq.sv
rtl/trk/drn_trk.sv
rtl/fsync/drn_fsync_pkg.sv
rtl/fsync/drn_fsync_ring.sv
rtl/fsync/drn_fsync_chan.sv
rtl/fsync/drn_fsync.sv
rtl/ldpc/drn_ldpc_pkg.sv
rtl/ldpc/drn_ldpc_expand.sv
rtl/ldpc/drn_ldpc_radix.sv
rtl/ldpc/drn_ldpc_rank.sv
rtl/ldpc/drn_ldpc_select.sv
rtl/ldpc/drn_ldpc_combine.sv
rtl/ldpc/drn_ldpc_check.sv
rtl/ldpc/drn_ldpc_table.sv
rtl/ldpc/drn_ldpc_queue.sv
rtl/ldpc/drn_ldpc_decide.sv
rtl/ldpc/drn_ldpc_core.sv
rtl/ldpc/drn_ldpc.sv
rtl/msg/drn_msg.sv
rtl/host/drn_host_pkg.sv
rtl/host/drn_host_apb.sv
rtl/host/drn_host_regs.sv
rtl/host/drn_host_ring.sv
rtl/host/drn_host_axi.sv
rtl/host/drn_host_ring_writer.sv
rtl/host/drn_host.sv
rtl/top/drn_top.sv
rtl/top/drn_top_large.sv
rtl/top/drn_top_small.sv
rtl/top/drn_top_gate.sv
