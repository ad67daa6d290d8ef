module frs_packer_chk #(
    parameter L_MAX = 24
) (
    input         clk,
    input         rst_n,
    input         flush,
    input [  3:0] rc_words,
    input         pk_valid,
    input         pk_ready,
    input         po_valid,
    input         po_ready,
    input [255:0] po_data,
    input [  4:0] cnt
);

  localparam MAX_WORDS = (L_MAX * 36 + 63) / 64;
  localparam CAP = 7 + MAX_WORDS;

  a_po_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    po_valid && !po_ready |=> po_valid && $stable(
      po_data
  ))
  else $error("%m: beat changed or dropped while stalled");

  a_words :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    pk_valid |-> (rc_words != 4'd0) && (rc_words <= MAX_WORDS))
  else $error("%m: %0d words a coefficient", rc_words);

  a_capacity :
  assert property (@(posedge clk) disable iff (!rst_n || flush) cnt <= CAP)
  else $error("%m: %0d words held", cnt);

  a_input_hold :
  assert property (@(posedge clk) disable iff (!rst_n || flush) pk_valid && !pk_ready |=> pk_valid)
  else $error("%m: coefficient withdrawn without a transfer");

endmodule

bind frs_packer frs_packer_chk #(
    .L_MAX(L_MAX)
) u_packer_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .flush   (flush),
    .rc_words(rc_words),
    .pk_valid(pk_valid),
    .pk_ready(pk_ready),
    .po_valid(po_valid),
    .po_ready(po_ready),
    .po_data (po_data),
    .cnt     (cnt_reg)
);
