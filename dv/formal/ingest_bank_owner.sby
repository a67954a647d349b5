[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS lh_pkg.sv lh_ram_sp.sv lh_fifo.sv lh_ingest_bank.sv lh_ingest_queue.sv lh_ingest.sv lh_ingest_bank_formal.sv --top lh_ingest_bank_formal
prep -top lh_ingest_bank_formal

[files]
../../rtl/lh_pkg.sv
../../rtl/lh_ram_sp.sv
../../rtl/lh_fifo.sv
../../rtl/lh_ingest_bank.sv
../../rtl/lh_ingest_queue.sv
../../rtl/lh_ingest.sv
lh_ingest_bank_formal.sv
