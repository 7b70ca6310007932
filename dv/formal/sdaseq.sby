# Shootdown agent fence sequencer, with a page count of two bits

[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang -G PAGES_W=2 --top vt_sda_seq_formal vt_sda_seq_formal.sv vt_sda_seq.v
prep -top vt_sda_seq_formal
flatten
setundef -anyseq

[files]
vt_sda_seq_formal.sv
../../rtl/vt_sda_seq.v
../../rtl/vt_sda_defs.vh
