// Rebuild-sequence bench: random journals replayed into DRAM and checked against a model.
module tb_rebuild_seq;
  import mm_pkg::*;
  import tb_rebuild_ref_pkg::*;

  localparam int unsigned CHANNELS = 4;
  localparam int unsigned WAYS = 2;
  localparam int unsigned PLANES = 2;
  localparam int unsigned SUPERBLOCKS = 64;
  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned ENTRIES_PER_SB = DIES * PLANES;
  localparam int unsigned MAP_PAGES = 512;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic start;
  logic busy;
  logic done;
  logic rebuild_busy;
  rebuild_result_t result;
  logic ar_valid;
  logic ar_ready;
  dram_a_t ar;
  logic r_valid;
  dram_r_t r;
  logic aw_valid;
  logic aw_ready;
  dram_a_t aw;
  logic w_valid;
  logic w_ready;
  dram_w_t w;
  logic b_valid;
  dram_b_t b;
  logic sched_read_valid;
  flash_read_t sched_read;
  logic xlt_req_valid;
  xlt_req_t xlt_req;
  logic gtd_format;
  logic gtd_format_done;
  logic blk_format;
  logic blk_format_done;
  logic sb_read_valid;
  sb_t sb_read;
  rebuild_sb_t sb_state;

  // SETTINGS
  string test;
  int unsigned seed;
  int unsigned journals;
  int unsigned size_fixed;
  bit size_random;
  longint unsigned records_min;
  longint unsigned records_max;
  int unsigned format_latency;
  int unsigned min_roots;
  int unsigned min_formats;
  int unsigned min_errors;
  int unsigned min_damaged;

  // MODELS
  journal_writer writer;
  apply_model reference;
  int unsigned slots;
  bit expect_format;

  // COUNTS
  int unsigned errors = 0;
  int unsigned roots_seen = 0;
  int unsigned formats_seen = 0;
  int unsigned errors_seen = 0;
  longint unsigned events_applied = 0;
  longint unsigned lines_checked = 0;
  int unsigned gtd_formats = 0;
  int unsigned blk_formats = 0;

  mm_rebuild #(
      .CHANNELS   (CHANNELS),
      .WAYS       (WAYS),
      .PLANES     (PLANES),
      .SUPERBLOCKS(SUPERBLOCKS)
  ) u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .cfg                          (cfg),
      .rebuild_base                 (MM_DRAM_ADDR_W'(REBUILD_BASE)),
      .csr_rebuild_start            (start),
      .rebuild_csr_busy             (busy),
      .rebuild_csr_done             (done),
      .rebuild_csr_result           (result),
      .rebuild_busy                 (rebuild_busy),
      .rebuild_dram_ar_valid        (ar_valid),
      .rebuild_dram_ar_ready        (ar_ready),
      .rebuild_dram_ar              (ar),
      .dram_rebuild_r_valid         (r_valid),
      .dram_rebuild_r               (r),
      .rebuild_dram_aw_valid        (aw_valid),
      .rebuild_dram_aw_ready        (aw_ready),
      .rebuild_dram_aw              (aw),
      .rebuild_dram_w_valid         (w_valid),
      .rebuild_dram_w_ready         (w_ready),
      .rebuild_dram_w               (w),
      .dram_rebuild_b_valid         (b_valid),
      .dram_rebuild_b               (b),
      .rebuild_sched_read_valid     (sched_read_valid),
      .rebuild_sched_read_ready     (1'b1),
      .rebuild_sched_read           (sched_read),
      .sched_rebuild_read_done_valid(1'b0),
      .sched_rebuild_read_done      ('0),
      .rebuild_xlt_req_valid        (xlt_req_valid),
      .rebuild_xlt_req_ready        (1'b1),
      .rebuild_xlt_req              (xlt_req),
      .xlt_rebuild_rsp_valid        (1'b0),
      .xlt_rebuild_rsp              ('0),
      .rebuild_gtd_format           (gtd_format),
      .gtd_rebuild_format_done      (gtd_format_done),
      .rebuild_blk_format           (blk_format),
      .blk_rebuild_format_done      (blk_format_done),
      .blk_rebuild_sb_read_valid    (sb_read_valid),
      .blk_rebuild_sb_read          (sb_read),
      .rebuild_blk_sb_state         (sb_state)
  );

  tb_rebuild_dram u_dram (
      .clk     (clk),
      .rst_n   (rst_n),
      .ar_valid(ar_valid),
      .ar_ready(ar_ready),
      .ar      (ar),
      .r_valid (r_valid),
      .r       (r),
      .aw_valid(aw_valid),
      .aw_ready(aw_ready),
      .aw      (aw),
      .w_valid (w_valid),
      .w_ready (w_ready),
      .w       (w),
      .b_valid (b_valid),
      .b       (b)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic void fail(string message);
    $error("%s", message);
    errors++;
  endfunction

  // Stands in for the loaded image: random directory entries, and block-table entries with one
  // erase count per superblock.
  function automatic void fill_image();
    for (int unsigned page = 0; page < MAP_PAGES; page++) begin
      reference.write(DIR_BASE + page * 4, 4, 128'({1'b0, 31'($urandom)}));
    end
    reference.fill_block_table(SUPERBLOCKS);
  endfunction

  // FORMATS
  // The formats land when they are answered, so an event applied before then is overwritten
  // and shows up in the check.
  task automatic answer_format(bit gtd);
    repeat (format_latency + $urandom % (format_latency + 1)) @(posedge clk);
    if (gtd) begin
      for (int unsigned page = 0; page < MAP_PAGES; page += 8) begin
        u_dram.poke(DIR_BASE + page * 4, {8{32'h7FFF_FFFF}});
      end
      gtd_format_done <= 1'b1;
    end else begin
      for (int unsigned sb = 0; sb < SUPERBLOCKS; sb++) begin
        for (int unsigned entry = 0; entry < ENTRIES_PER_SB; entry += 4) begin
          logic [63:0] formatted = make_entry(sb, NO_SPARE, 0, 0, 0, 0);
          u_dram.poke(BLK_BASE + (sb * ENTRIES_PER_SB + entry) * 8, {4{formatted}});
        end
      end
      blk_format_done <= 1'b1;
    end
    @(posedge clk);
    if (gtd) gtd_format_done <= 1'b0;
    else blk_format_done <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && gtd_format) begin
      gtd_formats++;
      fork
        answer_format(1);
      join_none
    end
    if (rst_n && blk_format) begin
      blk_formats++;
      fork
        answer_format(0);
      join_none
    end
    if (rst_n && (sched_read_valid || xlt_req_valid))
      fail("token read or swap from a step not built");
  end

  // ONE JOURNAL
  task automatic run_journal(int unsigned index);
    longint unsigned total;
    longint unsigned limit;
    slots = size_random ? (2048 + 32 * ($urandom % 193)) / 16 : size_fixed / 16;
    cfg.journal_size = MM_JOURNAL_SIZE_W'(slots * 16);
    writer.reset(slots);
    total = records_min + ((records_max > records_min) ?
        (longint'($urandom) % (records_max - records_min + 1)) : 0);
    if (writer.no_root && total > slots - IN_FLIGHT - 2) total = slots - IN_FLIGHT - 2;
    writer.write_journal(total);
    writer.cut_and_predict();
    expect_format = !writer.expect_result.root && !writer.expect_result.error;

    // Memory before the rebuild: the journal after the cut, and an image of the tables
    u_dram.memory.delete();
    reference.clear();
    fill_image();
    foreach (reference.lines[address]) u_dram.poke(address, reference.lines[address]);
    for (int unsigned index = 0; index < slots / 2; index++) begin
      u_dram.poke(JOURNAL_BASE + index * 32, writer.beat(index));
    end
    if (expect_format) reference.format(MAP_PAGES);
    foreach (writer.expect_events[index]) reference.apply(writer.expect_events[index]);
    foreach (writer.expect_scans[index]) reference.states[writer.expect_scans[index]].scan = 1'b1;
    gtd_formats = 0;
    blk_formats = 0;

    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    @(posedge clk);
    if (!busy || !rebuild_busy) fail($sformatf("journal %0d: start not taken", index));
    limit = u_dram.now + 40 * longint'(slots) + 40 * writer.expect_events.size() + 40000;
    while (busy && u_dram.now < limit) begin
      @(posedge clk);
      if (busy != rebuild_busy) fail("the two busy outputs differ");
    end
    if (busy) fail($sformatf("journal %0d: still busy after %0d cycles", index, limit));
    if (!done) fail($sformatf("journal %0d: not done", index));
    if (!u_dram.quiet()) fail($sformatf("journal %0d: DRAM traffic after done", index));
    repeat (2) @(posedge clk);

    if (result !== writer.expect_result) begin
      fail($sformatf(
           "journal %0d: result root %0d empty %0d error %0d head %0d, expected %0d %0d %0d %0d",
           index,
           result.root,
           result.empty,
           result.error,
           result.head,
           writer.expect_result.root,
           writer.expect_result.empty,
           writer.expect_result.error,
           writer.expect_result.head
           ));
    end
    if (gtd_formats != 32'(expect_format) || blk_formats != 32'(expect_format)) begin
      fail($sformatf(
           "journal %0d: %0d directory and %0d block-table formats, expected %0d",
           index,
           gtd_formats,
           blk_formats,
           expect_format
           ));
    end

    foreach (reference.lines[address]) begin
      if (u_dram.peek(address) !== reference.lines[address]) begin
        fail($sformatf(
             "journal %0d: line 0x%0h is %h, expected %h",
             index,
             address,
             u_dram.peek(
                 address
             ),
             reference.lines[address]
             ));
      end
      lines_checked++;
    end
    foreach (u_dram.memory[address]) begin
      if (!reference.lines.exists(
              address
          ) && (address < JOURNAL_BASE || address >= JOURNAL_BASE + slots * 16)) begin
        fail($sformatf("journal %0d: write to 0x%0h", index, address));
      end
    end

    for (int unsigned sb = 0; sb < SUPERBLOCKS; sb++) begin
      sb_read_valid <= 1'b1;
      sb_read <= sb_t'(sb);
      @(posedge clk);
      #1;
      if (sb_state !== reference.states[sb]) begin
        fail($sformatf(
             "journal %0d: superblock %0d state %0d stream %0d scan %0d, expected %0d %0d %0d",
             index,
             sb,
             sb_state.state,
             sb_state.stream,
             sb_state.scan,
             reference.states[sb].state,
             reference.states[sb].stream,
             reference.states[sb].scan
             ));
      end
    end
    sb_read_valid <= 1'b0;

    events_applied += writer.expect_events.size();
    if (writer.expect_result.root) roots_seen++;
    if (expect_format) formats_seen++;
    if (writer.expect_result.error) errors_seen++;
    $display("journal %0d: %0d slots, %0d written, %0d replayed, %0d trims, flags %0d%0d%0d",
             index, slots, writer.written, writer.expect_events.size(), reference.trims.size(),
             writer.expect_result.root, writer.expect_result.empty, writer.expect_result.error);
  endtask

  // TEST
  initial begin
    writer = new();
    writer.superblocks = SUPERBLOCKS;
    writer.bounded = 1'b1;
    writer.dies = DIES;
    writer.planes = PLANES;
    writer.map_pages = MAP_PAGES;
    writer.broken_before_head = 1'b1;
    reference = new(DIES, PLANES, SUPERBLOCKS);
    if (!$value$plusargs("test=%s", test)) test = "unnamed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("journals=%d", journals)) journals = 10;
    if (!$value$plusargs("size=%d", size_fixed)) size_fixed = 4096;
    size_random = $test$plusargs("random_size");
    if (!$value$plusargs("records_min=%d", records_min)) records_min = 0;
    if (!$value$plusargs("records_max=%d", records_max)) records_max = 2000;
    if (!$value$plusargs("land=%d", writer.land_percent)) writer.land_percent = 70;
    if (!$value$plusargs("torn=%d", writer.torn_percent)) writer.torn_percent = 30;
    if (!$value$plusargs("format_latency=%d", format_latency)) format_latency = 200;
    if (!$value$plusargs("min_roots=%d", min_roots)) min_roots = 0;
    if (!$value$plusargs("min_formats=%d", min_formats)) min_formats = 0;
    if (!$value$plusargs("min_errors=%d", min_errors)) min_errors = 0;
    if (!$value$plusargs("min_damaged=%d", min_damaged)) min_damaged = 0;
    if (!$value$plusargs("ar_ready=%d", u_dram.ar_ready_percent)) u_dram.ar_ready_percent = 100;
    if (!$value$plusargs("aw_ready=%d", u_dram.aw_ready_percent)) u_dram.aw_ready_percent = 100;
    if (!$value$plusargs("w_ready=%d", u_dram.w_ready_percent)) u_dram.w_ready_percent = 100;
    if (!$value$plusargs("r_gap=%d", u_dram.r_gap_percent)) u_dram.r_gap_percent = 0;
    if (!$value$plusargs("read_latency=%d", u_dram.read_latency)) u_dram.read_latency = 40;
    if (!$value$plusargs("write_latency=%d", u_dram.write_latency)) u_dram.write_latency = 40;
    writer.no_root = $test$plusargs("no_root");
    writer.broken_run = $test$plusargs("broken_run");

    // Damaged roots
    if (!$value$plusargs("root_fault=%d", writer.root_fault_percent)) writer.root_fault_percent = 0;
    if (!$value$plusargs("root_part_max=%d", writer.root_part_max)) begin
      writer.root_part_max = MM_JOURNAL_ROOT_SBS;
    end
    if ($test$plusargs("fault_gap")) writer.root_faults.push_back(ROOT_GAP);
    if ($test$plusargs("fault_mixed_start")) writer.root_faults.push_back(ROOT_MIXED_START);
    if ($test$plusargs("fault_repeat")) writer.root_faults.push_back(ROOT_REPEAT);
    if ($test$plusargs("fault_no_start")) writer.root_faults.push_back(ROOT_NO_START);
    writer.damage_first = $test$plusargs("damage_first");
    process::self().srandom(seed);
    void'($urandom(seed));

    cfg = '0;
    cfg.journal_base = MM_DRAM_ADDR_W'(JOURNAL_BASE);
    cfg.dir_base = MM_DRAM_ADDR_W'(DIR_BASE);
    cfg.blk_base = MM_DRAM_ADDR_W'(BLK_BASE);
    cfg.journal_size = MM_JOURNAL_SIZE_W'(size_fixed);
    start = 1'b0;
    gtd_format_done = 1'b0;
    blk_format_done = 1'b0;
    sb_read_valid = 1'b0;
    sb_read = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // A start while commands are enabled is ignored.
    cfg.enable = 1'b1;
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    repeat (20) @(posedge clk);
    if (busy || rebuild_busy || done || u_dram.reads != 0)
      fail("a start with enable set was taken");
    cfg.enable = 1'b0;

    for (int unsigned index = 0; index < journals; index++) run_journal(index);

    if (roots_seen < min_roots) fail($sformatf("%0d journals had a root", roots_seen));
    if (formats_seen < min_formats)
      fail($sformatf("%0d journals needed the formats", formats_seen));
    if (errors_seen < min_errors) fail($sformatf("%0d broken journals", errors_seen));
    if (writer.damaged_passed + writer.no_start_seen < min_damaged) begin
      fail($sformatf(
           "%0d journals passed a damaged root", writer.damaged_passed + writer.no_start_seen));
    end
    if (events_applied == 0 && !writer.broken_run) fail("no event was replayed");
    $display("%s: %0d events replayed, %0d lines checked, %0d roots, %0d formats, %0d broken",
             test, events_applied, lines_checked, roots_seen, formats_seen, errors_seen);
    if (errors == 0 && u_dram.errors == 0 && u_dut.u_journal.u_chk.failures == 0 &&
        u_dut.u_journal.u_read.u_chk.failures == 0 && u_dut.u_apply.u_chk.failures == 0 &&
        u_dut.u_chk.failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors + u_dram.errors + u_dut.u_apply.u_chk.failures);
    end
    $finish;
  end

endmodule
