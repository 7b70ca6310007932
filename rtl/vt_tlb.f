+incdir+${VT_ROOT}/rtl
${VT_ROOT}/rtl/vt_rst_sync.v
${VT_ROOT}/rtl/vt_ram_1rw.v
${VT_ROOT}/rtl/vt_fe_walk.v
${VT_ROOT}/rtl/vt_fe_pend.v
${VT_ROOT}/rtl/vt_fe.v
${VT_ROOT}/rtl/vt_ctx.v
${VT_ROOT}/rtl/vt_arr.v
${VT_ROOT}/rtl/vt_spa.v
${VT_ROOT}/rtl/vt_gtlb.v
${VT_ROOT}/rtl/vt_nlc.v
${VT_ROOT}/rtl/vt_ptw_cache.v
${VT_ROOT}/rtl/vt_ptw_step.v
${VT_ROOT}/rtl/vt_ptw.v
${VT_ROOT}/rtl/vt_axi.v
${VT_ROOT}/rtl/vt_perm.v
${VT_ROOT}/rtl/vt_rsp.v
${VT_ROOT}/rtl/vt_fnc.v
${VT_ROOT}/rtl/vt_tlb.v
