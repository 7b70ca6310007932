# AXI4 read master at three walks

[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang -G WALKS=3 --top vt_axi_formal vt_axi_formal.sv vt_axi.v
prep -top vt_axi_formal

# The queue has three entries behind a two-bit pointer, so tie off the
# read of the missing fourth entry, which the pointer never reaches.
memory_map
setundef -undriven -zero w:*rdmux*

[files]
vt_axi_formal.sv
../../rtl/vt_axi.v
../../rtl/vt_defs.vh
