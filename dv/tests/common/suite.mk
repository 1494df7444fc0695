SUITE_TOP := drn_tb_common
SUITE_SV := dv/tests/common/drn_tb_common.sv
SUITE_CPP := dv/tests/common/test_common.cpp
SUITE_ARGS :=
