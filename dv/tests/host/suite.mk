SUITE_TOP := drn_host
SUITE_SV :=
SUITE_CPP := dv/tests/host/test_host.cpp
SUITE_ARGS :=
