# Gate-level simulation of the synthesized netlist (default build), outside CI
NETLIST ?= $(SYNTH_DIR)/results/asap7/lh_isac/base/1_2_yosys.v
GATE_DIR := $(BUILD)/gate
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_RAMS := $(sort $(wildcard dv/models/fakeram*.sv))
IVERILOG ?= iverilog
VVP ?= vvp
TIME ?= /usr/bin/time

# Reset from X under Icarus, with the platform's cell models as they are
GATE_RESET_CYCLES ?= 16
GATE_RESET_SRC = $(GATE_CELLS) $(GATE_RAMS) $(NETLIST) dv/gate/tb_gate_reset.sv

# One top-level test under Verilator. Yosys flattens the netlist first, with
# the combinational cells elaborated from the platform's models, the flops
# from dv/gate/asap7_seq_models.sv, and the clock gates and RAM macros left as
# instances, and renames it lh_isac_netlist for the wrapper in
# dv/gate/lh_isac_gate.sv. The testbench drops what reaches inside lh_isac:
# the trace of internal nets, the cover points and the bound properties of
# lh_ctrl_ctx, lh_ingest and lh_ctdma.
GATE_TEST ?= top_scene_m128
GATE_SEQ_CELLS = $(foreach file,$(GATE_CELLS),$(if $(findstring _SEQ_,$(notdir $(file))),$(file)))
GATE_COMB_CELLS = $(filter-out $(GATE_SEQ_CELLS) %/empty.v,$(GATE_CELLS))
GATE_FLAT := $(GATE_DIR)/lh_isac_flat.v
GATE_TB_SRC = dv/gate/asap7_seq_models.sv $(GATE_RAMS) rtl/lh_pkg.sv $(GATE_FLAT) dv/gate/lh_isac_gate.sv \
  $(filter-out -f rtl/lh_isac.f dv/formal/%_props_bind.sv dv/cover/lh_isac_cover.sv,$(tb_isac_SRC))
# The C++ is compiled in 16 groups because each of the four default groups
# grew past 3 GB in the compiler.
GATE_VERILATOR_FLAGS := --main --exe --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE \
  --output-groups 16 --x-initial unique --x-assign unique -Irtl -Idv/models -DLH_GATE
GATE_TIMEOUT ?= 36000
