# Gate-level simulation of a synthesized netlist, outside CI. GATE_TOP picks
# the block: lh_isac (default build), lh_aoa or lh_trk.
GATE_TOP ?= lh_isac
GATE_SUFFIX = $(if $(filter-out lh_isac,$(GATE_TOP)),-$(GATE_TOP))
NETLIST ?= $(BUILD)/synth$(GATE_SUFFIX)/results/asap7/$(GATE_TOP)/base/1_2_yosys.v
GATE_DIR := $(BUILD)/gate$(GATE_SUFFIX)
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_RAMS := $(sort $(wildcard dv/models/fakeram*.sv dv/models/fakeregfile*.sv))
IVERILOG ?= iverilog
VVP ?= vvp
TIME ?= /usr/bin/time

# Per block: reset testbench, default test and its testbench, package, the
# sources that the netlist replaces, and the wrapper when it is not
# dv/gate/<block>_gate.sv. The tracker's wrapper takes another name because
# lh_trk_gate is its measurement gate unit.
GATE_RESET_TB_lh_isac := tb_gate_reset
GATE_TEST_lh_isac := top_cfar_ca_m128
GATE_TB_lh_isac := tb_isac
GATE_PKG_lh_isac := rtl/lh_pkg.sv
GATE_RTL_lh_isac := -f rtl/lh_isac.f dv/formal/%_props_bind.sv dv/cover/lh_isac_cover.sv
GATE_RESET_TB_lh_aoa := tb_aoa_gate_reset
GATE_TEST_lh_aoa := aoa_errors
GATE_TB_lh_aoa := tb_aoa
GATE_PKG_lh_aoa := rtl/lh_aoa_pkg.sv
GATE_RTL_lh_aoa := -f rtl/lh_aoa.f dv/formal/%_props_bind.sv dv/cover/lh_aoa_cover.sv
GATE_RESET_TB_lh_trk := tb_trk_gate_reset
GATE_TEST_lh_trk := trk_errors
GATE_TB_lh_trk := tb_trk
GATE_PKG_lh_trk := rtl/lh_trk_pkg.sv
GATE_RTL_lh_trk := -f rtl/lh_trk.f
GATE_WRAPPER_lh_trk := dv/gate/lh_trk_wrapper.sv

# Reset from X under Icarus, with the platform's cell models as they are
GATE_RESET_CYCLES ?= 16
GATE_RESET_TB = $(GATE_RESET_TB_$(GATE_TOP))
GATE_RESET_SRC = $(GATE_CELLS) $(GATE_RAMS) $(NETLIST) -Idv/gate dv/gate/$(GATE_RESET_TB).sv

# One top-level test under Verilator. Yosys flattens the netlist first, with
# the combinational cells elaborated from the platform's models, the flops
# from dv/gate/asap7_seq_models.sv, and the clock gates and RAM macros left as
# instances, and renames the top <block>_netlist for its wrapper. The
# testbench drops what reaches inside the block: for lh_isac the trace of
# internal nets, the cover points and the bound properties of lh_ctrl_ctx,
# lh_ingest and lh_ctdma, and for lh_aoa the cover points and the bound
# properties of its units. The tracker's cover points see only its ports and
# stay.
GATE_TEST ?= $(GATE_TEST_$(GATE_TOP))
GATE_TB = $(GATE_TB_$(GATE_TOP))
GATE_SEQ_CELLS = $(foreach file,$(GATE_CELLS),$(if $(findstring _SEQ_,$(notdir $(file))),$(file)))
GATE_COMB_CELLS = $(filter-out $(GATE_SEQ_CELLS) %/empty.v,$(GATE_CELLS))
GATE_FLAT := $(GATE_DIR)/$(GATE_TOP)_flat.v
GATE_WRAPPER = $(or $(GATE_WRAPPER_$(GATE_TOP)),dv/gate/$(GATE_TOP)_gate.sv)
GATE_TB_SRC = dv/gate/asap7_seq_models.sv $(GATE_RAMS) $(GATE_PKG_$(GATE_TOP)) $(GATE_FLAT) \
  $(GATE_WRAPPER) $(filter-out $(GATE_RTL_$(GATE_TOP)),$($(GATE_TB)_SRC))

# The C++ is left in many small files, one compiler job each. Grouped into 16
# large files at the default -Os, the flat netlist of lh_isac was stopped
# after 80 minutes of build. The model is compiled at -O1 and its
# initialization code, which runs once, at -O0, because a file of either kind
# takes about half as long at -O0 as at -O1.
GATE_VERILATOR_FLAGS := --main --exe --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE \
  --output-groups 0 --x-initial unique --x-assign unique -Irtl -Idv/models -DLH_GATE
GATE_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
GATE_TIMEOUT ?= 36000
