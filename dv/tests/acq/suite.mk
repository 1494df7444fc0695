SUITE_TOP := drn_acq_tb
SUITE_SV := dv/tests/acq/drn_acq_tb.sv
SUITE_CPP := dv/tests/acq/test_acq.cpp
SUITE_ARGS :=
SUITE_TIMEOUT := 5400
# one job per group of test_acq.cpp, longest first, with the five Dopplers and three strong searches each a job of its own
SUITE_GROUPS := doppler_m10000 doppler_m9800 doppler_0 doppler_p9800 doppler_p10000 reuse strong_found strong_verified strong_research abort bit_exact research_centre abort_end dwell_old research noise queue research_length research_newer_gen research_flush research_duplicate_full research_abort research_max_age window_clamp research_not_found stale reset phase handover_start pass_wrap partial_shift_zero research_registers research_old age_saturation handover_wait replay_wait abort_cap_waiting abort_cmd code_fine_doppler_rtl code_fine_edges code_fine_doppler research_flush_offer research_leave_stale research_host_submit_arrival research_leave_run research_duplicate_host_submit code_fine_wrap drift_scale edge_first_dwell_wins code_fine_round queue_refused
