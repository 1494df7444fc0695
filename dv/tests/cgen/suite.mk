SUITE_TOP := drn_tb_cgen
SUITE_SV := dv/tests/cgen/drn_tb_cgen.sv
SUITE_CPP := dv/tests/cgen/test_cgen.cpp
SUITE_ARGS :=
