SUITE_TOP := drn_fsync
SUITE_SV :=
SUITE_CPP := dv/tests/fsync/test_fsync.cpp
SUITE_ARGS :=
