SUITE_TOP := drn_tb_corr
SUITE_SV := dv/tests/corr/drn_tb_corr.sv
SUITE_CPP := dv/tests/corr/test_corr.cpp
SUITE_ARGS :=
