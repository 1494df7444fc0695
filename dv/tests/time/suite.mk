SUITE_TOP := drn_time
SUITE_SV :=
SUITE_CPP := dv/tests/time/test_time.cpp
SUITE_ARGS :=
