SUITE_TOP := drn_top_large
SUITE_SV := rtl/top/drn_top_large.sv
SUITE_CPP := dv/tests/top_large/test_top_large.cpp
SUITE_ARGS :=
