`include "frs_defs.vh"

module frs_packer #(
    parameter L_MAX = 24
) (
    input                     clk,
    input                     rst_n,
    input                     flush,
    input  [`FRS_WORDS_W-1:0] rc_words,
    input                     pk_valid,
    output                    pk_ready,
    input  [    L_MAX*36-1:0] pk_value,
    input                     pk_neg,
    output                    po_valid,
    input                     po_ready,
    output [ `FRS_AXI_DW-1:0] po_data
);

  localparam VAL_W = L_MAX * 36;
  localparam WORD_W = `FRS_WORD_W;
  localparam BEAT_WORDS = `FRS_BEAT_WORDS;
  localparam BEAT_W = BEAT_WORDS * WORD_W;
  localparam MAX_WORDS = (VAL_W + WORD_W - 1) / WORD_W;
  localparam COEF_W = MAX_WORDS * WORD_W;
  // a coefficient is taken while fewer than eight words wait, so pk_ready
  // comes from a register and never from po_ready
  localparam ACCEPT_LIMIT = 8;
  localparam CAP = ACCEPT_LIMIT - 1 + MAX_WORDS;
  localparam BUF_W = CAP * WORD_W;
  localparam CNT_W = 5;
  localparam [CNT_W-1:0] LIMIT = ACCEPT_LIMIT;
  localparam [CNT_W-1:0] BEAT_CNT = BEAT_WORDS;

  reg  [ BUF_W-1:0] buf_reg;
  reg  [ BUF_W-1:0] buf_next;
  reg  [ BUF_W-1:0] merged;
  reg  [ CNT_W-1:0] cnt_reg;
  reg  [ CNT_W-1:0] cnt_next;

  wire              accept = pk_valid && pk_ready;
  wire              pop = po_valid && po_ready;

  // sign-extended coefficient, placed behind the words already held
  wire [COEF_W-1:0] coef;
  wire [ BUF_W-1:0] coef_wide = {{(BUF_W - COEF_W) {1'b0}}, coef};
  wire [ BUF_W-1:0] coef_placed = coef_wide << {cnt_reg[2:0], 6'd0};
  wire [ CNT_W-1:0] fill_end = cnt_reg + {1'b0, rc_words};

  generate
    if (COEF_W > VAL_W) begin : g_pad
      assign coef = {{(COEF_W - VAL_W) {pk_neg}}, pk_value};
    end else begin : g_no_pad
      assign coef = pk_value;
    end
  endgenerate

  integer p;

  always @(*) begin
    for (p = 0; p < CAP; p = p + 1) begin
      if (p < cnt_reg) begin
        merged[WORD_W*p+:WORD_W] = buf_reg[WORD_W*p+:WORD_W];
      end else if (accept && (p < fill_end)) begin
        merged[WORD_W*p+:WORD_W] = coef_placed[WORD_W*p+:WORD_W];
      end else begin
        merged[WORD_W*p+:WORD_W] = {WORD_W{1'b0}};
      end
    end
    buf_next = pop ? {{BEAT_W{1'b0}}, merged[BUF_W-1:BEAT_W]} : merged;
    cnt_next = cnt_reg;
    if (accept) begin
      cnt_next = fill_end;
    end
    if (pop) begin
      cnt_next = cnt_next - BEAT_CNT;
    end
  end

  always @(posedge clk) begin
    buf_reg <= buf_next;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      cnt_reg <= {CNT_W{1'b0}};
    end else begin
      cnt_reg <= cnt_next;
    end
  end

  assign pk_ready = (cnt_reg < LIMIT);
  assign po_valid = (cnt_reg >= BEAT_CNT);
  assign po_data  = buf_reg[BEAT_W-1:0];

endmodule
