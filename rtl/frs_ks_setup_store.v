`include "frs_ks_defs.vh"

module frs_ks_setup_store #(
    parameter L_MAX = 24,
    parameter K_MAX = 8
) (
    input                      clk,
    input  [              1:0] cap_we,
    input  [`FRS_KS_LID_W-1:0] cap_idx0,
    input  [`FRS_KS_LID_W-1:0] cap_idx1,
    input  [`FRS_KS_RES_W-1:0] cap_q0,
    input  [`FRS_KS_RES_W-1:0] cap_q1,
    input  [`FRS_KS_RES_W-1:0] cap_psi0,
    input  [`FRS_KS_RES_W-1:0] cap_psi1,
    input                      prep_we,
    input  [`FRS_KS_LID_W-1:0] prep_idx,
    input  [`FRS_KS_RES_W-1:0] prep_qinv,
    input  [             39:0] prep_qinv40,
    input  [`FRS_KS_RES_W-1:0] prep_r1,
    input  [`FRS_KS_RES_W-1:0] prep_r2,
    input  [`FRS_KS_LID_W-1:0] ring_idx,
    input  [`FRS_KS_RES_W-1:0] ring_data,
    input                      ring_psim,
    input  [              2:0] ring_spow,
    input                      ring_scale,
    input                      ring_c1,
    input                      ring_c2,
    input  [`FRS_KS_LID_W-1:0] prep_rd_idx,
    output [`FRS_KS_RES_W-1:0] prep_rd_q,
    input  [`FRS_KS_LID_W-1:0] dist_idx,
    output [`FRS_KS_RES_W-1:0] dist_q,
    input  [`FRS_KS_LID_W-1:0] gen_idx,
    output [`FRS_KS_RES_W-1:0] gen_q,
    output [`FRS_KS_RES_W-1:0] gen_qinv,
    output [`FRS_KS_RES_W-1:0] gen_r1,
    output [`FRS_KS_RES_W-1:0] gen_r2,
    output [`FRS_KS_RES_W-1:0] gen_psi,
    output [`FRS_KS_RES_W-1:0] gen_sa,
    output [`FRS_KS_RES_W-1:0] gen_sc,
    output [`FRS_KS_RES_W-1:0] gen_sk,
    input  [`FRS_KS_LID_W-1:0] gen_fac_idx,
    output [`FRS_KS_RES_W-1:0] gen_fac_q,
    input  [`FRS_KS_LID_W-1:0] fac_idx,
    output [`FRS_KS_RES_W-1:0] fac_q,
    input  [`FRS_KS_LID_W-1:0] tbl_lid,
    output [`FRS_KS_RES_W-1:0] tbl_q,
    output [`FRS_KS_RES_W-1:0] tbl_qinv,
    output [`FRS_KS_RES_W-1:0] tbl_r1,
    output [`FRS_KS_RES_W-1:0] tbl_psim,
    input  [`FRS_KS_LID_W-1:0] lt_lid_x,
    output [ `FRS_KS_LR_W-1:0] lt_rec_x,
    input  [`FRS_KS_LID_W-1:0] lt_lid_m,
    output [ `FRS_KS_LR_W-1:0] lt_rec_m,
    input  [`FRS_KS_LID_W-1:0] lt_lid_s,
    output [ `FRS_KS_LR_W-1:0] lt_rec_s,
    input  [`FRS_KS_LID_W-1:0] lt_lid_t,
    output [ `FRS_KS_LR_W-1:0] lt_rec_t
);

  localparam RW = `FRS_KS_RES_W;
  localparam IDX_W = `FRS_KS_LID_W;
  localparam LR_W = `FRS_KS_LR_W;
  localparam NREC = L_MAX + K_MAX;
  localparam SPAN = 1 << IDX_W;
  localparam integer P_BASE_INT = L_MAX;
  localparam [IDX_W-1:0] P_BASE = P_BASE_INT[IDX_W-1:0];
  localparam integer P_COUNT_INT = K_MAX;
  localparam [IDX_W-1:0] P_COUNT = P_COUNT_INT[IDX_W-1:0];

  // spans of every field, zero above the used entries
  wire [  RW-1:0] q_span   [0:SPAN-1];
  wire [  RW-1:0] qinv_span[0:SPAN-1];
  wire [  RW-1:0] r1_span  [0:SPAN-1];
  wire [  RW-1:0] r2_span  [0:SPAN-1];
  wire [  RW-1:0] psi_span [0:SPAN-1];
  wire [  RW-1:0] sa_span  [0:SPAN-1];
  wire [  RW-1:0] sc_span  [0:SPAN-1];
  wire [  RW-1:0] sk_span  [0:SPAN-1];
  wire [LR_W-1:0] rec_span [0:SPAN-1];

  genvar g;
  generate
    for (g = 0; g < SPAN; g = g + 1) begin : g_entry
      if (g < NREC) begin : g_used
        localparam [IDX_W-1:0] G = g;

        reg  [RW-1:0] q_reg;
        reg  [RW-1:0] qinv_reg;
        reg  [  39:0] qinv40_reg;
        reg  [RW-1:0] r1_reg;
        reg  [RW-1:0] r2_reg;
        reg  [RW-1:0] psi_reg;
        reg  [RW-1:0] sa_reg;
        reg  [RW-1:0] sc_reg;
        reg  [RW-1:0] sk_reg;
        reg  [RW-1:0] scale_reg;
        wire [RW-1:0] c1_value;
        wire [RW-1:0] c2_value;

        always @(posedge clk) begin
          if (cap_we[0] && (cap_idx0 == G)) begin
            q_reg   <= cap_q0;
            psi_reg <= cap_psi0;
          end else if (cap_we[1] && (cap_idx1 == G)) begin
            q_reg   <= cap_q1;
            psi_reg <= cap_psi1;
          end else if (ring_psim && (ring_idx == G)) begin
            psi_reg <= ring_data;
          end

          if (prep_we && (prep_idx == G)) begin
            qinv_reg   <= prep_qinv;
            qinv40_reg <= prep_qinv40;
            r1_reg     <= prep_r1;
            r2_reg     <= prep_r2;
          end

          if (ring_idx == G) begin
            if (ring_spow[0]) begin
              sa_reg <= ring_data;
            end
            if (ring_spow[1]) begin
              sc_reg <= ring_data;
            end
            if (ring_spow[2]) begin
              sk_reg <= ring_data;
            end
            if (ring_scale) begin
              scale_reg <= ring_data;
            end
          end
        end

        // the ModDown constants exist for Q limbs only
        if (g < L_MAX) begin : g_q
          reg [RW-1:0] c1_reg;
          reg [RW-1:0] c2_reg;

          always @(posedge clk) begin
            if (ring_c1 && (ring_idx == G)) begin
              c1_reg <= ring_data;
            end
            if (ring_c2 && (ring_idx == G)) begin
              c2_reg <= ring_data;
            end
          end

          assign c1_value = c1_reg;
          assign c2_value = c2_reg;
        end else begin : g_p
          assign c1_value = {RW{1'b0}};
          assign c2_value = {RW{1'b0}};
        end

        assign q_span[g] = q_reg;
        assign qinv_span[g] = qinv_reg;
        assign r1_span[g] = r1_reg;
        assign r2_span[g] = r2_reg;
        assign psi_span[g] = psi_reg;
        assign sa_span[g] = sa_reg;
        assign sc_span[g] = sc_reg;
        assign sk_span[g] = sk_reg;

        wire [LR_W-1:0] rec;
        assign rec[`FRS_KS_LR_Q] = q_reg;
        assign rec[`FRS_KS_LR_QINV] = qinv_reg;
        assign rec[`FRS_KS_LR_QINV40] = qinv40_reg;
        assign rec[`FRS_KS_LR_SCALE] = scale_reg;
        assign rec[`FRS_KS_LR_C1] = c1_value;
        assign rec[`FRS_KS_LR_C2] = c2_value;
        assign rec_span[g] = rec;
      end else begin : g_past
        assign q_span[g] = {RW{1'b0}};
        assign qinv_span[g] = {RW{1'b0}};
        assign r1_span[g] = {RW{1'b0}};
        assign r2_span[g] = {RW{1'b0}};
        assign psi_span[g] = {RW{1'b0}};
        assign sa_span[g] = {RW{1'b0}};
        assign sc_span[g] = {RW{1'b0}};
        assign sk_span[g] = {RW{1'b0}};
        assign rec_span[g] = {LR_W{1'b0}};
      end
    end
  endgenerate

  // limb id to entry: Q limb i is entry i, p_k is entry L_MAX + k
  function [IDX_W:0] lid_entry;
    input [IDX_W-1:0] lid;
    begin
      if (lid >= `FRS_KS_LID_P) begin
        lid_entry = {({2'b00, lid[2:0]} < P_COUNT), P_BASE + {2'b00, lid[2:0]}};
      end else begin
        lid_entry = {(lid < P_BASE), lid};
      end
    end
  endfunction

  wire [IDX_W:0] ent_x = lid_entry(lt_lid_x);
  wire [IDX_W:0] ent_m = lid_entry(lt_lid_m);
  wire [IDX_W:0] ent_s = lid_entry(lt_lid_s);
  wire [IDX_W:0] ent_t = lid_entry(lt_lid_t);
  wire [IDX_W:0] ent_tbl = lid_entry(tbl_lid);

  assign lt_rec_x = ent_x[IDX_W] ? rec_span[ent_x[IDX_W-1:0]] : {LR_W{1'b0}};
  assign lt_rec_m = ent_m[IDX_W] ? rec_span[ent_m[IDX_W-1:0]] : {LR_W{1'b0}};
  assign lt_rec_s = ent_s[IDX_W] ? rec_span[ent_s[IDX_W-1:0]] : {LR_W{1'b0}};
  assign lt_rec_t = ent_t[IDX_W] ? rec_span[ent_t[IDX_W-1:0]] : {LR_W{1'b0}};

  assign tbl_q = ent_tbl[IDX_W] ? q_span[ent_tbl[IDX_W-1:0]] : {RW{1'b0}};
  assign tbl_qinv = ent_tbl[IDX_W] ? qinv_span[ent_tbl[IDX_W-1:0]] : {RW{1'b0}};
  assign tbl_r1 = ent_tbl[IDX_W] ? r1_span[ent_tbl[IDX_W-1:0]] : {RW{1'b0}};
  assign tbl_psim = ent_tbl[IDX_W] ? psi_span[ent_tbl[IDX_W-1:0]] : {RW{1'b0}};

  assign prep_rd_q = q_span[prep_rd_idx];
  assign dist_q = q_span[dist_idx];

  assign gen_q = q_span[gen_idx];
  assign gen_qinv = qinv_span[gen_idx];
  assign gen_r1 = r1_span[gen_idx];
  assign gen_r2 = r2_span[gen_idx];
  assign gen_psi = psi_span[gen_idx];
  assign gen_sa = sa_span[gen_idx];
  assign gen_sc = sc_span[gen_idx];
  assign gen_sk = sk_span[gen_idx];
  assign gen_fac_q = q_span[gen_fac_idx];
  assign fac_q = q_span[fac_idx];

endmodule
