# Mutant m11 against the walker, at two walks, two slots and two entries in each walk cache

# chk_self is read only by the check-stage decode, where every use is
# qualified by chk_vld. Both flops reset together and reload at the first
# clock after reset, so the reset value of chk_self never reaches a valid
# output.

[gold]
read_slang -I gold/rtl -G WALKS=2 -G SLOTS=2 -G GTLB_ENTRIES=2 -G NLC_ENTRIES=2 --top vt_ptw_equiv vt_ptw_equiv.sv gold/rtl/vt_ptw.v gold/rtl/vt_ptw_step.v gold/rtl/vt_ptw_cache.v gold/rtl/vt_gtlb.v gold/rtl/vt_nlc.v

[gate]
read_slang -I gate/rtl -G WALKS=2 -G SLOTS=2 -G GTLB_ENTRIES=2 -G NLC_ENTRIES=2 --top vt_ptw_equiv vt_ptw_equiv.sv gate/rtl/vt_ptw.v gate/rtl/vt_ptw_step.v gate/rtl/vt_ptw_cache.v gate/rtl/vt_gtlb.v gate/rtl/vt_nlc.v

# Only ports and flops are matched. The mutant differs from the design only
# in a reset value, so up to the first reset the two are one machine from any
# common start. We start every flop at zero, which also spares the X-tracking,
# and leave reset free in every cycle.
[script]
prep -top vt_ptw_equiv
memory_map
opt_clean
select -set state t:*dff* %co:+[Q] w:* %i
rename -hide w:* x:* %d @state %d
opt_clean
setundef -init -zero @state

# The two check-stage flops stay inside the partitions that read them, and
# the check-stage outputs are not cut, so that every partition sees chk_self
# together with the chk_vld it is qualified by.
[match *]
gold-nomatch *.chk_self,*.chk_vld

[collect *]
join *
bind ptw_rd_vld,ptw_rd_walk,ptw_fin_vld,ptw_fin_walk

[strategy pdr]
use sby
engine abc pdr
timeout 600

# PDR did not finish the partition that holds the check stage and the flops
# it writes in 600 seconds, and this closes it at depth 2.
[strategy induction]
use sby
pin vt_ptw_equiv.u_ptw.ent_res.0
depth 2
engine smtbmc --stbv bitwuzla
timeout 900
