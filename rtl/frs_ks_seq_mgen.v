`include "frs_ks_defs.vh"

module frs_ks_seq_mgen (
    input                        clk,
    input                        rst_n,
    input                        enable,
    input                        start,
    input  [ `FRS_KS_LOGN_W-1:0] job_log_n,
    input  [ `FRS_KS_LCNT_W-1:0] job_l,
    input  [ `FRS_KS_LCNT_W-1:0] job_kl,
    input  [ `FRS_KS_KCNT_W-1:0] job_k,
    input  [ `FRS_KS_KCNT_W-1:0] job_alpha,
    input  [ `FRS_KS_LCNT_W-1:0] job_dnum,
    input  [`FRS_KS_AXI_AW-13:0] in_page,
    input  [`FRS_KS_AXI_AW-13:0] key_page,
    input  [`FRS_KS_AXI_AW-13:0] out_page,
    output                       cmd_valid,
    input                        cmd_ready,
    output [   `FRS_KS_MC_W-1:0] cmd,
    output                       done
);

  localparam ADDR_W = `FRS_KS_AXI_AW;
  localparam PAGE_LSB = 12;
  localparam PAGE_W = ADDR_W - PAGE_LSB;
  localparam LCNT_W = `FRS_KS_LCNT_W;
  localparam KCNT_W = `FRS_KS_KCNT_W;
  localparam LID_W = `FRS_KS_LID_W;
  localparam LIMB_W = `FRS_KS_LIMB_W;
  localparam STEP_W = `FRS_KS_STEP_W;
  localparam LOGN_W = `FRS_KS_LOGN_W;

  // positions of the accumulator order
  localparam [2:0] MW_IDLE = 3'd0;
  localparam [2:0] MW_P = 3'd1;
  localparam [2:0] MW_DIRECT = 3'd2;
  localparam [2:0] MW_RAISED = 3'd3;
  localparam [2:0] MW_COMBINE0 = 3'd4;
  localparam [2:0] MW_DIRECT_NEXT = 3'd5;
  localparam [2:0] MW_COMBINE1 = 3'd6;
  localparam [2:0] MW_END = 3'd7;

  reg [2:0] phase_reg;
  reg [LCNT_W-1:0] i_reg;
  reg [LCNT_W-1:0] j_reg;
  reg [KCNT_W-1:0] k_reg;
  reg [LCNT_W-1:0] di_reg;
  reg [KCNT_W-1:0] dpos_reg;
  reg [LIMB_W-1:0] kj_reg;
  reg [LIMB_W-1:0] kdi_reg;

  wire [LCNT_W-1:0] l_last = job_l - 1'b1;
  wire [LCNT_W-1:0] dnum_last = job_dnum - 1'b1;
  wire [LCNT_W-1:0] dnum_second = job_dnum - 5'd2;
  wire [KCNT_W-1:0] k_last = job_k - 1'b1;
  wire [KCNT_W-1:0] alpha_last = job_alpha - 1'b1;
  wire one_digit = (job_dnum == {{(LCNT_W - 1) {1'b0}}, 1'b1});

  // key limb (2j + c)(KL + K) + t, two parts of a digit apart by KL + K
  wire [LIMB_W-1:0] klk = {{(LIMB_W - LCNT_W) {1'b0}}, job_kl}
      + {{(LIMB_W - KCNT_W) {1'b0}}, job_k};
  wire [LIMB_W-1:0] digit_stride = klk + klk;
  wire [LIMB_W-1:0] kdi_next = (dpos_reg == alpha_last) ? kdi_reg + digit_stride : kdi_reg;

  reg emit_now;

  always @* begin
    case (phase_reg)
      MW_P, MW_DIRECT, MW_COMBINE0, MW_DIRECT_NEXT, MW_COMBINE1: emit_now = 1'b1;
      MW_RAISED: emit_now = (j_reg != di_reg);
      default: emit_now = 1'b0;
    endcase
  end

  // two-stage build: limb numbers, then addresses
  reg  s1_valid_reg;
  reg  out_valid_reg;
  wire out_load = !out_valid_reg || cmd_ready;
  wire s1_load = !s1_valid_reg || out_load;

  wire live = (phase_reg != MW_IDLE) && (phase_reg != MW_END);
  wire emit = live && emit_now;
  wire step = live && (emit_now ? s1_load : 1'b1);

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= MW_IDLE;
      i_reg     <= {LCNT_W{1'b0}};
      j_reg     <= {LCNT_W{1'b0}};
      k_reg     <= {KCNT_W{1'b0}};
      di_reg    <= {LCNT_W{1'b0}};
      dpos_reg  <= {KCNT_W{1'b0}};
      kj_reg    <= {LIMB_W{1'b0}};
      kdi_reg   <= {LIMB_W{1'b0}};
    end else if (!enable) begin
      phase_reg <= MW_IDLE;
    end else if (start) begin
      phase_reg <= MW_P;
      i_reg     <= {LCNT_W{1'b0}};
      j_reg     <= {LCNT_W{1'b0}};
      k_reg     <= {KCNT_W{1'b0}};
      di_reg    <= {LCNT_W{1'b0}};
      dpos_reg  <= {KCNT_W{1'b0}};
      kj_reg    <= {LIMB_W{1'b0}};
      kdi_reg   <= {LIMB_W{1'b0}};
    end else if (step) begin
      case (phase_reg)
        MW_P: begin
          if (j_reg != dnum_last) begin
            j_reg  <= j_reg + 1'b1;
            kj_reg <= kj_reg + digit_stride;
          end else begin
            j_reg  <= {LCNT_W{1'b0}};
            kj_reg <= {LIMB_W{1'b0}};
            if (k_reg != k_last) begin
              k_reg <= k_reg + 1'b1;
            end else begin
              phase_reg <= MW_DIRECT;
            end
          end
        end
        MW_DIRECT:      phase_reg <= MW_RAISED;
        MW_RAISED: begin
          if (j_reg != dnum_last) begin
            j_reg  <= j_reg + 1'b1;
            kj_reg <= kj_reg + digit_stride;
          end else begin
            phase_reg <= MW_COMBINE0;
          end
        end
        MW_COMBINE0: begin
          phase_reg <= (i_reg != l_last) ? MW_DIRECT_NEXT : MW_COMBINE1;
        end
        MW_DIRECT_NEXT: phase_reg <= MW_COMBINE1;
        MW_COMBINE1: begin
          if (i_reg == l_last) begin
            phase_reg <= MW_END;
          end else begin
            phase_reg <= MW_RAISED;
            i_reg     <= i_reg + 1'b1;
            j_reg     <= {LCNT_W{1'b0}};
            kj_reg    <= {LIMB_W{1'b0}};
            kdi_reg   <= kdi_next;
            if (dpos_reg == alpha_last) begin
              di_reg   <= di_reg + 1'b1;
              dpos_reg <= {KCNT_W{1'b0}};
            end else begin
              dpos_reg <= dpos_reg + 1'b1;
            end
          end
        end
        default:        phase_reg <= phase_reg;
      endcase
    end
  end

  // stage 1
  wire [LIMB_W-1:0] i_limb = {{(LIMB_W - LCNT_W) {1'b0}}, i_reg};
  wire [LIMB_W-1:0] l_limb = {{(LIMB_W - LCNT_W) {1'b0}}, job_l};
  wire [LIMB_W-1:0] kl_limb = {{(LIMB_W - LCNT_W) {1'b0}}, job_kl};
  wire [LIMB_W-1:0] k_limb = {{(LIMB_W - KCNT_W) {1'b0}}, k_reg};
  wire last_foreign = (j_reg == dnum_last) || ((j_reg == dnum_second) && (di_reg == dnum_last));

  reg op_now;
  reg src_now;
  reg first_now;
  reg last_now;
  reg kind_now;
  reg part_now;
  reg [LID_W-1:0] lid_now;
  reg [STEP_W-1:0] step_now;
  reg [LIMB_W-1:0] key_row_now;
  reg [LIMB_W-1:0] key_col_now;
  reg addr_input_now;
  reg [LIMB_W-1:0] limb_now;

  always @* begin
    op_now         = `FRS_KS_MOP_RAISED;
    src_now        = `FRS_KS_MSRC_XFORM;
    first_now      = 1'b0;
    last_now       = 1'b0;
    kind_now       = `FRS_KS_KIND_Q;
    part_now       = 1'b0;
    lid_now        = i_reg;
    step_now       = `FRS_KS_STEP_QTGT;
    key_row_now    = kj_reg;
    key_col_now    = i_limb;
    addr_input_now = 1'b0;
    limb_now       = {LIMB_W{1'b0}};
    case (phase_reg)
      MW_P: begin
        first_now   = (j_reg == {LCNT_W{1'b0}});
        last_now    = (j_reg == dnum_last);
        kind_now    = `FRS_KS_KIND_P;
        lid_now     = `FRS_KS_LID_P + {{(LID_W - KCNT_W) {1'b0}}, k_reg};
        step_now    = `FRS_KS_STEP_PTGT;
        key_col_now = kl_limb + k_limb;
      end
      MW_DIRECT: begin
        src_now        = `FRS_KS_MSRC_DIRECT;
        first_now      = 1'b1;
        last_now       = one_digit;
        key_row_now    = kdi_reg;
        addr_input_now = 1'b1;
        limb_now       = i_limb;
      end
      MW_RAISED: last_now = last_foreign;
      MW_COMBINE0: begin
        op_now   = `FRS_KS_MOP_COMBINE;
        limb_now = i_limb;
      end
      MW_DIRECT_NEXT: begin
        src_now        = `FRS_KS_MSRC_DIRECT;
        first_now      = 1'b1;
        last_now       = one_digit;
        lid_now        = i_reg + 1'b1;
        key_row_now    = kdi_next;
        key_col_now    = i_limb + 1'b1;
        addr_input_now = 1'b1;
        limb_now       = i_limb + 1'b1;
      end
      MW_COMBINE1: begin
        op_now   = `FRS_KS_MOP_COMBINE;
        part_now = 1'b1;
        limb_now = l_limb + i_limb;
      end
      default:   ;
    endcase
  end

  reg s1_op;
  reg s1_src;
  reg s1_first;
  reg s1_last;
  reg s1_kind;
  reg s1_part;
  reg [LID_W-1:0] s1_lid;
  reg [STEP_W-1:0] s1_step;
  reg [LIMB_W-1:0] s1_key0;
  reg [LIMB_W-1:0] s1_key1;
  reg s1_addr_input;
  reg [LIMB_W-1:0] s1_limb;

  wire [LIMB_W-1:0] key0_now = key_row_now + key_col_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
    end else if (!enable) begin
      s1_valid_reg <= 1'b0;
    end else if (s1_load) begin
      s1_valid_reg <= emit;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_op         <= 1'b0;
      s1_src        <= 1'b0;
      s1_first      <= 1'b0;
      s1_last       <= 1'b0;
      s1_kind       <= 1'b0;
      s1_part       <= 1'b0;
      s1_lid        <= {LID_W{1'b0}};
      s1_step       <= {STEP_W{1'b0}};
      s1_key0       <= {LIMB_W{1'b0}};
      s1_key1       <= {LIMB_W{1'b0}};
      s1_addr_input <= 1'b0;
      s1_limb       <= {LIMB_W{1'b0}};
    end else if (s1_load) begin
      s1_op         <= op_now;
      s1_src        <= src_now;
      s1_first      <= first_now;
      s1_last       <= last_now;
      s1_kind       <= kind_now;
      s1_part       <= part_now;
      s1_lid        <= lid_now;
      s1_step       <= step_now;
      s1_key0       <= key0_now;
      s1_key1       <= key0_now + klk;
      s1_addr_input <= addr_input_now;
      s1_limb       <= limb_now;
    end
  end

  // stage 2, limb l of an area at base + 8N l
  wire [LOGN_W-1:0] page_shift = job_log_n - 5'd9;
  wire [PAGE_W-1:0] key0_page = key_page + ({{(PAGE_W - LIMB_W) {1'b0}}, s1_key0} << page_shift);
  wire [PAGE_W-1:0] key1_page = key_page + ({{(PAGE_W - LIMB_W) {1'b0}}, s1_key1} << page_shift);
  wire [PAGE_W-1:0] data_base = s1_addr_input ? in_page : out_page;
  wire [PAGE_W-1:0] data_page = data_base + ({{(PAGE_W - LIMB_W) {1'b0}}, s1_limb} << page_shift);

  reg [`FRS_KS_MC_W-1:0] cmd_reg;
  reg [`FRS_KS_MC_W-1:0] cmd_now;

  always @* begin
    cmd_now = {`FRS_KS_MC_W{1'b0}};
    cmd_now[`FRS_KS_MC_OP] = s1_op;
    cmd_now[`FRS_KS_MC_SRC] = s1_src;
    cmd_now[`FRS_KS_MC_FIRST] = s1_first;
    cmd_now[`FRS_KS_MC_LAST] = s1_last;
    cmd_now[`FRS_KS_MC_KIND] = s1_kind;
    cmd_now[`FRS_KS_MC_PART] = s1_part;
    cmd_now[`FRS_KS_MC_LID] = s1_lid;
    cmd_now[`FRS_KS_MC_STEP] = s1_step;
    if (s1_op == `FRS_KS_MOP_RAISED) begin
      cmd_now[`FRS_KS_MC_KEY0_ADDR] = {key0_page, {PAGE_LSB{1'b0}}};
      cmd_now[`FRS_KS_MC_KEY1_ADDR] = {key1_page, {PAGE_LSB{1'b0}}};
      cmd_now[`FRS_KS_MC_KEY0_LIMB] = s1_key0;
      cmd_now[`FRS_KS_MC_KEY1_LIMB] = s1_key1;
    end
    if ((s1_op == `FRS_KS_MOP_COMBINE) || (s1_src == `FRS_KS_MSRC_DIRECT)) begin
      cmd_now[`FRS_KS_MC_ADDR] = {data_page, {PAGE_LSB{1'b0}}};
      cmd_now[`FRS_KS_MC_LIMB] = s1_limb;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (!enable) begin
      out_valid_reg <= 1'b0;
    end else if (out_load) begin
      out_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_reg <= {`FRS_KS_MC_W{1'b0}};
    end else if (out_load) begin
      cmd_reg <= cmd_now;
    end
  end

  assign cmd_valid = out_valid_reg;
  assign cmd       = cmd_reg;
  assign done      = (phase_reg == MW_END) && !s1_valid_reg && !out_valid_reg;

endmodule
