# AXI4 read master at three walks

[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang -G WALKS=3 -G SLOTS=2 --top vt_axi_formal vt_axi_formal.sv vt_axi.v
prep -top vt_axi_formal

[files]
vt_axi_formal.sv
../../rtl/vt_axi.v
../../rtl/vt_defs.vh
