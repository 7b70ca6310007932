# Mutant m59 against the initiator, at its default size

# ini_gen_q is read only by the answer match, which also needs ini_live_q,
# and an operation loads its generation in the cycle it goes live.

[gold]
read_slang -I gold/rtl --top vt_sda_ini gold/rtl/vt_sda_ini.v

[gate]
read_slang -I gate/rtl --top vt_sda_ini gate/rtl/vt_sda_ini.v

# Only ports and flops are matched, and every flop starts at zero to spare
# the X-tracking. The mutant differs only in a reset value, so up to the
# first reset the two are one machine.
[script]
prep -top vt_sda_ini
memory_map
opt_clean
select -set state t:*dff* %co:+[Q] w:* %i
rename -hide w:* x:* %d @state %d
opt_clean
setundef -init -zero @state

# The generations stay inside the partitions that read them, together with
# the live bits that qualify every read.
[match *]
gold-nomatch ini_gen_q,ini_live_q

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
timeout 600
