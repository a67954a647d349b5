tb_refdiv_SRC := -f rtl/lh_common.f -f rtl/lh_refdiv.f dv/units/refdiv/tb_refdiv.sv
tb_refdiv_OPT_FAST := -O0

TESTS += refdiv_main
refdiv_main_TOP := tb_refdiv
refdiv_main_ARGS := +test=main

TESTS += refdiv_pairing
refdiv_pairing_TOP := tb_refdiv
refdiv_pairing_ARGS := +test=pairing

TESTS += refdiv_skip
refdiv_skip_TOP := tb_refdiv
refdiv_skip_ARGS := +test=skip
refdiv_skip_SEED := 3

TESTS += refdiv_reset
refdiv_reset_TOP := tb_refdiv
refdiv_reset_ARGS := +test=reset
refdiv_reset_SEED := 5

TESTS += refdiv_table
refdiv_table_TOP := tb_refdiv
refdiv_table_ARGS := +test=table

TESTS += refdiv_wrap
refdiv_wrap_TOP := tb_refdiv
refdiv_wrap_ARGS := +test=wrap

TESTS += refdiv_random
refdiv_random_TOP := tb_refdiv
refdiv_random_ARGS := +test=random +seed=11
refdiv_random_SEED := 11

TESTS += refdiv_random_seed23
refdiv_random_seed23_TOP := tb_refdiv
refdiv_random_seed23_ARGS := +test=random +seed=23
refdiv_random_seed23_SEED := 23

TESTS += refdiv_skip_drops
refdiv_skip_drops_TOP := tb_refdiv
refdiv_skip_drops_ARGS := +test=skip_drops
refdiv_skip_drops_SEED := 7

TESTS += refdiv_skip_drops_abort
refdiv_skip_drops_abort_TOP := tb_refdiv
refdiv_skip_drops_abort_ARGS := +test=skip_drops_abort
refdiv_skip_drops_abort_SEED := 9
