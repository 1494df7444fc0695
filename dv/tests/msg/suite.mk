SUITE_TOP := drn_msg
SUITE_SV :=
SUITE_CPP := dv/tests/msg/test_msg.cpp
SUITE_ARGS :=
