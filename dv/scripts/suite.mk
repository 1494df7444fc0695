# builds one test suite: make -f dv/scripts/suite.mk SUITE=name OUT=dir
include dv/tests/$(SUITE)/suite.mk

VERILATOR ?= verilator
CCACHE ?= $(shell command -v ccache)
RTL_FILES := $(shell grep -v '^\s*$$' rtl/drn.f | grep -v 'rtl/top/drn_top_')
MODEL_CPP := $(wildcard dv/model/*.cpp)
COVERAGE_FLAGS := $(if $(COVERAGE),--coverage-line --coverage-user,)
COVERAGE_CPP := $(if $(COVERAGE),dv/tb/drn_coverage_main.cpp,)
CFLAGS := -O1 -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb -I$(CURDIR)/include \
  $(if $(COVERAGE),-Dmain=drn_test_main,)

$(OUT)/V$(SUITE_TOP): $(RTL_FILES) $(SUITE_SV) $(SUITE_CPP) $(MODEL_CPP) $(wildcard dv/tb/*.h dv/model/*.h)
	$(VERILATOR) --cc --exe --build -j 4 --assert --timing -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique $(COVERAGE_FLAGS) \
	  --top-module $(SUITE_TOP) --Mdir $(OUT) -o V$(SUITE_TOP) \
	  $(SUITE_VFLAGS) -CFLAGS "$(CFLAGS)" $(if $(CCACHE),-MAKEFLAGS "OBJCACHE=$(CCACHE)",) \
	  $(RTL_FILES) $(SUITE_SV) $(addprefix $(CURDIR)/,$(SUITE_CPP) $(MODEL_CPP) $(COVERAGE_CPP))
