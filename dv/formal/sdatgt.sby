# Shootdown target, with two queue entries and a 3-bit TIMEOUT

[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang -G TQ_DEPTH=2 -G NODES=4 -G OPS=2 -G GEN_W=1 -G PAGES_W=2 -G TIMEOUT_W=3 -G TIMEOUT_RESET=4 -G RANGE_MAX_RESET=3 --top vt_sda_tgt_formal vt_sda_tgt_formal.sv vt_sda_tgt.v
prep -top vt_sda_tgt_formal
flatten
setundef -anyseq

[files]
vt_sda_tgt_formal.sv
../../rtl/vt_sda_tgt.v
../../rtl/vt_sda_defs.vh
