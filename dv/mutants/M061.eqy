# lh_aoa_fetch: with 16 entries left, both compares give a 16-beat entry burst

[gold]
read_slang -DSYNTHESIS gold/lh_aoa_pkg.sv gold/lh_fifo.sv gold/lh_aoa_fetch.sv --top lh_aoa_fetch
prep -top lh_aoa_fetch

[gate]
read_slang -DSYNTHESIS rtl/lh_aoa_pkg.sv rtl/lh_fifo.sv rtl/lh_aoa_fetch.sv --top lh_aoa_fetch
prep -top lh_aoa_fetch

# Each wide register shares one partition with the port or FIFO it feeds.
# Bit by bit the unit makes 1,024 partitions and the proof takes several
# CPU-minutes; grouped it makes 244.
[partition *]
merge o_check,check_r
merge r_word,r_data_q
merge o_elem,elem_r
merge tag_in,u_tags.i_wdata,u_tags.o_rdata,tag_head
merge entry_in,u_entries.i_wdata,u_entries.o_rdata,entry_head
merge elem_in,u_elements.i_wdata,u_elements.o_rdata,elem_head
merge o_axi_araddr,ar_addr_r
merge entry_row,entry_doppler

# Every register is matched by name, so each partition is combinational and
# one induction step decides it
[strategy sat]
use sat
depth 1
