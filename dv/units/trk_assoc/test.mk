tb_trk_assoc_SRC := rtl/lh_trk_pkg.sv rtl/lh_ram_sp.sv rtl/lh_trk_gate.sv rtl/lh_trk_assoc.sv \
  dv/models/lh_trk_dv_pkg.sv dv/units/trk_assoc/tb_trk_assoc.sv
tb_trk_assoc_FLAGS := -Wno-IMPURE
tb_trk_assoc_OPT_FAST := -O0

TESTS += trk_assoc_random
trk_assoc_random_TOP := tb_trk_assoc
trk_assoc_random_ARGS := +test=random
trk_assoc_random_SEED := 3

TESTS += trk_assoc_ties
trk_assoc_ties_TOP := tb_trk_assoc
trk_assoc_ties_ARGS := +test=ties

TESTS += trk_assoc_gate
trk_assoc_gate_TOP := tb_trk_assoc
trk_assoc_gate_ARGS := +test=gate

TESTS += trk_assoc_rounds
trk_assoc_rounds_TOP := tb_trk_assoc
trk_assoc_rounds_ARGS := +test=rounds

TESTS += trk_assoc_wrap
trk_assoc_wrap_TOP := tb_trk_assoc
trk_assoc_wrap_ARGS := +test=wrap
trk_assoc_wrap_SEED := 5

TESTS += trk_assoc_skipped
trk_assoc_skipped_TOP := tb_trk_assoc
trk_assoc_skipped_ARGS := +test=skipped
trk_assoc_skipped_SEED := 7

TESTS += trk_assoc_ungated
trk_assoc_ungated_TOP := tb_trk_assoc
trk_assoc_ungated_ARGS := +test=ungated
trk_assoc_ungated_SEED := 9

TESTS += trk_assoc_empty
trk_assoc_empty_TOP := tb_trk_assoc
trk_assoc_empty_ARGS := +test=empty

TESTS += trk_assoc_full
trk_assoc_full_TOP := tb_trk_assoc
trk_assoc_full_ARGS := +test=full
trk_assoc_full_SEED := 15

TESTS += trk_assoc_triples
trk_assoc_triples_TOP := tb_trk_assoc
trk_assoc_triples_ARGS := +test=triples
trk_assoc_triples_SEED := 13

TESTS += trk_assoc_abort
trk_assoc_abort_TOP := tb_trk_assoc
trk_assoc_abort_ARGS := +test=abort
trk_assoc_abort_SEED := 11
