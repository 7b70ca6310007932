# Shootdown agent initiator at four nodes, two operations and a queue of two

[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang -G NODES=4 -G OPS=2 -G CQ_DEPTH=2 -G GEN_W=2 -G TIMEOUT_W=3 -G PAGES_W=2 --top vt_sda_ini_formal vt_sda_ini_formal.sv vt_sda_ini.v
prep -top vt_sda_ini_formal
flatten
techmap
setundef -anyseq

[files]
vt_sda_ini_formal.sv
../../rtl/vt_sda_ini.v
../../rtl/vt_sda_defs.vh
