`include "frs_ntt_defs.vh"

module tb_ntt_core;

  parameter LOG_N_MAX = 12;
  parameter NUM_LANES = 8;

  localparam WORD_W = (LOG_N_MAX + 1) / 2;
  localparam AW = `FRS_NTT_AXI_AW;
  localparam BEATS = NUM_LANES / 4;
  localparam MAX_N = 1 << LOG_N_MAX;
  localparam MAX_LIMBS = 16;

  import "DPI-C" function int core_ref_limb(
    input int slot,
    input int log_n,
    input int inverse,
    input int qsel,
    input int pattern,
    input int seed
  );
  import "DPI-C" function longint unsigned core_ref_input(
    input int slot,
    input int index
  );
  import "DPI-C" function longint unsigned core_ref_output(
    input int slot,
    input int index
  );
  import "DPI-C" function longint unsigned core_ref_scratch(
    input int slot,
    input int index
  );
  import "DPI-C" function longint unsigned core_ref_table(
    input int slot,
    input int kind,
    input int index
  );
  import "DPI-C" function int core_ref_table_size(
    input int slot,
    input int kind
  );
  import "DPI-C" function longint unsigned core_ref_q(input int slot);
  import "DPI-C" function int core_ref_selftest();

  // memory areas, chosen so that the limb offsets carry into address bit 20
  localparam logic [AW-1:0] SRC_BASE = 40'h0A_BCDF_F000;
  localparam logic [AW-1:0] SCR_BASE = 40'h31_FFFF_8000;
  localparam logic [AW-1:0] DST_BASE = 40'h55_5555_5000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // sequencer side
  logic                        stop = 1'b0;
  logic                        bat_valid = 1'b0;
  logic                        bat_ready;
  logic                        bat_inverse = 1'b0;
  logic                        bat_pass = 1'b0;
  logic [ `FRS_NTT_LOGN_W-1:0] bat_log_n = '0;
  logic [ `FRS_NTT_LIMB_W-1:0] bat_limb = '0;
  logic [                 7:0] bat_index = '0;
  logic                        bat_last = 1'b0;
  logic [              AW-1:0] bat_rd_base = '0;
  logic [              AW-1:0] bat_wr_base = '0;
  logic                        core_idle;
  logic                        lane_busy;

  // read engine side
  logic                        rd_cmd_valid;
  logic                        rd_cmd_ready = 1'b0;
  logic [              AW-1:0] rd_cmd_addr;
  logic [                 1:0] rd_cmd_region;
  logic [          WORD_W-1:0] rd_cmd_word;
  logic [ `FRS_NTT_LIMB_W-1:0] rd_cmd_limb;
  logic [`FRS_NTT_PHASE_W-1:0] rd_cmd_phase;
  logic                        ld_valid = 1'b0;
  logic [                 1:0] ld_region = '0;
  logic [          WORD_W-1:0] ld_word = '0;
  logic [                 1:0] ld_beat = '0;
  logic [               255:0] ld_data = '0;

  // setup side
  logic                        tbl_we = 1'b0;
  logic                        tbl_buf = 1'b0;
  logic [                 1:0] tbl_kind = '0;
  logic [                 8:0] tbl_index = '0;
  logic [                35:0] tbl_data = '0;
  logic                        tbl_ready = 1'b0;
  logic                        tbl_ready_buf = 1'b0;
  logic                        tbl_release;
  logic                        tbl_release_buf;

  // write engine side
  logic                        wr_valid;
  logic                        wr_ready = 1'b0;
  logic [               255:0] wr_data;
  logic                        wr_last;
  logic [              AW-1:0] wr_addr;
  logic [ `FRS_NTT_LIMB_W-1:0] wr_limb;
  logic [`FRS_NTT_PHASE_W-1:0] wr_phase;

  frs_ntt_core #(
      .LOG_N_MAX(LOG_N_MAX),
      .NUM_LANES(NUM_LANES)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .stop           (stop),
      .bat_valid      (bat_valid),
      .bat_ready      (bat_ready),
      .bat_inverse    (bat_inverse),
      .bat_pass       (bat_pass),
      .bat_log_n      (bat_log_n),
      .bat_limb       (bat_limb),
      .bat_index      (bat_index),
      .bat_last       (bat_last),
      .bat_rd_base    (bat_rd_base),
      .bat_wr_base    (bat_wr_base),
      .core_idle      (core_idle),
      .lane_busy      (lane_busy),
      .rd_cmd_valid   (rd_cmd_valid),
      .rd_cmd_ready   (rd_cmd_ready),
      .rd_cmd_addr    (rd_cmd_addr),
      .rd_cmd_region  (rd_cmd_region),
      .rd_cmd_word    (rd_cmd_word),
      .rd_cmd_limb    (rd_cmd_limb),
      .rd_cmd_phase   (rd_cmd_phase),
      .ld_valid       (ld_valid),
      .ld_region      (ld_region),
      .ld_word        (ld_word),
      .ld_beat        (ld_beat),
      .ld_data        (ld_data),
      .tbl_we         (tbl_we),
      .tbl_buf        (tbl_buf),
      .tbl_kind       (tbl_kind),
      .tbl_index      (tbl_index),
      .tbl_data       (tbl_data),
      .tbl_ready      (tbl_ready),
      .tbl_ready_buf  (tbl_ready_buf),
      .tbl_release    (tbl_release),
      .tbl_release_buf(tbl_release_buf),
      .wr_valid       (wr_valid),
      .wr_ready       (wr_ready),
      .wr_data        (wr_data),
      .wr_last        (wr_last),
      .wr_addr        (wr_addr),
      .wr_limb        (wr_limb),
      .wr_phase       (wr_phase)
  );

  // options
  int seed = 1;
  int rd_latency = 30;
  int rd_stall_pct = 25;
  int ld_gap_pct = 25;
  int wr_stall_pct = 25;
  int bat_gap_pct = 10;
  int tbl_gap_pct = 10;
  int qsel = 0;
  int pattern = 0;
  int stop_job = -1;
  int stop_after = 0;
  int max_cycles_per_limb = 0;
  int cycles = 0;
  int errors = 0;

  always @(posedge clk) cycles <= cycles + 1;

  function automatic void fail(input string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycles, message);
    if (errors >= 20) begin
      $display("TEST FAILED: too many errors");
      $finish;
    end
  endfunction

  // job plan
  int job_inverse[$];
  int job_log_n  [$];
  int job_limbs  [$];

  function automatic void parse_plan(input string plan);
    int i = 0;
    while (i < plan.len()) begin
      int  inverse;
      int  log_n = 0;
      int  limbs = 0;
      byte c = plan.getc(i);
      if (c == "F" || c == "f") inverse = 0;
      else if (c == "I" || c == "i") inverse = 1;
      else $fatal(1, "plan: direction expected at %0d", i);
      i++;
      while (i < plan.len() && plan.getc(
          i
      ) >= "0" && plan.getc(
          i
      ) <= "9") begin
        log_n = log_n * 10 + (plan.getc(i) - "0");
        i++;
      end
      if (i < plan.len() && plan.getc(i) == ":") begin
        i++;
        while (i < plan.len() && plan.getc(
            i
        ) >= "0" && plan.getc(
            i
        ) <= "9") begin
          limbs = limbs * 10 + (plan.getc(i) - "0");
          i++;
        end
      end else begin
        limbs = 1;
      end
      if (i < plan.len() && plan.getc(i) == ",") i++;
      job_inverse.push_back(inverse);
      job_log_n.push_back(log_n);
      job_limbs.push_back(limbs);
    end
  endfunction

  // state of the running job, shared by the emulated units
  int cur_inverse;
  int cur_log_n;
  int cur_limbs;
  int cur_n;
  int cur_n1;
  int cur_n2;
  bit job_done = 0;
  bit job_aborted = 0;

  logic [35:0] scr_mem[MAX_N];
  logic [35:0] dst_mem[MAX_LIMBS*MAX_N];
  bit scr_written[MAX_N];
  bit dst_written[MAX_LIMBS*MAX_N];
  int scr_words = 0;
  int dst_words = 0;

  // read engine: in-order segments with latency, stalls and gaps
  typedef struct {
    logic [AW-1:0] addr;
    logic [1:0] region;
    logic [WORD_W-1:0] word;
    int due;
  } read_t;

  read_t reads[$];
  int read_beat = 0;
  int last_due = 0;

  // batches whose read commands are expected, in order
  typedef struct {
    int limb;
    int pass;
    int n;
    int stride;
    int index;
    logic [AW-1:0] rd_base;
  } batch_t;

  batch_t batches[$];
  int batch_reads = 0;
  bit row_seen[MAX_N];

  function automatic logic [63:0] memory_word(input logic [AW-1:0] addr);
    logic [AW-1:0] src_end = SRC_BASE + AW'(8) * AW'(cur_n) * AW'(cur_limbs);
    if (addr >= SRC_BASE && addr < src_end) begin
      longint offset = (addr - SRC_BASE) / 8;
      return core_ref_input(int'(offset / cur_n), int'(offset % cur_n));
    end
    if (addr >= SCR_BASE && addr < SCR_BASE + AW'(8) * AW'(cur_n)) begin
      return {28'd0, scr_mem[(addr-SCR_BASE)/8]};
    end
    fail($sformatf("read outside the source and scratch areas at %h", addr));
    return '0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_cmd_ready <= 1'b0;
      ld_valid <= 1'b0;
    end else begin
      rd_cmd_ready <= ($urandom % 100) >= rd_stall_pct;

      if (rd_cmd_valid && rd_cmd_ready) begin
        read_t entry;
        entry.addr = rd_cmd_addr;
        entry.region = rd_cmd_region;
        entry.word = rd_cmd_word;
        entry.due = (cycles + rd_latency > last_due) ? cycles + rd_latency : last_due;
        last_due = entry.due;
        reads.push_back(entry);
        if (!stop) check_read(rd_cmd_addr, rd_cmd_limb, rd_cmd_phase);
      end

      ld_valid <= 1'b0;
      if (reads.size() != 0 && reads[0].due <= cycles && ($urandom % 100) >= ld_gap_pct) begin
        logic [255:0] beat;
        for (int w = 0; w < 4; w++) begin
          beat[64*w+:64] = memory_word(reads[0].addr + AW'(32 * read_beat + 8 * w));
        end
        ld_valid  <= 1'b1;
        ld_region <= reads[0].region;
        ld_word   <= reads[0].word;
        ld_beat   <= 2'(read_beat);
        ld_data   <= beat;
        if (read_beat == BEATS - 1) begin
          read_beat = 0;
          void'(reads.pop_front());
        end else begin
          read_beat++;
        end
      end
    end
  end

  task automatic check_read(input logic [AW-1:0] addr, input int limb, input int phase);
    batch_t b;
    longint offset;
    int row;
    if (batches.size() == 0) begin
      fail($sformatf("read command at %h without a batch", addr));
      return;
    end
    b = batches[0];
    if (limb != b.limb || phase != b.pass + 1) begin
      fail($sformatf(
           "read command limb %0d phase %0d, batch limb %0d pass %0d",
           limb,
           phase,
           b.limb,
           b.pass + 1
           ));
    end
    offset = longint'(addr - b.rd_base);
    if (addr < b.rd_base || offset % 8 != 0 || (offset / 8) % b.stride != b.index * NUM_LANES ||
        (offset / 8) / b.stride >= b.n) begin
      fail($sformatf(
           "read command at %h is no segment of batch %0d (base %h)", addr, b.index, b.rd_base));
      return;
    end
    row = int'((offset / 8) / b.stride);
    if (row_seen[row]) fail($sformatf("row %0d of batch %0d read twice", row, b.index));
    row_seen[row] = 1;
    batch_reads++;
    if (batch_reads == b.n) begin
      batch_reads = 0;
      for (int r = 0; r < b.n; r++) row_seen[r] = 0;
      void'(batches.pop_front());
    end
  endtask

  // write engine: random ready, every beat stored and checked
  int wr_beat = 0;
  logic [AW-1:0] seg_addr;
  int seg_limb;
  int seg_phase;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ready <= 1'b0;
    end else begin
      wr_ready <= ($urandom % 100) >= wr_stall_pct;
      if (wr_valid && wr_ready) begin
        if (wr_beat == 0) begin
          seg_addr  = wr_addr;
          seg_limb  = wr_limb;
          seg_phase = wr_phase;
        end else if (wr_addr != seg_addr || wr_limb != seg_limb || wr_phase != seg_phase) begin
          fail("write fields changed within a segment");
        end
        if (wr_last != (wr_beat == BEATS - 1)) fail($sformatf("wr_last on beat %0d", wr_beat));
        for (int w = 0; w < 4; w++) begin
          store_word(wr_addr + AW'(32 * wr_beat + 8 * w), wr_data[64*w+:64], wr_limb, wr_phase);
        end
        wr_beat = wr_last ? 0 : wr_beat + 1;
      end
    end
  end

  task automatic store_word(input logic [AW-1:0] addr, input logic [63:0] data, input int limb,
                            input int phase);
    longint offset;
    if (data[63:36] != 0) fail($sformatf("write of %h to %h has upper bits set", data, addr));
    if (job_aborted) return;
    if (phase == 1) begin
      offset = longint'(addr - SCR_BASE) / 8;
      if (addr < SCR_BASE || offset >= cur_n || addr[2:0] != 0) begin
        fail($sformatf("pass-1 write at %h outside the scratch area", addr));
        return;
      end
      if (scr_written[offset]) fail($sformatf("scratch word %0d written twice", offset));
      scr_written[offset] = 1;
      scr_mem[offset] = data[35:0];
      scr_words++;
    end else if (phase == 2) begin
      offset = longint'(addr - DST_BASE) / 8;
      if (addr < DST_BASE || offset >= cur_n * cur_limbs || offset / cur_n != limb) begin
        fail($sformatf("pass-2 write of limb %0d at %h outside its destination", limb, addr));
        return;
      end
      if (dst_written[offset]) fail($sformatf("destination word %0d written twice", offset));
      dst_written[offset] = 1;
      dst_mem[offset] = data[35:0];
      dst_words++;
    end else begin
      fail($sformatf("write with phase %0d", phase));
    end
  endtask

  // setup: tables of limb l into buffer l mod 2 once the core released it
  bit buf_held[2];
  int buf_limb[2];
  int releases = 0;
  int pass2_sent[MAX_LIMBS];

  always @(posedge clk) begin
    if (rst_n && tbl_release) begin
      if (!buf_held[tbl_release_buf]) begin
        fail($sformatf("release of buffer %0d, which the core does not hold", tbl_release_buf));
      end else if (!job_aborted && pass2_sent[buf_limb[tbl_release_buf]] == 0) begin
        fail($sformatf(
             "buffer %0d of limb %0d released before its pass 2",
             tbl_release_buf,
             buf_limb[tbl_release_buf]
             ));
      end
      buf_held[tbl_release_buf] = 0;
      releases++;
    end
  end

  task automatic build_tables();
    for (int limb = 0; limb < cur_limbs; limb++) begin
      int b = limb % 2;
      while (buf_held[b] && !job_aborted) @(posedge clk);
      if (job_aborted) return;
      for (int kind = 0; kind < 4; kind++) begin
        int size = core_ref_table_size(limb, kind);
        for (int index = 0; index < size; index++) begin
          @(posedge clk);
          while (($urandom % 100) < tbl_gap_pct) begin
            tbl_we <= 1'b0;
            @(posedge clk);
          end
          if (job_aborted) begin
            tbl_we <= 1'b0;
            return;
          end
          tbl_we    <= 1'b1;
          tbl_buf   <= 1'(b);
          tbl_kind  <= 2'(kind);
          tbl_index <= 9'(index);
          tbl_data  <= 36'(core_ref_table(limb, kind, index));
        end
      end
      @(posedge clk);
      tbl_we        <= 1'b0;
      tbl_ready     <= 1'b1;
      tbl_ready_buf <= 1'(b);
      buf_held[b] = 1;
      buf_limb[b] = limb;
      @(posedge clk);
      tbl_ready <= 1'b0;
    end
  endtask

  // sequencer
  int lane_cycles = 0;

  always @(posedge clk) if (rst_n && lane_busy) lane_cycles <= lane_cycles + 1;

  // batch commands, presented by one process so that valid has one driver
  typedef struct {
    batch_t shape;
    int inverse;
    int log_n;
    bit last;
    logic [AW-1:0] wr_base;
  } command_t;

  command_t commands  [$];
  command_t presented;

  function automatic void queue_batch(input int limb, input int pass, input int index,
                                      input int count, input int n);
    command_t c;
    c.shape.limb = limb;
    c.shape.pass = pass;
    c.shape.n = n;
    c.shape.stride = cur_n / n;
    c.shape.index = index;
    c.shape.rd_base = pass ? SCR_BASE : SRC_BASE + AW'(8) * AW'(cur_n) * AW'(limb);
    c.inverse = cur_inverse;
    c.log_n = cur_log_n;
    c.last = (index == count - 1);
    c.wr_base = pass ? DST_BASE + AW'(8) * AW'(cur_n) * AW'(limb) : SCR_BASE;
    commands.push_back(c);
  endfunction

  always @(posedge clk) begin
    logic valid_next;
    valid_next = bat_valid;
    if (bat_valid && bat_ready) begin
      valid_next = 1'b0;
      if (presented.shape.pass == 1 && presented.last) pass2_sent[presented.shape.limb] = 1;
    end
    if (stop) valid_next = 1'b0;
    if (rst_n && !valid_next && !stop && commands.size() != 0 && ($urandom % 100) >= bat_gap_pct)
        begin
      presented = commands.pop_front();
      batches.push_back(presented.shape);
      valid_next = 1'b1;
      bat_inverse <= 1'(presented.inverse);
      bat_pass    <= 1'(presented.shape.pass);
      bat_log_n   <= 5'(presented.log_n);
      bat_limb    <= 6'(presented.shape.limb);
      bat_index   <= 8'(presented.shape.index);
      bat_last    <= presented.last;
      bat_rd_base <= presented.shape.rd_base;
      bat_wr_base <= presented.wr_base;
    end
    bat_valid <= valid_next;
  end

  task automatic wait_idle();
    int high = 0;
    int waited = 0;
    while (high < 2 && !job_aborted) begin
      @(negedge clk);
      high = core_idle ? high + 1 : 0;
      waited++;
      if (waited > 4000000) begin
        fail("core_idle never rose");
        $display("TEST FAILED");
        $finish;
      end
    end
  endtask

  task automatic run_job(input int job);
    int n_pass[2];
    int start_cycle;
    int expected_lanes = 0;
    int lanes_before = lane_cycles;

    cur_inverse = job_inverse[job];
    cur_log_n = job_log_n[job];
    cur_limbs = job_limbs[job];
    cur_n = 1 << cur_log_n;
    cur_n1 = 1 << ((cur_log_n + 1) / 2);
    cur_n2 = cur_n / cur_n1;
    n_pass[0] = cur_inverse ? cur_n2 : cur_n1;
    n_pass[1] = cur_inverse ? cur_n1 : cur_n2;
    job_aborted = 0;
    $display("job %0d: %s logN %0d, %0d limbs", job, cur_inverse ? "inverse" : "forward",
             cur_log_n, cur_limbs);
    for (int limb = 0; limb < cur_limbs; limb++) begin
      if (core_ref_limb(
              limb, cur_log_n, cur_inverse, qsel, pattern, seed * 131 + job * 17 + limb
          ) != 0)
        $fatal(1, "reference setup failed");
      pass2_sent[limb] = 0;
    end
    for (int i = 0; i < cur_n * cur_limbs; i++) dst_written[i] = 0;
    dst_words = 0;
    start_cycle = cycles;

    job_done = 0;
    fork
      build_tables();
      begin
        for (int limb = 0; limb < cur_limbs && !job_aborted; limb++) begin
          for (int pass = 0; pass < 2 && !job_aborted; pass++) begin
            int n = n_pass[pass];
            int count = cur_n / (n * NUM_LANES);
            for (int i = 0; i < cur_n; i++) scr_written[i] = pass ? scr_written[i] : 0;
            if (pass == 0) scr_words = 0;
            for (int index = 0; index < count; index++) begin
              queue_batch(limb, pass, index, count, n);
              expected_lanes += (n / 2) * $clog2(n);
            end
            // the next pass 1 is queued once this one is on its way, as the
            // sequencer would
            while ((commands.size() != 0 || bat_valid) && !job_aborted) @(negedge clk);
            if (job_aborted) break;
            if (pass == 0) begin
              wait_idle();
              if (job_aborted) break;
              check_scratch(limb);
            end
          end
        end
        if (!job_aborted) wait_idle();
        job_done = 1;
      end
      // stop at a given cycle of the job, wherever the job is
      begin
        if (job == stop_job) begin
          while (!job_done && cycles - start_cycle < stop_after) @(negedge clk);
          if (!job_done) abort_job();
        end
      end
    join

    if (job_aborted) return;
    check_destination();
    if (lane_cycles - lanes_before != expected_lanes) begin
      fail($sformatf(
           "lane_busy high in %0d cycles, %0d butterfly cycles expected",
           lane_cycles - lanes_before,
           expected_lanes
           ));
    end
    if (buf_held[0] || buf_held[1]) fail("a table buffer is still held after the job");
    $display("job %0d: %0d cycles, %0d a limb, lanes busy %0d", job, cycles - start_cycle,
             (cycles - start_cycle) / cur_limbs, lane_cycles - lanes_before);
    if (max_cycles_per_limb > 0 && (cycles - start_cycle) / cur_limbs > max_cycles_per_limb) begin
      fail($sformatf(
           "%0d cycles a limb, limit %0d", (cycles - start_cycle) / cur_limbs, max_cycles_per_limb
           ));
    end
  endtask

  task automatic abort_job();
    int quiet = 0;
    $display("stop at cycle %0d", cycles);
    job_aborted = 1;
    @(posedge clk);
    stop <= 1'b1;
    // hold stop until the core is idle and every read has returned
    while (quiet < 2) begin
      @(negedge clk);
      quiet = (core_idle && reads.size() == 0 && !ld_valid) ? quiet + 1 : 0;
    end
    @(posedge clk);
    stop <= 1'b0;
    commands.delete();
    batches.delete();
    batch_reads = 0;
    for (int r = 0; r < MAX_N; r++) row_seen[r] = 0;
    buf_held[0] = 0;
    buf_held[1] = 0;
    wr_beat = 0;
    @(posedge clk);
  endtask

  task automatic check_scratch(input int limb);
    int bad = 0;
    if (scr_words != cur_n) fail($sformatf("pass 1 of limb %0d wrote %0d words", limb, scr_words));
    for (int i = 0; i < cur_n; i++) begin
      logic [35:0] expected = 36'(core_ref_scratch(limb, i));
      if (scr_mem[i] !== expected) begin
        if (bad < 5) begin
          fail($sformatf("limb %0d scratch word %0d: %h, expected %h", limb, i, scr_mem[i], expected
               ));
        end
        bad++;
      end
    end
    if (bad != 0) fail($sformatf("limb %0d: %0d scratch words wrong", limb, bad));
  endtask

  task automatic check_destination();
    int bad = 0;
    if (dst_words != cur_n * cur_limbs) fail($sformatf("pass 2 wrote %0d words", dst_words));
    for (int limb = 0; limb < cur_limbs; limb++) begin
      for (int i = 0; i < cur_n; i++) begin
        logic [35:0] expected = 36'(core_ref_output(limb, i));
        if (dst_mem[limb*cur_n+i] !== expected) begin
          if (bad < 5) begin
            fail($sformatf(
                 "limb %0d word %0d: %h, expected %h", limb, i, dst_mem[limb*cur_n+i], expected));
          end
          bad++;
        end
      end
    end
    if (bad != 0) fail($sformatf("%0d destination words wrong", bad));
  endtask

  initial begin
    string plan;
    int log_n_min = 10;
    int log_n_max = LOG_N_MAX;
    int limbs = 2;
    int jobs = 0;
    int direction = 2;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("rd_latency=%d", rd_latency));
    void'($value$plusargs("rd_stall_pct=%d", rd_stall_pct));
    void'($value$plusargs("ld_gap_pct=%d", ld_gap_pct));
    void'($value$plusargs("wr_stall_pct=%d", wr_stall_pct));
    void'($value$plusargs("bat_gap_pct=%d", bat_gap_pct));
    void'($value$plusargs("tbl_gap_pct=%d", tbl_gap_pct));
    void'($value$plusargs("qsel=%d", qsel));
    void'($value$plusargs("pattern=%d", pattern));
    void'($value$plusargs("stop_job=%d", stop_job));
    void'($value$plusargs("stop_after=%d", stop_after));
    void'($value$plusargs("max_cycles_per_limb=%d", max_cycles_per_limb));
    void'($value$plusargs("log_n_min=%d", log_n_min));
    void'($value$plusargs("log_n_max=%d", log_n_max));
    void'($value$plusargs("limbs=%d", limbs));
    void'($value$plusargs("direction=%d", direction));

    if ($value$plusargs("plan=%s", plan)) begin
      parse_plan(plan);
    end else begin
      // every logN in range, each in the requested directions
      for (int log_n = log_n_min; log_n <= log_n_max; log_n++) begin
        for (int inverse = 0; inverse < 2; inverse++) begin
          if (direction == 2 || direction == inverse) begin
            job_inverse.push_back(inverse);
            job_log_n.push_back(log_n);
            job_limbs.push_back(limbs);
          end
        end
      end
    end

    if (core_ref_selftest() != 0) fail("reference self-test");

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    foreach (job_log_n[job]) begin
      if (job_log_n[job] < 10 || job_log_n[job] > LOG_N_MAX || job_limbs[job] < 1 ||
          job_limbs[job] > MAX_LIMBS)
        $fatal(1, "job %0d out of range", job);
      run_job(job);
    end

    repeat (20) @(posedge clk);
    if (!core_idle) fail("core not idle at the end");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
