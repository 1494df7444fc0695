SUITE_TOP := drn_acq_tb
SUITE_SV := dv/tests/acq/drn_acq_tb.sv
SUITE_CPP := dv/tests/acq/test_acq.cpp
SUITE_ARGS :=
SUITE_TIMEOUT := 5400
