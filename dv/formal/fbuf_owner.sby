[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS lh_pkg.sv lh_ram_sp.sv lh_refdiv_fbuf.sv lh_refdiv_fbuf_formal.sv --top lh_refdiv_fbuf_formal
prep -top lh_refdiv_fbuf_formal

[files]
../../rtl/lh_pkg.sv
../../rtl/lh_ram_sp.sv
../../rtl/lh_refdiv_fbuf.sv
lh_refdiv_fbuf_formal.sv
