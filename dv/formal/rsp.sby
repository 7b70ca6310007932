# Response unit at two walks and two IDs per port

[options]
mode prove
depth 2
timeout 120

[engines]
smtbmc yices

[script]
read_slang -G WALKS=2 -G ID_W=1 --top vt_rsp_formal vt_rsp_formal.sv vt_rsp.v vt_perm.v
prep -top vt_rsp_formal

[files]
vt_rsp_formal.sv
../../rtl/vt_rsp.v
../../rtl/vt_perm.v
../../rtl/vt_defs.vh
