// Journal-side rebuild bench: a writer model builds each journal, cuts the power and predicts the replay.
module tb_rebuild;
  import mm_pkg::*;
  import tb_rebuild_ref_pkg::*;

  localparam int unsigned BOUNDARY = 512;

  logic clk;
  logic rst_n;

  logic [MM_DRAM_ADDR_W-1:0] journal_base;
  logic [MM_JOURNAL_SIZE_W-1:0] journal_size;
  logic start;
  logic busy;
  logic done;
  rebuild_result_t result;
  logic replay_valid;
  logic replay_ready;
  rebuild_event_t replay_event;
  logic replay_root;
  ppa_t replay_image;
  // The writer of this bench lists superblocks in part 0, so no image is named
  // verilator lint_off UNUSEDSIGNAL
  pblock_t [MM_IMAGE_TABLE_SLOTS-1:0] replay_table_block;
  // verilator lint_on UNUSEDSIGNAL
  rebuild_head_t head;
  logic scan_valid;
  logic scan_ready;
  sb_t scan_sb;
  logic rebuild_dram_ar_valid;
  logic rebuild_dram_ar_ready;
  dram_a_t rebuild_dram_ar;
  logic dram_rebuild_r_valid;
  dram_r_t dram_rebuild_r;

  // SETTINGS
  string test;
  int unsigned seed;
  int unsigned journals;
  int unsigned size_fixed;
  bit size_random;
  longint unsigned records_min;
  longint unsigned records_max;
  int unsigned ready_percent;
  int unsigned ar_ready_percent;
  int unsigned r_gap_percent;
  int unsigned r_latency;
  bit head_near_zero;
  int head_slot;  // slot of the last record written, or -1
  int unsigned min_roots;
  int unsigned min_wrapped;
  int unsigned min_errors;
  int unsigned min_torn;
  int unsigned min_empty;
  int unsigned min_old_broken;
  int unsigned min_damaged;  // journals with a damaged root between the kept root and the head
  int unsigned min_no_start;
  int unsigned min_kind;  // journals that pass a root of each kind of damage asked for

  journal_writer writer;
  int unsigned slots;

  // COUNTS
  int unsigned errors = 0;
  int unsigned events_checked = 0;
  int unsigned scans_checked = 0;
  int unsigned numbers_checked = 0;  // heads that carried a checkpoint number above 0
  longint unsigned now = 0;

  // DRAM MODEL
  logic [MM_DRAM_DATA_W-1:0] memory[longint unsigned];
  dram_a_t read_queue[$];
  longint unsigned read_time[$];
  int unsigned beat_in_burst = 0;

  mm_rebuild_journal u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .journal_base         (journal_base),
      .journal_size         (journal_size),
      .start                (start),
      .busy                 (busy),
      .done                 (done),
      .result               (result),
      .replay_valid         (replay_valid),
      .replay_ready         (replay_ready),
      .replay_event         (replay_event),
      .replay_root          (replay_root),
      .replay_image         (replay_image),
      .replay_table_block   (replay_table_block),
      .head                 (head),
      .scan_valid           (scan_valid),
      .scan_ready           (scan_ready),
      .scan_sb              (scan_sb),
      .rebuild_dram_ar_valid(rebuild_dram_ar_valid),
      .rebuild_dram_ar_ready(rebuild_dram_ar_ready),
      .rebuild_dram_ar      (rebuild_dram_ar),
      .dram_rebuild_r_valid (dram_rebuild_r_valid),
      .dram_rebuild_r       (dram_rebuild_r)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic void fail(string message);
    $error("%s", message);
    errors++;
  endfunction

  function automatic void load_memory();
    memory.delete();
    for (int unsigned index = 0; index < slots / 2; index++) begin
      memory[JOURNAL_BASE+index*32] = writer.beat(index);
    end
  endfunction

  // DRAM READS
  always @(posedge clk) begin
    if (rst_n) begin
      now++;
      if (rebuild_dram_ar_valid && rebuild_dram_ar_ready) begin
        longint unsigned first;
        longint unsigned last;
        first = rebuild_dram_ar.addr;
        last  = first + (longint'(rebuild_dram_ar.len) + 1) * 32 - 1;
        if (first % 32 != 0) fail($sformatf("read address 0x%0h not beat aligned", first));
        if (first / BOUNDARY != last / BOUNDARY) begin
          fail($sformatf(
               "burst at 0x%0h of %0d beats crosses 512 bytes", first, rebuild_dram_ar.len + 1));
        end
        if (first < JOURNAL_BASE || last >= JOURNAL_BASE + journal_size) begin
          fail($sformatf("burst at 0x%0h leaves the journal", first));
        end
        if ($test$plusargs("trace"))
          $display("%0d AR 0x%0h len %0d", now, first, rebuild_dram_ar.len);
        read_queue.push_back(rebuild_dram_ar);
        read_time.push_back(now + r_latency + $urandom % 8);
      end
    end
  end

  always @(posedge clk) begin
    rebuild_dram_ar_ready <= ($urandom % 100) < ar_ready_percent;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dram_rebuild_r_valid <= 1'b0;
      dram_rebuild_r <= '0;
      beat_in_burst = 0;
    end else begin
      dram_rebuild_r_valid <= 1'b0;
      if (read_queue.size() > 0 && read_time[0] <= now && ($urandom % 100) >= r_gap_percent) begin
        longint unsigned address;
        address = read_queue[0].addr + beat_in_burst * 32;
        dram_rebuild_r_valid <= 1'b1;
        dram_rebuild_r.id <= read_queue[0].id;
        dram_rebuild_r.resp <= 2'b00;
        dram_rebuild_r.data <= memory.exists(address) ? memory[address] : {8{32'hDEAD_BEEF}};
        dram_rebuild_r.last <= beat_in_burst == int'(read_queue[0].len);
        if (beat_in_burst == int'(read_queue[0].len)) begin
          beat_in_burst = 0;
          void'(read_queue.pop_front());
          void'(read_time.pop_front());
        end else begin
          beat_in_burst++;
        end
      end
    end
  end

  // OUTPUT CHECKS
  always @(posedge clk) begin
    replay_ready <= ($urandom % 100) < ready_percent;
    scan_ready   <= ($urandom % 100) < ready_percent;
  end

  always @(posedge clk) begin
    if (rst_n && replay_valid && replay_ready) begin
      if (writer.expect_events.size() == 0) begin
        fail($sformatf("unexpected event kind %0d seq %0d", replay_event.kind, replay_event.seq));
      end else begin
        rebuild_event_t expected;
        expected = writer.expect_events.pop_front();
        if (replay_event !== expected) begin
          fail($sformatf(
               "event kind %0d seq %0d payload %h, expected kind %0d seq %0d payload %h",
               replay_event.kind,
               replay_event.seq,
               replay_event.payload,
               expected.kind,
               expected.seq,
               expected.payload
               ));
        end
        if (replay_root !== writer.expect_result.root) begin
          fail($sformatf(
               "event seq %0d: replay root %0d, expected %0d",
               replay_event.seq,
               replay_root,
               writer.expect_result.root
               ));
        end
        events_checked++;
      end
    end
    if (rst_n && scan_valid && scan_ready) begin
      if (writer.expect_scans.size() == 0) begin
        fail($sformatf("unexpected superblock %0d on the scan list", scan_sb));
      end else begin
        int unsigned expected;
        expected = writer.expect_scans.pop_front();
        if (int'(scan_sb) != expected) begin
          fail($sformatf("scan list gave superblock %0d, expected %0d", scan_sb, expected));
        end
        scans_checked++;
      end
    end
  end

  // ONE JOURNAL
  task automatic run_journal(int unsigned index);
    longint unsigned total;
    longint unsigned limit;
    slots = size_random ? (2048 + 32 * ($urandom % 193)) / 16 : size_fixed / 16;
    journal_size = MM_JOURNAL_SIZE_W'(slots * 16);
    writer.reset(slots);

    total = records_min + ((records_max > records_min) ?
        (longint'($urandom) % (records_max - records_min + 1)) : 0);
    if (writer.no_root && total > slots - IN_FLIGHT - 2) total = slots - IN_FLIGHT - 2;
    if (head_near_zero && total >= slots) total = total - total % slots + $urandom % IN_FLIGHT;
    if (head_slot >= 0) total = (total / slots + 1) * slots + longint'(head_slot) + 1;
    writer.write_journal(total);
    writer.cut_and_predict();
    load_memory();

    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    @(posedge clk);
    if (!busy || done) fail($sformatf("journal %0d: start not taken", index));
    limit = now + 24 * longint'(slots) + 20000;
    while (!done && now < limit) @(posedge clk);
    if (!done) begin
      fail($sformatf("journal %0d: no done after %0d cycles", index, 24 * slots + 20000));
    end
    repeat (4) @(posedge clk);
    if ($test$plusargs("trace")) begin
      $display("design: head %0d slot %0d, run from %0d slot %0d, root %0d start %0d last %0d",
               u_dut.head_seq_q, u_dut.head_slot_q, u_dut.chain_first_seq_q,
               u_dut.chain_first_slot_q, u_dut.root_found_q, u_dut.root_start_q,
               u_dut.root_last_seq_q);
    end
    if (busy) fail($sformatf("journal %0d: busy after done", index));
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
    // The journal side leaves the image fields of the head to mm_rebuild
    if (!writer.expect_result.error && (head.slot !== writer.expect_head.slot ||
        head.seq !== writer.expect_head.seq || head.tail !== writer.expect_head.tail ||
        head.number !== writer.expect_head.number || head.image_valid !== 1'b0)) begin
      fail($sformatf(
           "journal %0d: head slot %0d seq %0d tail %0d number %0d, expected %0d %0d %0d %0d",
           index,
           head.slot,
           head.seq,
           head.tail,
           head.number,
           writer.expect_head.slot,
           writer.expect_head.seq,
           writer.expect_head.tail,
           writer.expect_head.number
           ));
    end
    if (!writer.expect_result.error && writer.expect_head.number != 0) numbers_checked++;
    if (writer.expect_events.size() != 0) begin
      fail($sformatf("journal %0d: %0d events never sent", index, writer.expect_events.size()));
    end
    if (writer.expect_scans.size() != 0) begin
      fail($sformatf("journal %0d: %0d superblocks never listed", index, writer.expect_scans.size()
           ));
    end
    $display("journal %0d: %0d slots, %0d records, head %0d, root %0d, empty %0d, error %0d",
             index, slots, writer.written, writer.expect_result.head, writer.expect_result.root,
             writer.expect_result.empty, writer.expect_result.error);
  endtask

  // TEST
  initial begin
    writer = new();
    if (!$value$plusargs("test=%s", test)) test = "unnamed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("journals=%d", journals)) journals = 10;
    if (!$value$plusargs("size=%d", size_fixed)) size_fixed = 4096;
    size_random = $test$plusargs("random_size");
    if (!$value$plusargs("records_min=%d", records_min)) records_min = 0;
    if (!$value$plusargs("records_max=%d", records_max)) records_max = 2000;
    if (!$value$plusargs("land=%d", writer.land_percent)) writer.land_percent = 70;
    if (!$value$plusargs("torn=%d", writer.torn_percent)) writer.torn_percent = 30;
    if (!$value$plusargs("inflight=%d", writer.inflight_max)) writer.inflight_max = IN_FLIGHT;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 100;
    if (!$value$plusargs("ar_ready=%d", ar_ready_percent)) ar_ready_percent = 100;
    if (!$value$plusargs("r_gap=%d", r_gap_percent)) r_gap_percent = 0;
    if (!$value$plusargs("r_latency=%d", r_latency)) r_latency = 40;
    if (!$value$plusargs("min_roots=%d", min_roots)) min_roots = 0;
    if (!$value$plusargs("min_wrapped=%d", min_wrapped)) min_wrapped = 0;
    if (!$value$plusargs("min_errors=%d", min_errors)) min_errors = 0;
    if (!$value$plusargs("min_torn=%d", min_torn)) min_torn = 0;
    if (!$value$plusargs("min_empty=%d", min_empty)) min_empty = 0;
    if (!$value$plusargs("min_old_broken=%d", min_old_broken)) min_old_broken = 0;
    if (!$value$plusargs("min_damaged=%d", min_damaged)) min_damaged = 0;
    if (!$value$plusargs("min_no_start=%d", min_no_start)) min_no_start = 0;
    if (!$value$plusargs("min_kind=%d", min_kind)) min_kind = 0;
    writer.no_root = $test$plusargs("no_root");
    head_near_zero = $test$plusargs("head_near_zero");
    if (!$value$plusargs("head_slot=%d", head_slot)) head_slot = -1;
    writer.broken_old = $test$plusargs("broken_old");
    writer.broken_run = $test$plusargs("broken_run");
    writer.broken_seq = $test$plusargs("broken_seq");
    if (writer.inflight_max > IN_FLIGHT) writer.inflight_max = IN_FLIGHT;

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
    if (writer.root_fault_percent > 0 && writer.root_faults.size() == 0) begin
      $fatal(1, "+root_fault needs at least one kind of damage");
    end
    process::self().srandom(seed);
    void'($urandom(seed));

    journal_base = MM_DRAM_ADDR_W'(JOURNAL_BASE);
    journal_size = MM_JOURNAL_SIZE_W'(size_fixed);
    start = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // A journal size of zero must be refused with the error bit and nothing read.
    if ($test$plusargs("zero_size")) begin
      rebuild_result_t refused;
      refused = '0;
      refused.error = 1'b1;
      journal_size = '0;
      @(posedge clk);
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      repeat (20) @(posedge clk);
      if (!done || busy || result !== refused) fail("a journal of no slots was not refused");
      if (read_queue.size() != 0) fail("a journal of no slots was read");
    end

    for (int unsigned index = 0; index < journals; index++) begin
      run_journal(index);
    end

    if (writer.roots_seen < min_roots)
      fail($sformatf("%0d journals had a root", writer.roots_seen));
    if (writer.wrapped_seen < min_wrapped)
      fail($sformatf("%0d journals had wrapped", writer.wrapped_seen));
    if (writer.errors_seen < min_errors) fail($sformatf("%0d broken journals", writer.errors_seen));
    if (writer.torn_seen < min_torn) fail($sformatf("%0d torn slots", writer.torn_seen));
    if (writer.empty_seen < min_empty) fail($sformatf("%0d empty journals", writer.empty_seen));
    if (writer.old_broken_seen < min_old_broken) begin
      fail($sformatf("%0d journals broken before the replay", writer.old_broken_seen));
    end
    if (writer.damaged_passed < min_damaged) begin
      fail($sformatf("%0d journals had a damaged root after the kept one", writer.damaged_passed));
    end
    foreach (writer.root_faults[index]) begin
      root_fault_e kind;
      int unsigned count;
      kind  = writer.root_faults[index];
      count = writer.kind_passed.exists(kind) ? writer.kind_passed[kind] : 0;
      if (kind != ROOT_NO_START && count < min_kind) begin
        fail($sformatf("%0d journals passed a root damaged as %s", count, kind.name()));
      end
    end
    if (writer.no_start_seen < min_no_start) begin
      fail($sformatf("%0d journals ended on a root without its start record", writer.no_start_seen
           ));
    end
    if (events_checked == 0 && !writer.no_root && records_max > 0) fail("no event was checked");
    if (writer.roots_seen > 0 && numbers_checked == 0) fail("no head carried a checkpoint number");
    $display("%s: %0d events and %0d superblocks checked, %0d roots, %0d wrapped, %0d torn slots,",
             test, events_checked, scans_checked, writer.roots_seen, writer.wrapped_seen,
             writer.torn_seen);
    $display("%0d heads with a checkpoint number", numbers_checked);
    $display("%0d empty journals, %0d broken in the replay and %0d before it", writer.empty_seen,
             writer.errors_seen, writer.old_broken_seen);
    if (writer.root_fault_percent > 0) begin
      $display("%0d damaged roots written, %0d journals passed one, %0d ended on one without start",
               writer.damaged_written, writer.damaged_passed, writer.no_start_seen);
      foreach (writer.kind_passed[kind])
      $display("%0d passed %s", writer.kind_passed[kind], kind.name());
    end
    if (errors == 0 && u_dut.u_chk.failures == 0 && u_dut.u_read.u_chk.failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors + u_dut.u_chk.failures + u_dut.u_read.u_chk.failures);
    end
    $finish;
  end

endmodule
