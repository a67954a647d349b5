# Control unit: register file, contexts, counters and the register header
tb_ctrl_SRC := -f rtl/lh_common.f -f rtl/lh_ctrl.f dv/formal/lh_ctrl_ctx_props_bind.sv -Idv/units/ctrl dv/units/ctrl/tb_ctrl.sv
tb_ctrl_map_only_SRC := -f rtl/lh_common.f -f rtl/lh_ctrl.f dv/formal/lh_ctrl_ctx_props_bind.sv -Idv/units/ctrl \
  dv/units/ctrl/tb_ctrl.sv dv/units/ctrl/tb_ctrl_map_only.sv
tb_ctrl_list_only_SRC := -f rtl/lh_common.f -f rtl/lh_ctrl.f dv/formal/lh_ctrl_ctx_props_bind.sv -Idv/units/ctrl \
  dv/units/ctrl/tb_ctrl.sv dv/units/ctrl/tb_ctrl_list_only.sv

# The test selection is inlined into one coroutine of 80,000 lines of C++. At
# -O0 a build takes 121 CPU-s instead of 397, and every test still runs in
# under a second.
tb_ctrl_OPT_FAST := -O0
tb_ctrl_map_only_OPT_FAST := -O0
tb_ctrl_list_only_OPT_FAST := -O0

TESTS += ctrl_regs ctrl_frames ctrl_events ctrl_reset ctrl_random ctrl_frames_map_only \
  ctrl_frames_list_only ctrl_reenable
ctrl_regs_TOP := tb_ctrl
ctrl_regs_ARGS := +test=regs
ctrl_regs_POST := cc -std=c99 -Wall -Wextra -Werror -fsyntax-only -x c sw/lh_isac_regs.h && $(PYTHON) dv/units/ctrl/check_regs_header.py
ctrl_frames_TOP := tb_ctrl
ctrl_frames_ARGS := +test=frames
ctrl_events_TOP := tb_ctrl
ctrl_events_ARGS := +test=events
ctrl_reset_TOP := tb_ctrl
ctrl_reset_ARGS := +test=reset
ctrl_reenable_TOP := tb_ctrl
ctrl_reenable_ARGS := +test=reenable
ctrl_random_TOP := tb_ctrl
ctrl_random_ARGS := +test=random
ctrl_random_SEED := 7

# The random test on a seed that releases the last context of a run in the
# access cycle of an ENABLE waiting for its flush
TESTS += ctrl_random_seed22
ctrl_random_seed22_TOP := tb_ctrl
ctrl_random_seed22_ARGS := +test=random
ctrl_random_seed22_SEED := 22
ctrl_frames_map_only_TOP := tb_ctrl_map_only
ctrl_frames_map_only_ARGS := +test=frames
ctrl_frames_list_only_TOP := tb_ctrl_list_only
ctrl_frames_list_only_ARGS := +test=frames

# APB transfers that meet a reset, and COMMIT against the frame start at the port
TESTS += ctrl_apb_reset ctrl_commit_port
ctrl_apb_reset_TOP := tb_ctrl
ctrl_apb_reset_ARGS := +test=apb_reset
ctrl_commit_port_TOP := tb_ctrl
ctrl_commit_port_ARGS := +test=commit_port

# Register refusals of the build without the map export (CHAN_EN)
TESTS += ctrl_regs_list_only
ctrl_regs_list_only_TOP := tb_ctrl_list_only
ctrl_regs_list_only_ARGS := +test=regs

# The frame start at the port against COMMIT, the contexts, base writes and reads
TESTS += ctrl_cancel_commit ctrl_ctx_decision ctrl_base_start ctrl_start_visible
ctrl_cancel_commit_TOP := tb_ctrl
ctrl_cancel_commit_ARGS := +test=cancel_commit
ctrl_ctx_decision_TOP := tb_ctrl
ctrl_ctx_decision_ARGS := +test=ctx_decision
ctrl_base_start_TOP := tb_ctrl
ctrl_base_start_ARGS := +test=base_start
ctrl_start_visible_TOP := tb_ctrl
ctrl_start_visible_ARGS := +test=start_visible

# ENABLE and COMMIT written from two cycles before to two cycles after the
# release of the last context of a run waiting for its flush
TESTS += ctrl_flush_release
ctrl_flush_release_TOP := tb_ctrl
ctrl_flush_release_ARGS := +test=flush_release
