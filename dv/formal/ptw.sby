# Nested walker at two walker contexts, two slots and two entries in each walk cache

[tasks]
walk
time
fill

[options]
walk: mode prove
walk: depth 4
time: mode prove
time: depth 4
fill: mode cover
fill: depth 13
timeout 120

[engines]
walk: smtbmc yices
time: smtbmc --stbv bitwuzla
fill: smtbmc yices

[script]
walk: read_slang -G WALKS=2 -G SLOTS=2 -G GTLB_ENTRIES=2 -G NLC_ENTRIES=2 --top vt_ptw_formal vt_ptw_formal.sv vt_ptw.v vt_ptw_step.v vt_ptw_cache.v vt_gtlb.v vt_nlc.v
time: read_slang -G WALKS=2 -G SLOTS=2 -G GTLB_ENTRIES=2 -G NLC_ENTRIES=2 -G LIVENESS=1 --top vt_ptw_formal vt_ptw_formal.sv vt_ptw.v vt_ptw_step.v vt_ptw_cache.v vt_gtlb.v vt_nlc.v
fill: read_slang -G WALKS=2 -G SLOTS=2 -G GTLB_ENTRIES=2 -G NLC_ENTRIES=2 --top vt_ptw_formal vt_ptw_formal.sv vt_ptw.v vt_ptw_step.v vt_ptw_cache.v vt_gtlb.v vt_nlc.v
prep -top vt_ptw_formal

# The stale bit of a context reads its walk entry from the same memory as
# the check stage's pick, which depends on it. The SMT back end orders a
# memory as one cell and sees a loop, so the memories become flops.
memory_map

[files]
vt_ptw_formal.sv
../../rtl/vt_ptw.v
../../rtl/vt_ptw_step.v
../../rtl/vt_ptw_cache.v
../../rtl/vt_gtlb.v
../../rtl/vt_nlc.v
../../rtl/vt_defs.vh
../../rtl/vt_ptw_defs.vh
