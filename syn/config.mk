# Sinope-RX flow configuration

# Select the design
DESIGN ?= snp_top
SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ROOT_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

export DESIGN_NAME = $(DESIGN)
export DESIGN_NICKNAME = $(DESIGN)
export PLATFORM = ihp-sg13g2

# Expand the file list
ifeq ($(DESIGN),snp_top)
  DESIGN_LIST := $(ROOT_DIR)/rtl/snp_top.f
else
  DESIGN_LIST := $(ROOT_DIR)/rtl/$(DESIGN)/$(DESIGN).f
endif
FILE_LIST := $(shell python3 $(ROOT_DIR)/scripts/flist.py $(DESIGN_LIST))
ifeq ($(strip $(FILE_LIST)),)
  $(error cannot expand $(DESIGN_LIST))
endif

export VERILOG_FILES = $(filter-out -% +%,$(FILE_LIST))
export VERILOG_INCLUDE_DIRS = $(patsubst +incdir+%,%,$(filter +incdir+%,$(FILE_LIST)))
export VERILOG_DEFINES = -D SYNTHESIS $(patsubst +define+%,-D %,$(filter +define+%,$(FILE_LIST)))
export SDC_FILE = $(SYN_DIR)/constraint.sdc

# Keep every unit of the top level as its own module, for power per unit
KEEP_UNITS ?= 1
ifeq ($(KEEP_UNITS),1)
  export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)/keep.tcl
endif

# Synthesize with slang
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Let constant tables through as ROMs. The flow refuses any memory over its
# limit, ROMs included, so the summary step checks inferred RAMs against
# 4096 bits instead.
export SYNTH_MEMORY_MAX_BITS = 16384

# Add the SRAM macros that the RAM wrappers can instantiate
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS := $(sort $(shell grep -ho 'RM_IHPSG13_[0-9A-Za-z_]*' \
  $(ROOT_DIR)/rtl/common/snp_ram_1p_macro.v $(ROOT_DIR)/rtl/common/snp_ram_2p_macro.v))
ifeq ($(strip $(SRAM_MACROS)),)
  $(error no SRAM macro names found in the RAM wrappers)
endif

export ADDITIONAL_LEFS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)

# Time two corners
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# Place and route
export CORE_UTILIZATION ?= 35
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO ?= 20 20
export PDN_TCL = $(SYN_DIR)/pdn.tcl
export USE_FILL = 1
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# Remove the synthesis buffers instead of repairing timing at floorplan.
# Unbuffered high-fanout nets fail by tens of nanoseconds there, and the
# repair loop makes no progress on them until placement buffers them.
export REMOVE_ABC_BUFFERS = 1
