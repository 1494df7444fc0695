SUITE_TOP := drn_top_small
SUITE_SV := rtl/top/drn_top_small.sv
SUITE_CPP := dv/tests/top_trk/test_top_trk.cpp
SUITE_ARGS :=
SUITE_TIMEOUT := 3600
