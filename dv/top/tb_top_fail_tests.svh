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
    if (u_flash.bad_block_fault[bad_key] != i) continue;
    if (u_flash.fault_log[i].spare_expected) owed_spares++;
    else unspared++;
    foreach (u_flash.fault_log[i].data_ids[k]) begin
      if (!programmed_at.exists(u_flash.fault_log[i].data_ids[k])) begin
        fail($sformatf("data id %0h of the failed program on die %0d page %0d was never programmed again",
                       u_flash.fault_log[i].data_ids[k], u_flash.fault_log[i].die,
                       u_flash.fault_log[i].page));
      end
    end
  end
  $display("COVER faults %0d (program %0d, erase %0d), spares owed %0d bound %0d, without spare %0d, retired %0d",
           u_flash.fault_log.size(), u_flash.program_fails, u_flash.erase_fails, owed_spares,
           u_flash.spare_of_grown.num(), unspared, u_flash.retired_sb.num());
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
  if ((u_flash.program_fails != 0) != ((stats.irq & IRQ_PROGRAM_FAIL) != 0)) begin
    fail($sformatf("program-fail interrupt bit is %0d after %0d program fails",
                   (stats.irq & IRQ_PROGRAM_FAIL) != 0, u_flash.program_fails));
  end
  if ((u_flash.erase_fails != 0) != ((stats.irq & IRQ_ERASE_FAIL) != 0)) begin
    fail($sformatf("erase-fail interrupt bit is %0d after %0d erase fails",
                   (stats.irq & IRQ_ERASE_FAIL) != 0, u_flash.erase_fails));
  end
  if ((unspared != 0) != ((stats.irq & IRQ_OUT_OF_SPARES) != 0)) begin
    fail($sformatf("out-of-spares interrupt bit is %0d with %0d failed blocks left without a spare",
                   (stats.irq & IRQ_OUT_OF_SPARES) != 0, unspared));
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
  if (no_spare) spare_limit_setting = 0;
  if (stream == STREAM_MAP) dirty_ways_setting = 0;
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
  if (!no_spare && u_flash.spare_of_grown.num() == 0) fail("the failed block never used a spare");
  if (no_spare && u_flash.spare_of_grown.num() != 0) fail("a spare was used beyond SPARE_LIMIT 0");
  if (stream == STREAM_MAP) push_to_flash(2000, 0, 1000, 1500);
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
  if (u_flash.spare_of_grown.num() != 1) begin
    fail($sformatf("%0d spares used, expected exactly one", u_flash.spare_of_grown.num()));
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
  start_up();
  u_flash.add_fault(0, STREAM_ANY_CODE, -1, -1, -1, 4'b0000, 12, 30);
  random_traffic(2000, 0, 200000, 64, 64, 45, 40, 10);
  settle();
  $display("COVER %0d random program fails", u_flash.program_fails);
  if (u_flash.program_fails == 0) fail("no program failed at random");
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
    while (!no_spare && !u_flash.spare_of_grown.exists(bad_key) && rounds < 60) begin
      churn(500, span, 48);
      rounds++;
    end
    churn(2000, span, 48);
    $display("COVER erase fail of superblock %0d die %0d plane %0d, spare %0d",
             u_flash.fault_log[0].sb, u_flash.fault_log[0].die, u_flash.fault_log[0].plane,
             u_flash.spare_of_grown.exists(bad_key) ? int'(u_flash.spare_of_grown[bad_key]) : -1);
    if (!no_spare && !u_flash.spare_of_grown.exists(bad_key)) begin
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
  record.valid = bits[127:124] >= 1 && bits[127:124] <= 12 && journal_crc(bits[127:8]) == bits[7:0];
  return record;
endfunction

function automatic bit sequence_newer(int unsigned a, int unsigned b);
  int unsigned difference;
  difference = (a - b) % SEQ_MOD;
  return difference >= 1 && difference < SEQ_MOD / 2;
endfunction

function automatic longint unsigned acked_at(int unsigned index);
  longint unsigned slot;
  slot = (JOURNAL_BASE >> 4) + index;
  return record_acked_at.exists(slot) ? record_acked_at[slot] : NEVER;
endfunction

// The journal after the cut, from a format with no checkpoint since: the head as the
// specification finds it, every record up to it intact, a record for every acknowledged trim page
// written before its command done was offered, and the open, close and erase of each superblock
// that the flash port showed
task automatic check_journal(input longint unsigned cut);
  record_t records[];
  int newest;
  int head;
  int unsigned broken;
  longint unsigned trim_acks[longint unsigned][$];
  longint unsigned trims_of_lpn[longint unsigned][$];
  journal_kind_e sb_kinds[int unsigned][$];
  int sb_streams[int unsigned][$];
  journal_kind_e required[$];
  int required_streams[$];
  int unsigned position;
  int unsigned sb;
  int unsigned covered;
  int unsigned checked_trims;
  int unsigned checked_events;
  int unsigned written;
  int unsigned bad_checks;
  records = new[JOURNAL_RECORDS];
  newest = -1;
  written = 0;
  bad_checks = 0;
  for (int unsigned i = 0; i < JOURNAL_RECORDS; i++) begin
    records[i] = journal_record(i);
    if (records[i].kind != JR_NONE || records[i].serial != 0 || records[i].payload != 0) written++;
    if (!records[i].valid && records[i].kind inside {[JR_TRIM : JR_MAP_LOST]}) bad_checks++;
    if (!records[i].valid) continue;
    if (newest < 0 || sequence_newer(records[i].serial, records[newest].serial)) newest = i;
  end
  $display("COVER journal slots not zero %0d, with a kind but a wrong check %0d", written,
           bad_checks);
  if (newest < 0) begin
    fail("journal: no valid record after the cut");
    return;
  end

  // HEAD
  // The journal never wrapped, so the walk back stops at sequence 0
  head = newest;
  for (int unsigned k = 1; k <= 32 && k <= records[newest].serial; k++) begin
    position = (newest + JOURNAL_RECORDS - k) % JOURNAL_RECORDS;
    if (!records[position].valid ||
        records[position].serial != (records[newest].serial - k) % SEQ_MOD) begin
      head = int'((position + JOURNAL_RECORDS - 1) % JOURNAL_RECORDS);
    end
  end
  $display("COVER journal newest slot %0d sequence %0d, head slot %0d", newest,
           records[newest].serial, head);
  broken = 0;
  for (int i = 0; i <= head; i++) begin
    if (!records[i].valid || records[i].serial != i) begin
      if (broken < 5) begin
        fail($sformatf("journal: slot %0d before the head holds %0s sequence %0d",
                       i, records[i].valid ? "valid" : "no valid record with",
                       records[i].serial));
      end
      broken++;
      continue;
    end
    if (records[i].kind == JR_CKPT_START || records[i].kind == JR_CKPT_ROOT) begin
      fail($sformatf("journal: checkpoint record at slot %0d with no flush, no close trigger and the fill below JOURNAL_HIGH",
                     i));
    end
    if (records[i].kind == JR_TRIM) begin
      trim_acks[records[i].payload[78:48]].push_back(acked_at(i));
    end
    if (records[i].kind inside {JR_SB_OPEN, JR_SB_CLOSE, JR_SB_ERASE} && acked_at(i) <= cut) begin
      sb = records[i].payload[11:0];
      sb_kinds[sb].push_back(records[i].kind);
      sb_streams[sb].push_back(int'(records[i].payload[13:12]));
    end
  end

  // TRIMS
  // Sorted by the cycle its command done was offered, the n-th trim page of an LPN needs n
  // records of the LPN acknowledged before that cycle
  foreach (u_front.trim_log[i]) begin
    trims_of_lpn[u_front.trim_log[i].lpn].push_back(u_front.trim_log[i].offered);
  end
  checked_trims = 0;
  foreach (trims_of_lpn[lpn]) begin
    trims_of_lpn[lpn].sort();
    foreach (trims_of_lpn[lpn][n]) begin
      covered = 0;
      if (trim_acks.exists(lpn)) begin
        foreach (trim_acks[lpn][r]) if (trim_acks[lpn][r] < trims_of_lpn[lpn][n]) covered++;
      end
      checked_trims++;
      if (covered < n + 1) begin
        fail($sformatf("journal: trim %0d of LPN %0d, offered complete at cycle %0d, has %0d acknowledged trim records before it",
                       n + 1, lpn, trims_of_lpn[lpn][n], covered));
        break;
      end
    end
  end

  // SUPERBLOCKS
  // The opens and closes the flash port showed, and each erase followed by another open, must
  // appear in this order among the superblock's records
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
  $display("COVER journal %0d records to the head, %0d trim pages and %0d superblock events checked, %0d trims kept by the front end",
           head + 1, checked_trims, checked_events, u_front.kept_trims.size());
  if (checked_trims == 0) fail("journal: no trim completed before the cut");
  if (checked_events == 0) fail("journal: no superblock event seen before the cut");
endtask

// A cut at a random cycle of mixed writes, trims and reads with GC running, then the journal
task automatic test_power_cut_journal();
  longint unsigned span;
  longint unsigned cut;
  longint unsigned keep_base[$];
  longint unsigned keep_limit[$];
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  journal_size_setting = JOURNAL_BYTES;
  journal_high_setting = JOURNAL_RECORDS - 1024;
  ckpt_closes_setting = 0;
  flash_fast = 1;
  ack_watch_base = JOURNAL_BASE;
  ack_watch_limit = JOURNAL_BASE + JOURNAL_BYTES;
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  fork
    random_traffic(1000000, 0, span, 8, 48, 20, 65, 15);
  join_none
  while (superblock_erases() < 12 && cycle < 6000000) @(posedge clk);
  repeat ($urandom % 20000) @(posedge clk);

  // CUT
  @(negedge clk);
  cut = cycle;
  traffic_stop = 1;
  u_front.keep_on_reset = 1;
  u_flash.power_cut();
  keep_base = {WB_BASE, JOURNAL_BASE};
  keep_limit = {WB_BASE + longint'(wb_slots_setting) * 4096, JOURNAL_BASE + JOURNAL_BYTES};
  dram_power_cut(keep_base, keep_limit);
  rst_n = 1'b0;
  $display("COVER power cut at cycle %0d after %0d superblock erases, %0d programs cut, %0d ring slots unfreed",
           cut, superblock_erases(), u_flash.cut_programs, u_front.wb_slots - u_front.ring_free);
  repeat (50) @(posedge clk);
  while (traffic_running) @(posedge clk);
  check_journal(cut);
endtask
