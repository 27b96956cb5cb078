// Directed and random tests of the map cache, included in the harness.

// SETUP
int dirty_ways = 8;
int set_id;
int set_list[$];

task automatic start_phase(int ways);
  cfg = '0;
  cfg.enable = 1;
  cfg.cache_base = CACHE_BASE;
  cfg.dir_base = 40'h30_0000_0000;
  cfg.wb_base = 40'h20_0000_0000;
  cfg.wb_slots = MM_WB_SLOT_W'(wb_slot_count);
  cfg.dirty_ways = 5'(ways);
  cfg.free_critical = 6;
  cfg.free_low = 8;
  cfg.die_cap = 2;
  cfg.cache_ways = 5'd16;
  cfg.cache_set_bits = 5'd31;
  new_phase_counters();
  reset_block(5);
  wait_sweep();
endtask

task automatic finish_test();
  int total;
  total = errors + u_dram.errors;
  $display("[%s] %0d operations, %0d cycles, %0d checks failed", NAME, ops.size(), cycle, total);
  if (total == 0) $display("TEST PASSED");
  else $display("TEST FAILED");
  $finish;
endtask

// A set with at least count discovered pages.
task automatic pick_set(int count, int pages = CACHE_SLOTS * 3 / 2);
  discover_sets(pages, 100);
  set_id   = fullest_set();
  set_list = set_pages[set_id];
  $display("[%s] set %0d holds %0d discovered pages", NAME, set_id, set_list.size());
  if (set_list.size() < count) begin
    $error("setup: set %0d has %0d pages, the test needs %0d", set_id, set_list.size(), count);
    errors++;
    finish_test();
  end
endtask

// Fills ways of the chosen set with dirty pages set_list[first..first+count-1].
task automatic dirty_ways_of_set(int first, int count);
  int pages[$];
  for (int index = first; index < first + count; index++) pages.push_back(set_list[index]);
  dirty_pages(pages);
  wait_quiet(50000, "dirty set");
endtask

task automatic wait_held(bit reads, bit writes);
  longint start;
  start = cycle;
  while ((reads && u_dram.held_reads() == 0) || (writes && u_dram.held_writes() == 0)) begin
    @(posedge clk);
    if (cycle - start > 5000) begin
      $error("setup: no DRAM access was caught by the hold");
      errors++;
      break;
    end
  end
endtask

task automatic hold_reads_of_slot(int slot, int count, bit serve);
  if (serve) begin
    u_dram.hold_serve_lo = slot_base_address(slot);
    u_dram.hold_serve_hi = slot_base_address(slot) + SLOT_BYTES;
    u_dram.hold_serve_count = count;
  end else begin
    u_dram.hold_return_lo = slot_base_address(slot);
    u_dram.hold_return_hi = slot_base_address(slot) + SLOT_BYTES;
    u_dram.hold_return_count = count;
  end
endtask

// Loads other pages of the set until page mpn has been replaced, at most rounds times.
task automatic evict_page(int mpn, int rounds);
  int loads_before;
  for (int round = 0; round < rounds; round++) begin
    if (!slot_page.exists(page_slot[mpn]) || slot_page[page_slot[mpn]] != mpn) return;
    foreach (set_list[index]) begin
      if (set_list[index] != mpn)
        void'(issue(GC, XOP_LOOKUP, page_lpn(set_list[index], 1 + round)));
    end
    wait_quiet(100000, "eviction round");
    wait_writebacks(20000);
  end
  if (slot_page[page_slot[mpn]] == mpn) begin
    $error("setup: map page %0d was not evicted after %0d rounds", mpn, rounds);
    errors++;
  end
endtask

function automatic int loaded_page(int start);
  int page;
  page = start;
  while (never_written(page)) page++;
  return page;
endfunction

// TESTS
task automatic test_smoke();
  start_phase(dirty_ways);
  traffic_pages = 8;
  random_traffic(3000);
  close_phase();
endtask

task automatic test_hit_rate();
  int pages;
  int ids[$];
  longint first_accept;
  longint last_answer;
  longint misses_before;
  real rate;
  u_dram.read_latency_min = 30;
  u_dram.read_latency_max = 30;
  u_dram.write_latency_min = 30;
  u_dram.write_latency_max = 30;
  u_dram.stall_percent = 0;
  auto_cas = 0;
  start_phase(dirty_ways);
  pages = 160;
  for (int page = 0; page < pages; page++) void'(issue(CMD, XOP_LOOKUP, page_lpn(page * 7, 3)));
  wait_quiet(100000, "warm-up");
  misses_before = stat_misses;
  for (int index = 0; index < 20000; index++) begin
    ids.push_back(issue(CMD, XOP_LOOKUP, page_lpn(int'($urandom % pages) * 7, int'($urandom % 4096))
                  ));
  end
  wait_quiet(200000, "hit-rate run");
  first_accept = ops[ids[0]].accepted;
  last_answer  = 0;
  foreach (ids[index])
    if (ops[ids[index]].answered > last_answer) last_answer = ops[ids[index]].answered;
  rate = real'(ids.size()) / real'(last_answer - first_accept + 1);
  $display("MEASURE xlt_hit_rate %0.3f", rate);
  $display("[%s] %0d lookups in %0d cycles, %0d misses during the run", NAME, ids.size(),
           last_answer - first_accept + 1, stat_misses - misses_before);
  expect_true(rate >= 0.85, $sformatf("hit rate %0.3f below 0.85", rate));
  close_phase();
endtask

// Case 1: the fill of a taken way waits for an entry read of the old page.
task automatic test_case1();
  int page_a;
  int page_b;
  int lookup;
  int write;
  int slot_a;
  start_phase(16);
  pick_set(18);
  dirty_ways_of_set(1, 15);
  page_a = set_list[0];
  page_b = set_list[16];
  lookup_wait(page_lpn(page_a, 9));
  slot_a = page_slot[page_a];
  hold_reads_of_slot(slot_a, 1, 1);
  lookup = issue(CMD, XOP_LOOKUP, page_lpn(page_a, 9));
  wait_held(1, 0);
  write = issue_write(CMD, page_lpn(page_b, 11));
  wait_cycles(600);
  expect_true(!ops[write].done, "case 1: the write to B finished while the fill had to wait");
  expect_true(!ops[lookup].done, "case 1: the held lookup finished while held");
  u_dram.release_holds();
  wait_op(write);
  wait_op(lookup);
  expect_true(page_slot[page_b] == slot_a, $sformatf(
              "case 1: B was loaded into slot %0d, not into A's slot %0d", page_slot[page_b], slot_a
              ));
  close_phase();
endtask

// Cases 2 and 3: a lookup and a take of its way close together, swept over the gap.
task automatic test_take_sweep(bit request_behind_take);
  int page_a;
  int page_b;
  start_phase(16);
  pick_set(18);
  dirty_ways_of_set(1, 15);
  page_a = set_list[0];
  page_b = set_list[16];
  // A write-back started on the side would free a second way, so none completes here.
  hold_wb_done = 1;
  if (trace_on) begin
    foreach (set_list[index]) begin
      $display("set page %0d: map page %0d slot %0d", index, set_list[index],
               page_slot[set_list[index]]);
    end
  end
  for (int gap = 0; gap < 16; gap++) begin
    int current;
    int other;
    int lookup;
    int take;
    int held;
    int way_slot;
    current = gap % 2 == 0 ? page_a : page_b;
    other   = gap % 2 == 0 ? page_b : page_a;
    lookup_wait(page_lpn(current, 30 + gap));
    way_slot = page_slot[current];
    hold_reads_of_slot(way_slot, 1, 1);
    if (!request_behind_take) begin
      lookup = issue(CMD, XOP_LOOKUP, page_lpn(current, 30 + gap));
      wait_cycles(gap);
      take = issue(GC, XOP_LOOKUP, page_lpn(other, 40 + gap));
    end else begin
      take = issue(GC, XOP_LOOKUP, page_lpn(other, 40 + gap));
      wait_cycles(gap);
      lookup = issue(CMD, XOP_LOOKUP, page_lpn(current, 30 + gap));
    end
    wait_cycles(300);
    held = u_dram.held_reads();
    u_dram.release_holds();
    wait_op(lookup);
    wait_op(take);
    $display("[%s] gap %0d: held %0d, lookup %0d..%0d %s, take %0d..%0d, %0d now in slot %0d",
             NAME, gap, held, ops[lookup].accepted, ops[lookup].answered, entry_text(
             ops[lookup].old), ops[take].accepted, ops[take].answered, other, page_slot[other]);
    expect_true(page_slot[other] == way_slot, $sformatf(
                "setup: map page %0d went to slot %0d, not to the only clean way %0d",
                other,
                page_slot[other],
                way_slot
                ));
    wait_quiet(50000, "take sweep");
  end
  hold_wb_done = 0;
  close_phase();
endtask

// Case 4: one held entry read keeps the ring head while other traffic fills the ring.
task automatic test_case4();
  int held;
  longint blocked_before;
  start_phase(dirty_ways);
  for (int page = 0; page < 32; page++) void'(issue(CMD, XOP_LOOKUP, page_lpn(page * 3, 1)));
  void'(issue(CMD, XOP_LOOKUP, page_lpn(loaded_page(0), 1)));
  wait_quiet(50000, "warm-up");
  hold_reads_of_slot(page_slot[loaded_page(0)], 1, 1);
  held = issue(CMD, XOP_LOOKUP, page_lpn(loaded_page(0), 2));
  wait_held(1, 0);
  blocked_before = blocked_cycles[CMD];
  for (int index = 0; index < 700; index++) begin
    int page;
    page = 3 + 3 * int'($urandom % 31);
    if (index % 3 == 0) void'(issue_write(CMD, page_lpn(page, int'($urandom % 64))));
    else void'(issue(CMD, XOP_LOOKUP, page_lpn(page, int'($urandom % 64))));
    if (index % 4 == 0) void'(issue(GC, XOP_LOOKUP, page_lpn(page, int'($urandom % 64))));
  end
  wait_cycles(3000);
  expect_true(blocked_cycles[CMD] > blocked_before,
              "case 4: request ready never dropped while the ring head was held");
  expect_true(!ops[held].done, "case 4: the held lookup finished while held");
  u_dram.release_holds();
  close_phase();
endtask

// Case 5: a release waits for an older read of the slot and for its wbdone.
task automatic test_case5();
  int write;
  int lookup;
  int cas;
  int released;
  longint lpn;
  longint line_address;
  auto_cas = 0;
  start_phase(dirty_ways);
  lpn = page_lpn(loaded_page(11), 77);
  lookup_wait(lpn);
  write = issue_write(CMD, lpn);
  wait_op(write);
  line_address = slot_base_address(page_slot[loaded_page(11)]) + ((lpn % 4096) * 4 / 32) * 32;
  u_dram.hold_return_lo = line_address;
  u_dram.hold_return_hi = line_address + 32;
  u_dram.hold_return_count = 1;
  lookup = issue(CMD, XOP_LOOKUP, lpn);
  wait_held(1, 0);
  wait_cycles(100);
  hold_wbdone = 1;
  cas = issue_cas_for(write);
  wait_op(cas);
  released = releases_seen;
  wait_cycles(400);
  expect_true(releases_seen == released, "case 5: release left while the older read was held");
  u_dram.release_holds();
  wait_op(lookup);
  expect_true(ops[lookup].old == ops[write].value, $sformatf(
              "case 5: the held lookup returned %s, its read was served before the swap",
              entry_text(
                  ops[lookup].old
              )
              ));
  wait_cycles(400);
  expect_true(releases_seen == released, "case 5: release left before the wbdone of the lookup");
  hold_wbdone = 0;
  close_phase();
  expect_true(releases_seen == released + 1, "case 5: the release did not leave after wbdone");
endtask

// Case 6: a swap behind a held write of the same entry fails.
task automatic test_case6();
  int first;
  int second;
  int cas;
  longint lpn;
  longint line_address;
  auto_cas = 0;
  start_phase(dirty_ways);
  lpn = page_lpn(loaded_page(12), 300);
  lookup_wait(lpn);
  first = issue_write(CMD, lpn);
  wait_op(first);
  line_address = slot_base_address(page_slot[loaded_page(12)]) + ((lpn % 4096) * 4 / 32) * 32;
  u_dram.hold_write_lo = line_address;
  u_dram.hold_write_hi = line_address + 32;
  u_dram.hold_write_count = 1;
  second = issue_write(CMD, lpn);
  wait_held(0, 1);
  cas = issue_cas_for(first);
  wait_cycles(500);
  expect_true(!ops[second].done,
              "case 6: the write finished before its DRAM write was acknowledged");
  expect_true(!ops[cas].done, "case 6: the swap finished while the line had a write in flight");
  u_dram.release_holds();
  wait_op(cas);
  wait_op(second);
  expect_true(!ops[cas].cas_ok, "case 6: the swap of the older slot won");
  expect_true(ops[cas].old == ops[second].value, $sformatf(
              "case 6: the swap read %s, expected the newer slot", entry_text(ops[cas].old)));
  expect_true(ops[second].old == ops[first].value,
              "case 6: the write did not return the first slot");
  void'(issue_cas_for(second));
  wait_quiet(20000, "case 6");
  lookup_wait(lpn);
  close_phase();
endtask

// Case 7: a stale swap after two completed writes fails.
task automatic test_case7();
  int first;
  int second;
  int cas;
  int lookup;
  longint lpn;
  auto_cas = 0;
  start_phase(dirty_ways);
  lpn   = page_lpn(13, 4000);
  first = issue_write(CMD, lpn);
  wait_op(first);
  second = issue_write(CMD, lpn);
  wait_op(second);
  cas = issue_cas_for(first);
  wait_op(cas);
  expect_true(!ops[cas].cas_ok, "case 7: the stale swap won");
  lookup = issue(CMD, XOP_LOOKUP, lpn);
  wait_op(lookup);
  expect_true(ops[lookup].old == ops[second].value, $sformatf(
              "case 7: lookup returned %s, expected the second write", entry_text(ops[lookup].old)
              ));
  void'(issue_cas_for(second));
  close_phase();
endtask

// Cases 8 and 10 and DR-04: an update during a write-back, then eviction and read-back.
task automatic test_writeback_update(bit hold_snapshot, bit pressure);
  int page_a;
  int first;
  int second;
  int reload;
  int loads_before;
  longint lpn;
  start_phase(0);
  pick_set(20);
  page_a = set_list[0];
  lpn = page_lpn(page_a, 21);
  wb_snap_min = 1;
  wb_snap_max = 4;
  if (hold_snapshot) hold_wb_snap = 1;
  else hold_wb_done = 1;
  lookup_wait(lpn);
  first = issue_write(CMD, lpn);
  wait_op(first);
  begin
    longint start;
    start = cycle;
    while (!writebacks_of.exists(page_a) && cycle - start < 5000) @(posedge clk);
    expect_true(writebacks_of.exists(page_a),
                "write-back: no write-back of a dirty page with DIRTY_WAYS 0");
  end
  wait_cycles(20);
  second = issue_write(CMD, lpn);
  wait_op(second);
  if (pressure) begin
    int pages[$];
    for (int index = 1; index < 8; index++) pages.push_back(set_list[index]);
    dirty_pages(pages);
    dirty_pages(pages);
  end
  wait_cycles(800);
  expect_true(writebacks_of[page_a] == 1, $sformatf(
              "write-back: map page %0d started %0d write-backs while the first was held",
              page_a,
              writebacks_of[page_a]
              ));
  hold_wb_snap = 0;
  hold_wb_done = 0;
  wait_quiet(50000, "write-backs");
  wait_writebacks(50000);
  wait_quiet(50000, "write-backs");
  wait_writebacks(50000);
  begin
    longint start;
    start = cycle;
    while (writebacks_of[page_a] < 2 && cycle - start < 3000) @(posedge clk);
    wait_writebacks(50000);
    $display("[%s] map page %0d written back %0d times, %0d cycles waited for the second", NAME,
             page_a, writebacks_of[page_a], cycle - start);
  end
  loads_before = gtd_lookups.exists(page_a) ? gtd_lookups[page_a] : 0;
  evict_page(page_a, 8);
  if (!hold_snapshot) begin
    expect_true(
        writebacks_of[page_a] >= 2 && last_wb_done[page_a] <
                last_fill_done[slot_page[page_slot[page_a]]],
        $sformatf(
        "write-back: map page %0d, re-dirtied during its write-back, was evicted after %0d write-backs",
        page_a,
        writebacks_of[page_a]
        ));
  end
  reload = issue(CMD, XOP_LOOKUP, lpn);
  wait_op(reload);
  expect_true(gtd_lookups[page_a] > loads_before,
              "write-back: the read-back did not reload the page");
  close_phase();
endtask

// Case 9 and parked requests: every way of the set dirty.
task automatic test_dirty_set(bit hold_directory, int extra_pages);
  int parked [$];
  int page_a;
  int page_b;
  start_phase(16);
  pick_set(16 + extra_pages);
  dirty_ways_of_set(0, 16);
  wb_snap_min  = 1;
  wb_snap_max  = 10;
  // Write-backs finish only after the parked requests have been checked.
  hold_wb_done = 1;
  for (int index = 0; index < extra_pages; index++) begin
    parked.push_back(issue(CMD, XOP_LOOKUP, page_lpn(set_list[16+index], 3)));
    parked.push_back(issue_write(CMD, page_lpn(set_list[16+index], 4)));
    parked.push_back(issue(GC, XOP_LOOKUP, page_lpn(set_list[16+index], 5)));
  end
  wait_cycles(1500);
  foreach (parked[index]) begin
    expect_true(!ops[parked[index]].done, $sformatf(
                "parked: %s finished while every way was dirty or writing", op_text(parked[index])
                ));
  end
  expect_true(wb_jobs.size() != 0, "parked: no write-back started for a set with no clean way");
  hold_wb_done = 0;
  foreach (parked[index]) wait_op(parked[index], 100000);
  if (hold_directory) begin
    page_b = set_list[16];
    page_a = replaced_page.exists(page_b) ? replaced_page[page_b] : -1;
    expect_true(page_a >= 0 && last_wb_done.exists(page_a
                ) && last_wb_done[page_a] < last_fill_done[page_b], $sformatf(
                "case 9: B replaced page %0d before its directory update", page_a));
    if (page_a >= 0) begin
      int loads_before;
      loads_before = gtd_lookups[page_a];
      lookup_wait(page_lpn(page_a, 5));
      expect_true(gtd_lookups[page_a] > loads_before, "case 9: page A was not reloaded");
    end
  end
  close_phase();
endtask

// Many requests to one map page while its load is held.
task automatic test_coalesce();
  int page;
  int ids  [$];
  start_phase(dirty_ways);
  page = 3500;
  while (never_written(page)) page++;
  hold_flash = 1;
  for (int index = 0; index < 60; index++) begin
    longint lpn;
    lpn = page_lpn(page, int'($urandom % 12));
    case (index % 5)
      0, 1: ids.push_back(issue(CMD, XOP_LOOKUP, lpn));
      2: ids.push_back(issue_write(CMD, lpn));
      3: ids.push_back(issue(GC, XOP_LOOKUP, lpn));
      default: ids.push_back(issue(CMD, XOP_TRIM, lpn));
    endcase
  end
  wait_cycles(800);
  expect_true(gtd_lookups.exists(page) && gtd_lookups[page] == 1, $sformatf(
              "coalesce: %0d directory lookups for one loading page",
              gtd_lookups.exists(
                  page
              ) ? gtd_lookups[page] : 0
              ));
  foreach (ids[index])
    expect_true(!ops[ids[index]].done, "coalesce: a request finished before the load");
  hold_flash = 0;
  wait_quiet(50000, "coalesce");
  expect_true(gtd_lookups[page] == 1, "coalesce: the page was loaded more than once");
  close_phase();
endtask

// A trim to a page that is still loading.
task automatic test_trim_loading();
  int page;
  int trim;
  int lookup;
  longint lpn;
  start_phase(dirty_ways);
  page = 3600;
  while (never_written(page)) page++;
  lpn = page_lpn(page, 0);
  while (!mm_entry_is_ppa(initial_image_entry(lpn))) lpn++;
  hold_flash = 1;
  trim = issue(CMD, XOP_TRIM, lpn);
  wait_cycles(500);
  expect_true(!ops[trim].done, "trim: the trim finished before its page was loaded");
  hold_flash = 0;
  wait_op(trim);
  expect_true(ops[trim].answered > last_fill_done[page], "trim: completion before the fill");
  expect_true(ops[trim].old == initial_image_entry(lpn), $sformatf(
              "trim: old entry %s, the image holds %s",
              entry_text(
                  ops[trim].old
              ),
              entry_text(
                  initial_image_entry(lpn)
              )
              ));
  lookup = issue(CMD, XOP_LOOKUP, lpn);
  wait_op(lookup);
  expect_true(ops[lookup].old == MM_ENTRY_UNMAPPED, "trim: a later lookup did not see the trim");
  close_phase();
endtask

// A new miss to a page that is being evicted, swept over the gap.
task automatic test_evict_race();
  int page_a;
  int page_b;
  start_phase(16);
  pick_set(18);
  dirty_ways_of_set(1, 15);
  page_a = set_list[0];
  page_b = set_list[16];
  for (int gap = 0; gap < 16; gap++) begin
    int current;
    int other;
    current = gap % 2 == 0 ? page_a : page_b;
    other   = gap % 2 == 0 ? page_b : page_a;
    lookup_wait(page_lpn(current, 50));
    void'(issue(GC, XOP_LOOKUP, page_lpn(other, 51)));
    wait_cycles(gap);
    void'(issue_write(CMD, page_lpn(current, 52)));
    void'(issue(CMD, XOP_LOOKUP, page_lpn(current, 52)));
    void'(issue(CMD, XOP_LOOKUP, page_lpn(current, 50)));
    wait_quiet(50000, "evict race");
    wait_writebacks(20000);
  end
  close_phase();
endtask

// An uncorrectable map-page read.
task automatic test_map_unc();
  int page;
  int ids[$];
  int write;
  longint written;
  ppa_t location;
  start_phase(0);
  page = 3700;
  while (never_written(page)) page++;
  unc_pages[page] = 1;
  for (int index = 0; index < 10; index++)
    ids.push_back(issue(CMD, XOP_LOOKUP, page_lpn(page, index * 100)));
  written = page_lpn(page, 33);
  write   = issue_write(CMD, written);
  wait_quiet(50000, "unc load");
  foreach (ids[index]) begin
    expect_true(ops[ids[index]].old == MM_ENTRY_UNC, $sformatf(
                "unc: waiter %s returned %s", op_text(ids[index]), entry_text(ops[ids[index]].old)
                ));
  end
  expect_true(ops[write].old == MM_ENTRY_UNC,
              "unc: the write waiting on the load saw no unc entry");
  wait_writebacks(50000);
  wait_quiet(50000, "unc write-back");
  wait_writebacks(50000);
  expect_true(writebacks_of.exists(page), "unc: the page was not installed dirty");
  if (directory.exists(page)) begin
    location = directory[page];
    for (int entry = 0; entry < 4096; entry++) begin
      logic [255:0] line;
      entry_t value;
      line  = flash_line(location, entry / 8);
      value = entry_t'(line[(entry%8)*32+:32]);
      if (page_lpn(page, entry) != written && value != MM_ENTRY_UNC) begin
        $error("unc: written-back entry %0d of map page %0d holds %s", entry, page, entry_text(
               value));
        errors++;
        break;
      end
    end
  end
  for (int index = 0; index < 5; index++)
    void'(issue(CMD, XOP_LOOKUP, page_lpn(page, 1000 + index)));
  close_phase();
endtask

// DR-01: swaps overtake slow entry reads.
task automatic test_release_fence_skew();
  start_phase(dirty_ways);
  u_dram.read_latency_min = 150;
  u_dram.read_latency_max = 260;
  u_dram.write_latency_min = 1;
  u_dram.write_latency_max = 3;
  cas_delay_min = 1;
  cas_delay_max = 10;
  wbdone_delay_min = 0;
  wbdone_delay_max = 150;
  for (int page = 0; page < 4; page++) lookup_wait(page_lpn(page * 5, 7));
  for (int round = 0; round < 400; round++) begin
    longint lpn;
    lpn = page_lpn(5 * int'($urandom % 4), 7 + int'($urandom % 3));
    void'(issue_write(CMD, lpn));
    for (int index = 0; index < 6; index++) begin
      void'(issue(CMD, XOP_LOOKUP, page_lpn(5 * int'($urandom % 4), 7 + int'($urandom % 3))));
    end
    wait_cycles(int'($urandom % 8));
  end
  close_phase();
endtask

task automatic random_knobs(bit skew);
  u_dram.stall_percent = 20;
  if (skew) begin
    u_dram.read_latency_min  = 80;
    u_dram.read_latency_max  = 200;
    u_dram.write_latency_min = 1;
    u_dram.write_latency_max = 5;
  end
  request_percent = '{70, 80, 60};
  gtd_ready_percent = 70;
  flash_ready_percent = 70;
  wb_ready_percent = 70;
  release_ready_percent = 60;
  alloc_release_percent = 70;
  afull_percent = 20;
endtask

task automatic test_random(int count, bit skew);
  random_knobs(skew);
  void'($value$plusargs("slow_reads=%d", u_dram.slow_read_percent));
  void'($value$plusargs("afull=%d", afull_percent));
  void'($value$plusargs("unc_permille=%d", unc_permille));
  void'($value$plusargs("release_ready=%d", release_ready_percent));
  void'($value$plusargs("stall=%d", u_dram.stall_percent));
  start_phase(dirty_ways);
  random_traffic(count);
  close_phase();
endtask

// More misses than miss entries, all waiting on held loads.
task automatic test_miss_entries_full();
  int ids[$];
  start_phase(dirty_ways);
  hold_flash = 1;
  for (int index = 0; index < 448; index++) begin
    int page;
    page = loaded_page(200 + index * 7) % MAP_PAGES;
    ids.push_back(issue(index % 7 == 0 ? GC : CMD, XOP_LOOKUP, page_lpn(page, index % 4096)));
  end
  wait_cycles(3000);
  expect_true(flash_jobs.size() <= MM_MISSES, $sformatf(
              "misses: %0d loads in flight, above %0d miss entries", flash_jobs.size(), MM_MISSES));
  foreach (ids[index])
    expect_true(!ops[ids[index]].done, "misses: a lookup finished while loads were held");
  hold_flash = 0;
  close_phase();
endtask

// More pages loading in one set than it has ways.
task automatic test_loading_set_overflow();
  int ids[$];
  int waiting[$];
  start_phase(dirty_ways);
  pick_set(40, 2900);
  wait_quiet(50000, "discovery");
  hold_flash = 1;
  foreach (set_list[index]) begin
    int page;
    page = set_list[index];
    if (!(page_slot.exists(
            page
        ) && slot_page[page_slot[page]] == page) && waiting.size() < 24) begin
      ids.push_back(issue(CMD, XOP_LOOKUP, page_lpn(page, 2000 + index)));
      waiting.push_back(ids[ids.size()-1]);
      if (index % 3 == 0) ids.push_back(issue_write(CMD, page_lpn(page, 2100 + index)));
    end
  end
  wait_cycles(2000);
  $display("[%s] %0d pages of one set loading at once", NAME, waiting.size());
  expect_true(waiting.size() > MM_CACHE_WAYS, "setup: too few pages of the set were not resident");
  foreach (waiting[index]) begin
    expect_true(!ops[waiting[index]].done, $sformatf(
                "loading set: %s finished while loads were held", op_text(waiting[index])));
  end
  hold_flash = 0;
  foreach (ids[index]) wait_op(ids[index], 100000);
  close_phase();
endtask

// Reset in mid-traffic, then a request in the first cycle after the sweep.
task automatic test_reset(int count);
  int first;
  longint sweep_done;
  random_knobs($test$plusargs("skew"));
  start_phase(dirty_ways);
  random_traffic(count / 2);
  wait_cycles(int'($urandom % 200));
  for (int requester = 0; requester < REQUESTERS; requester++) pending[requester].delete();
  rst_n = 0;
  wait_cycles(2);
  check_history(phase, 0);
  phase++;
  slot_base += 1 << 20;
  new_phase_counters();
  first = issue(CMD, XOP_LOOKUP, page_lpn(first_page + 1, 3));
  requests_before_sweep = 1;
  reset_block(3);
  wait_sweep();
  sweep_done = cycle;
  requests_before_sweep = 0;
  wait_op(first);
  $display("[%s] sweep done at cycle %0d, first request accepted at %0d", NAME, sweep_done,
           ops[first].accepted);
  random_traffic(count / 2);
  close_phase();
endtask

initial begin
  string test;
  int count;
  rst_n = 0;
  cfg   = '0;
  #1;
  if (active) begin
    if (!$value$plusargs("test=%s", test)) test = "smoke";
    if (!$value$plusargs("count=%d", count)) count = 20000;
    void'($value$plusargs("dirty_ways=%d", dirty_ways));
    void'($value$plusargs("pages=%d", traffic_pages));
    void'($value$plusargs("lpns=%d", traffic_lpns));
    void'($value$plusargs("corrupt_op=%d", corrupt_op));
    void'($value$plusargs("delta_margin=%d", delta_margin));
    $display("[%s] test %s", NAME, test);
    case (test)
      "smoke": test_smoke();
      "hit_rate": test_hit_rate();
      "case1": test_case1();
      "case2": test_take_sweep(0);
      "case3": test_take_sweep(1);
      "case4": test_case4();
      "case5": test_case5();
      "case6": test_case6();
      "case7": test_case7();
      "case8": test_writeback_update(1, 1);
      "case9": test_dirty_set(1, 1);
      "case10": test_writeback_update(0, 0);
      "dr04": test_writeback_update(0, 1);
      "parked": test_dirty_set(0, 4);
      "coalesce": test_coalesce();
      "trim_loading": test_trim_loading();
      "evict_race": test_evict_race();
      "map_unc": test_map_unc();
      "release_fence_skew": test_release_fence_skew();
      "random": test_random(count, 0);
      "random_skew": test_random(count, 1);
      "reset": test_reset(count);
      "miss_entries_full": test_miss_entries_full();
      "loading_set_overflow": test_loading_set_overflow();
      default: begin
        $error("no test named %s", test);
        errors++;
      end
    endcase
    finish_test();
  end
end
