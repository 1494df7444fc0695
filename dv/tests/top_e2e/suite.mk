SUITE_TOP := drn_top_small
SUITE_SV := rtl/top/drn_top_small.sv
SUITE_CPP := dv/tests/top_e2e/test_top_e2e.cpp
SUITE_ARGS :=
SUITE_TIMEOUT := 5400
