SUITE_TOP := drn_tb_fe
SUITE_SV := dv/tests/fe/drn_tb_fe.sv
SUITE_CPP := dv/tests/fe/test_fe.cpp
SUITE_ARGS :=
