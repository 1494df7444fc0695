SUITE_TOP := drn_tb_backend
SUITE_SV := dv/tests/backend/drn_tb_backend.sv
SUITE_CPP := dv/tests/backend/test_backend.cpp
SUITE_ARGS :=
