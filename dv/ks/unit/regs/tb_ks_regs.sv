`include "frs_ks_defs.vh"

module tb_ks_regs;

  parameter LOG_N_MAX = 16;
  parameter L_MAX = 24;
  parameter K_MAX = 8;
  parameter NUM_BF = 8;

  localparam int DEPTH = `FRS_KS_QUEUE_DEPTH;
  localparam logic [1:0] OKAY = 2'd0;
  localparam logic [1:0] SLVERR = 2'd2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // register port
  logic                           s_axil_awvalid = 1'b0;
  logic                           s_axil_awready;
  logic [    `FRS_KS_AXIL_AW-1:0] s_axil_awaddr = '0;
  logic                           s_axil_wvalid = 1'b0;
  logic                           s_axil_wready;
  logic [    `FRS_KS_AXIL_DW-1:0] s_axil_wdata = '0;
  logic                           s_axil_bvalid;
  logic                           s_axil_bready = 1'b0;
  logic [                    1:0] s_axil_bresp;
  logic                           s_axil_arvalid = 1'b0;
  logic                           s_axil_arready;
  logic [    `FRS_KS_AXIL_AW-1:0] s_axil_araddr = '0;
  logic                           s_axil_rvalid;
  logic                           s_axil_rready = 1'b0;
  logic [    `FRS_KS_AXIL_DW-1:0] s_axil_rdata;
  logic [                    1:0] s_axil_rresp;

  // between the units and the sequencer side driven here
  logic                           jq_push;
  logic [       `FRS_KS_JD_W-1:0] jq_push_desc;
  logic                           jq_full;
  logic [`FRS_KS_QUEUE_CNT_W-1:0] jq_level;
  logic                           job_valid;
  logic                           job_pop;
  logic [       `FRS_KS_JD_W-1:0] job_desc;
  logic                           cpl_valid = 1'b0;
  logic                           cpl_ready;
  logic [       `FRS_KS_CE_W-1:0] cpl_entry = '0;
  logic                           cq_pop;
  logic                           cq_empty;
  logic [       `FRS_KS_CE_W-1:0] cq_head;
  logic [`FRS_KS_QUEUE_CNT_W-1:0] cq_level;
  logic                           running = 1'b0;
  logic                           abort_valid;
  logic [      `FRS_KS_TAG_W-1:0] abort_tag;
  logic                           perf_rd_beat = 1'b0;
  logic                           perf_wr_beat = 1'b0;
  logic                           perf_lane_busy = 1'b0;
  logic                           perf_conv_busy = 1'b0;
  logic                           irq;

  // a pop or a push lands in the cycle a write is taken when these are set
  logic                           pop_on_write = 1'b0;
  logic                           push_on_write = 1'b0;
  logic                           pop_now = 1'b0;

  assign job_pop = pop_now || (pop_on_write && s_axil_awready);

  frs_ks_regs #(
      .LOG_N_MAX(LOG_N_MAX),
      .L_MAX    (L_MAX),
      .K_MAX    (K_MAX),
      .NUM_BF   (NUM_BF)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (3'd0),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (4'hF),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (3'd0),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .jq_push       (jq_push),
      .jq_push_desc  (jq_push_desc),
      .jq_full       (jq_full),
      .jq_level      (jq_level),
      .cq_pop        (cq_pop),
      .cq_empty      (cq_empty),
      .cq_head       (cq_head),
      .cq_level      (cq_level),
      .running       (running),
      .abort_valid   (abort_valid),
      .abort_tag     (abort_tag),
      .perf_rd_beat  (perf_rd_beat),
      .perf_wr_beat  (perf_wr_beat),
      .perf_lane_busy(perf_lane_busy),
      .perf_conv_busy(perf_conv_busy),
      .irq           (irq)
  );

  frs_ks_queue u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .jq_push     (jq_push),
      .jq_push_desc(jq_push_desc),
      .jq_full     (jq_full),
      .jq_level    (jq_level),
      .job_valid   (job_valid),
      .job_pop     (job_pop),
      .job_desc    (job_desc),
      .cpl_valid   (cpl_valid),
      .cpl_ready   (cpl_ready),
      .cpl_entry   (cpl_entry),
      .cq_pop      (cq_pop),
      .cq_empty    (cq_empty),
      .cq_head     (cq_head),
      .cq_level    (cq_level)
  );

  int errors = 0;

  task automatic fail_msg(input string text);
    errors++;
    $error("%s", text);
  endtask

  task automatic expect_eq(input string what, input longint got, input longint want);
    if (got != want) fail_msg($sformatf("%s: %h, expected %h", what, got, want));
  endtask

  // register accesses, one at a time
  task automatic reg_write(input int offset, input logic [31:0] value, output logic [1:0] resp);
    @(negedge clk);
    s_axil_awvalid = 1'b1;
    s_axil_wvalid  = 1'b1;
    s_axil_awaddr  = offset[11:0];
    s_axil_wdata   = value;
    @(posedge clk);
    while (!s_axil_awready) @(posedge clk);
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b1;
    while (!s_axil_bvalid) @(negedge clk);
    resp = s_axil_bresp;
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic reg_read(input int offset, output logic [31:0] value);
    @(negedge clk);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = offset[11:0];
    @(posedge clk);
    while (!s_axil_arready) @(posedge clk);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
    while (!s_axil_rvalid) @(negedge clk);
    value = s_axil_rdata;
    if (s_axil_rresp != OKAY) fail_msg($sformatf("read of %h answered %0d", offset, s_axil_rresp));
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  task automatic write_ok(input int offset, input logic [31:0] value);
    logic [1:0] resp;
    reg_write(offset, value, resp);
    expect_eq($sformatf("response of the write to %h", offset), resp, OKAY);
  endtask

  task automatic read_expect(input int offset, input logic [31:0] want);
    logic [31:0] value;
    reg_read(offset, value);
    expect_eq($sformatf("register %h", offset), value, want);
  endtask

  // staged job fields, as the specification lays them out
  logic [31:0] st_cfg;
  logic [15:0] st_tag;
  logic [39:0] st_addr[5];

  localparam int OFF_LO[5] = '{
      `FRS_KS_REG_JOB_IN_LO,
      `FRS_KS_REG_JOB_KEY_LO,
      `FRS_KS_REG_JOB_PRM_LO,
      `FRS_KS_REG_JOB_SCR_LO,
      `FRS_KS_REG_JOB_OUT_LO
  };

  function automatic logic [`FRS_KS_JD_W-1:0] staged_desc();
    logic [`FRS_KS_JD_W-1:0] d = '0;
    d[`FRS_KS_JD_TAG] = st_tag;
    d[`FRS_KS_JD_CFG] = st_cfg & 32'hFF1F1F1F;
    d[`FRS_KS_JD_IN]  = st_addr[0];
    d[`FRS_KS_JD_KEY] = st_addr[1];
    d[`FRS_KS_JD_PRM] = st_addr[2];
    d[`FRS_KS_JD_SCR] = st_addr[3];
    d[`FRS_KS_JD_OUT] = st_addr[4];
    return d;
  endfunction

  task automatic stage_random();
    st_cfg = $urandom;
    st_tag = 16'($urandom);
    write_ok(`FRS_KS_REG_JOB_CFG, st_cfg);
    write_ok(`FRS_KS_REG_JOB_TAG, {16'($urandom), st_tag});
    for (int a = 0; a < 5; a++) begin
      logic [31:0] hi;
      st_addr[a] = {8'($urandom), 32'($urandom)};
      hi = {24'($urandom), st_addr[a][39:32]};
      write_ok(OFF_LO[a], st_addr[a][31:0]);
      write_ok(OFF_LO[a] + 4, hi);
    end
  endtask

  // completion entries pushed from the sequencer side
  logic [`FRS_KS_CE_W-1:0] cq_model[$];
  logic [`FRS_KS_JD_W-1:0] jq_model[$];

  function automatic logic [`FRS_KS_CE_W-1:0] random_entry();
    logic [`FRS_KS_CE_W-1:0] e = '0;
    e[`FRS_KS_CE_TAG] = 16'($urandom);
    e[`FRS_KS_CE_STATUS] = 8'($urandom % 6);
    e[`FRS_KS_CE_DETAIL] = $urandom & 32'h0D77_7FFF;
    e[`FRS_KS_CE_CYCLES] = $urandom;
    return e;
  endfunction

  task automatic push_entry(input logic [`FRS_KS_CE_W-1:0] e);
    @(negedge clk);
    cpl_valid = 1'b1;
    cpl_entry = e;
    @(posedge clk);
    while (!cpl_ready) @(posedge clk);
    @(negedge clk);
    cpl_valid = 1'b0;
    cq_model.push_back(e);
  endtask

  task automatic check_head();
    logic [31:0] info;
    logic [31:0] detail;
    logic [31:0] cycles;
    logic [31:0] want_info = '0;
    reg_read(`FRS_KS_REG_CPL_INFO, info);
    reg_read(`FRS_KS_REG_CPL_DETAIL, detail);
    reg_read(`FRS_KS_REG_CPL_CYCLES, cycles);
    if (cq_model.size() == 0) begin
      expect_eq("CPL_INFO of an empty queue", info, 0);
      expect_eq("CPL_DETAIL of an empty queue", detail, 0);
      expect_eq("CPL_CYCLES of an empty queue", cycles, 0);
    end else begin
      want_info[15:0] = cq_model[0][`FRS_KS_CE_TAG];
      want_info[23:16] = cq_model[0][`FRS_KS_CE_STATUS];
      want_info[31] = 1'b1;
      expect_eq("CPL_INFO", info, want_info);
      expect_eq("CPL_DETAIL", detail, cq_model[0][`FRS_KS_CE_DETAIL]);
      expect_eq("CPL_CYCLES", cycles, cq_model[0][`FRS_KS_CE_CYCLES]);
    end
  endtask

  task automatic check_status(input bit run);
    logic [31:0] want = '0;
    want[3:0]  = 4'(jq_model.size());
    want[11:8] = 4'(cq_model.size());
    want[16]   = run;
    read_expect(`FRS_KS_REG_STATUS, want);
  endtask

  // the sequencer side takes jobs in order
  always @(posedge clk) begin
    if (rst_n && job_pop) begin
      if (jq_model.size() == 0) begin
        fail_msg("job popped from an empty queue");
      end else begin
        expect_eq("descriptor tag and config", job_desc[47:0], jq_model[0][47:0]);
        if (job_desc != jq_model[0]) fail_msg("descriptor addresses differ from the staged ones");
        void'(jq_model.pop_front());
      end
    end
  end

  // abort pulses carry the written tag
  int aborts = 0;
  logic [15:0] last_abort;

  always @(posedge clk) begin
    if (rst_n && abort_valid) begin
      aborts++;
      last_abort <= abort_tag;
    end
  end

  // performance inputs and their counts
  longint count_run = 0;
  longint count_lane = 0;
  longint count_rd = 0;
  longint count_wr = 0;
  longint count_conv = 0;
  bit perf_random = 1'b0;

  always @(negedge clk) begin
    if (perf_random) begin
      running        <= ($urandom % 4) != 0;
      perf_lane_busy <= ($urandom % 3) != 0;
      perf_rd_beat   <= ($urandom % 2) != 0;
      perf_wr_beat   <= ($urandom % 5) != 0;
      perf_conv_busy <= ($urandom % 7) == 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      count_run  <= count_run + longint'(running);
      count_lane <= count_lane + longint'(perf_lane_busy);
      count_rd   <= count_rd + longint'(perf_rd_beat);
      count_wr   <= count_wr + longint'(perf_wr_beat);
      count_conv <= count_conv + longint'(perf_conv_busy);
    end
  end

  // no transfer is taken or answered while reset is low and in the cycle it rises
  logic rst_sampled = 1'b0;

  always @(posedge clk) begin
    if (!rst_sampled) begin
      if (s_axil_awready || s_axil_wready || s_axil_arready) begin
        fail_msg("register port ready while reset is low or rising");
      end
      if (s_axil_bvalid || s_axil_rvalid || irq) begin
        fail_msg("response or irq while reset is low or rising");
      end
    end
    rst_sampled <= rst_n;
  end

  int seed = 1;

  initial begin
    logic [ 1:0] resp;
    logic [31:0] value;
    logic [31:0] build;

    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // reset values and identification
    build = '0;
    build[4:0] = LOG_N_MAX;
    build[12:8] = L_MAX;
    build[19:16] = K_MAX;
    build[27:24] = NUM_BF;
    read_expect(`FRS_KS_REG_ID, `FRS_KS_ID_VALUE);
    read_expect(`FRS_KS_REG_VERSION, `FRS_KS_VERSION_VALUE);
    read_expect(`FRS_KS_REG_BUILD, build);
    for (int off = 'h00C; off <= 'h080; off += 4) begin
      if (off != `FRS_KS_REG_ID && off != `FRS_KS_REG_VERSION && off != `FRS_KS_REG_BUILD) begin
        read_expect(off, 0);
      end
    end
    read_expect('h010, 0);
    read_expect('h084, 0);
    read_expect('hFFC, 0);

    // staging registers keep their field bits, address bits 1:0 are ignored
    stage_random();
    read_expect(`FRS_KS_REG_JOB_CFG, st_cfg & 32'hFF1F1F1F);
    read_expect(`FRS_KS_REG_JOB_TAG + 2, {16'd0, st_tag});
    for (int a = 0; a < 5; a++) begin
      read_expect(OFF_LO[a], st_addr[a][31:0]);
      read_expect(OFF_LO[a] + 4 + 3, {24'd0, st_addr[a][39:32]});
    end
    write_ok(`FRS_KS_REG_JOB_TAG + 1, 32'h0000_1234);
    read_expect(`FRS_KS_REG_JOB_TAG, 32'h0000_1234);
    st_tag = 16'h1234;

    // read-only and unused offsets ignore writes
    write_ok(`FRS_KS_REG_ID, 32'hFFFF_FFFF);
    write_ok(`FRS_KS_REG_BUILD, 32'hFFFF_FFFF);
    write_ok(`FRS_KS_REG_PERF_CYCLES, 32'hFFFF_FFFF);
    write_ok('h084, 32'hFFFF_FFFF);
    read_expect(`FRS_KS_REG_ID, `FRS_KS_ID_VALUE);
    read_expect(`FRS_KS_REG_BUILD, build);
    read_expect(`FRS_KS_REG_PERF_CYCLES, 0);
    read_expect('h084, 0);

    // CPL_POP of an empty queue is refused
    reg_write(`FRS_KS_REG_CPL_POP, 0, resp);
    expect_eq("CPL_POP of an empty queue", resp, SLVERR);

    // eight jobs are taken, the ninth is refused, and they leave in order
    for (int n = 0; n < DEPTH; n++) begin
      stage_random();
      reg_write(`FRS_KS_REG_SUBMIT, $urandom, resp);
      expect_eq($sformatf("SUBMIT %0d", n), resp, OKAY);
      jq_model.push_back(staged_desc());
    end
    check_status(0);
    reg_write(`FRS_KS_REG_SUBMIT, 0, resp);
    expect_eq("SUBMIT to a full queue", resp, SLVERR);
    check_status(0);

    // a SUBMIT in the cycle a job leaves a full queue is still refused
    pop_on_write = 1'b1;
    reg_write(`FRS_KS_REG_SUBMIT, 0, resp);
    pop_on_write = 1'b0;
    expect_eq("SUBMIT in the cycle of a pop from a full queue", resp, SLVERR);
    check_status(0);

    // a SUBMIT with a free slot lands behind the queued jobs, also in the cycle of a pop
    stage_random();
    pop_on_write = 1'b1;
    reg_write(`FRS_KS_REG_SUBMIT, 0, resp);
    pop_on_write = 1'b0;
    expect_eq("SUBMIT in the cycle of a pop", resp, OKAY);
    jq_model.push_back(staged_desc());
    check_status(0);
    while (jq_model.size() > 0) begin
      @(negedge clk);
      pop_now = ($urandom % 2) == 0;
      @(posedge clk);
      #0;
    end
    @(negedge clk);
    pop_now = 1'b0;
    check_status(0);

    // completions: eight fit, the head is readable, CPL_POP removes it
    check_head();
    for (int n = 0; n < DEPTH; n++) push_entry(random_entry());
    expect_eq("cpl_ready of a full completion queue", cpl_ready, 0);
    check_status(0);
    for (int n = 0; n < 3; n++) begin
      check_head();
      write_ok(`FRS_KS_REG_CPL_POP, $urandom);
      void'(cq_model.pop_front());
    end
    check_status(0);
    while (cq_model.size() > 0) begin
      check_head();
      write_ok(`FRS_KS_REG_CPL_POP, 0);
      void'(cq_model.pop_front());
    end
    check_head();

    // an entry that waits on a full queue is written once, after the pop that frees a slot
    for (int n = 0; n < DEPTH; n++) push_entry(random_entry());
    fork
      push_entry(random_entry());
      begin
        repeat (3) @(negedge clk);
        write_ok(`FRS_KS_REG_CPL_POP, 0);
      end
    join
    void'(cq_model.pop_front());
    repeat (2) @(negedge clk);
    check_status(0);
    while (cq_model.size() > 0) begin
      check_head();
      write_ok(`FRS_KS_REG_CPL_POP, 0);
      void'(cq_model.pop_front());
    end
    check_status(0);

    // a CPL_POP of an empty queue in the cycle an entry is written is refused and keeps it
    fork
      begin
        @(negedge clk);
        while (!s_axil_awvalid) @(negedge clk);
        cpl_valid = 1'b1;
        cpl_entry = random_entry();
        @(negedge clk);
        cpl_valid = 1'b0;
        cq_model.push_back(cpl_entry);
      end
      begin
        reg_write(`FRS_KS_REG_CPL_POP, 0, resp);
      end
    join
    expect_eq("CPL_POP of an empty queue in the cycle of a push", resp, SLVERR);
    check_head();
    check_status(0);

    // interrupt: registered AND of a non-empty completion queue and its enable
    expect_eq("irq while disabled", irq, 0);
    write_ok(`FRS_KS_REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    read_expect(`FRS_KS_REG_IRQ_ENABLE, 1);
    read_expect(`FRS_KS_REG_IRQ_STATUS, 1);
    expect_eq("irq with an entry and the enable", irq, 1);
    write_ok(`FRS_KS_REG_CPL_POP, 0);
    void'(cq_model.pop_front());
    @(negedge clk);
    expect_eq("irq with an empty queue", irq, 0);
    read_expect(`FRS_KS_REG_IRQ_STATUS, 0);
    push_entry(random_entry());
    @(negedge clk);
    expect_eq("irq one cycle after the entry", irq, 1);
    write_ok(`FRS_KS_REG_IRQ_ENABLE, 0);
    @(negedge clk);
    expect_eq("irq after the enable is cleared", irq, 0);

    // ABORT passes its tag and never fails
    for (int n = 0; n < 4; n++) begin
      logic [31:0] word;
      int prior;
      word  = $urandom;
      prior = aborts;
      reg_write(`FRS_KS_REG_ABORT, word, resp);
      expect_eq("ABORT response", resp, OKAY);
      @(negedge clk);
      expect_eq("abort pulses", aborts, prior + 1);
      expect_eq("abort tag", last_abort, word[15:0]);
    end

    // performance counters count their inputs, the running bit follows its input
    @(negedge clk);
    count_run = 0;
    count_lane = 0;
    count_rd = 0;
    count_wr = 0;
    count_conv = 0;
    perf_random = 1'b1;
    repeat (500 + $urandom % 500) @(negedge clk);
    perf_random = 1'b0;
    running = 1'b1;
    perf_lane_busy = 1'b0;
    perf_rd_beat = 1'b0;
    perf_wr_beat = 1'b0;
    perf_conv_busy = 1'b0;
    @(negedge clk);
    check_status(1);
    running = 1'b0;
    @(negedge clk);
    @(negedge clk);
    check_status(0);
    read_expect(`FRS_KS_REG_PERF_CYCLES, 32'(count_run));
    read_expect(`FRS_KS_REG_PERF_LANE_BUSY, 32'(count_lane));
    read_expect(`FRS_KS_REG_PERF_RD_BEATS, 32'(count_rd));
    read_expect(`FRS_KS_REG_PERF_WR_BEATS, 32'(count_wr));
    read_expect(`FRS_KS_REG_PERF_BCONV_BUSY, 32'(count_conv));

    // reset clears staging, queues, enable and counters
    write_ok(`FRS_KS_REG_IRQ_ENABLE, 1);
    stage_random();
    reg_write(`FRS_KS_REG_SUBMIT, 0, resp);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    jq_model.delete();
    cq_model.delete();
    count_run  = 0;
    count_lane = 0;
    count_rd   = 0;
    count_wr   = 0;
    count_conv = 0;
    for (int off = 'h00C; off <= 'h080; off += 4) read_expect(off, 0);
    expect_eq("irq after reset", irq, 0);

    // a write held across the rise of reset is taken in the first cycle after it
    @(negedge clk);
    rst_n = 1'b0;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid = 1'b1;
    s_axil_awaddr = `FRS_KS_REG_JOB_TAG;
    s_axil_wdata = 32'h0000_5A3C;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    expect_eq("awready in the first cycle after reset", s_axil_awready, 1);
    expect_eq("wready in the first cycle after reset", s_axil_wready, 1);
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b1;
    while (!s_axil_bvalid) @(negedge clk);
    expect_eq("response of the write held across reset", s_axil_bresp, OKAY);
    @(negedge clk);
    s_axil_bready = 1'b0;
    read_expect(`FRS_KS_REG_JOB_TAG, 32'h0000_5A3C);

    // and so is a read
    @(negedge clk);
    rst_n = 1'b0;
    s_axil_arvalid = 1'b1;
    s_axil_araddr = `FRS_KS_REG_VERSION;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    expect_eq("arready in the first cycle after reset", s_axil_arready, 1);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b1;
    while (!s_axil_rvalid) @(negedge clk);
    expect_eq("read held across reset", s_axil_rdata, `FRS_KS_VERSION_VALUE);
    @(negedge clk);
    s_axil_rready = 1'b0;

    repeat (5) @(negedge clk);
    $display("%0d cycles", run_cycles);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  int run_cycles = 0;

  initial begin
    while (run_cycles < 10000) begin
      @(posedge clk);
      run_cycles++;
    end
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
