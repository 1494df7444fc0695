# builds one test suite: make -f dv/scripts/suite.mk SUITE=name OUT=dir
include dv/tests/$(SUITE)/suite.mk

VERILATOR ?= verilator
CCACHE ?= $(shell command -v ccache)
RTL_FILES := $(shell grep -v '^\s*$$' rtl/drn.f | grep -v 'rtl/top/drn_top_')
MODEL_CPP := $(wildcard dv/model/*.cpp)
COVERAGE_FLAGS := $(if $(COVERAGE),--coverage-line --coverage-user,)
COVERAGE_CPP := $(if $(COVERAGE),dv/tb/drn_coverage_main.cpp,)
COVERAGE_SV := $(if $(COVERAGE),dv/coverage/drn_cover_points.sv,)
# clang's code for the verilated models runs about a fifth faster than gcc's at the same level
SIM_CXX ?= $(or $(shell command -v clang++),g++)
SIM_OPT ?= -O1
# Code that runs once (constructors and the registration of coverage points) is compiled without
# optimization, because the compiler spends many minutes on its largest functions at -O1.
SIM_OPT_SLOW ?= -O0
OPT_FLAGS := -MAKEFLAGS CXX=$(SIM_CXX) -MAKEFLAGS LINK=$(SIM_CXX) -MAKEFLAGS OPT_FAST=$(SIM_OPT) -MAKEFLAGS OPT_GLOBAL=$(SIM_OPT) -MAKEFLAGS OPT_SLOW=$(SIM_OPT_SLOW)
CFLAGS := -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb -I$(CURDIR)/include \
  $(if $(COVERAGE),-Dmain=drn_test_main,) $(if $(findstring clang,$(SIM_CXX)),-Wno-unknown-warning-option,)

# suites with the same top, testbench files and defines share one verilated model
MODELS ?= $(abspath $(OUT)/..)/models
MODEL_KEY := $(SUITE_TOP)-$(shell echo '$(SUITE_SV) $(SUITE_VFLAGS) $(COVERAGE) $(SIM_CXX) $(SIM_OPT) $(SIM_OPT_SLOW)' | md5sum | cut -c1-10)
MODEL := $(MODELS)/$(MODEL_KEY)
MODEL_LIBS := $(MODEL)/libV$(SUITE_TOP).a $(MODEL)/libverilated.a

SOURCES := $(addprefix $(CURDIR)/,$(SUITE_CPP) $(MODEL_CPP) $(COVERAGE_CPP))
OBJECTS := $(addprefix $(OUT)/,$(notdir $(SOURCES:.cpp=.o)))
HEADERS := $(wildcard dv/tb/*.h dv/model/*.h include/*.h)

ifeq ($(STEP),model)

$(MODEL)/flags.mk: $(RTL_FILES) $(SUITE_SV) $(COVERAGE_SV)
	$(VERILATOR) --cc --build -j 4 --assert --timing -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique $(COVERAGE_FLAGS) \
	  --top-module $(SUITE_TOP) --Mdir $(MODEL) \
	  $(SUITE_VFLAGS) -CFLAGS "$(CFLAGS)" $(OPT_FLAGS) $(if $(CCACHE),-MAKEFLAGS "OBJCACHE=$(CCACHE)",) \
	  $(RTL_FILES) $(SUITE_SV) $(COVERAGE_SV)
	$(MAKE) -s -C $(MODEL) -f V$(SUITE_TOP).mk CXX=$(SIM_CXX) OPT_FAST=$(SIM_OPT) \
	  --eval 'drn-flags: ; @echo "MODEL_CXXFLAGS := $$(CXXFLAGS) $$(CPPFLAGS) $$(OPT_FAST)"; echo "MODEL_LDLIBS := $$(LDFLAGS) $$(LDLIBS)"' \
	  drn-flags >$@.tmp
	mv $@.tmp $@

else ifeq ($(STEP),link)

include $(MODEL)/flags.mk
vpath %.cpp $(sort $(dir $(SOURCES)))

$(OUT)/V$(SUITE_TOP): $(OBJECTS) $(MODEL_LIBS)
	$(SIM_CXX) $(OBJECTS) $(MODEL_LIBS) $(MODEL_LDLIBS) -o $@

$(OUT)/%.o: %.cpp $(HEADERS) $(MODEL)/flags.mk
	$(CCACHE) $(SIM_CXX) $(patsubst -I.,-I$(MODEL),$(MODEL_CXXFLAGS)) -c -o $@ $<

else

.PHONY: $(OUT)/V$(SUITE_TOP)
$(OUT)/V$(SUITE_TOP):
	@mkdir -p $(MODELS) $(OUT)
	flock $(MODEL).lock $(MAKE) -f dv/scripts/suite.mk STEP=model
	$(MAKE) -f dv/scripts/suite.mk STEP=link

endif
