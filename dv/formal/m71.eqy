# Mutant m71 against the fence sequencer, at its default size

# seq_page_q is read only for the fences and flushes of the sequencer's own
# job, and a job loads it when it is taken.

[gold]
read_slang -I gold/rtl --top vt_sda_seq_equiv vt_sda_seq_equiv.sv gold/rtl/vt_sda_seq.v

[gate]
read_slang -I gate/rtl --top vt_sda_seq_equiv vt_sda_seq_equiv.sv gate/rtl/vt_sda_seq.v

# Only ports and flops are matched, and every flop starts at zero to spare
# the X-tracking. The mutant differs only in a reset value, so up to the
# first reset the two are one machine. The fence and flush fields are
# compared only under their valids.
[script]
prep -top vt_sda_seq_equiv
memory_map
opt_clean
select -set state t:*dff* %co:+[Q] w:* %i
rename -hide w:* x:* %d @state %d
opt_clean
setundef -init -zero @state

# The mutated flop stays inside the partitions that read it, together with
# the job and port state that tell whether a job has loaded it.
[match *]
gold-nomatch *.seq_page_q,*.seq_job_q,*.seq_arb_q,*.seq_owner_q,*.seq_pend_q

# The valids are bound into the partitions of the fields they mask, so that
# the masks are not cut.
[collect *]
join *
bind tlb_fence_valid,l1_flush_valid

[strategy pdr]
use sby
engine abc pdr
timeout 600
