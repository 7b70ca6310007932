# Fence and sweep engine with the main array, at four sets, four ways and four slots

[options]
mode prove
timeout 120

[engines]
abc pdr

[script]
read_slang -G SETS=4 -G WAYS=4 -G SLOTS=4 --top vt_fnc_formal vt_fnc_formal.sv vt_fnc.v vt_arr.v vt_ram_1rw_free.v
prep -top vt_fnc_formal

# The array's read data does not matter for its timing. Out-of-range
# part selects in the array leave x bits, which PDR cannot take, so they
# become free values.
setundef -undriven -anyseq w:ram_free_data
flatten
techmap
setundef -anyseq

[files]
vt_fnc_formal.sv
vt_ram_1rw_free.v
../../rtl/vt_fnc.v
../../rtl/vt_arr.v
../../rtl/vt_defs.vh
