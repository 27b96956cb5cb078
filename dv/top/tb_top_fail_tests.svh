// FAULT INJECTION
localparam int STREAM_ANY_CODE = -1;
localparam logic [3:0] ONE_PLANE = PLANES > 1 ? 4'b0010 : 4'b0001;

// Stops the reader of the buffered-read test. It sits at module level, because a forked process
// keeps its own copy of an automatic variable of the task that forked it.
bit buffered_reading;

typedef struct {
  logic [31:0] prog_fails;
  logic [31:0] erase_fails;
  logic [31:0] retired;
  logic [31:0] remaps;
  logic [31:0] irq;
} fail_stats_t;

task automatic read_fail_stats(output fail_stats_t stats);
  apb_read(REG_STAT_PROG_FAILS, stats.prog_fails);
  apb_read(REG_STAT_ERASE_FAILS, stats.erase_fails);
  apb_read(REG_STAT_RETIRED, stats.retired);
  apb_read(REG_STAT_REMAPS, stats.remaps);
  apb_read(REG_IRQ_STATUS, stats.irq);
  $display("FAILSTAT program fails %0d erase fails %0d retired %0d remaps %0d irq %02h",
           stats.prog_fails, stats.erase_fails, stats.retired, stats.remaps, stats.irq);
endtask

// Counters, interrupt bits, spares and repeated programs against what the flash model injected
task automatic check_fail_outcome();
  fail_stats_t stats;
  int unsigned owed_spares;
  int unsigned unspared;
  longint unsigned bad_key;
  read_fail_stats(stats);
  owed_spares = 0;
  unspared = 0;
  foreach (u_flash.fault_log[i]) begin
    bad_key = u_flash.block_key(u_flash.fault_log[i].die, u_flash.fault_log[i].plane,
                                u_flash.fault_log[i].block);
    if (u_flash.bad_block_fault[bad_key] == i) begin
      if (u_flash.fault_log[i].spare_expected) owed_spares++;
      else unspared++;
    end
    // A later fail of a block already left behind takes no spare, but its slots are placed again
    foreach (u_flash.fault_log[i].data_ids[k]) begin
      if (!programmed_at.exists(u_flash.fault_log[i].data_ids[k])) begin
        fail($sformatf("data id %0h of the failed program on die %0d page %0d was never programmed again",
                       u_flash.fault_log[i].data_ids[k], u_flash.fault_log[i].die,
                       u_flash.fault_log[i].page));
      end
    end
  end
  $display("COVER faults %0d (program %0d, erase %0d), spares owed %0d programmed %0d, without spare %0d, retired %0d",
           u_flash.fault_log.size(), u_flash.program_fails, u_flash.erase_fails, owed_spares,
           u_flash.spare_programmed.num(), unspared, u_flash.retired_sb.num());
  if (stats.prog_fails != 32'(u_flash.program_fails)) begin
    fail($sformatf("STAT_PROG_FAILS reads %0d, the flash failed %0d programs", stats.prog_fails,
                   u_flash.program_fails));
  end
  if (stats.erase_fails != 32'(u_flash.erase_fails)) begin
    fail($sformatf("STAT_ERASE_FAILS reads %0d, the flash failed %0d erases", stats.erase_fails,
                   u_flash.erase_fails));
  end
  if (stats.remaps != 32'(owed_spares)) begin
    fail($sformatf("STAT_REMAPS reads %0d, %0d failed blocks had a spare left", stats.remaps,
                   owed_spares));
  end
  if (stats.retired != 32'(u_flash.retired_sb.num())) begin
    fail($sformatf("STAT_RETIRED reads %0d, the flash saw %0d superblocks retired", stats.retired,
                   u_flash.retired_sb.num()));
  end
  check_fail_bit(stats.irq, IRQ_PROGRAM_FAIL, 0, "program-fail");
  check_fail_bit(stats.irq, IRQ_ERASE_FAIL, 1, "erase-fail");
  if ((unspared != 0) != ((stats.irq & IRQ_OUT_OF_SPARES) != 0)) begin
    fail($sformatf("out-of-spares interrupt bit is %0d with %0d failed blocks left without a spare",
                   (stats.irq & IRQ_OUT_OF_SPARES) != 0, unspared));
  end
  check_irq_output();
  check_fail_counters_clear();
endtask

// INTERRUPT OF FAILURE HANDLING
// A status accepted within IRQ_SLACK cycles of a clear may or may not have left its bit set
localparam longint unsigned IRQ_SLACK = 200;
longint unsigned fail_irq_cleared_at;  // cycle the watcher last cleared bits 3 and 4, 0 for never

function automatic bit fail_reported_between(bit erase, longint unsigned from_cycle,
                                             longint unsigned to_cycle);
  foreach (u_flash.fault_log[i]) begin
    if (u_flash.fault_log[i].erase != erase || u_flash.fault_log[i].reported == 0) continue;
    if (u_flash.fault_log[i].reported > from_cycle && u_flash.fault_log[i].reported <= to_cycle)
      return 1;
  end
  return 0;
endfunction

// Bit 3 or 4 of IRQ_STATUS against the statuses the flash reported since the last clear
function automatic void check_fail_bit(logic [31:0] status, logic [31:0] mask, bit erase,
                                       string what);
  longint unsigned cleared;
  cleared = fail_irq_cleared_at;
  if ((status & mask) == 0 && fail_reported_between(erase, cleared + IRQ_SLACK, cycle - IRQ_SLACK)) begin
    fail($sformatf("%s interrupt bit is clear after a failed status at least %0d cycles old",
                   what, IRQ_SLACK));
  end
  if ((status & mask) != 0 &&
      !fail_reported_between(erase, cleared > IRQ_SLACK ? cleared - IRQ_SLACK : 0, cycle)) begin
    fail($sformatf("%s interrupt bit is set with no failed status since cycle %0d", what,
                   cleared));
  end
endfunction

// On a quiet drive, irq follows IRQ_STATUS AND IRQ_ENABLE for each fail bit alone, and a write
// of 1 clears each bit
task automatic check_irq_output();
  logic [31:0] status;
  logic [31:0] enable;
  logic [31:0] cleared;
  logic [31:0] bit_mask;
  apb_read(REG_IRQ_ENABLE, enable);
  apb_read(REG_IRQ_STATUS, status);
  repeat (2) @(posedge clk);
  if (irq != ((status & enable) != 0)) begin
    fail($sformatf("irq is %0d with IRQ_STATUS %02h and IRQ_ENABLE %02h", irq, status, enable));
  end
  for (int b = 3; b <= 5; b++) begin
    bit_mask = 32'h1 << b;
    apb_write(REG_IRQ_ENABLE, bit_mask);
    repeat (2) @(posedge clk);
    if (irq != status[b]) begin
      fail($sformatf("irq is %0d with only bit %0d enabled, which reads %0d", irq, b, status[b]));
    end
  end
  apb_write(REG_IRQ_ENABLE, 32'h0);
  repeat (2) @(posedge clk);
  if (irq) fail("irq is high with IRQ_ENABLE 0");

  // CLEAR
  apb_write(REG_IRQ_ENABLE, IRQ_PROGRAM_FAIL | IRQ_ERASE_FAIL | IRQ_OUT_OF_SPARES);
  apb_write(REG_IRQ_STATUS, status & (IRQ_PROGRAM_FAIL | IRQ_ERASE_FAIL | IRQ_OUT_OF_SPARES));
  apb_read(REG_IRQ_STATUS, cleared);
  repeat (2) @(posedge clk);
  if ((cleared & (IRQ_PROGRAM_FAIL | IRQ_ERASE_FAIL | IRQ_OUT_OF_SPARES)) != 0) begin
    fail($sformatf("IRQ_STATUS reads %02h after a write of %02h", cleared, status));
  end
  if (irq) fail("irq stays high after the fail bits were cleared");
  apb_write(REG_IRQ_ENABLE, enable);
  $display("COVER interrupt output checked with IRQ_STATUS %02h and IRQ_ENABLE %02h", status,
           enable);
endtask

// A write of any value clears a counter
task automatic check_fail_counters_clear();
  fail_stats_t stats;
  apb_write(REG_STAT_PROG_FAILS, 32'h1234);
  apb_write(REG_STAT_ERASE_FAILS, 32'h0);
  apb_write(REG_STAT_RETIRED, 32'hFFFF_FFFF);
  apb_write(REG_STAT_REMAPS, 32'h1);
  read_fail_stats(stats);
  if (stats.prog_fails != 0 || stats.erase_fails != 0 || stats.retired != 0 || stats.remaps != 0)
  begin
    fail("a write to the failure counters did not clear them");
  end
endtask

// Bits 3 and 4 and the interrupt output sampled while traffic runs, with the bits cleared after
// each sample
bit fail_irq_watch;
int unsigned fail_irq_samples;
int unsigned fail_irq_samples_set;

task automatic watch_fail_irq(input int unsigned period);
  logic [31:0] status;
  logic [31:0] enable;
  logic [31:0] fail_bits;
  fail_irq_samples = 0;
  fail_irq_samples_set = 0;
  while (fail_irq_watch) begin
    repeat (period) @(posedge clk);
    apb_read(REG_IRQ_ENABLE, enable);
    apb_read(REG_IRQ_STATUS, status);
    fail_irq_samples++;
    // Bits only rise until the clear below, so the output must already be high
    if ((status & enable) != 0 && !irq) begin
      fail($sformatf("irq is low with IRQ_STATUS %02h and IRQ_ENABLE %02h", status, enable));
    end
    check_fail_bit(status, IRQ_PROGRAM_FAIL, 0, "program-fail");
    check_fail_bit(status, IRQ_ERASE_FAIL, 1, "erase-fail");
    fail_bits = status & (IRQ_PROGRAM_FAIL | IRQ_ERASE_FAIL);
    if (fail_bits != 0) begin
      fail_irq_samples_set++;
      apb_write(REG_IRQ_STATUS, fail_bits);
      fail_irq_cleared_at = cycle;
    end
  end
endtask

// Every fail of the fault rules must have happened
function automatic void check_rules_used();
  if (u_flash.fault_rules.size() != 0) begin
    fail($sformatf("%0d fault rules never met a matching operation", u_flash.fault_rules.size()));
  end
endfunction

// One write of the stream under test. Map-stream slots come from write-backs, which
// DIRTY_WAYS at 0 starts for every write to a map page not yet dirty.
task automatic stream_step(input int stream, input longint unsigned base,
                           inout longint unsigned index);
  case (stream)
    STREAM_HOT: begin
      while (u_front.in_flight_count() >= 32) @(posedge clk);
      write(base + index, 1);
      index++;
    end
    STREAM_COLD: begin
      while (u_front.in_flight_count() >= 8) @(posedge clk);
      write(base + index, 32, 1);
      index += 32;
    end
    default: begin
      while (u_front.in_flight_count() >= 16) @(posedge clk);
      write((index % MAP_PAGES) * 4096 + index / MAP_PAGES, 1);
      index++;
    end
  endcase
endtask

// True once the newest failed block has been reported and the stream has placed a later page of
// its die elsewhere, on a spare or with the plane left out
function automatic bit past_newest_fail();
  longint unsigned bad_key;
  if (u_flash.fault_log.size() == 0 || u_flash.fault_log[$].reported == 0) return 0;
  bad_key = u_flash.block_key(u_flash.fault_log[$].die, u_flash.fault_log[$].plane,
                              u_flash.fault_log[$].block);
  return u_flash.switch_point.exists(bad_key);
endfunction

// Writes of the stream until its rules have fired and it has moved past the newest fail
task automatic stream_traffic(input int stream, input longint unsigned base,
                              inout longint unsigned index);
  longint unsigned limit;
  limit = index + longint'(DIES) * 32 * PLANES * 4;
  while ((u_flash.fault_rules.size() != 0 || !past_newest_fail()) && index < limit) begin
    stream_step(stream, base, index);
  end
  if (!past_newest_fail()) begin
    fail("the stream never placed a page of the failed die past its switch page");
  end
endtask

// Program fail on one plane of page 1 of die 2 in a host or map stream, with or without a spare
task automatic test_program_fail_stream(input int stream, input bit no_spare);
  longint unsigned base;
  longint unsigned index;
  longint unsigned failed_pages[$];
  longint unsigned reloads;
  int unsigned evict_pages;
  if (no_spare) spare_limit_setting = 0;
  if (stream == STREAM_MAP) begin
    dirty_ways_setting = 0;
    evict_pages = eviction_reads(1500);
  end
  start_up();
  u_flash.add_fault(0, stream, -1, 2 % DIES, 1, ONE_PLANE, 1);
  base = 20000;
  index = 0;
  stream_traffic(stream, base, index);
  settle();
  check_rules_used();
  foreach (u_flash.fault_log[i]) begin
    $display("COVER program fail on die %0d plane %0d block %0d page %0d stream %0d, %0d data slots, %0d map pages",
             u_flash.fault_log[i].die, u_flash.fault_log[i].plane, u_flash.fault_log[i].block,
             u_flash.fault_log[i].page, u_flash.fault_log[i].stream,
             u_flash.fault_log[i].data_ids.size(), u_flash.fault_log[i].map_pages.size());
  end
  if (!no_spare && u_flash.spare_programmed.num() == 0) fail("the failed block never used a spare");
  if (no_spare && u_flash.spare_programmed.num() != 0) fail("a spare was used beyond SPARE_LIMIT 0");
  if (stream == STREAM_MAP) begin
    push_to_flash(2000, 0, 1000, evict_pages);
    foreach (u_flash.fault_log[i]) failed_pages = {failed_pages, u_flash.fault_log[i].map_pages};
    reload_map_pages(failed_pages, reloads);
    check_event("failed_map_page_reloads", reloads, 1);
  end
  check_fail_outcome();
  audit(0);
endtask

// The spare of a failed block fails too, so the plane runs out of spares with SPARE_LIMIT 1
task automatic test_program_fail_spare_fails();
  longint unsigned index;
  spare_limit_setting = 1;
  start_up();
  u_flash.add_fault(0, STREAM_HOT, -1, 2 % DIES, 1, ONE_PLANE, 1);
  index = 0;
  stream_traffic(STREAM_HOT, 30000, index);
  // The next program of that plane and die lies on the spare
  u_flash.add_fault(0, STREAM_HOT, -1, 2 % DIES, -1, ONE_PLANE, 1);
  stream_traffic(STREAM_HOT, 30000, index);
  settle();
  check_rules_used();
  if (u_flash.spare_programmed.num() != 1) begin
    fail($sformatf("%0d spares used, expected exactly one", u_flash.spare_programmed.num()));
  end
  if (u_flash.fault_log.size() == 2 && u_flash.fault_log[1].block < SUPERBLOCKS) begin
    fail("the second fail did not hit the spare");
  end
  check_fail_outcome();
  audit(0);
endtask

// Several fails outstanding at once: slow programs, eight per die at the controller, and fails on
// three dies and on two planes of one program
task automatic test_program_fail_in_flight();
  die_cap_setting = 8;
  flash_fast = 1;
  u_flash.program_extra = 3000;
  start_up();
  u_flash.add_fault(0, STREAM_HOT, -1, 1 % DIES, 1, ONE_PLANE, 1);
  u_flash.add_fault(0, STREAM_HOT, -1, 3 % DIES, 1, ONE_PLANE, 1);
  u_flash.add_fault(0, STREAM_HOT, -1, 5 % DIES, 1, PLANES > 2 ? 4'b0110 : ONE_PLANE, 1);
  u_flash.add_fault(0, STREAM_COLD, -1, 0, 1, ONE_PLANE, 1);
  fork
    for (longint unsigned i = 0; i < longint'(DIES) * 4 * PLANES * 4; i++) begin
      while (u_front.in_flight_count() >= 48) @(posedge clk);
      write(40000 + i, 1);
      if (i % 4 == 0) read(40000 + $urandom % (i + 1), 1);
    end
    for (longint unsigned i = 0; i < longint'(DIES) * 4 * PLANES * 4; i += 32) begin
      while (u_front.in_flight_count() >= 48) @(posedge clk);
      write(90000 + i, 32, 1);
    end
  join
  settle();
  check_rules_used();
  check_fail_outcome();
  audit(0);
endtask

// Fails at a random rate under mixed traffic
task automatic test_program_fail_random();
  longint unsigned commands;
  if (!$value$plusargs("commands=%d", commands)) commands = 2000;
  start_up();
  u_flash.add_fault(0, STREAM_ANY_CODE, -1, -1, -1, 4'b0000, 12, 30);
  random_traffic(commands, 0, 200000, 64, 64, 45, 40, 10);
  settle();
  check_event("random_program_fails", u_flash.program_fails, 6);
  check_fail_outcome();
  audit(0);
endtask

// The requirements' case: reads hit data in the write buffer while its program fails. They get
// the buffered data until the repeated program, and the flash copy at its new place after it.
task automatic test_program_fail_buffered_reads();
  longint unsigned base;
  longint unsigned wb_at_report;
  longint unsigned wb_before_repeat;
  longint unsigned flash_before_repeat;
  longint unsigned data_ids[$];
  bit repeated;
  flash_fast = 1;
  u_flash.program_extra = 6000;
  start_up();
  base = 60000;
  u_flash.add_fault(0, STREAM_HOT, -1, 0, 0, 4'b0000, 1);
  for (int unsigned i = 0; i < PLANES * 4; i++) write(base + i, 1);
  buffered_reading = 1;
  fork
    while (buffered_reading) begin
      while (u_front.in_flight_count() >= 24) @(posedge clk);
      read(base + $urandom % (PLANES * 4), 1);
      repeat (8) @(posedge clk);
    end
  join_none
  while (u_flash.fault_log.size() == 0 || u_flash.fault_log[0].reported == 0) begin
    @(posedge clk);
    if (cycle > 2000000) break;
  end
  if (u_flash.fault_log.size() == 0) begin
    fail("the first host program did not fail");
  end else begin
    wb_at_report = u_front.pages_read_wb;
    data_ids = u_flash.fault_log[0].data_ids;
    do begin
      @(posedge clk);
      repeated = 1;
      foreach (data_ids[i]) if (!programmed_at.exists(data_ids[i])) repeated = 0;
    end while (!repeated && cycle < 2000000);
    wb_before_repeat = u_front.pages_read_wb;
    flash_before_repeat = u_front.pages_read_flash;
    repeat (8000) @(posedge clk);
    $display("COVER buffered reads between the fail and the repeated program %0d, flash reads after it %0d",
             wb_before_repeat - wb_at_report, u_front.pages_read_flash - flash_before_repeat);
    if (!repeated) fail("the failed slots were never programmed again");
    if (wb_before_repeat == wb_at_report) fail("no read was served from the write buffer after the fail");
    if (u_front.pages_read_flash == flash_before_repeat) fail("no read reached flash after the repeated program");
  end
  buffered_reading = 0;
  settle();
  check_fail_outcome();
  audit(0);
endtask

// GARBAGE-COLLECTION BENCH
// Writes over a working set where one LPN in eight stays cold, so victims still hold valid slots
task automatic churn(input longint unsigned commands, input longint unsigned span,
                     input int unsigned in_flight);
  longint unsigned lpn;
  traffic_running = 1;
  for (longint unsigned i = 0; i < commands && !traffic_stop; i++) begin
    while (u_front.in_flight_count() >= in_flight && !traffic_stop) @(posedge clk);
    if (traffic_stop) break;
    lpn = {$urandom, $urandom} % span;
    if (lpn % 8 == 0) lpn++;
    if (chance(15)) read(lpn, 1);
    else write(lpn, 1);
  end
  traffic_running = 0;
endtask

// Program fail in the GC stream, with a spare or with the superblock retired at its next erase
task automatic test_gc_program_fail(input bit no_spare);
  longint unsigned span;
  int unsigned sb;
  int unsigned rounds;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  if (no_spare) spare_limit_setting = 0;
  flash_fast = 1;
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  u_flash.add_fault(0, STREAM_GC, -1, 1 % DIES, 1, ONE_PLANE, 1);
  rounds = 0;
  while ((u_flash.fault_rules.size() != 0 || (no_spare && u_flash.retired_sb.num() == 0)) &&
         rounds < 60) begin
    churn(500, span, 48);
    rounds++;
  end
  check_rules_used();
  // Reuse after the fail: later superblocks of the stream must keep away from the bad block
  churn(3000, span, 48);
  settle();
  if (u_flash.fault_log.size() > 0) begin
    sb = u_flash.fault_log[0].sb;
    $display("COVER GC program fail in superblock %0d, %0d relocated slots in it, erased %0d times",
             sb, u_flash.fault_log[0].data_ids.size(), u_flash.sb_erase_count(sb));
    if (no_spare && !u_flash.retired_sb.exists(sb)) fail("the superblock of the fail was never retired");
  end
  check_event("program_fails", u_flash.program_fails, 1);
  if (no_spare) check_event("retired_superblocks", u_flash.retired_sb.num(), 1);
  check_erase_count();
  check_fail_outcome();
  audit(0);
endtask

// Erase fail of one block, replaced by a spare or with its superblock retired
task automatic test_gc_erase_fail(input bit no_spare);
  longint unsigned span;
  int unsigned rounds;
  longint unsigned bad_key;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  if (no_spare) spare_limit_setting = 0;
  flash_fast = 1;
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  u_flash.add_fault(1, STREAM_ANY_CODE, -1, 1 % DIES, -1, ONE_PLANE, 1);
  rounds = 0;
  while (u_flash.fault_rules.size() != 0 && rounds < 60) begin
    churn(500, span, 48);
    rounds++;
  end
  check_rules_used();
  // With a spare the superblock must come back, so traffic runs until it is programmed again
  if (u_flash.fault_log.size() > 0) begin
    bad_key = u_flash.block_key(u_flash.fault_log[0].die, u_flash.fault_log[0].plane,
                                u_flash.fault_log[0].block);
    rounds = 0;
    while (!no_spare && !u_flash.spare_programmed.exists(bad_key) && rounds < 60) begin
      churn(500, span, 48);
      rounds++;
    end
    churn(2000, span, 48);
    $display("COVER erase fail of superblock %0d die %0d plane %0d, spare %0d",
             u_flash.fault_log[0].sb, u_flash.fault_log[0].die, u_flash.fault_log[0].plane,
             u_flash.spare_programmed.exists(bad_key) ? int'(u_flash.spare_of_grown[bad_key]) : -1);
    if (!no_spare && !u_flash.spare_programmed.exists(bad_key)) begin
      fail("the superblock of the failed erase never came back on a spare");
    end
    if (no_spare && !u_flash.retired_sb.exists(u_flash.fault_log[0].sb)) begin
      fail("the superblock of the failed erase was not retired");
    end
  end
  settle();
  check_erase_count();
  check_fail_outcome();
  audit(0);
endtask

// DR-07: a GC read of a live data slot is uncorrectable. Later reads of its LPN complete
// uncorrectable until it is written or trimmed, and the victim is still erased.
task automatic test_gc_read_uncorrectable();
  longint unsigned span;
  longint unsigned lpn;
  int unsigned sb;
  int unsigned erased_before;
  int unsigned rounds;
  logic [31:0] value;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  flash_fast = 1;
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  // The cold LPNs stay in the victims, and the first GC read of one of them fails, which drops
  // the hooks of the others
  for (longint unsigned l = 0; l < span; l += 8) u_flash.unc_gc_lpn[l] = 1;
  rounds = 0;
  while (u_flash.gc_unc_events == 0 && rounds < 60) begin
    churn(200, span, 48);
    rounds++;
  end
  if (u_flash.gc_unc_events == 0) begin
    fail("no GC read of a cold LPN took place");
    return;
  end
  lpn = u_flash.gc_unc_lpn;
  sb = u_flash.gc_unc_ppa >> (2 + mm_log2(PLANES) + mm_log2(DIES) + mm_log2(PAGES_PER_BLOCK));
  erased_before = u_flash.sb_erase_count(sb);
  $display("COVER uncorrectable GC read of LPN %0d at PPA %08h in superblock %0d, %0d such reads",
           lpn, u_flash.gc_unc_ppa, sb, u_flash.gc_unc_events);
  rounds = 0;
  while (u_flash.sb_erase_count(sb) == erased_before && rounds < 60) begin
    churn(500, span, 48);
    rounds++;
  end
  settle();
  if (u_flash.sb_erase_count(sb) == erased_before) fail("the victim with the failed slot was never erased");
  apb_read(REG_UNC_LPN, value);
  if (value != 32'(lpn)) fail($sformatf("UNC_LPN reads %0d after the GC read of LPN %0d", value, lpn));
  if (journal_kind_count(JR_UNC, 1'b0, lpn) == 0) begin
    fail($sformatf("journal: no JR_UNC record of LPN %0d after its GC read failed", lpn));
  end
  u_front.log_done = 1;
  read(lpn, 1);
  settle();
  if (u_front.done_log.size() != 1 || u_front.done_log[0].status != ST_UNCORRECTABLE) begin
    fail("a read of the LPN lost to the GC read did not complete uncorrectable");
  end
  u_front.log_done = 0;
  write(lpn, 1);
  trim(lpn + 8, 1);
  settle();
  read(lpn, 1);
  read(lpn + 8, 1);
  settle();
  audit(0);
endtask

// FAILS ON STREAMS AND CASES NOT COVERED ABOVE
// Every program-failed block must have moved past its fail: a later page of its die was placed
// on a spare or left the plane out
function automatic void check_every_fail_passed();
  longint unsigned bad_key;
  foreach (u_flash.fault_log[i]) begin
    if (u_flash.fault_log[i].erase || u_flash.fault_log[i].page + 1 >= PAGES_PER_BLOCK) continue;
    bad_key = u_flash.block_key(u_flash.fault_log[i].die, u_flash.fault_log[i].plane,
                                u_flash.fault_log[i].block);
    if (!u_flash.switch_point.exists(bad_key)) begin
      fail($sformatf("die %0d plane %0d never placed a page past its fail on page %0d",
                     u_flash.fault_log[i].die, u_flash.fault_log[i].plane,
                     u_flash.fault_log[i].page));
    end
  end
endfunction

function automatic void show_faults();
  foreach (u_flash.fault_log[i]) begin
    $display("COVER %0s fail on die %0d plane %0d block %0d page %0d of superblock %0d, stream %0d, spare %0s, %0d data slots",
             u_flash.fault_log[i].erase ? "erase" : "program", u_flash.fault_log[i].die,
             u_flash.fault_log[i].plane, u_flash.fault_log[i].block, u_flash.fault_log[i].page,
             u_flash.fault_log[i].sb, u_flash.fault_log[i].stream,
             u_flash.fault_log[i].spare_expected ? "expected" : "not expected",
             u_flash.fault_log[i].data_ids.size());
  end
endfunction

// Pages 1 and 2 of one plane of die 2 fail while both are in flight. The second fail lies below
// the switch page on the block already being left, so it takes no spare (covered).
task automatic test_program_fail_same_block();
  longint unsigned index;
  die_cap_setting = 8;
  flash_fast = 1;
  u_flash.program_extra = 3000;
  start_up();
  u_flash.add_fault(0, STREAM_HOT, -1, 2 % DIES, 1, ONE_PLANE, 1);
  u_flash.add_fault(0, STREAM_HOT, -1, 2 % DIES, 2, ONE_PLANE, 1);
  index = 0;
  stream_traffic(STREAM_HOT, 20000, index);
  settle();
  check_rules_used();
  show_faults();
  if (u_flash.fault_log.size() != 2) begin
    fail($sformatf("%0d failed planes, expected two", u_flash.fault_log.size()));
  end else if (u_flash.fault_log[1].block != u_flash.fault_log[0].block) begin
    fail("the second fail was not on the block of the first, so the covered case was not reached");
  end
  if (u_flash.spare_programmed.num() != 1) begin
    fail($sformatf("%0d spares used, expected exactly one", u_flash.spare_programmed.num()));
  end
  check_every_fail_passed();
  check_fail_outcome();
  audit(0);
endtask

// Two planes of one program fail, one with a spare left and one without: a factory bad block
// has used the only spare that SPARE_LIMIT 1 allows in plane 1 of die 2
task automatic test_program_fail_two_planes();
  longint unsigned index;
  longint unsigned bad_key;
  bad_blocks.push_back('{sb: sb_t'(SUPERBLOCKS - 1), die: die_t'(2 % DIES), plane: 2'(1)});
  spare_limit_setting = 1;
  start_up();
  u_flash.add_fault(0, STREAM_HOT, -1, 2 % DIES, 1, 4'b0110, 1);
  index = 0;
  stream_traffic(STREAM_HOT, 50000, index);
  settle();
  check_rules_used();
  show_faults();
  if (u_flash.fault_log.size() != 2) begin
    fail($sformatf("%0d failed planes, expected two", u_flash.fault_log.size()));
  end else begin
    if (u_flash.fault_log[0].spare_expected || !u_flash.fault_log[1].spare_expected) begin
      fail("the model does not expect a spare for plane 2 alone");
    end
    bad_key = u_flash.block_key(u_flash.fault_log[1].die, u_flash.fault_log[1].plane,
                                u_flash.fault_log[1].block);
    if (!u_flash.spare_programmed.exists(bad_key)) fail("plane 2 never used its spare");
  end
  if (u_flash.spare_programmed.num() != 1) begin
    fail($sformatf("%0d spares used, expected exactly one", u_flash.spare_programmed.num()));
  end
  check_every_fail_passed();
  check_fail_outcome();
  audit(0);
endtask

// A program fail in the GC bench that leaves no switch page, either on the last page of a die
// or in the summary, so the superblock must be retired at its next erase
task automatic gc_fail_until_retired(input longint unsigned span);
  int unsigned rounds;
  rounds = 0;
  while ((u_flash.fault_rules.size() != 0 || u_flash.fault_log.size() == 0 ||
          !u_flash.retired_sb.exists(u_flash.fault_log[0].sb)) && rounds < 60) begin
    churn(500, span, 48);
    rounds++;
  end
  check_rules_used();
  churn(2000, span, 48);
  settle();
  show_faults();
  if (u_flash.fault_log.size() == 0) return;
  $display("COVER superblock %0d erased %0d times, retired %0d", u_flash.fault_log[0].sb,
           u_flash.sb_erase_count(u_flash.fault_log[0].sb),
           u_flash.retired_sb.exists(u_flash.fault_log[0].sb));
  if (!u_flash.retired_sb.exists(u_flash.fault_log[0].sb)) begin
    fail("the superblock of the fail was never retired");
  end
  if (u_flash.spare_programmed.num() != 0) fail("a spare was used with no switch page left");
endtask

task automatic test_gc_program_fail_last_page();
  longint unsigned span;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  flash_fast = 1;
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  u_flash.add_fault(0, STREAM_HOT, -1, 1 % DIES, PAGES_PER_BLOCK - 1, ONE_PLANE, 1);
  gc_fail_until_retired(span);
  check_erase_count();
  check_fail_outcome();
  audit(0);
endtask

task automatic test_gc_summary_program_fail();
  longint unsigned span;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  flash_fast = 1;
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  u_flash.add_fault(0, u_flash.STREAM_SUMMARY, -1, -1, -1, 4'b0000, 1);
  gc_fail_until_retired(span);
  if (u_flash.fault_log.size() > 0) begin
    show_summary_victim(u_flash.fault_log[0].sb);
    check_victim_had_live_slots(u_flash.fault_log[0].sb);
  end
  check_erase_count();
  check_fail_outcome();
  audit(0);
endtask

// SPARE_LIMIT 1: an erase fail takes the one spare of its plane, and a later erase fail of the
// same superblock, die and plane hits that spare, so the superblock is retired
task automatic test_gc_erase_fail_spare_fails();
  longint unsigned span;
  longint unsigned bad_key;
  int unsigned rounds;
  int unsigned sb;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  spare_limit_setting = 1;
  flash_fast = 1;
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  u_flash.add_fault(1, STREAM_ANY_CODE, -1, 1 % DIES, -1, ONE_PLANE, 1);
  rounds = 0;
  while ((u_flash.fault_rules.size() != 0 || !u_flash.spare_programmed.num()) && rounds < 60) begin
    churn(500, span, 48);
    rounds++;
  end
  if (u_flash.fault_log.size() == 0 || u_flash.spare_programmed.num() == 0) begin
    fail("the first erase fail never came back on a spare");
    return;
  end
  sb = u_flash.fault_log[0].sb;
  bad_key = u_flash.block_key(u_flash.fault_log[0].die, u_flash.fault_log[0].plane,
                              u_flash.fault_log[0].block);
  $display("COVER erase fail of superblock %0d die %0d plane %0d on spare %0d",
           sb, u_flash.fault_log[0].die, u_flash.fault_log[0].plane,
           u_flash.spare_of_grown[bad_key]);
  u_flash.add_fault(1, STREAM_ANY_CODE, int'(sb), int'(u_flash.fault_log[0].die), -1,
                    4'b0001 << u_flash.fault_log[0].plane, 1);
  // Overwrites of every LPN, because a superblock that GC filled with the cold LPNs of the churn
  // may never be a victim again
  rounds = 0;
  while ((u_flash.fault_rules.size() != 0 || !u_flash.retired_sb.exists(sb)) && rounds < 80) begin
    overwrite(500, span, 4, 10, 0, 0, 48);
    rounds++;
  end
  check_rules_used();
  churn(2000, span, 48);
  settle();
  show_faults();
  if (u_flash.fault_log.size() != 2) begin
    fail($sformatf("%0d failed planes, expected two", u_flash.fault_log.size()));
  end else if (u_flash.fault_log[1].block != u_flash.spare_of_grown[bad_key]) begin
    fail("the second erase fail did not hit the spare");
  end
  if (u_flash.spare_programmed.num() != 1) begin
    fail($sformatf("%0d spares used, expected exactly one", u_flash.spare_programmed.num()));
  end
  if (!u_flash.retired_sb.exists(sb)) fail("the superblock whose spare failed was not retired");
  check_erase_count();
  check_fail_outcome();
  audit(0);
endtask

// Program fails of every stream and erase fails at random under GC, with SPARE_LIMIT 2 so some
// planes run out. Bits 3 and 4 are sampled and cleared while traffic runs. Only pages in the first
// half of a block fail, so a switch page is always left.
task automatic test_gc_fail_mixed_random();
  longint unsigned span;
  int unsigned rounds;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  spare_limit_setting = 2;
  flash_fast = 1;
  start_up();
  apb_write(REG_IRQ_ENABLE, IRQ_PROGRAM_FAIL | IRQ_ERASE_FAIL | IRQ_OUT_OF_SPARES);
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  u_flash.add_fault(0, STREAM_ANY_CODE, -1, -1, -1, 4'b0000, 8, 15, PAGES_PER_BLOCK / 2);
  u_flash.add_fault(1, STREAM_ANY_CODE, -1, -1, -1, 4'b0000, 3, 60);
  fail_irq_watch = 1;
  fork
    watch_fail_irq(4000);
  join_none
  rounds = 0;
  while (u_flash.fault_rules.size() != 0 && rounds < 40) begin
    churn(500, span, 48);
    rounds++;
  end
  churn(2000, span, 48);
  fail_irq_watch = 0;
  settle();
  show_faults();
  $display("COVER %0d program fails and %0d erase fails at random, %0d interrupt samples, %0d with a fail bit set",
           u_flash.program_fails, u_flash.erase_fails, fail_irq_samples, fail_irq_samples_set);
  if (u_flash.program_fails == 0) fail("no program failed at random");
  if (u_flash.erase_fails == 0) fail("no erase failed at random");
  if (fail_irq_samples_set == 0) fail("no interrupt sample saw a fail bit set");
  check_erase_count();
  check_fail_outcome();
  audit(0);
endtask

// DR-17: the relocation read of a live map page that is not resident fails, and the map victim is
// still erased. Every LPN of the page reads uncorrectable until it is written or trimmed again.
// The directory may hold the lost marker or a later copy of the page, so only the reads are
// checked, and the directory must not name the erased victim.
task automatic test_gc_map_read_uncorrectable();
  longint unsigned stride;
  longint unsigned base;
  longint unsigned span;
  longint unsigned lost;
  longint unsigned lpn;
  int unsigned sb;
  int unsigned erased_before;
  int unsigned rounds;
  int unsigned reads;
  logic [31:0] entry;
  gc_settings(RAISED_LOW, RAISED_CRITICAL);
  cache_limit_setting = 32'h0001;
  dirty_ways_setting = 0;
  flash_fast = 1;
  start_up();
  stride = LOGICAL_PAGES / (DATA_SLOTS * 12);
  overwrite(DATA_SLOTS * 12, DATA_SLOTS * 12, 1, 0, 0, 0, 64, stride);

  // Map pages 0 to 2 are not touched from here on, so with one map-cache slot none of them is
  // resident when GC reads it
  base = 3 * 4096;
  span = (LOGICAL_PAGES - base) / stride;
  overwrite(200, span, 1, 50, 0, 0, 64, stride, base);
  settle();
  for (longint unsigned mpn = 0; mpn < 3; mpn++) u_flash.unc_gc_map_page[mpn] = 1;
  rounds = 0;
  while (u_flash.gc_map_unc_events == 0 && rounds < 40) begin
    overwrite(500, span, 1, 0, 0, 0, 64, stride, base);
    rounds++;
  end
  if (u_flash.gc_map_unc_events == 0) begin
    fail("no map superblock holding map pages 0 to 2 was relocated");
    return;
  end
  lost = u_flash.gc_map_unc_page;
  sb = u_flash.gc_map_unc_sb;
  erased_before = u_flash.sb_erase_count(sb);
  $display("COVER uncorrectable relocation read of map page %0d at PPA %08h in superblock %0d",
           lost, u_flash.gc_map_unc_ppa, sb);

  // VICTIM
  rounds = 0;
  while (u_flash.sb_erase_count(sb) == erased_before && rounds < 40) begin
    overwrite(500, span, 1, 0, 0, 0, 64, stride, base);
    rounds++;
  end
  settle();
  if (u_flash.sb_erase_count(sb) == erased_before) begin
    fail($sformatf("map victim %0d with the lost page was never erased", sb));
  end
  entry = dram_word(DIR_BASE + lost * 4);
  $display("COVER directory entry of lost map page %0d after the victim erase: %08h (%0s)", lost,
           entry, entry == 32'h7FFF_FFFE ? "lost marker" : "later copy");
  if (entry != 32'h7FFF_FFFE && entry != 32'h7FFF_FFFF &&
      entry[30:0] >> (2 + mm_log2(PLANES) + mm_log2(DIES) + mm_log2(PAGES_PER_BLOCK)) == sb) begin
    fail($sformatf("directory entry of lost map page %0d still names erased superblock %0d", lost,
                   sb));
  end

  if (journal_kind_count(JR_MAP_LOST, 1'b1, lost) == 0) begin
    fail($sformatf("journal: no JR_MAP_LOST record of map page %0d", lost));
  end

  // READS OF THE LOST PAGE
  u_front.log_done = 1;
  reads = 0;
  for (longint unsigned k = 0; k < DATA_SLOTS * 12; k += 97) begin
    lpn = k * stride;
    if ((lpn >> 12) != lost) continue;
    read(lpn, 1);
    reads++;
  end
  read(lost * 4096 + 4095, 1);
  settle();
  foreach (u_front.done_log[i]) begin
    if (u_front.done_log[i].status != ST_UNCORRECTABLE) begin
      fail($sformatf("read of LPN %0d of lost map page %0d completed with status %0d",
                     u_front.done_log[i].lpn, lost, u_front.done_log[i].status));
    end
  end
  if (u_front.done_log.size() != reads + 1) begin
    fail($sformatf("%0d reads of the lost page completed, %0d issued", u_front.done_log.size(),
                   reads + 1));
  end
  u_front.log_done = 0;
  $display("COVER %0d reads of the lost page, %0d map loads of its failed copy", reads + 1,
           u_flash.lost_page_loads);

  // WRITES AND TRIMS AFTER THE LOSS
  // Offsets 5 to 8 are written and then 7 and 12 trimmed. Those read their new value, and every
  // other LPN of the page still reads uncorrectable.
  write(lost * 4096 + 5, 4);
  settle();
  trim(lost * 4096 + 7, 1);
  trim(lost * 4096 + 12, 1);
  settle();
  u_front.done_log.delete();
  u_front.log_done = 1;
  for (longint unsigned k = 0; k < 16; k++) read(lost * 4096 + k, 1);
  settle();
  reads = 0;
  foreach (u_front.done_log[i]) begin
    if (u_front.done_log[i].opcode != OP_READ) continue;
    reads++;
    lpn = u_front.done_log[i].lpn - lost * 4096;
    if ((lpn inside {[5 : 8], 12}) != (u_front.done_log[i].status == ST_OK)) begin
      fail($sformatf("read of LPN %0d of lost map page %0d after the new writes and trims completed with status %0d",
                     u_front.done_log[i].lpn, lost, u_front.done_log[i].status));
    end
  end
  if (reads != 16) fail($sformatf("%0d of 16 reads after the new writes and trims completed", reads));
  u_front.log_done = 0;
  check_erase_count();
  audit(0);
endtask

// POWER CUT
localparam longint unsigned JOURNAL_BYTES = 64'h10_0000;
localparam int unsigned JOURNAL_RECORDS = JOURNAL_BYTES / 16;
localparam int unsigned SEQ_MOD = 1 << 20;

typedef struct {
  bit valid;
  journal_kind_e kind;
  int unsigned serial;
  logic [95:0] payload;
} record_t;

function automatic logic [7:0] journal_crc(logic [119:0] bits);
  logic [7:0] crc;
  logic feedback;
  crc = 8'hFF;
  for (int i = 119; i >= 0; i--) begin
    feedback = crc[7] ^ bits[i];
    crc = {crc[6:0], 1'b0};
    if (feedback) crc = crc ^ 8'h07;
  end
  return crc;
endfunction

function automatic record_t journal_record(int unsigned index);
  line_t line;
  logic [127:0] bits;
  record_t record;
  line = dram_read((JOURNAL_BASE + longint'(index) * 16) >> 5);
  bits = index % 2 == 0 ? line[127:0] : line[255:128];
  record.kind = journal_kind_e'(bits[127:124]);
  record.serial = bits[123:104];
  record.payload = bits[103:8];
  record.valid = bits[127:124] >= 1 && bits[127:124] <= 13 && journal_crc(bits[127:8]) == bits[7:0];
  return record;
endfunction

// Valid records of one kind in a journal of the reset size that has not wrapped. For JR_UNC the
// map flag and the LPN or map page must match, and for JR_MAP_LOST the map page.
localparam int unsigned JOURNAL_RESET_RECORDS = 32'h1_0000 / 16;

function automatic int unsigned journal_kind_count(journal_kind_e kind, bit map_flag,
                                                   longint unsigned id);
  record_t record;
  int unsigned count;
  count = 0;
  for (int unsigned i = 0; i < JOURNAL_RESET_RECORDS; i++) begin
    record = journal_record(i);
    if (!record.valid || record.kind != kind) continue;
    if (kind == JR_UNC && (record.payload[79] != map_flag || 64'(record.payload[78:48]) != id))
      continue;
    if (kind == JR_MAP_LOST && (record.payload[79] != 1'b1 || 64'(record.payload[78:48]) != id))
      continue;
    count++;
  end
  return count;
endfunction

function automatic bit sequence_newer(int unsigned a, int unsigned b);
  int unsigned difference;
  difference = (a - b) % SEQ_MOD;
  return difference >= 1 && difference < SEQ_MOD / 2;
endfunction


// JOURNAL AT THE CUT
// The journal region that survived a cut, read as a rebuild reads it and set against every record
// the monitor saw written since the format
record_t cut_records[];
longint unsigned cut_head;  // record number of the head, NEVER when no record was acknowledged
longint unsigned cut_tail;  // start record of the latest complete root, 0 without one
int cut_checkpoint;  // monitor index of that checkpoint, -1 without one

// Record number of a sequence number, taken as the latest record of the monitor that has it
function automatic longint unsigned record_number(int unsigned serial);
  longint unsigned last;
  last = jw_log.size() - 1;
  return last - longint'((jw_log[last].seq - serial) % SEQ_MOD);
endfunction

function automatic int journal_head();
  int newest;
  int head;
  int unsigned slots;
  int unsigned position;
  bit first_lap;
  slots  = cut_records.size();
  newest = -1;
  foreach (cut_records[i]) begin
    if (!cut_records[i].valid) continue;
    if (newest < 0 || sequence_newer(cut_records[i].serial, cut_records[newest].serial)) newest = i;
  end
  if (newest < 0) return -1;

  // In the first lap the walk back stops at slot 0
  first_lap = 1;
  for (int unsigned i = newest + 1; i < slots; i++) if (cut_records[i].valid) first_lap = 0;
  head = newest;
  /* verilator unroll_disable */
  for (int k = 1; k <= 32; k++) begin
    if (first_lap && k > newest) break;
    position = (newest + slots - k) % slots;
    if (!cut_records[position].valid ||
        cut_records[position].serial != (cut_records[newest].serial - k) % SEQ_MOD) begin
      head = first_lap && position == 0 ? -1 : int'((position + slots - 1) % slots);
    end
  end
  return head;
endfunction

function automatic longint unsigned last_root_part(int unsigned index);
  for (longint unsigned n = jw_ckpts[index].root_first; n < jw_log.size(); n++) begin
    if (jw_log[n].kind == JW_CKPT_ROOT && jw_log[n].payload[64]) return n;
  end
  return NEVER;
endfunction

// Finds the head and the tail, and checks that every acknowledged record is at or before the head
// and that every slot from the tail to the head holds exactly the record the monitor saw. Returns
// 0 when the region cannot be judged.
function automatic bit check_journal_region(input longint unsigned cut);
  int head;
  longint unsigned acked_last;
  longint unsigned slot;
  int unsigned mismatches;
  cut_records = new[jw_slots];
  for (int unsigned i = 0; i < jw_slots; i++) cut_records[i] = journal_record(i);
  cut_head = NEVER;
  cut_tail = 0;
  cut_checkpoint = -1;
  acked_last = NEVER;
  for (longint unsigned n = 0; n < jw_log.size(); n++) begin
    if (jw_log[n].acked != NEVER && jw_log[n].acked <= cut) acked_last = n;
  end

  // HEAD
  head = journal_head();
  if (head < 0) begin
    if (acked_last != NEVER) fail($sformatf("journal: no head after the cut, and record %0d was acknowledged", acked_last));
    else fail("journal: no record was acknowledged before the cut");
    return 0;
  end
  cut_head = record_number(cut_records[head].serial);
  if (cut_head >= jw_log.size() || cut_head % jw_slots != longint'(head)) begin
    fail($sformatf("journal: head slot %0d holds sequence %0d, which no record written to that slot had",
                   head, cut_records[head].serial));
    return 0;
  end
  if (acked_last != NEVER && acked_last > cut_head) begin
    fail($sformatf("journal: record %0d (%0s) was acknowledged at cycle %0d, past the head at record %0d",
                   acked_last, jw_kind_name(jw_log[acked_last].kind), jw_log[acked_last].acked,
                   cut_head));
  end

  // TAIL
  for (int k = jw_ckpts.size() - 1; k >= 0; k--) begin
    if (jw_ckpts[k].root_done == NEVER || last_root_part(k) > cut_head) continue;
    cut_checkpoint = k;
    cut_tail = jw_ckpts[k].start;
    break;
  end
  if (cut_head - cut_tail >= jw_slots) begin
    fail($sformatf("journal: %0d records from the tail at record %0d to the head, in %0d slots",
                   cut_head - cut_tail + 1, cut_tail, jw_slots));
    return 0;
  end

  // RECORDS FROM THE TAIL TO THE HEAD
  mismatches = 0;
  for (longint unsigned n = cut_tail; n <= cut_head; n++) begin
    slot = n % jw_slots;
    if (cut_records[slot].valid && cut_records[slot].kind == journal_kind_e'(jw_log[n].kind) &&
        cut_records[slot].serial == jw_log[n].seq && cut_records[slot].payload == jw_log[n].payload)
      continue;
    if (mismatches++ < 5) begin
      fail($sformatf("journal: slot %0d should hold record %0d (%0s, sequence %0d) at the cut and holds %0s kind %0d sequence %0d",
                     slot, n, jw_kind_name(jw_log[n].kind), jw_log[n].seq,
                     cut_records[slot].valid ? "valid" : "invalid", cut_records[slot].kind,
                     cut_records[slot].serial));
    end else begin
      error_count++;
    end
  end
  $display("COVER journal at the cut: %0d records written, head record %0d in slot %0d, tail record %0d of checkpoint %0d, last acknowledged record %0d",
           jw_log.size(), cut_head, head, cut_tail, cut_checkpoint, acked_last);
  return mismatches == 0;
endfunction

// The n-th trim page of an LPN, sorted by the cycle its command done was offered, needs n trim
// records of the LPN acknowledged before that cycle. Counts the trim pages whose covering record
// lies in the journal at the cut and those a completed checkpoint took.
function automatic void check_trims_before(input longint unsigned limit,
                                           output int unsigned in_journal,
                                           output int unsigned behind_tail);
  longint unsigned records_of_lpn[longint unsigned][$];
  longint unsigned offered_of_lpn[longint unsigned][$];
  longint unsigned lpn;
  int unsigned covered;
  int unsigned shown;
  in_journal = 0;
  behind_tail = 0;
  shown = 0;
  foreach (jw_log[n]) begin
    if (jw_log[n].kind == JW_TRIM && jw_log[n].acked != NEVER) begin
      records_of_lpn[jw_log[n].payload[78:48]].push_back(n);
    end
  end
  foreach (u_front.trim_log[t]) begin
    if (u_front.trim_log[t].offered >= limit) continue;
    offered_of_lpn[u_front.trim_log[t].lpn].push_back(u_front.trim_log[t].offered);
  end
  foreach (offered_of_lpn[l]) begin
    offered_of_lpn[l].sort();
    foreach (offered_of_lpn[l][k]) begin
      covered = 0;
      if (records_of_lpn.exists(l)) begin
        foreach (records_of_lpn[l][r]) begin
          if (jw_log[records_of_lpn[l][r]].acked < offered_of_lpn[l][k]) covered++;
        end
      end
      if (covered < k + 1) begin
        if (shown++ < 5) begin
          fail($sformatf("journal: trim %0d of LPN %0d, offered complete at cycle %0d, has %0d acknowledged trim records before it",
                         k + 1, l, offered_of_lpn[l][k], covered));
        end else begin
          error_count++;
        end
        break;
      end
      if (records_of_lpn[l][k] >= cut_tail) in_journal++;
      else behind_tail++;
    end
  end
endfunction

// A completed trim page whose record follows the latest start record, so that a cut now leaves
// it in the journal
function automatic bit trim_past_start();
  longint unsigned start;
  start = jw_ckpts.size() > 0 ? jw_ckpts[$].start : 0;
  for (longint unsigned n = jw_log.size(); n > start + 1; n--) begin
    if (jw_log[n-1].kind != JW_TRIM || jw_log[n-1].acked == NEVER) continue;
    foreach (u_front.trim_log[t]) begin
      if (u_front.trim_log[t].lpn == jw_log[n-1].payload[78:48] &&
          u_front.trim_log[t].offered >= jw_log[n-1].acked) begin
        return 1;
      end
    end
  end
  return 0;
endfunction

// A cut at a random cycle of mixed writes, trims and reads with GC running, a checkpoint after
// every four closes and a write-back of every dirty way
task automatic test_power_cut_journal();
  longint unsigned span;
  longint unsigned cut;
  longint unsigned keep_base[$];
  longint unsigned keep_limit[$];
  journal_kind_e sb_kinds[int unsigned][$];
  int sb_streams[int unsigned][$];
  journal_kind_e required[$];
  int required_streams[$];
  int unsigned position;
  int unsigned sb;
  int unsigned trims_in_journal;
  int unsigned trims_behind_tail;
  int unsigned checked_events;
  int unsigned directory_records;
  int unsigned erase_target;
  if (!$value$plusargs("superblock_erases=%d", erase_target)) erase_target = 12;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  dirty_ways_setting = 0;
  journal_size_setting = JOURNAL_BYTES;
  journal_high_setting = JOURNAL_RECORDS - 1024;
  ckpt_closes_setting = 4;
  flash_fast = 1;
  journal_start();
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  fork
    random_traffic(1000000, 0, span, 8, 48, 20, 65, 15);
  join_none
  while (superblock_erases() < erase_target && cycle < 6000000) @(posedge clk);
  repeat ($urandom % 20000) @(posedge clk);
  while (!trim_past_start() && cycle < 6500000) @(posedge clk);

  // CUT
  @(negedge clk);
  cut = cycle;
  traffic_stop = 1;
  u_front.keep_on_reset = 1;
  u_flash.power_cut();
  keep_base = {WB_BASE, JOURNAL_BASE};
  keep_limit = {WB_BASE + longint'(wb_slots_setting) * 4096, JOURNAL_BASE + jw_slots * 16};
  dram_power_cut(keep_base, keep_limit);
  rst_n = 1'b0;
  $display("COVER power cut at cycle %0d after %0d superblock erases, %0d programs cut, %0d ring slots unfreed",
           cut, superblock_erases(), u_flash.cut_programs, u_front.wb_slots - u_front.ring_free);
  repeat (50) @(posedge clk);
  while (traffic_running) @(posedge clk);
  if (!check_journal_region(cut)) return;

  // TRIMS
  check_trims_before(cut, trims_in_journal, trims_behind_tail);

  // DIRECTORY
  // Each directory change was judged against its record when it was written
  directory_records = 0;
  for (longint unsigned n = cut_tail; n <= cut_head; n++) begin
    if (jw_log[n].kind == JW_DIR_DELTA) directory_records++;
  end

  // SUPERBLOCKS
  // The opens and closes the flash port showed, and each erase followed by another open, must
  // appear in this order among the superblock's acknowledged records
  foreach (jw_log[n]) begin
    if (!(jw_log[n].kind inside {JW_SB_OPEN, JW_SB_CLOSE, JW_SB_ERASE})) continue;
    if (jw_log[n].acked == NEVER || jw_log[n].acked > cut) continue;
    sb = jw_log[n].payload[11:0];
    sb_kinds[sb].push_back(journal_kind_e'(jw_log[n].kind));
    sb_streams[sb].push_back(int'(jw_log[n].payload[13:12]));
  end
  checked_events = 0;
  foreach (u_flash.sb_events[s]) begin
    required.delete();
    required_streams.delete();
    foreach (u_flash.sb_events[s][e]) begin
      if (u_flash.sb_events[s][e].cycle >= cut) break;
      if (u_flash.sb_events[s][e].kind == JR_SB_ERASE &&
          (e + 1 >= u_flash.sb_events[s].size() || u_flash.sb_events[s][e+1].cycle >= cut))
        continue;
      required.push_back(u_flash.sb_events[s][e].kind);
      required_streams.push_back(u_flash.sb_events[s][e].stream);
    end
    position = 0;
    foreach (required[e]) begin
      while (sb_kinds.exists(s) && position < sb_kinds[s].size() &&
             sb_kinds[s][position] != required[e])
        position++;
      checked_events++;
      if (!sb_kinds.exists(s) || position >= sb_kinds[s].size()) begin
        fail($sformatf("journal: superblock %0d has no acknowledged %0s record for event %0d of %0d seen at the flash port",
                       s, required[e].name(), e + 1, required.size()));
        break;
      end
      if (required[e] == JR_SB_OPEN && required_streams[e] >= 0 && required_streams[e] < 4 &&
          sb_streams[s][position] != required_streams[e]) begin
        fail($sformatf("journal: open record of superblock %0d names stream %0d, the flash port saw stream %0d",
                       s, sb_streams[s][position], required_streams[e]));
      end
      position++;
    end
  end
  check_open_before_program();
  $display("COVER journal %0d checkpoints, %0d trim pages with their record in the journal and %0d behind the tail, %0d superblock events, %0d directory records from the tail, %0d directory changes by record, %0d trims kept by the front end",
           jw_ckpts.size(), trims_in_journal, trims_behind_tail, checked_events,
           directory_records, dir_by_record, u_front.kept_trims.size());
  check_event("superblock_erases", superblock_erases(), erase_target);
  if (trims_in_journal == 0) fail("journal: no trim record of a completed trim lies in the journal at the cut");
  if (checked_events == 0) fail("journal: no superblock event seen before the cut");
  if (dir_by_record == 0) fail("journal: no directory change before the cut followed its record");
  if (cut_checkpoint < 0) fail("journal: no checkpoint completed before the cut");
endtask

// Writes, trims and GC with one flush among them, and a cut at a random cycle after the flush.
// Checkpoints start only at the reserve, so the records of the flushed commands normally still
// lie in the journal. Write-backs of every dirty way keep directory records going, because
// the traffic touches only a few map pages and the cache holds them all.
task automatic test_power_cut_flush();
  longint unsigned span;
  longint unsigned cut;
  longint unsigned flush_issued;
  longint unsigned flush_accepted;
  longint unsigned flush_done;
  longint unsigned done_before;
  longint unsigned keep_base[$];
  longint unsigned keep_limit[$];
  longint unsigned last_before;
  int unsigned trims_in_journal;
  int unsigned trims_behind_tail;
  int unsigned directory_records;
  int unsigned block_records;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  dirty_ways_setting = 0;
  journal_size_setting = JOURNAL_BYTES;
  journal_high_setting = 32'hF_FFFF;
  ckpt_closes_setting = 16'hFFFF;
  flash_fast = 1;
  journal_start();
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  fork
    random_traffic(1000000, 0, span, 8, 48, 20, 65, 15);
  join_none
  while (superblock_erases() < 4 && cycle < 4000000) @(posedge clk);

  // FLUSH
  done_before = u_front.flushes_done;
  flush_issued = cycle;
  flush();
  while (u_front.flushes_done == done_before && cycle < flush_issued + 1000000) @(posedge clk);
  if (u_front.flushes_done == done_before) begin
    fail("flush among writes and trims never completed");
    return;
  end
  flush_accepted = u_front.flush_log[$].accepted;
  flush_done = u_front.flush_log[$].offered;
  $display("COVER flush sent at cycle %0d, accepted at %0d, offered complete at %0d", flush_issued,
           flush_accepted, flush_done);
  repeat ($urandom % 20000) @(posedge clk);

  // CUT
  @(negedge clk);
  cut = cycle;
  traffic_stop = 1;
  u_front.keep_on_reset = 1;
  u_flash.power_cut();
  keep_base = {WB_BASE, JOURNAL_BASE};
  keep_limit = {WB_BASE + longint'(wb_slots_setting) * 4096, JOURNAL_BASE + jw_slots * 16};
  dram_power_cut(keep_base, keep_limit);
  rst_n = 1'b0;
  $display("COVER power cut at cycle %0d, %0d cycles after the flush completed", cut,
           cut - flush_done);
  repeat (50) @(posedge clk);
  while (traffic_running) @(posedge clk);
  if (!check_journal_region(cut)) return;

  // RECORDS BEFORE THE FLUSH
  // Every record written before the flush was accepted was acknowledged before it completed, and
  // so lies at or before the head
  last_before = NEVER;
  foreach (jw_log[n]) if (jw_log[n].written < flush_accepted) last_before = n;
  if (last_before != NEVER && (jw_log[last_before].acked == NEVER ||
                               jw_log[last_before].acked > flush_done)) begin
    fail($sformatf("journal: record %0d (%0s), written before the flush was accepted, was not acknowledged when the flush completed",
                   last_before, jw_kind_name(jw_log[last_before].kind)));
  end
  if (last_before != NEVER && last_before > cut_head) begin
    fail($sformatf("journal: record %0d, written before the flush was accepted, lies past the head at record %0d",
                   last_before, cut_head));
  end

  // TRIMS AND TABLE CHANGES BEFORE THE FLUSH
  check_trims_before(flush_accepted, trims_in_journal, trims_behind_tail);
  directory_records = 0;
  block_records = 0;
  for (longint unsigned n = cut_tail; n <= cut_head; n++) begin
    if (jw_log[n].acked == NEVER || jw_log[n].acked > flush_done) continue;
    if (jw_log[n].kind inside {JW_DIR_DELTA, JW_MAP_LOST}) directory_records++;
    if (jw_log[n].kind inside {JW_SB_ERASE, JW_REMAP}) block_records++;
  end
  $display("COVER flush: %0d checkpoints, %0d trim pages before it with their record in the journal and %0d behind the tail, %0d directory and %0d block-table records acknowledged before it lie in the journal, %0d directory changes by record",
           jw_ckpts.size(), trims_in_journal, trims_behind_tail, directory_records,
           block_records, dir_by_record);
  if (trims_in_journal == 0) fail("journal: no trim before the flush has its record in the journal at the cut");
  if (directory_records == 0) fail("journal: no directory record acknowledged before the flush lies in the journal at the cut");
endtask
