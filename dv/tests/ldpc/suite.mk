SUITE_TOP := drn_ldpc
SUITE_SV :=
SUITE_CPP := dv/tests/ldpc/test_ldpc.cpp
SUITE_ARGS :=
