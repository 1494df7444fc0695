export PLATFORM = asap7
export DESIGN_NAME = $(DRN_DESIGN)
export DESIGN_NICKNAME = $(DRN_DESIGN)
export VERILOG_FILES = $(DRN_VERILOG_FILES)
export SDC_FILE = $(DRN_ROOT)/syn/constraints.sdc
# the constraints and the flow hooks source scripts beside them
export DRN_ROOT
export VERILOG_DEFINES = -D DRN_ASAP7 -D SYNTHESIS

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=
# register arrays that are read by index (lane accumulators, selection
# buffers, FIFO entries) infer as memories and are mapped to flops; every
# array that is a RAM goes through the RAM wrapper to a macro
export SYNTH_MEMORY_MAX_BITS = 16384

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export ADDITIONAL_LEFS = $(DRN_MACRO_LEFS)
export ADDITIONAL_LIBS = $(DRN_MACRO_LIBS)
# a 2 um halo left 4 um channels between the snapshot RAMs that the power grid
# could not strap (PDN-0179)
export MACRO_PLACE_HALO = 5 5
export GDS_ALLOW_EMPTY = fake.*

# drn_host_apb has 1,052 ports on 180 um^2 of cells, and the edge of its die
# at 40 % has room for 892 pins (PPL-0024)
ifeq ($(DRN_DESIGN),drn_host_apb)
export CORE_UTILIZATION = 25
endif
# the 48 RAM macros of drn_fsync_small leave the standard cells no room at
# 40 % (MPL-0065)
ifeq ($(DRN_DESIGN),drn_fsync_small)
export CORE_UTILIZATION = 20
endif
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export SKIP_INCREMENTAL_REPAIR ?= 0
# hold is repaired before detailed routing, whose parasitics took 2.9 ps more
# at the fast corner on shift registers, so the repair keeps a small margin
export HOLD_SLACK_MARGIN ?= 8

# port delays move to the pins of the built clock tree
export POST_CTS_TCL = $(DRN_ROOT)/syn/port_clock_cts.tcl
export POST_FINAL_REPORT_TCL = $(DRN_ROOT)/syn/corner_report.tcl
