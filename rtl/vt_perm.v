// Leaf permission check of one translation for one request

module vt_perm (
    attr,
    s1_perm,
    s2_perm,
    stages,
    perm_s1_fail,
    perm_s2_fail
);

  `include "vt_defs.vh"

  input [ATTR_W-1:0] attr;
  input [P1_WIDTH-1:0] s1_perm;
  input [P2_WIDTH-1:0] s2_perm;
  input [SF_W-1:0] stages;
  output perm_s1_fail;
  output perm_s2_fail;

  wire [1:0] acc;
  wire fetch;
  wire load;
  wire store;
  wire hlvx;
  wire supervisor;
  wire virt;
  wire mxr_s1;
  wire s1_access;
  wire s1_user;
  wire s1_ok;
  wire s2_access;

  // request decode
  assign acc = attr[ATTR_ACC_LSB+:2];
  assign fetch = acc == ACC_FETCH;
  assign load = acc == ACC_LOAD;
  assign store = acc == ACC_STORE;
  assign hlvx = attr[ATTR_HLVX_BIT];
  assign supervisor = attr[ATTR_PRIV_BIT];
  assign virt = (HYP != 0) & attr[ATTR_V_BIT];

  // first stage
  assign mxr_s1 = attr[ATTR_MXR_BIT] | (virt & attr[ATTR_VMXR_BIT]);

  assign s1_access = (fetch & s1_perm[P1_X])
                   | (load & hlvx & s1_perm[P1_X])
                   | (load & !hlvx & (s1_perm[P1_R] | (mxr_s1 & s1_perm[P1_X])))
                   | (store & s1_perm[P1_W] & s1_perm[P1_D]);

  // A supervisor access to a user page faults on a fetch and needs SUM
  // otherwise, HLVX included.
  assign s1_user = supervisor ? (!s1_perm[P1_U] | (!fetch & attr[ATTR_SUM_BIT])) : s1_perm[P1_U];

  assign s1_ok = s1_access & s1_user;
  assign perm_s1_fail = stages[SF_S1] & !s1_ok;

  // G stage, checked as a user access (every valid G leaf has U set)
  assign s2_access = (fetch & s2_perm[P2_X])
                   | (load & hlvx & s2_perm[P2_X])
                   | (load & !hlvx & (s2_perm[P2_R] | (attr[ATTR_MXR_BIT] & s2_perm[P2_X])))
                   | (store & s2_perm[P2_W] & s2_perm[P2_D]);

  assign perm_s2_fail = (HYP != 0) & stages[SF_S2] & !s2_access;

endmodule
