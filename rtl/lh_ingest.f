rtl/lh_ingest_bank.sv
rtl/lh_ingest_queue.sv
rtl/lh_ingest.sv
