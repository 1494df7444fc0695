SUITE_TOP := drn_top_small
SUITE_SV := rtl/top/drn_top_small.sv
SUITE_CPP := dv/tests/top_start/test_top_start.cpp
SUITE_ARGS :=
