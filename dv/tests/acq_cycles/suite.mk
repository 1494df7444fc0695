SUITE_TOP := drn_acq_tb
SUITE_SV := dv/tests/acq/drn_acq_tb.sv
SUITE_CPP := dv/tests/acq_cycles/test_acq_cycles.cpp
SUITE_VFLAGS := +define+DRN_ACQ_LARGE
SUITE_ARGS :=
SUITE_TIMEOUT := 5400
