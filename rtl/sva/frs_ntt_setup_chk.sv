`include "frs_defs.vh"
`include "frs_ntt_defs.vh"

module frs_ntt_setup_chk (
    input                          clk,
    input                          rst_n,
    input                          setup_start,
    input [   `FRS_NTT_LOGN_W-1:0] setup_log_n,
    input [      `FRS_NTT_L_W-1:0] setup_l,
    input [   `FRS_NTT_AXI_AW-1:0] setup_prm_addr,
    input                          setup_done,
    input                          setup_fail,
    input [   `FRS_NTT_LIMB_W-1:0] setup_limb,
    input [  `FRS_NTT_CHECK_W-1:0] setup_check,
    input                          setup_idle,
    input                          stop,
    input                          prm_cmd_valid,
    input                          prm_cmd_ready,
    input [   `FRS_NTT_AXI_AW-1:0] prm_cmd_addr,
    input [                   5:0] prm_cmd_beats,
    input                          tbl_we,
    input                          tbl_buf,
    input [                   1:0] tbl_kind,
    input [`FRS_NTT_TBL_IDX_W-1:0] tbl_index,
    input                          tbl_ready,
    input                          tbl_ready_buf,
    input                          tbl_release,
    input                          tbl_release_buf
);

  // job state as seen on the ports
  logic       check_open;
  logic       passed;
  logic [1:0] free;
  logic [6:0] built;
  logic       cmd_sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_open <= 1'b0;
      passed     <= 1'b0;
      free       <= 2'b11;
      built      <= '0;
      cmd_sent   <= 1'b0;
    end else begin
      if (setup_start) begin
        check_open <= 1'b1;
      end else if (setup_done || stop) begin
        check_open <= 1'b0;
      end

      if (setup_start || stop) begin
        passed <= 1'b0;
      end else if (setup_done && !setup_fail) begin
        passed <= 1'b1;
      end

      if (setup_start) begin
        free  <= 2'b11;
        built <= '0;
      end else begin
        if (tbl_ready) begin
          free[tbl_ready_buf] <= 1'b0;
          built <= built + 7'd1;
        end
        if (tbl_release) begin
          free[tbl_release_buf] <= 1'b1;
        end
      end

      if (setup_start) begin
        cmd_sent <= 1'b0;
      end else if (prm_cmd_valid && prm_cmd_ready) begin
        cmd_sent <= 1'b1;
      end
    end
  end

  // table sizes of the job
  wire [4:0] h = (setup_log_n + 5'd2) >> 1;
  wire [4:0] h_hi = setup_log_n + 5'd1 - h;
  wire [9:0] lo_size = 10'd1 << h;
  wire [9:0] hi_size = 10'd1 << h_hi;
  wire [9:0] index_wide = {1'b0, tbl_index};
  wire [6:0] beats_expected = {1'b0, setup_l[6:1]} + {6'd0, setup_l[0]};

  // check phase
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) setup_done |-> check_open)
  else $error("%m: setup_done without a check phase");

  a_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n) setup_start |-> !check_open)
  else $error("%m: setup_start while a job is held");

  a_fail_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    setup_done && setup_fail |-> (setup_check >= `FRS_NTT_CHK_Q_RANGE)
        && (setup_check <= `FRS_NTT_CHK_PSI_ORDER) && ({1'b0, setup_limb} < setup_l))
  else $error("%m: failing limb %0d check %0d", setup_limb, setup_check);

  a_pass_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    setup_done && !setup_fail |-> (setup_check == `FRS_NTT_CHK_NONE))
  else $error("%m: check %0d reported without a failure", setup_check);

  // parameter command
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || stop)
    prm_cmd_valid && !prm_cmd_ready |=> prm_cmd_valid && $stable(
      prm_cmd_addr
  ) && $stable(
      prm_cmd_beats
  ))
  else $error("%m: parameter command dropped or changed while held");

  a_cmd_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    prm_cmd_valid |-> (prm_cmd_addr == setup_prm_addr) && ({1'b0, prm_cmd_beats} == beats_expected)
        && (prm_cmd_addr[4:0] == 5'd0))
  else $error("%m: parameter command of %0d beats at %h", prm_cmd_beats, prm_cmd_addr);

  a_cmd_once :
  assert property (@(posedge clk) disable iff (!rst_n) prm_cmd_valid |-> !cmd_sent && check_open)
  else $error("%m: second parameter command of a job");

  // tables
  a_table_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_we || tbl_ready |-> passed)
  else $error("%m: table traffic without a passed check phase");

  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_we |-> free[tbl_buf])
  else $error("%m: table write into buffer %0d held by the core", tbl_buf);

  a_write_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_we |-> tbl_buf == built[0])
  else $error("%m: limb %0d written into buffer %0d", built, tbl_buf);

  a_ready_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
    tbl_ready |-> (tbl_ready_buf == built[0]) && free[tbl_ready_buf] && (built < setup_l))
  else $error("%m: tbl_ready of buffer %0d after %0d builds", tbl_ready_buf, built);

  a_index_lo :
  assert property (@(posedge clk) disable iff (!rst_n)
    tbl_we && (tbl_kind == `FRS_NTT_TBL_LO) |-> index_wide < lo_size)
  else $error("%m: LO index %0d", tbl_index);

  a_index_hi :
  assert property (@(posedge clk) disable iff (!rst_n)
    tbl_we && ((tbl_kind == `FRS_NTT_TBL_HI_TW) || (tbl_kind == `FRS_NTT_TBL_HI_FAC))
        |-> index_wide < hi_size)
  else $error("%m: HI index %0d", tbl_index);

  a_index_const :
  assert property (@(posedge clk) disable iff (!rst_n)
    tbl_we && (tbl_kind == `FRS_NTT_TBL_CONST) |-> tbl_index <= `FRS_NTT_CONST_QINV)
  else $error("%m: CONST index %0d", tbl_index);

  // stop
  a_quiet_in_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
    stop |=> !tbl_we && !tbl_ready && !prm_cmd_valid)
  else $error("%m: table or command traffic during stop");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) setup_start |-> setup_idle && !stop)
  else $error("%m: setup_start while setup is busy or stopped");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) setup_idle |-> !tbl_we && !prm_cmd_valid)
  else $error("%m: traffic while idle");

endmodule

bind frs_ntt_setup frs_ntt_setup_chk u_setup_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .setup_start    (setup_start),
    .setup_log_n    (setup_log_n),
    .setup_l        (setup_l),
    .setup_prm_addr (setup_prm_addr),
    .setup_done     (setup_done),
    .setup_fail     (setup_fail),
    .setup_limb     (setup_limb),
    .setup_check    (setup_check),
    .setup_idle     (setup_idle),
    .stop           (stop),
    .prm_cmd_valid  (prm_cmd_valid),
    .prm_cmd_ready  (prm_cmd_ready),
    .prm_cmd_addr   (prm_cmd_addr),
    .prm_cmd_beats  (prm_cmd_beats),
    .tbl_we         (tbl_we),
    .tbl_buf        (tbl_buf),
    .tbl_kind       (tbl_kind),
    .tbl_index      (tbl_index),
    .tbl_ready      (tbl_ready),
    .tbl_ready_buf  (tbl_ready_buf),
    .tbl_release    (tbl_release),
    .tbl_release_buf(tbl_release_buf)
);
