# Jinghu-RDC on ASAP7

JH_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
JH_TOP ?= jh_rdc
JH_BUILD_PARAM ?= jh_pkg::BUILD_LARGE

export PLATFORM = asap7
export DESIGN_NAME = $(JH_TOP)
export DESIGN_NICKNAME = $(JH_TOP)

# Sources
export VERILOG_FILES = $(addprefix $(JH_ROOT)/,$(shell grep -v '^//' $(JH_ROOT)/rtl/jh_rdc.f))

# Add the layout wrapper of a leaf, which is kept out of the product file list
# and read only when JH_TOP names it
export VERILOG_FILES += $(wildcard $(JH_ROOT)/syn/leaf/$(JH_TOP).sv)

# Select the build at a top that has the parameter
ifneq ($(shell grep -ls 'jh_build_e BUILD' $(JH_ROOT)/rtl/$(JH_TOP).sv),)
export VERILOG_TOP_PARAMS = BUILD $(JH_BUILD_PARAM)
endif

export VERILOG_INCLUDE_DIRS = $(JH_ROOT)/rtl
export VERILOG_DEFINES = -D JH_ASAP7_MACROS
export SDC_FILE = $(JH_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang

# Keep modules above 2,000 gate equivalents as their own netlists, so that ABC maps
# each one alone and a module used many times is mapped once. Flat synthesis of the
# decoder was still in ABC after 90 minutes.
export SYNTH_HIERARCHICAL ?= 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 2000
export SYNTH_ARGS = -noabc

# Raise the unroll limit, because the Galois-field loops of the RS decoder
# exceed the front end's default of 4,000 iterations. Lower the processes in
# our own canonicalize step, as make elab does, to keep proc_prune out of it.
export SYNTH_SLANG_ARGS = --unroll-limit=200000 --no-proc
export SYNTH_CANONICALIZE_TCL = $(JH_ROOT)/syn/canonicalize.tcl
export ADDER_MAP_FILE =

# Raise the inferred memory limit to let constant code tables through, because
# yosys turns them into ROMs that this check counts. The largest is the LDPC
# edge schedule, read at two points (512 x 37 bits each). Writable arrays over
# 4,096 bits never reach the check, since the RAM wrapper maps them onto macros.
export SYNTH_MEMORY_MAX_BITS = 32768

# RAM and register file macros that the RAM wrapper can pick
JH_MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34 \
            fakeram7_128x64 fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
            fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
JH_PLATFORM_DIR = $(FLOW_HOME)/platforms/asap7
export ADDITIONAL_LEFS = $(foreach macro,$(JH_MACROS),$(JH_PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(JH_MACROS),$(JH_PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners, slow one for synthesis and setup
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 40
export MACRO_PLACE_HALO = 2 2

# Pin plan of a unit whose ports crowd the placer's choice
ifneq ($(wildcard $(JH_ROOT)/syn/io_$(JH_TOP).tcl),)
export IO_CONSTRAINTS = $(JH_ROOT)/syn/io_$(JH_TOP).tcl
endif
