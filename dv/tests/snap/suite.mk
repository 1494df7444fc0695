SUITE_TOP := drn_snap
SUITE_SV :=
SUITE_CPP := dv/tests/snap/test_snap.cpp
SUITE_ARGS :=
