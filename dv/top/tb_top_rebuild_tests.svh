// REBUILD TESTS
localparam logic [11:0] REBUILD_REGISTER = 12'h09C;
localparam logic [11:0] REBUILD_RESULT_REGISTER = 12'h0A0;
localparam logic [11:0] REBUILD_BASE_REGISTER = 12'h0A4;
localparam longint unsigned REBUILD_REGION = 64'h00_B900_0000;
localparam int unsigned STATUS_BIT_READY = 3;
localparam int unsigned STATUS_BIT_REBUILD_BUSY = 4;
localparam int unsigned STATUS_BIT_REBUILD_DONE = 5;
localparam logic [31:0] DIR_FORMATTED = 32'h7FFF_FFFF;

// Rebuild runs and busy cycles seen at the unit
int unsigned rebuild_runs;
longint unsigned rebuild_busy_cycles;
bit rebuild_busy_q;

always @(posedge clk) begin
  rebuild_busy_q <= rst_n && u_dut.rebuild_busy;
  if (rst_n && u_dut.rebuild_busy) begin
    rebuild_busy_cycles++;
    if (!rebuild_busy_q) rebuild_runs++;
  end
end

// Commands accepted while the rebuild runs
longint unsigned accepted_while_rebuilding;

always @(posedge clk) begin
  if (rst_n && u_dut.rebuild_busy && s_cmd_tvalid && s_cmd_tready) accepted_while_rebuilding++;
end

// POWER CUT
// Keeps the flash, the write-buffer ring and the journal region, and holds the block in reset
task automatic cut_power(output longint unsigned cut);
  longint unsigned keep_base [$];
  longint unsigned keep_limit[$];
  @(negedge clk);
  cut = cycle;
  traffic_stop = 1;
  u_front.keep_on_reset = 1;
  u_flash.power_cut();
  keep_base  = {WB_BASE, JOURNAL_BASE};
  keep_limit = {WB_BASE + longint'(wb_slots_setting) * 4096, JOURNAL_BASE + jw_slots * 16};
  dram_power_cut(keep_base, keep_limit);
  rst_n = 1'b0;
  repeat (50) @(posedge clk);
  while (traffic_running) @(posedge clk);
endtask

// START-UP WITH A REBUILD
// The software sequence after a cut: settings and region bases, the bad-block table, REBUILD.start,
// a poll of STATUS bit 5, then REBUILD_RESULT. CTRL.enable is left to the caller.
task automatic rebuild_start_up(output logic [31:0] result);
  logic [31:0] value;
  longint unsigned started;
  int unsigned runs_before;
  u_front.set_ring(wb_slots_setting);
  u_front.cold_pages = cold_pages_setting;
  apb_write_base(REG_CACHE_BASE, CACHE_BASE);
  apb_write_base(REG_DIR_BASE, DIR_BASE);
  apb_write_base(REG_BLK_BASE, BLK_BASE);
  apb_write_base(REG_SUMMARY_BASE, SUMMARY_BASE);
  apb_write_base(REG_GC_BASE, GC_BASE);
  apb_write_base(REG_JOURNAL_BASE, JOURNAL_BASE);
  apb_write_base(REG_WB_BASE, WB_BASE);
  apb_write_base(REBUILD_BASE_REGISTER, REBUILD_REGION);
  apb_write(REG_WB_SLOTS, wb_slots_setting);
  apb_write(REG_COLD_PAGES, cold_pages_setting);
  apb_write(REG_PAD_TIMEOUT, pad_timeout_setting);
  apb_write(REG_DIRTY_WAYS, dirty_ways_setting);
  apb_write(REG_FREE_LOW, free_low_setting);
  apb_write(REG_FREE_CRITICAL, free_critical_setting);
  apb_write(REG_DIE_CAP, die_cap_setting);
  if (wear_threshold_setting >= 0) apb_write(REG_WEAR_THRESHOLD, wear_threshold_setting);
  if (cache_limit_setting >= 0) apb_write(REG_CACHE_LIMIT, cache_limit_setting);
  if (spare_limit_setting >= 0) apb_write(REG_SPARE_LIMIT, spare_limit_setting);
  apb_write(REG_JOURNAL_SIZE, journal_size_setting >= 0 ? journal_size_setting : 32'h1_0000);
  if (journal_high_setting >= 0) apb_write(REG_JOURNAL_HIGH, journal_high_setting);
  if (ckpt_closes_setting >= 0) apb_write(REG_CKPT_CLOSES, ckpt_closes_setting);
  apb_write(REG_IRQ_ENABLE, 32'h1F);
  list_bad_blocks();
  poll_status(0, 2000000);

  runs_before = rebuild_runs;
  u_flash.rebuild_reads = 1;
  apb_write(REBUILD_REGISTER, 32'h1);
  started = cycle;
  do begin
    apb_read(REG_STATUS, value);
    if (value[STATUS_BIT_REBUILD_BUSY] && value[STATUS_BIT_READY]) begin
      fail("STATUS.ready set while the rebuild is busy");
    end
    if (cycle - started > 4000000) begin
      u_flash.rebuild_reads = 0;
      fail("rebuild done not set after 4,000,000 cycles");
      return;
    end
  end while (!value[STATUS_BIT_REBUILD_DONE]);
  u_flash.rebuild_reads = 0;
  if (value[STATUS_BIT_REBUILD_BUSY]) fail("STATUS shows rebuild busy and done together");
  if (rebuild_runs != runs_before + 1) fail("REBUILD.start did not run exactly one rebuild");
  apb_read(REBUILD_RESULT_REGISTER, result);
  $display("COVER rebuild took %0d cycles, REBUILD_RESULT %08h", cycle - started, result);
endtask

task automatic enable_after_rebuild();
  apb_write(REG_CTRL, 32'h1);
  poll_status(STATUS_BIT_READY, 100000);
endtask

// Enable, replay of the front end, then the read-back of the whole drive with the slot, directory
// and valid-count checks. The model keeps only what the last flush before the cut promises.
task automatic recover_and_audit(input longint unsigned cut);
  model_power_cut(cut, last_flush_accepted(cut));
  enable_after_rebuild();
  u_front.replay();
  settle();
  audit(1);
endtask

// The journal region at the cut. A region without an acknowledged record is a case of its own,
// which check_journal_region does not take.
function automatic bit journal_at_cut(input longint unsigned cut);
  bit acked;
  acked = 0;
  foreach (jw_log[n]) if (jw_log[n].acked != NEVER && jw_log[n].acked <= cut) acked = 1;
  if (acked) return check_journal_region(cut);
  cut_records = new[jw_slots];
  for (int unsigned i = 0; i < jw_slots; i++) cut_records[i] = journal_record(i);
  cut_head = NEVER;
  cut_tail = 0;
  cut_checkpoint = -1;
  if (journal_head() >= 0) begin
    fail("journal: a head was found after a cut before any acknowledged record");
    return 0;
  end
  return 1;
endfunction

// Bits 2:0 and 31:12 of REBUILD_RESULT against the journal at the cut, as the monitor found it
function automatic void check_rebuild_result(logic [31:0] result);
  logic [31:0] expected;
  expected = '0;
  if (cut_head == NEVER) begin
    expected[1] = 1'b1;
  end else begin
    expected[0] = cut_checkpoint >= 0;
    expected[31:12] = 20'(jw_log[cut_head].seq);
  end
  if (cut_head == NEVER ? result[2:0] != expected[2:0] : result != expected) begin
    fail($sformatf("REBUILD_RESULT reads %08h, the journal at the cut gives %08h", result, expected
         ));
  end
endfunction

// Directory entries in DRAM after the replay. A map page with a directory record from the replay
// start to the head holds the entry of its last such record. Without a root every other page
// holds the formatted value. An entry that names a flash copy of its page with a stamp no older
// than that of the expected copy is also taken, because the map-page step of the rebuild applies
// the newest copy it scans (DR-13).
function automatic int unsigned check_rebuilt_directory();
  logic [31:0] expected[longint unsigned];
  logic [31:0] entry;
  logic [31:0] want;
  logic [47:0] stamp_found;
  logic [47:0] stamp_wanted;
  longint unsigned first;
  int unsigned shown;
  int unsigned checked;
  int unsigned scanned;
  first = cut_checkpoint >= 0 ? cut_tail : 0;
  for (longint unsigned n = first; cut_head != NEVER && n <= cut_head; n++) begin
    if (jw_log[n].kind == JW_DIR_DELTA) begin
      expected[jw_log[n].payload[49:31]] = {1'b0, jw_log[n].payload[30:0]};
    end
    if (jw_log[n].kind == JW_MAP_LOST) expected[jw_log[n].payload[78:48]] = ENTRY_UNC;
  end
  shown   = 0;
  checked = 0;
  scanned = 0;
  for (longint unsigned page = 0; page < MAP_PAGES; page++) begin
    if (!expected.exists(page) && cut_checkpoint >= 0) continue;
    entry = dram_word(DIR_BASE + page * 4);
    want  = expected.exists(page) ? expected[page] : DIR_FORMATTED;
    checked++;
    if (entry == want) continue;
    if (map_token_at(
            entry, page, stamp_found
        ) && (!map_token_at(
            want, page, stamp_wanted
        ) || stamp_found >= stamp_wanted)) begin
      scanned++;
      continue;
    end
    if (shown++ < 5) begin
      fail($sformatf(
           "directory entry of map page %0d reads %08h after the rebuild, expected %08h",
           page,
           entry,
           want
           ));
    end else begin
      error_count++;
    end
  end
  $display(
      "COVER rebuilt directory: %0d map pages checked, %0d of them named by records, %0d newer scanned copies",
      checked, expected.num(), scanned);
  return expected.num();
endfunction

// REGISTERS
// A start with CTRL.enable set or during a format is ignored. A start with the block disabled runs
// a rebuild of the journal the format left, which holds no record, and a command sent meanwhile
// waits on the port.
task automatic test_rebuild_registers();
  logic [31:0] value;
  logic [31:0] result;
  longint unsigned accepted_before;
  start_up();

  apb_read(REBUILD_REGISTER, value);
  if (value != 0) fail($sformatf("REBUILD reads %08h", value));
  apb_read(REBUILD_RESULT_REGISTER, value);
  if (value != 0) fail($sformatf("REBUILD_RESULT reads %08h before any rebuild", value));
  apb_write_base(REBUILD_BASE_REGISTER, 64'hAB_CDEF_1000);
  apb_read(REBUILD_BASE_REGISTER, value);
  if (value != 32'hCDEF_1000) fail($sformatf("REBUILD_BASE_LO reads %08h", value));
  apb_read(REBUILD_BASE_REGISTER + 12'h4, value);
  if (value != 32'hAB) fail($sformatf("REBUILD_BASE_HI reads %08h", value));
  if (u_dut.csr_rebuild_base != 40'hAB_CDEF_1000) fail("rebuild base does not follow the register");

  // Start while enabled
  apb_write(REBUILD_REGISTER, 32'h1);
  repeat (200) @(posedge clk);
  apb_read(REG_STATUS, value);
  if (value[STATUS_BIT_REBUILD_BUSY] || value[STATUS_BIT_REBUILD_DONE] || !value[STATUS_BIT_READY]) begin
    fail($sformatf("STATUS reads %08h after a start with CTRL.enable set", value));
  end
  if (rebuild_runs != 0) fail("a start with CTRL.enable set ran a rebuild");

  // Start during a format
  apb_write(REG_CTRL, 32'h0);
  apb_write(REG_CTRL, 32'h2);
  apb_write(REBUILD_REGISTER, 32'h1);
  apb_read(REG_STATUS, value);
  if (!value[1])
    fail("format no longer busy when the start was written, so the case is not covered");
  while (value[1] && cycle < 4000000) apb_read(REG_STATUS, value);
  apb_read(REG_STATUS, value);
  if (value[STATUS_BIT_REBUILD_BUSY] || value[STATUS_BIT_REBUILD_DONE]) begin
    fail($sformatf("STATUS reads %08h after a start during a format", value));
  end
  if (rebuild_runs != 0) fail("a start during a format ran a rebuild");

  // A command sent during the rebuild
  accepted_before = u_front.accepted_count;
  read(12345, 4);
  apb_write_base(REBUILD_BASE_REGISTER, REBUILD_REGION);
  u_flash.rebuild_reads = 1;
  apb_write(REBUILD_REGISTER, 32'h1);
  while (!u_dut.rebuild_busy && rebuild_runs == 0) @(posedge clk);
  apb_read(REG_STATUS, value);
  if (!value[STATUS_BIT_REBUILD_BUSY] && !value[STATUS_BIT_REBUILD_DONE]) begin
    fail($sformatf("STATUS reads %08h while the rebuild runs", value));
  end
  poll_status(STATUS_BIT_REBUILD_DONE, 4000000);
  u_flash.rebuild_reads = 0;
  apb_read(REG_STATUS, value);
  if (value[STATUS_BIT_REBUILD_BUSY] || value[STATUS_BIT_READY]) begin
    fail($sformatf("STATUS reads %08h once the rebuild is done, before CTRL.enable", value));
  end
  apb_read(REBUILD_RESULT_REGISTER, result);
  if (result[2:0] != 3'b010) begin
    fail($sformatf("REBUILD_RESULT reads %08h after a format, expected the empty bit alone", result
         ));
  end
  repeat (100) @(posedge clk);
  if (u_front.accepted_count != accepted_before) fail("a command was accepted before CTRL.enable");
  if (rebuild_runs != 1) fail($sformatf("%0d rebuilds ran for one start", rebuild_runs));
  if (accepted_while_rebuilding != 0) fail("a command was accepted while the rebuild ran");

  // Done is held until reset, and the command goes through once enabled
  enable_after_rebuild();
  u_front.wait_quiet(200000);
  apb_read(REG_STATUS, value);
  if (!value[STATUS_BIT_REBUILD_DONE]) fail("rebuild done cleared by CTRL.enable");
  if (u_front.accepted_count != accepted_before + 1) fail("the waiting command was not accepted");
  $display("COVER rebuild registers: %0d busy cycles", rebuild_busy_cycles);
endtask

// FRESH DRIVE
// A cut after a format and a few reads. The rebuild finds no root, so the map comes back empty,
// every read returns unmapped, and the drive takes writes again.
task automatic test_rebuild_fresh_drive();
  longint unsigned cut;
  logic [31:0] result;
  journal_size_setting = JOURNAL_BYTES;
  flash_fast = 1;
  journal_start();
  start_up();
  for (int unsigned i = 0; i < 16; i++) read(($urandom % (LOGICAL_PAGES - 8)), 8);
  settle();
  cut_power(cut);
  if (!journal_at_cut(cut)) return;
  jw_on = 0;
  model_reset();
  @(negedge clk) rst_n = 1'b1;

  rebuild_start_up(result);
  check_rebuild_result(result);
  if (result[2]) fail("REBUILD_RESULT reports an inconsistent journal after a fresh format");
  void'(check_rebuilt_directory());
  enable_after_rebuild();
  for (int unsigned i = 0; i < 64; i++) read(($urandom % (LOGICAL_PAGES - 8)), 8);
  settle();
  if (u_front.pages_read_flash != 0) begin
    fail($sformatf("%0d pages of an empty map read from flash", u_front.pages_read_flash));
  end
  audit(1);

  // The drive takes writes after the rebuild
  traffic_stop = 0;
  random_traffic(400, 0, DATA_SLOTS * 4, 8, 32, 40, 50, 10);
  settle();
  check_event("pages_written_after_rebuild", u_front.pages_written, 1);
  audit(0);
endtask

// AFTER A FLUSH
// Writes and trims, one flush, and a cut after it under traffic. The replay is judged in DRAM
// against the records the monitor saw acknowledged, and then the whole drive is read back.
task automatic test_rebuild_after_flush();
  longint unsigned cut;
  longint unsigned done_before;
  logic [31:0] result;
  journal_size_setting = JOURNAL_BYTES;
  journal_high_setting = 32'hF_FFFF;
  ckpt_closes_setting = 16'hFFFF;
  dirty_ways_setting = 0;
  flash_fast = 1;
  journal_start();
  start_up();
  fork
    random_traffic(100000, 0, LOGICAL_PAGES, 8, 32, 20, 65, 15);
  join_none
  repeat (60000) @(posedge clk);
  done_before = u_front.flushes_done;
  flush();
  while (u_front.flushes_done == done_before && cycle < 3000000) @(posedge clk);
  if (u_front.flushes_done == done_before) begin
    fail("flush never completed");
    return;
  end
  repeat ($urandom % 5000) @(posedge clk);
  cut_power(cut);
  if (!check_journal_region(cut)) return;
  jw_on = 0;
  @(negedge clk) rst_n = 1'b1;

  rebuild_start_up(result);
  check_rebuild_result(result);
  if (check_rebuilt_directory() == 0)
    fail("no directory record lay in the replay, so the case is not covered");
  $display("COVER rebuild after a flush: head record %0d, tail record %0d, checkpoint %0d",
           cut_head, cut_tail, cut_checkpoint);
  recover_and_audit(cut);
endtask

// CLEAN STOP
// Writes and trims with every dirty map page written back at once, a flush, and a cut once the
// block is quiet. Every map page copy and its directory record are then in flash and in the
// journal, so the replay alone brings the whole map back and every LPN reads its last write or
// trim.
task automatic test_rebuild_clean_stop();
  longint unsigned cut;
  longint unsigned done_before;
  longint unsigned span;
  logic [31:0] result;
  journal_size_setting = JOURNAL_BYTES;
  journal_high_setting = 32'hF_FFFF;
  ckpt_closes_setting = 16'hFFFF;
  dirty_ways_setting = 0;
  flash_fast = 1;
  journal_start();
  start_up();
  span = LOGICAL_PAGES;
  random_traffic(1500, 0, span, 8, 32, 20, 65, 15);
  done_before = u_front.flushes_done;
  flush();
  u_front.wait_quiet(1000000);
  if (u_front.flushes_done == done_before) fail("flush never completed");
  settle();

  // A read that hits a map page starts the write-back of one dirty way of its set, so a few rounds
  // of reads over every map page leave no page of this geometry dirty
  for (int unsigned round = 0; round < 3; round++) begin
    for (longint unsigned page = 0; page < MAP_PAGES; page++) read(page * 4096, 1);
    settle();
  end
  cut_power(cut);
  if (!check_journal_region(cut)) return;
  jw_on = 0;
  @(negedge clk) rst_n = 1'b1;

  rebuild_start_up(result);
  check_rebuild_result(result);
  void'(check_rebuilt_directory());
  recover_and_audit(cut);
  $display("COVER clean stop: %0d pages read from flash, %0d zero after the rebuild",
           u_front.pages_read_flash, u_front.pages_read_zero);
  if (u_front.pages_read_flash == 0) fail("no page read from flash, so the case is not covered");
endtask

// READ-BACK AFTER A FLUSH
// Every write and trim completed before the flush reads back after the rebuild, as the interface
// promises. Map pages stay dirty in the cache at the reset DIRTY_WAYS, so this needs the token scan.
task automatic test_rebuild_flush_readback();
  longint unsigned cut;
  longint unsigned done_before;
  longint unsigned span;
  logic [31:0] result;
  int unsigned traffic_cycles;
  longint unsigned written;
  if (!$value$plusargs("traffic_cycles=%d", traffic_cycles)) traffic_cycles = 60000;
  journal_size_setting = JOURNAL_BYTES;
  journal_high_setting = 32'hF_FFFF;
  ckpt_closes_setting = 16'hFFFF;
  flash_fast = 1;
  journal_start();
  start_up();
  span = LOGICAL_PAGES;
  fork
    random_traffic(100000, 0, span, 8, 32, 20, 65, 15);
  join_none
  repeat (traffic_cycles) @(posedge clk);
  done_before = u_front.flushes_done;
  flush();
  while (u_front.flushes_done == done_before && cycle < 3000000) @(posedge clk);
  written = u_front.pages_written;
  traffic_stop = 1;
  while (traffic_running) @(posedge clk);
  u_front.wait_quiet(1000000);
  cut_power(cut);
  if (!check_journal_region(cut)) return;
  jw_on = 0;
  @(negedge clk) rst_n = 1'b1;

  rebuild_start_up(result);
  check_rebuild_result(result);
  recover_and_audit(cut);
  check_event("pages_written_before_flush", written, 1);
endtask
