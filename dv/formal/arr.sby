# Main array at four sets, four ways and four slots, both entry formats

[tasks]
dedup
tag

[options]
mode prove
depth 4
timeout 120

[engines]
smtbmc --stbv bitwuzla

[script]
dedup: read_slang -G SETS=4 -G SLOTS=4 -G WAYS=4 -G DEDUP=1 --top vt_arr_formal vt_arr_formal.sv vt_arr.v vt_ram_1rw.v
tag: read_slang -G SETS=4 -G SLOTS=4 -G WAYS=4 -G DEDUP=0 --top vt_arr_formal vt_arr_formal.sv vt_arr.v vt_ram_1rw.v
prep -top vt_arr_formal

[files]
vt_arr_formal.sv
../../rtl/vt_arr.v
../../rtl/vt_ram_1rw.v
../../rtl/vt_defs.vh
