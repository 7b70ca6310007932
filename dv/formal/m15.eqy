# Mutant m15 against the main array, at four sets, four ways and four slots

# In a fill the victim way takes c_word ahead of the clear term, so the clear
# of the victim way is never used and dropping !victim[w] changes no row.

[gold]
read_slang -I gold/rtl -G SETS=4 -G SLOTS=4 -G WAYS=4 -G DEDUP=0 --top vt_arr gold/rtl/vt_arr.v gold/rtl/vt_ram_1rw.v

[gate]
read_slang -I gate/rtl -G SETS=4 -G SLOTS=4 -G WAYS=4 -G DEDUP=0 --top vt_arr gate/rtl/vt_arr.v gate/rtl/vt_ram_1rw.v

# Only ports and flops are matched. Every flop is then a cut point whose
# start value is seen only in the first compare, so we start it at zero to
# spare the X-tracking.
[script]
prep -top vt_arr
memory_map
opt_clean
select -set state t:*dff* %co:+[Q] w:* %i
rename -hide w:* x:* %d @state %d
opt_clean
setundef -init -zero @state

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
timeout 600
