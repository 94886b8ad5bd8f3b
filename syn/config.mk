export PLATFORM = asap7

export DESIGN_NAME ?= qdc_ddrc
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# SOURCES
# The file list holds one path a line, relative to the repository root.
# QDC_FILES can be set instead to try other sources. Macro models and checkers
# never reach synthesis.
QDC_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))..)
QDC_FILELIST ?= $(QDC_ROOT)/rtl/qdc_ddrc.f
QDC_FILES ?= $(shell sed -e 's/\/\/.*//' -e 's/\#.*//' $(QDC_FILELIST) | grep -E '\.s?v$$')

export VERILOG_FILES = $(addprefix $(QDC_ROOT)/,$(filter-out rtl/asap7/% rtl/checkers/%,$(QDC_FILES)))
export VERILOG_DEFINES = -DQDC_ASAP7
export SDC_FILE = $(QDC_ROOT)/syn/constraints.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
# FSM extraction is skipped because fsm_extract recursed for over an hour on
# the front end's control registers without finishing. SAT-based resource
# sharing is skipped because it ran for over fifteen minutes on the whole
# design without finishing.
export SYNTH_ARGS = -noabc -nofsm -noshare
# Modules above about 1,500 gate equivalents keep their hierarchy, so ABC maps
# each of them alone. ABC on the flattened controller ran for over two and a
# half hours without finishing. With the hierarchy kept, the flow's first coarse pass still runs
# FSM extraction and sharing, one module at a time, and that pass finishes in
# minutes. OpenSTA times the flattened netlist end to end.
export SYNTH_HIERARCHICAL ?= 1
# The bank machines (about 1,030 gate equivalents each) fall under this size
# and are flattened into the timing checker. Kept as modules, they left the
# nets that reach all 64 of them unbuffered, because synthesis puts no buffer
# across a kept boundary, and S2 failed by up to 1,255 ps before placement.
export SYNTH_MINIMUM_KEEP_SIZE ?= 1500
# The 64-entry age and wait matrices unroll past slang's default limit of 4000.
export SYNTH_SLANG_ARGS = --unroll-limit=1000000
export ADDER_MAP_FILE =

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
