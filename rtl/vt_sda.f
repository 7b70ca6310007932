+incdir+${VT_ROOT}/rtl
${VT_ROOT}/rtl/vt_sda_rst_sync.v
${VT_ROOT}/rtl/vt_sda_reg.v
${VT_ROOT}/rtl/vt_sda_ini.v
${VT_ROOT}/rtl/vt_sda_tgt.v
${VT_ROOT}/rtl/vt_sda_seq.v
${VT_ROOT}/rtl/vt_sda.v
