// vt_rst_sync is also in vt_tlb.f, so it is found on the library path here
// to keep a build that reads both lists from seeing it twice.
+incdir+${VT_ROOT}/rtl
-y ${VT_ROOT}/rtl
${VT_ROOT}/rtl/vt_sda_reg.v
${VT_ROOT}/rtl/vt_sda_ini.v
${VT_ROOT}/rtl/vt_sda_tgt.v
${VT_ROOT}/rtl/vt_sda_seq.v
${VT_ROOT}/rtl/vt_sda.v
