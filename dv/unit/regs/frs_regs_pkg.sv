package frs_regs_pkg;

  // register offsets, as in the software header
  localparam logic [11:0] FRS_ID = 12'h000;
  localparam logic [11:0] FRS_VERSION = 12'h004;
  localparam logic [11:0] FRS_BUILD = 12'h008;
  localparam logic [11:0] FRS_JOB_CFG = 12'h020;
  localparam logic [11:0] FRS_JOB_TAG = 12'h024;
  localparam logic [11:0] FRS_JOB_IN_LO = 12'h028;
  localparam logic [11:0] FRS_JOB_IN_HI = 12'h02C;
  localparam logic [11:0] FRS_JOB_SCR_LO = 12'h030;
  localparam logic [11:0] FRS_JOB_SCR_HI = 12'h034;
  localparam logic [11:0] FRS_JOB_OUT_LO = 12'h038;
  localparam logic [11:0] FRS_JOB_OUT_HI = 12'h03C;
  localparam logic [11:0] FRS_SUBMIT = 12'h040;
  localparam logic [11:0] FRS_ABORT = 12'h044;
  localparam logic [11:0] FRS_QUEUE_STATUS = 12'h048;
  localparam logic [11:0] FRS_CPL_INFO = 12'h050;
  localparam logic [11:0] FRS_CPL_GEN = 12'h054;
  localparam logic [11:0] FRS_CPL_CYCLES = 12'h058;
  localparam logic [11:0] FRS_CPL_POP = 12'h05C;
  localparam logic [11:0] FRS_IRQ_STATUS = 12'h060;
  localparam logic [11:0] FRS_IRQ_ENABLE = 12'h064;
  localparam logic [11:0] FRS_PERF_XFORM = 12'h070;
  localparam logic [11:0] FRS_PERF_BFLY = 12'h074;
  localparam logic [11:0] FRS_PERF_RECON = 12'h078;
  localparam logic [11:0] FRS_COMMIT = 12'h0C0;

  function automatic logic [11:0] FRS_SLOT_STATUS(input int slot);
    return 12'(12'h080 + 12'h010 * slot);
  endfunction

  function automatic logic [11:0] FRS_SLOT_FAIL(input int slot);
    return 12'(12'h084 + 12'h010 * slot);
  endfunction

  function automatic logic [11:0] FRS_SLOT_INFO(input int slot);
    return 12'(12'h088 + 12'h010 * slot);
  endfunction

  function automatic logic [11:0] FRS_SHADOW_CFG(input int slot);
    return 12'(12'h800 + 12'h200 * slot);
  endfunction

  function automatic logic [11:0] FRS_SHADOW_Q_LO(input int slot, input int limb);
    return 12'(12'h880 + 12'h200 * slot + 12'h010 * limb);
  endfunction

  function automatic logic [11:0] FRS_SHADOW_Q_HI(input int slot, input int limb);
    return 12'(12'h884 + 12'h200 * slot + 12'h010 * limb);
  endfunction

  function automatic logic [11:0] FRS_SHADOW_PSI_LO(input int slot, input int limb);
    return 12'(12'h888 + 12'h200 * slot + 12'h010 * limb);
  endfunction

  function automatic logic [11:0] FRS_SHADOW_PSI_HI(input int slot, input int limb);
    return 12'(12'h88C + 12'h200 * slot + 12'h010 * limb);
  endfunction

  localparam logic [31:0] FRS_ID_VALUE = 32'h4652_5343;
  localparam logic [31:0] FRS_VERSION_VALUE = 32'h0001_0000;

  // field helpers
  function automatic logic [31:0] FRS_JOB_CFG_VALUE(input int slot, input int logn, input int lvl,
                                                    input int coef);
    return (32'(slot) & 32'h3) | ((32'(logn) & 32'h1F) << 4) | ((32'(lvl) & 32'h1F) << 12)
        | ((32'(coef) & 32'h1) << 20);
  endfunction

  function automatic logic [31:0] FRS_SHADOW_CFG_VALUE(input int logn, input int lvl,
                                                       input int signed_flag);
    return (32'(logn) & 32'h1F) | ((32'(lvl) & 32'h1F) << 8) | ((32'(signed_flag) & 32'h1) << 16);
  endfunction

  localparam logic [31:0] FRS_HI_BIG = 32'h10;
  localparam logic [31:0] FRS_IRQ_CPL = 32'h1;
  localparam logic [31:0] FRS_IRQ_COMMIT = 32'h2;

  localparam int FRS_SLOT_INVALID = 0;
  localparam int FRS_SLOT_PENDING = 1;
  localparam int FRS_SLOT_DERIVING = 2;
  localparam int FRS_SLOT_VALID = 3;

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;

endpackage
