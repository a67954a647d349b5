# Top-level builds: the default, one without the detector, one without the map export
tb_isac_SRC := -f rtl/lh_isac.f -Idv/top dv/models/lh_dv_pkg.sv dv/models/lh_radio.sv \
  dv/models/lh_mapper.sv dv/models/lh_apb_host.sv dv/models/lh_axi_mem.sv \
  dv/top/lh_isac_invariants.sv dv/formal/lh_ctrl_ctx_props_bind.sv dv/formal/lh_ingest_props_bind.sv \
  dv/formal/lh_ctdma_props_bind.sv dv/formal/lh_axi_mst_props_bind.sv dv/top/tb_isac.sv
tb_isac_FLAGS := -Wno-IMPURE
tb_isac_cfar0_SRC := $(tb_isac_SRC)
tb_isac_cfar0_MODULE := tb_isac
tb_isac_cfar0_FLAGS := $(tb_isac_FLAGS) -GCFAR_EN=0
tb_isac_nomap_SRC := $(tb_isac_SRC)
tb_isac_nomap_MODULE := tb_isac
tb_isac_nomap_FLAGS := $(tb_isac_FLAGS) -GMAP_EXPORT_EN=0

# Each of the two other builds runs one scene test, which is cheaper to run
# unoptimized than to compile at -Os
tb_isac_cfar0_OPT_FAST := -O0
tb_isac_nomap_OPT_FAST := -O0

TOP_TESTS := top_scene_m128 top_scene_m512 top_flen_change top_reset top_abort top_late_ref \
  top_axi_error top_masked top_clutter top_near top_bad_ref top_blank_clutter
TESTS += $(TOP_TESTS)
$(foreach t,$(TOP_TESTS),$(eval $(t)_TOP := tb_isac)$(eval $(t)_ARGS := +test=$(t))$(eval $(t)_TIMEOUT := 1200))

top_scene_m128_POST := $(PYTHON) dv/scripts/check_map.py $(BUILD)/results/top_scene_m128 2
top_scene_m512_POST := $(PYTHON) dv/scripts/check_map.py $(BUILD)/results/top_scene_m512 2
top_scene_m512_TIMEOUT := 2400
top_flen_change_TIMEOUT := 2400

# The M = 128 scene with memory answering at full rate, and with slow memory
TESTS += top_fast_mem top_slow_mem
top_fast_mem_TOP := tb_isac
top_fast_mem_ARGS := +test=top_scene_m128 +name=top_fast_mem +axi_mem_lat_min=1 +axi_mem_lat_max=2 \
  +axi_mem_aw_ready=100 +axi_mem_w_ready=100 +axi_mem_ar_ready=100 +axi_mem_b_valid=100 +axi_mem_r_valid=100
top_fast_mem_POST := $(PYTHON) dv/scripts/check_map.py $(BUILD)/results/top_fast_mem 2
top_fast_mem_TIMEOUT := 1200
top_slow_mem_TOP := tb_isac
top_slow_mem_ARGS := +test=top_scene_m128 +name=top_slow_mem +axi_mem_lat_min=100 +axi_mem_lat_max=400 \
  +axi_mem_aw_ready=30 +axi_mem_w_ready=40 +axi_mem_ar_ready=30 +axi_mem_b_valid=40 +axi_mem_r_valid=40
top_slow_mem_POST := $(PYTHON) dv/scripts/check_map.py $(BUILD)/results/top_slow_mem 2
top_slow_mem_TIMEOUT := 1200

# Reference as late as two symbol buffers allow, and stalled: nothing dropped, map exact
TESTS += top_late_ref_max
top_late_ref_max_TOP := tb_isac
top_late_ref_max_ARGS := +test=top_late_ref_max
top_late_ref_max_SEED := 3
top_late_ref_max_TIMEOUT := 1200

# Map headers held until the fourth frame finds no free context: the frame is skipped,
# counted and missing from the headers, and the frames around it are exact
TESTS += top_frame_skip
top_frame_skip_TOP := tb_isac
top_frame_skip_ARGS := +test=top_frame_skip
top_frame_skip_SEED := 5
top_frame_skip_TIMEOUT := 2400

# Symbols blank only through zero scale registers or zero coefficients, with clutter removal
TESTS += top_zero_scale_blank
top_zero_scale_blank_TOP := tb_isac
top_zero_scale_blank_ARGS := +test=top_zero_scale_blank
top_zero_scale_blank_SEED := 7
top_zero_scale_blank_TIMEOUT := 1200

# The same with the channel map on, so that zero cells (E = -128) are written
TESTS += top_zero_scale_blank_chan
top_zero_scale_blank_chan_TOP := tb_isac
top_zero_scale_blank_chan_ARGS := +test=top_zero_scale_blank +name=top_zero_scale_blank_chan +chan_en
top_zero_scale_blank_chan_SEED := 7
top_zero_scale_blank_chan_TIMEOUT := 1200

# ABORT while the framer is idle, before a marker and with symbols waiting, then a clean frame
TESTS += top_abort_idle
top_abort_idle_TOP := tb_isac
top_abort_idle_ARGS := +test=top_abort_idle
top_abort_idle_SEED := 9
top_abort_idle_TIMEOUT := 1200

# ABORT in the cycle the second frame would start, then a clean frame
TESTS += top_abort_start
top_abort_start_TOP := tb_isac
top_abort_start_ARGS := +test=top_abort_start
top_abort_start_SEED := 11
top_abort_start_TIMEOUT := 1200

# ABORT while a symbol is written to its buffer, then a clean frame
TESTS += top_abort_bank
top_abort_bank_TOP := tb_isac
top_abort_bank_ARGS := +test=top_abort_bank
top_abort_bank_SEED := 13
top_abort_bank_TIMEOUT := 1200

# ABORT with dropped symbols queued and then passing, each followed by a clean frame
TESTS += top_abort_tokens
top_abort_tokens_TOP := tb_isac
top_abort_tokens_ARGS := +test=top_abort_tokens
top_abort_tokens_SEED := 15
top_abort_tokens_TIMEOUT := 1200

# ENABLE set again while the last symbols of the run wait for their references, then a clean run
TESTS += top_reenable_pending
top_reenable_pending_TOP := tb_isac
top_reenable_pending_ARGS := +test=top_reenable_pending
top_reenable_pending_SEED := 17
top_reenable_pending_TIMEOUT := 1200

# ABORT in each cycle from two before to two after the beat that starts a frame,
# each with the frame before checked, then a clean frame
TESTS += top_abort_start_window
top_abort_start_window_TOP := tb_isac
top_abort_start_window_ARGS := +test=top_abort_start_window
top_abort_start_window_SEED := 19
top_abort_start_window_TIMEOUT := 3600

# ENABLE cleared during the frame and the last reference released 0 to 12 cycles
# after the frame's last beat on every channel, one run per delay and a few runs
# per simulation. A short packet drops the symbol before the last, so that the
# transforms are idle at the frame end. The last symbol must still be processed.
ENABLE_LAST_REF_TESTS := top_enable_last_ref top_enable_last_ref_d4 top_enable_last_ref_d7 \
  top_enable_last_ref_d10
TESTS += $(ENABLE_LAST_REF_TESTS)
$(foreach t,$(ENABLE_LAST_REF_TESTS),$(eval $(t)_TOP := tb_isac)$(eval $(t)_SEED := 21)$(eval \
  $(t)_TIMEOUT := 1800))
top_enable_last_ref_ARGS := +test=top_enable_last_ref +delay_from=0 +delay_to=3 +short_before_last
top_enable_last_ref_d4_ARGS := +test=top_enable_last_ref +name=top_enable_last_ref_d4 +delay_from=4 +delay_to=6 \
  +short_before_last
top_enable_last_ref_d7_ARGS := +test=top_enable_last_ref +name=top_enable_last_ref_d7 +delay_from=7 +delay_to=9 \
  +short_before_last
top_enable_last_ref_d10_ARGS := +test=top_enable_last_ref +name=top_enable_last_ref_d10 +delay_from=10 \
  +delay_to=12 +short_before_last

# Second scenes (other target positions, phases and noise) with other memory timing,
# checked against the model, and against NumPy where the test writes its frames out
SEED2_TESTS := top_scene_m128_seed2 top_fast_mem_seed2 top_slow_mem_seed2 top_masked_seed2 \
  top_clutter_seed2 top_near_seed2 top_blank_clutter_seed2
TESTS += $(SEED2_TESTS)
$(foreach t,$(SEED2_TESTS),$(eval $(t)_TOP := tb_isac)$(eval $(t)_SEED := 2)$(eval $(t)_TIMEOUT := 1200))

# Two frames of the M = 128 scene
top_scene_m128_seed2_ARGS := +test=top_scene_m128 +name=top_scene_m128_seed2 +scene_variant=2 \
  +axi_mem_lat_min=8 +axi_mem_lat_max=120 +axi_mem_aw_ready=60 +axi_mem_w_ready=70 +axi_mem_ar_ready=60 \
  +axi_mem_b_valid=70 +axi_mem_r_valid=75
top_scene_m128_seed2_POST := $(PYTHON) dv/scripts/check_map.py $(BUILD)/results/top_scene_m128_seed2 2

# The same with memory at full rate and with in-order responses
top_fast_mem_seed2_ARGS := +test=top_scene_m128 +name=top_fast_mem_seed2 +scene_variant=2 \
  +axi_mem_lat_min=1 +axi_mem_lat_max=3 +axi_mem_aw_ready=100 +axi_mem_w_ready=100 +axi_mem_ar_ready=100 \
  +axi_mem_b_valid=100 +axi_mem_r_valid=100 +axi_mem_reorder=0
top_fast_mem_seed2_POST := $(PYTHON) dv/scripts/check_map.py $(BUILD)/results/top_fast_mem_seed2 2

# The same with slow memory
top_slow_mem_seed2_ARGS := +test=top_scene_m128 +name=top_slow_mem_seed2 +scene_variant=2 \
  +axi_mem_lat_min=200 +axi_mem_lat_max=600 +axi_mem_aw_ready=25 +axi_mem_w_ready=35 +axi_mem_ar_ready=25 \
  +axi_mem_b_valid=35 +axi_mem_r_valid=35
top_slow_mem_seed2_POST := $(PYTHON) dv/scripts/check_map.py $(BUILD)/results/top_slow_mem_seed2 2

# Coefficient masking, clutter removal (M = 256), the near reflector and blank symbols
top_masked_seed2_ARGS := +test=top_masked +name=top_masked_seed2 +scene_variant=2 \
  +axi_mem_lat_min=20 +axi_mem_lat_max=200 +axi_mem_b_valid=50 +axi_mem_r_valid=60
top_clutter_seed2_ARGS := +test=top_clutter +name=top_clutter_seed2 +scene_variant=2 \
  +axi_mem_lat_min=2 +axi_mem_lat_max=30 +axi_mem_w_ready=50
top_near_seed2_ARGS := +test=top_near +name=top_near_seed2 +scene_variant=2 \
  +axi_mem_lat_min=50 +axi_mem_lat_max=300 +axi_mem_aw_ready=40 +axi_mem_ar_ready=40
top_blank_clutter_seed2_ARGS := +test=top_blank_clutter +name=top_blank_clutter_seed2 +scene_variant=2 \
  +axi_mem_lat_min=4 +axi_mem_lat_max=80 +axi_mem_reorder=0

# Detector, list and latency tests, with the CFAR dumps checked by NumPy
CFAR_TESTS := top_cfar_ca_m128 top_cfar_os_m128 top_cfar_ca_m512 top_cfar_os_m512 top_cfar_cap \
  top_latency_m512
TESTS += $(CFAR_TESTS) top_nomap_scene top_cfar0_scene
$(foreach t,$(CFAR_TESTS),$(eval $(t)_TOP := tb_isac)$(eval $(t)_ARGS := +test=$(t))$(eval $(t)_TIMEOUT := 1200))
top_cfar_ca_m128_SEED := 3
top_cfar_os_m128_SEED := 4
top_cfar_ca_m512_SEED := 5
top_cfar_os_m512_SEED := 6
top_cfar_cap_SEED := 7
top_latency_m512_SEED := 8
top_cfar_ca_m512_TIMEOUT := 2400
top_cfar_os_m512_TIMEOUT := 2400
top_latency_m512_TIMEOUT := 2400
$(foreach t,top_cfar_ca_m128 top_cfar_os_m128 top_cfar_ca_m512 top_cfar_os_m512,$(eval $(t)_POST := \
  $(PYTHON) dv/scripts/check_map.py $(BUILD)/results/$(t) 1))

top_nomap_scene_TOP := tb_isac_nomap
top_nomap_scene_ARGS := +test=top_nomap_scene
top_nomap_scene_SEED := 9
top_nomap_scene_TIMEOUT := 1200

top_cfar0_scene_TOP := tb_isac_cfar0
top_cfar0_scene_ARGS := +test=top_cfar0_scene
top_cfar0_scene_SEED := 10
top_cfar0_scene_TIMEOUT := 1200
top_cfar0_scene_POST := $(PYTHON) dv/scripts/check_map.py $(BUILD)/results/top_cfar0_scene 1

# Every test on a build with the detector dumps the detector input of each
# checked frame, and NumPy recomputes the detections
GAP_TESTS := top_late_ref_max top_frame_skip top_zero_scale_blank top_zero_scale_blank_chan top_abort_idle top_abort_start top_abort_bank top_abort_tokens \
  top_reenable_pending top_abort_start_window $(ENABLE_LAST_REF_TESTS) $(SEED2_TESTS)
$(foreach t,$(TOP_TESTS) top_fast_mem top_slow_mem $(GAP_TESTS) $(CFAR_TESTS) top_nomap_scene,$(eval $(t)_POST := \
  $(if $($(t)_POST),$($(t)_POST) && )$(PYTHON) dv/scripts/check_cfar.py $(BUILD)/results/$(t)_cfar.list))

# Error responses on tile writes and reads, then on map headers and list
# writes, then on map rows, each error frame followed by a clean one
ERROR_TESTS := top_axi_error_tiles top_axi_error_exports top_axi_error_rows
TESTS += $(ERROR_TESTS)
$(foreach t,$(ERROR_TESTS),$(eval $(t)_TOP := tb_isac)$(eval $(t)_ARGS := +test=$(t))$(eval $(t)_TIMEOUT := 1200))
top_axi_error_tiles_SEED := 17
top_axi_error_exports_SEED := 19
top_axi_error_rows_SEED := 23

# The last symbols of a frame dropped with their references stored, then a
# skipped frame: the mapper is not held and the frame after it is exact
TESTS += top_skip_after_drops
top_skip_after_drops_TOP := tb_isac
top_skip_after_drops_ARGS := +test=top_skip_after_drops
top_skip_after_drops_SEED := 21
top_skip_after_drops_TIMEOUT := 1200

# The same with the skipped frame's packets arriving while every store slot
# holds the reference of a dropped symbol: they pass at once and the frame
# after the skip is exact
TESTS += top_skip_full_store
top_skip_full_store_TOP := tb_isac
top_skip_full_store_ARGS := +test=top_skip_full_store
top_skip_full_store_SEED := 25
top_skip_full_store_TIMEOUT := 1200

$(foreach t,$(ERROR_TESTS) top_skip_after_drops top_skip_full_store,$(eval $(t)_POST := \
  $(PYTHON) dv/scripts/check_cfar.py $(BUILD)/results/$(t)_cfar.list))

# The longest runs, started first by make test
LONG_TESTS := top_scene_m512 top_flen_change top_cfar_ca_m512 top_cfar_os_m512 top_latency_m512 top_frame_skip

# The scene and latency tests write the channel map, the latency test with
# slow memory
top_scene_m128_ARGS += +chan_en
top_scene_m512_ARGS += +chan_en
top_latency_m512_ARGS += +chan_en +axi_mem_lat_min=100 +axi_mem_lat_max=400 +axi_mem_aw_ready=30 \
  +axi_mem_w_ready=40 +axi_mem_ar_ready=30 +axi_mem_b_valid=40 +axi_mem_r_valid=40

# APB transfers that meet a reset in the setup or the access phase, reads and
# writes, each ending two cycles after the reset
TESTS += top_apb_reset
top_apb_reset_TOP := tb_isac
top_apb_reset_ARGS := +test=top_apb_reset
top_apb_reset_TIMEOUT := 600

# Frame 1 without references: its drops are counted as they are decided, then
# ABORT drops the symbols that wait and the headers count every drop
TESTS += top_drop_count
top_drop_count_TOP := tb_isac
top_drop_count_ARGS := +test=top_drop_count
top_drop_count_SEED := 27
top_drop_count_TIMEOUT := 1200

# CTRL = ENABLE | COMMIT with a new RANGE_START in each cycle from two before
# to two after a frame start, one run of nine frames
TESTS += top_commit_start
top_commit_start_TOP := tb_isac
top_commit_start_ARGS := +test=top_commit_start
top_commit_start_SEED := 29
top_commit_start_TIMEOUT := 3600
$(foreach t,top_drop_count top_commit_start,$(eval $(t)_POST := \
  $(PYTHON) dv/scripts/check_cfar.py $(BUILD)/results/$(t)_cfar.list))

# Probes of the drop, commit, abort and reset rules (dv/top/tests_probe.svh).
# Drops at full buffers counted within six cycles of their first useful
# sample, and drops by ABORT within six cycles of it, with channel 0 six beats
# ahead of the other channels, six beats behind them, and with small skews
# and random gaps
TESTS += top_drop_skew
top_drop_skew_TOP := tb_isac
top_drop_skew_ARGS := +test=top_drop_skew
top_drop_skew_SEED := 31
top_drop_skew_TIMEOUT := 600

# COMMIT pending at an ABORT that cancels a frame start, COMMIT and ABORT in
# one write, COMMIT with ENABLE cleared by the same write: each commit applies
# at the next frame start, in the next run
TESTS += top_commit_abort
top_commit_abort_TOP := tb_isac
top_commit_abort_ARGS := +test=top_commit_abort
top_commit_abort_SEED := 33
top_commit_abort_TIMEOUT := 1200
top_commit_abort_POST := $(PYTHON) dv/scripts/check_cfar.py $(BUILD)/results/top_commit_abort_cfar.list

# COMMIT in T - 1, T and T + 1 of a frame start with skewed streams, at the
# first frame of a run and inside a run
TESTS += top_commit_skew
top_commit_skew_TOP := tb_isac
top_commit_skew_ARGS := +test=top_commit_skew
top_commit_skew_SEED := 35
top_commit_skew_TIMEOUT := 1200
top_commit_skew_POST := $(PYTHON) dv/scripts/check_cfar.py $(BUILD)/results/top_commit_skew_cfar.list

# ABORT in T - 1, T and T + 1 of a frame start with skewed streams, at the
# first frame of a run and inside a run
TESTS += top_abort_skew
top_abort_skew_TOP := tb_isac
top_abort_skew_ARGS := +test=top_abort_skew
top_abort_skew_SEED := 37
top_abort_skew_TIMEOUT := 1200
top_abort_skew_POST := $(PYTHON) dv/scripts/check_cfar.py $(BUILD)/results/top_abort_skew_cfar.list

# APB transfers across reset that end with PSLVERR, writes with access cycles
# in reset, and a run setting written while the framer runs, cut by a reset
TESTS += top_apb_reset_err
top_apb_reset_err_TOP := tb_isac
top_apb_reset_err_ARGS := +test=top_apb_reset_err
top_apb_reset_err_TIMEOUT := 600

# CTRL = 0 in T - 1 to T + 2 of frame 1 of a run, streams at full rate without
# skew, one run each: the frame starts from T on and the framer idles after it
TESTS += top_enable_clear_start
top_enable_clear_start_TOP := tb_isac
top_enable_clear_start_ARGS := +test=top_enable_clear_start
top_enable_clear_start_SEED := 39
top_enable_clear_start_TIMEOUT := 1200

# CTRL = 0 in T - 1 and T of the first frame of a run, then in T and T + 1 with
# channel 0 six beats ahead of the others
TESTS += top_enable_clear_first
top_enable_clear_first_TOP := tb_isac
top_enable_clear_first_ARGS := +test=top_enable_clear_first
top_enable_clear_first_SEED := 41
top_enable_clear_first_TIMEOUT := 1200

# CTRL = 0 in T and T + 1 of frame 1 of a run with channel 0 six beats ahead
# of the others and the frame boundary between two beats
TESTS += top_enable_clear_skew
top_enable_clear_skew_TOP := tb_isac
top_enable_clear_skew_ARGS := +test=top_enable_clear_skew
top_enable_clear_skew_SEED := 43
top_enable_clear_skew_TIMEOUT := 1200
$(foreach t,top_enable_clear_start top_enable_clear_first top_enable_clear_skew,$(eval $(t)_POST := \
  $(PYTHON) dv/scripts/check_cfar.py $(BUILD)/results/$(t)_cfar.list))

# COMMIT pending during frame 0 and ABORT in T of frame 1: CTRL and STATUS
# read back to back from T + 1 keep the commit pending and show no new frame,
# and the next run applies it
TESTS += top_commit_cancel
top_commit_cancel_TOP := tb_isac
top_commit_cancel_ARGS := +test=top_commit_cancel
top_commit_cancel_SEED := 39
top_commit_cancel_TIMEOUT := 1200
top_commit_cancel_POST := $(PYTHON) dv/scripts/check_cfar.py $(BUILD)/results/top_commit_cancel_cfar.list

# STATUS and FRAME_SEQ read back to back around the first frame start of
# short runs: the old state up to T + 1, the new frame from T + 2, and never
# a start cancelled by ABORT in T
TESTS += top_ctx_start
top_ctx_start_TOP := tb_isac
top_ctx_start_ARGS := +test=top_ctx_start
top_ctx_start_SEED := 41
top_ctx_start_TIMEOUT := 600

# Base address writes around the first frame start of short runs: taken in
# T, refused in T + 1 and later, taken right after an ABORT in T
TESTS += top_base_start
top_base_start_TOP := tb_isac
top_base_start_ARGS := +test=top_base_start
top_base_start_SEED := 43
top_base_start_TIMEOUT := 600

# ABORT in T + 1 and T + 5 of a first frame with channels 1 to 3 stalled, then a clean run
TESTS += top_abort_stall
top_abort_stall_TOP := tb_isac
top_abort_stall_ARGS := +test=top_abort_stall
top_abort_stall_SEED := 39
top_abort_stall_TIMEOUT := 1200
top_abort_stall_POST := $(PYTHON) dv/scripts/check_cfar.py $(BUILD)/results/top_abort_stall_cfar.list

# CTRL = ENABLE | COMMIT in B + 1 to B + 5 of the held final headers of the
# run before, B being the last of their write responses, each case followed
# by a run that is checked against the model
TESTS += top_enable_release
top_enable_release_TOP := tb_isac
top_enable_release_ARGS := +test=top_enable_release
top_enable_release_SEED := 45
top_enable_release_TIMEOUT := 1200
top_enable_release_POST := $(PYTHON) dv/scripts/check_cfar.py $(BUILD)/results/top_enable_release_cfar.list
