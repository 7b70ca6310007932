# Mutant m70 against the register interface, at its default size

# Every arm of the read mux, the default included, assigns reg_rdata, so
# the assignment ahead of the case is dead.

[gold]
read_slang -I gold/rtl --top vt_sda_reg gold/rtl/vt_sda_reg.v

[gate]
read_slang -I gate/rtl --top vt_sda_reg gate/rtl/vt_sda_reg.v

# Only ports and flops are matched, and every flop starts at zero to spare
# the X-tracking.
[script]
prep -top vt_sda_reg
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
