SUITE_TOP := drn_trk
SUITE_SV :=
SUITE_CPP := dv/tests/trk/test_trk.cpp
SUITE_ARGS :=
