# Synthesis on ASAP7: Lhotse-ISAC in its default build (CFAR_EN = 1,
# MAP_EXPORT_EN = 1), the estimator, the tracker, or any unit of them

# LH_UNIT selects one module of the design as the top, for layout unit by unit.
# Every unit reads the whole file list, and the flow elaborates only what the
# top instantiates. Shared modules (lh_fifo, lh_float and the RAM and clock-gate
# wrappers) are listed in rtl/lh_common.f.
LH_UNIT ?= lh_isac

export PLATFORM    = asap7
export DESIGN_NAME = $(LH_UNIT)
export DESIGN_NICKNAME = $(LH_UNIT)

LH_ROOT := $(realpath $(dir $(DESIGN_CONFIG))..)

# Sources in the order of the simulation file lists. The estimator, the
# tracker and their units read their own lists.
LH_FILE_LIST := $(if $(filter lh_aoa%,$(LH_UNIT)),rtl/lh_aoa.f,$(if $(filter lh_trk%,$(LH_UNIT)),rtl/lh_trk.f,rtl/lh_isac.f))
export VERILOG_FILES = $(addprefix $(LH_ROOT)/,$(shell cd $(LH_ROOT) && awk -f syn/flist.awk $(LH_FILE_LIST)))
export SDC_FILE      = $(LH_ROOT)/syn/constraint.sdc

# LH_KEEP and LH_CUT take the top of a run from inside a unit (syn/split.tcl)
export LH_KEEP ?=
export LH_CUT ?=
export SYNTH_CANONICALIZE_TCL = $(LH_ROOT)/syn/split.tcl

comma := ,
ifeq ($(LH_UNIT),lh_isac)
export VERILOG_TOP_PARAMS = CFAR_EN 1 MAP_EXPORT_EN 1
else ifneq ($(LH_PARAMS),)
export VERILOG_TOP_PARAMS = $(subst =, ,$(subst $(comma), ,$(LH_PARAMS)))
endif
export VERILOG_DEFINES    = -D SYNTHESIS -D LH_ASAP7_MACROS -D LH_ASAP7_CELLS -D OPENROAD_CLKGATE

# SYNTH_KEEP_UNITS=1 keeps every unit of lh_isac as a module of its own in the
# netlist, for the gate-level build by unit. The flow flattens everything else.
LH_UNITS = u_ctrl u_ingest u_xform u_refdiv u_ctdma u_doppler g_mapx.u_mapx g_cfar.u_cfar u_axi_mst
ifeq ($(LH_UNIT)$(SYNTH_KEEP_UNITS),lh_isac1)
export SYNTH_KEEP_MODULES = $(foreach path,$(LH_UNITS),lh_$(subst u_,,$(lastword $(subst ., ,$(path))))$$lh_isac.$(path))
endif

# Front end and mapping
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# The flow counts constant tables as memories. The largest are the 1024 x 26
# reciprocal ROM of the corner turn and the 1024 x 28 one of the tracker, which
# are mapped to logic, so the limit is raised to their size. syn/memcheck.tcl
# still holds every RAM to 4,096 bits.
export SYNTH_MEMORY_MAX_BITS = $(if $(filter lh_trk%,$(LH_UNIT)),28672,26624)

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros, every shape that lh_ram_sp and lh_ram_tp can choose
LH_RAM_MACROS  = fakeram7_256x32 fakeram7_256x34 fakeram_256x64 fakeram_256x128
LH_RAM_MACROS += fakeram7_256x256 fakeram7_128x64 fakeram7_2048x39 fakeram_512x8
LH_RAM_MACROS += fakeram_64x20 fakeram7_64x21 fakeram_64x22 fakeram7_64x25
LH_RAM_MACROS += fakeram7_64x28 fakeram_32x46
LH_RAM_MACROS += fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS  = $(foreach macro,$(LH_RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(LH_RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# The macro placer keeps 2 um around every macro. In the prediction
# unit the macro placer left strips of rows between such regions that the
# grid could not supply (PDN-0179), so there the placer keeps 4 um.
LH_WIDE_HALO_UNITS = lh_trk_predict
export MACRO_PLACE_HALO = $(if $(filter $(LH_WIDE_HALO_UNITS),$(LH_UNIT)),4 4,2 2)
export GDS_ALLOW_EMPTY  = fake.*

# Floorplan
# The tracker's fetch unit is mostly its measurement RAM (14 macros of 512x8
# beside 520 um2 of cells), whose macros and halos leave the macro placer no
# tiling at 40%.
export CORE_UTILIZATION  = $(if $(filter lh_trk_fetch,$(LH_UNIT)),20,40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.55

# Rows stop 2 um from every macro, and row pieces shorter than 6 um, which
# can fall between two straps of the power grid, are not made.
export TAPCELL_TCL = $(LH_ROOT)/syn/tapcell.tcl

# Power grid, the platform's with straps of our own over every RAM macro, and
# a supply check right after it
export PDN_TCL      = $(LH_ROOT)/syn/pdn.tcl
export POST_PDN_TCL = $(LH_ROOT)/syn/pdn_check.tcl

# Hold repair aims 10 ps above zero. Repaired to exactly zero on the global
# route's parasitics, a few macro data pins fell 1 to 2 ps short once the
# detailed route was extracted.
export HOLD_SLACK_MARGIN = 10
