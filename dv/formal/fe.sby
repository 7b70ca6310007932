# Request front end at one walker context, two walk entries and two IDs per port

[tasks]
alloc
answer
free

[options]
alloc: mode prove
answer: mode bmc
answer: depth 24
free: mode prove
timeout 120

[engines]
alloc: abc pdr
answer: abc bmc3
free: abc pdr

[script]
alloc: read_slang -G WALKS=1 -G ID_W=1 -G SLOTS=4 --top vt_fe_formal vt_fe_formal.sv vt_fe.v vt_fe_pend.v vt_fe_walk.v
answer: read_slang -G WALKS=1 -G ID_W=1 -G SLOTS=2 -G LIVENESS=1 --top vt_fe_formal vt_fe_formal.sv vt_fe.v vt_fe_pend.v vt_fe_walk.v
free: read_slang -G WALKS=1 -G ID_W=1 -G SLOTS=2 -G LIVENESS=1 -G FREE=1 --top vt_fe_formal vt_fe_formal.sv vt_fe.v vt_fe_pend.v vt_fe_walk.v
prep -top vt_fe_formal

[files]
vt_fe_formal.sv
../../rtl/vt_fe.v
../../rtl/vt_fe_pend.v
../../rtl/vt_fe_walk.v
../../rtl/vt_defs.vh
