# Context slot table at four slots

[options]
mode prove
timeout 120
depth 6

[engines]
smtbmc yices

[script]
read_slang -G SLOTS=4 --top vt_ctx_formal vt_ctx_formal.sv vt_ctx.v
prep -top vt_ctx_formal

[files]
vt_ctx_formal.sv
../../rtl/vt_ctx.v
../../rtl/vt_defs.vh
