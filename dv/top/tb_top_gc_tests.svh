// GARBAGE-COLLECTION GEOMETRY
localparam longint unsigned SLOTS_PER_SB = longint'(DIES) * PLANES * 4 * PAGES_PER_BLOCK;
localparam longint unsigned UNIT_SLOTS = PLANES * 4;
localparam longint unsigned SUMMARY_SLOTS =
    ((SLOTS_PER_SB * 4 + 4095) / 4096 + UNIT_SLOTS - 1) / UNIT_SLOTS * UNIT_SLOTS;
localparam longint unsigned DATA_SLOTS = SLOTS_PER_SB - SUMMARY_SLOTS;

// The reserve argument at a reduced geometry
localparam int unsigned MAP_VICTIM_MIN = 1 + 4 * MAP_PAGES / DATA_SLOTS;
localparam int unsigned CRITICAL_MIN = MAP_VICTIM_MIN + 2;
localparam int unsigned FREE_LOW_GC = CRITICAL_MIN + 2;

// Map superblocks that the swaps of a rebuild can fill, each map page written back twice with
// every unit padded, and one superblock for each reserve. The watermarks count above it.
localparam int unsigned SWAP_SUPERBLOCKS = (2 * MAP_PAGES * 4 * PLANES + DATA_SLOTS - 1) / DATA_SLOTS;
localparam int unsigned REBUILD_FLOOR = SWAP_SUPERBLOCKS + 2;

// Watermarks raised so that a drive of a few thousand LPNs already runs at the critical watermark
localparam int unsigned RAISED_CRITICAL =
    SUPERBLOCKS > 32 ? SUPERBLOCKS - 24 - REBUILD_FLOOR : CRITICAL_MIN;
localparam int unsigned RAISED_LOW = RAISED_CRITICAL + 1;

typedef struct {
  logic [31:0] erases;
  logic [31:0] victims;
  logic [31:0] map_victims;
  logic [31:0] wear_swaps;
  logic [31:0] relocated;
  logic [31:0] lost_swaps;
  logic [31:0] map_reserve_opens;
  logic [31:0] writebacks;
  logic [31:0] misses;
} gc_stats_t;

task automatic gc_settings(input int unsigned free_low, input int unsigned free_critical);
  if (free_critical < CRITICAL_MIN || free_low <= free_critical) begin
    fail($sformatf("watermarks %0d/%0d break the reserve argument (critical at least %0d)",
                   free_low, free_critical, CRITICAL_MIN));
  end
  free_low_setting = free_low;
  free_critical_setting = free_critical;
endtask

task automatic read_gc_stats(output gc_stats_t stats);
  apb_read(REG_STAT_ERASES, stats.erases);
  apb_read(REG_STAT_GC_VICTIMS, stats.victims);
  apb_read(REG_STAT_MAP_VICTIMS, stats.map_victims);
  apb_read(REG_STAT_WEAR_SWAPS, stats.wear_swaps);
  apb_read(REG_STAT_RELOCATED, stats.relocated);
  apb_read(REG_STAT_LOST_SWAPS, stats.lost_swaps);
  apb_read(REG_STAT_MAP_RESERVE_OPENS, stats.map_reserve_opens);
  apb_read(REG_STAT_WRITEBACKS, stats.writebacks);
  apb_read(REG_STAT_MAP_MISSES, stats.misses);
  $display(
      "GCSTAT erases %0d victims %0d map victims %0d wear swaps %0d relocated %0d lost swaps %0d map reserve opens %0d write-backs %0d misses %0d",
      stats.erases, stats.victims, stats.map_victims, stats.wear_swaps, stats.relocated,
      stats.lost_swaps, stats.map_reserve_opens, stats.writebacks, stats.misses);
endtask

function automatic int unsigned least_erased();
  int unsigned lowest;
  int unsigned highest;
  u_flash.erase_spread(lowest, highest);
  return lowest;
endfunction

function automatic int unsigned superblock_erases();
  return u_flash.erases / DIES;
endfunction

// The erase counter of the block must agree with the erases the flash model saw
task automatic check_erase_count();
  logic [31:0] erases;
  apb_read(REG_STAT_ERASES, erases);
  if (longint'(erases) * DIES != u_flash.erases) begin
    fail($sformatf("STAT_ERASES reads %0d, the flash saw %0d die erases over %0d dies", erases,
                   u_flash.erases, DIES));
  end
endtask

// TRAFFIC
task automatic fill_sequential(input longint unsigned first, input longint unsigned count,
                               input int unsigned chunk, input bit cold = 0);
  for (longint unsigned lpn = first; lpn < first + count; lpn += chunk) begin
    while (u_front.in_flight_count() >= 32) @(posedge clk);
    write(lpn, (first + count - lpn) < chunk ? first + count - lpn : chunk, cold);
  end
endtask

// Random writes and reads; with hot_percent, that share goes to the first hot_span LPNs.
// An LPN index i names LPN i x stride, so a stride spreads the working set over the map.
task automatic overwrite(input longint unsigned commands, input longint unsigned span,
                         input int unsigned max_length, input int unsigned read_percent,
                         input longint unsigned hot_span, input int unsigned hot_percent,
                         input int unsigned in_flight, input longint unsigned stride = 1,
                         input longint unsigned base = 0);
  longint unsigned index;
  int unsigned length;
  traffic_running = 1;
  for (longint unsigned i = 0; i < commands && !traffic_stop; i++) begin
    while (u_front.in_flight_count() >= in_flight && !traffic_stop) @(posedge clk);
    if (traffic_stop) break;
    if (hot_span != 0 && chance(hot_percent)) index = {$urandom, $urandom} % hot_span;
    else index = {$urandom, $urandom} % span;
    length = stride == 1 ? 1 + $urandom % max_length : 1;
    if (index + length > span) length = span - index;
    if (chance(read_percent)) read(base + index * stride, length);
    else write(base + index * stride, length);
  end
  traffic_running = 0;
endtask

// Polls FREE_COUNT and keeps its lowest value and the polls at or below the critical watermark
bit pool_watch;
logic [31:0] pool_lowest;
int unsigned pool_polls;
int unsigned pool_critical_polls;

task automatic watch_pool();
  logic [31:0] count;
  pool_lowest = '1;
  pool_polls = 0;
  pool_critical_polls = 0;
  while (pool_watch) begin
    repeat (500) @(posedge clk);
    apb_read(REG_FREE_COUNT, count);
    pool_polls++;
    if (count < pool_lowest) pool_lowest = count;
    if (count <= free_critical_setting) pool_critical_polls++;
  end
endtask

// WRITE AMPLIFICATION AT THE FLASH PORT
longint unsigned wa_mark[2];
longint unsigned wa_host_at[2];
longint unsigned wa_moved_at[2];
bit wa_seen[2];
bit wa_on;

always @(posedge clk) begin
  for (int m = 0; m < 2; m++) begin
    if (wa_on && !wa_seen[m] && u_flash.slots_host >= wa_mark[m]) begin
      wa_seen[m] = 1;
      wa_host_at[m] = u_flash.slots_host;
      wa_moved_at[m] = u_flash.slots_moved;
    end
  end
end

function automatic void model_start(int unsigned wear_threshold);
  gm_init(SUPERBLOCKS, DATA_SLOTS, REBUILD_FLOOR, free_low_setting, free_critical_setting,
          wear_threshold);
  gm_cold_pages = cold_pages_setting;
  gm_enabled = 1;
endfunction

function automatic void model_report();
  $display(
      "MODEL host slots %0d GC slots %0d erases %0d victims %0d wear swaps %0d host waits %0d peak spread %0d",
      gm_host_slots, gm_gc_slots, gm_erase_total, gm_victims, gm_wear_swaps, gm_host_waits,
      gm_spread_peak);
  if (gm_errors != 0) fail($sformatf("%0d errors in the GC model", gm_errors));
endfunction

// TESTS
task automatic test_gc_write_amplification();
  longint unsigned span;
  longint unsigned warm_up;
  longint unsigned measured;
  longint unsigned rtl_host;
  longint unsigned rtl_moved;
  real rtl;
  real model;
  real ratio;
  if (!$value$plusargs("window_slots=%d", measured)) measured = SUPERBLOCKS * DATA_SLOTS * 3 / 4;
  gc_settings(FREE_LOW_GC, CRITICAL_MIN);
  pad_timeout_setting = 65535;
  wear_threshold_setting = 65535;
  flash_fast = 1;
  start_up();
  model_start(65535);

  // Half of the data slots are written, then random 4 KiB writes run with 80% on a hot fifth
  span = SUPERBLOCKS * DATA_SLOTS / 2;
  if (!$value$plusargs("warm_up_slots=%d", warm_up)) begin
    warm_up = SUPERBLOCKS * DATA_SLOTS * 11 / 8 - span;
  end
  wa_mark = '{span + warm_up, span + warm_up + measured};
  gm_mark = wa_mark;
  wa_on = 1;
  fill_sequential(0, span, 16);
  overwrite(warm_up + measured, span, 1, 0, span / 5, 80, 64);
  flush();
  while (!wa_seen[1]) @(posedge clk);
  settle();

  rtl_host = wa_host_at[1] - wa_host_at[0];
  rtl_moved = wa_moved_at[1] - wa_moved_at[0];
  rtl = real'(rtl_host + rtl_moved) / real'(rtl_host);
  model = gm_write_amplification(gm_mark[1] - gm_mark[0], gm_gc_at_mark[1] - gm_gc_at_mark[0]);
  ratio = rtl / model;
  $display("MEASURE write_amplification_rtl %0.4f", rtl);
  $display("MEASURE write_amplification_model %0.4f", model);
  $display("MEASURE write_amplification_ratio %0.4f", ratio);
  $display("WINDOW rtl host %0d moved %0d, model host %0d GC %0d, map slots %0d pads %0d summaries %0d",
           rtl_host, rtl_moved, gm_mark[1] - gm_mark[0], gm_gc_at_mark[1] - gm_gc_at_mark[0],
           u_flash.slots_map, u_flash.slots_pad, u_flash.slots_summary);
  model_report();
  if (!gm_marked[1]) fail("the model did not reach the end of the window");
  check_event("window_relocations", rtl_moved, 1);
  if (ratio > 1.03 || ratio < 0.97) begin
    fail($sformatf("write amplification %0.4f is %0.1f%% off the greedy model's %0.4f", rtl,
                   (ratio - 1.0) * 100.0, model));
  end
  audit(0);
endtask

task automatic test_gc_overwrite();
  int unsigned rounds;
  int unsigned erase_rounds;
  int unsigned erase_target;
  gc_stats_t stats;
  if (!$value$plusargs("erase_rounds=%d", erase_rounds)) erase_rounds = 2;
  if (!$value$plusargs("superblock_erases=%d", erase_target)) erase_target = 0;
  gc_settings(FREE_LOW_GC, CRITICAL_MIN);
  flash_fast = 1;
  start_up();
  fill_sequential(0, LOGICAL_PAGES, 16);
  rounds = 0;
  while (erase_target != 0 ? superblock_erases() < erase_target :
         least_erased() < erase_rounds) begin
    overwrite(erase_target != 0 ? 100 : 1000, LOGICAL_PAGES, 8, 30, 0, 0, 64);
    rounds++;
    if (rounds % 10 == 0) begin
      $display("PROGRESS superblock erases %0d, least erased %0d", superblock_erases(),
               least_erased());
    end
  end
  settle();
  read_gc_stats(stats);
  check_erase_count();
  if (erase_target != 0) check_event("superblock_erases", superblock_erases(), erase_target);
  else check_event("least_erased", least_erased(), erase_rounds);
  check_event("victims", stats.victims, 1);
  check_event("relocated", stats.relocated, 1);
  audit(1);
endtask

// Each relocation read seen at the port is answered by a host write of its LPN
task automatic test_gc_host_overwrite_during_copy();
  longint unsigned span;
  longint unsigned lpn;
  int unsigned raced;
  gc_stats_t stats;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  flash_fast = 1;
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  u_flash.collect_relocating = 1;
  raced = 0;
  fork
    overwrite(20000, span, 4, 20, 0, 0, 48);
  join_none
  while (traffic_running || raced == 0) begin
    @(posedge clk);
    if (u_flash.relocating_lpns.size() > 0) begin
      lpn = u_flash.relocating_lpns.pop_front();
      if (raced < 600) begin
        write(lpn, 1);
        raced++;
      end
    end
    if (raced >= 600) traffic_stop = 1;
  end
  while (traffic_running) @(posedge clk);
  traffic_stop = 0;
  u_flash.collect_relocating = 0;
  settle();
  read_gc_stats(stats);
  $display("COVER host writes sent during a relocation: %0d, relocation swaps lost: %0d", raced,
           stats.lost_swaps);
  if (stats.lost_swaps == 0) fail("no relocation swap lost to a host write");
  audit(0);
endtask

task automatic test_gc_flush_critical();
  longint unsigned span;
  longint unsigned done_before;
  longint unsigned start;
  logic [31:0] count;
  int unsigned flushes;
  gc_settings(RAISED_LOW, RAISED_CRITICAL);
  flash_fast = 1;
  start_up();
  span = DATA_SLOTS * 15;
  fill_sequential(0, span, 16);
  fork
    random_traffic(1000000, 0, span, 8, 64, 10, 90, 0);
  join_none
  flushes = 0;
  start = cycle;
  while (flushes < 5 && cycle - start < 3000000) begin
    repeat (500) @(posedge clk);
    apb_read(REG_FREE_COUNT, count);
    if (count > free_critical_setting) continue;
    done_before = u_front.flushes_done;
    flush();
    while (u_front.flushes_done == done_before && cycle - start < 3000000) @(posedge clk);
    if (u_front.flushes_done == done_before) fail("flush at the critical watermark never completed");
    flushes++;
    $display("COVER flush %0d at FREE_COUNT %0d done at cycle %0d", flushes, count, cycle);
  end
  traffic_stop = 1;
  while (traffic_running) @(posedge clk);
  traffic_stop = 0;
  if (flushes < 5) fail($sformatf("only %0d flushes issued at the critical watermark", flushes));
  settle();
  check_erase_count();
  audit(0);
endtask

// DR-03: host misses outstanding while the pool sits at the critical watermark
task automatic test_gc_critical_watermark_misses();
  longint unsigned stride;
  gc_stats_t at_start;
  gc_stats_t at_end;
  gc_settings(RAISED_LOW, RAISED_CRITICAL);
  cache_limit_setting = 32'h0001;
  dirty_ways_setting = 0;
  flash_fast = 1;
  start_up();
  stride = LOGICAL_PAGES / (DATA_SLOTS * 12);
  overwrite(DATA_SLOTS * 12, DATA_SLOTS * 12, 1, 0, 0, 0, 64, stride);
  overwrite(DATA_SLOTS * 6, DATA_SLOTS * 12, 1, 0, 0, 0, 64, stride);
  read_gc_stats(at_start);

  // Scaled NAND timing from here, so map loads queue behind programs and erases
  flash_fast = 0;
  pool_watch = 1;
  fork
    watch_pool();
  join_none
  // GC holds the pool at FREE_LOW and dips to the critical watermark only now and then, so the
  // window runs in batches until a poll has seen it there
  for (int unsigned batch = 0; batch < 6; batch++) begin
    for (int unsigned part = 0; part < 10; part++) begin
      overwrite(50, DATA_SLOTS * 12, 1, 40, 0, 0, 128, stride);
      if (event_stop() && pool_critical_polls > 0) break;
    end
    if (pool_critical_polls > 0) break;
  end
  pool_watch = 0;

  // The short run drains and audits at the fast timing once its commands are done
  if (event_stop()) begin
    while (u_front.in_flight_count() > 0 || !u_flash.scaled_idle()) @(posedge clk);
    flash_fast = 1;
  end
  settle();
  read_gc_stats(at_end);
  $display("COVER pool lowest %0d, %0d of %0d polls at or below the critical watermark",
           pool_lowest, pool_critical_polls, pool_polls);
  check_event("critical_polls", pool_critical_polls, 1);
  check_event("misses", at_end.misses - at_start.misses, 1);
  check_event("erases", at_end.erases - at_start.erases, 1);
  audit(0);
endtask

// DR-02 and R2-4: a one-slot map cache and the pool at the critical watermark make the map
// stream reclaim its own superblocks while host misses load pages from them
task automatic map_victim_race(input int unsigned read_percent, input int unsigned in_flight,
                               input int unsigned batches, input int unsigned tail_loads_needed);
  longint unsigned stride;
  gc_stats_t stats;
  gc_settings(RAISED_LOW, RAISED_CRITICAL);
  cache_limit_setting = 32'h0001;
  dirty_ways_setting = 0;
  flash_fast = 1;
  start_up();
  stride = LOGICAL_PAGES / (DATA_SLOTS * 12);
  overwrite(DATA_SLOTS * 12, DATA_SLOTS * 12, 1, 0, 0, 0, 64, stride);
  overwrite(DATA_SLOTS * 6, DATA_SLOTS * 12, 1, 0, 0, 0, 64, stride);

  // Slow programs keep each map page of a victim between its GC read and its directory swap for
  // longer, so that loads of it reach the victim. With the journal connected the map stream waits
  // for its open records, and at the fast timing alone the loads rarely met a relocation.
  if (!$value$plusargs("program_extra=%d", u_flash.program_extra)) u_flash.program_extra = 1500;
  // With +event_stop the batch is sent in parts, so the traffic ends within 50 commands of the race
  for (int unsigned batch = 0; batch < batches; batch++) begin
    for (int unsigned part = 0; part < 10; part++) begin
      overwrite(50, DATA_SLOTS * 12, 1, read_percent, 0, 0, in_flight, stride);
      if (event_stop() && u_flash.loads_from_map_victim > 0) break;
    end
    if ((event_stop() || batch >= 3) && u_flash.loads_from_map_victim > 0) break;
  end
  u_flash.program_extra = 0;
  $display("COVER race traffic ended at cycle %0d", cycle);

  // A tail at scaled NAND timing, where loads wait behind erases on their die. With +event_stop and
  // a count to meet it ends within 50 commands of the first such load.
  flash_fast = 0;
  for (int unsigned part = 0; part < 6; part++) begin
    overwrite(50, DATA_SLOTS * 12, 1, read_percent, 0, 0, in_flight, stride);
    if (event_stop() && tail_loads_needed > 0 && u_flash.loads_behind_erase >= tail_loads_needed)
      break;
  end
  $display("COVER scaled tail ended at cycle %0d", cycle);

  // GC refills the pool to FREE_LOW before the drive is quiet, which takes several erases at
  // scaled timing. The short run drains at the fast timing once the tail has queued a load behind
  // an erase, or else once its commands are done.
  if (event_stop()) begin
    while (u_flash.loads_behind_erase == 0 && u_front.in_flight_count() > 0) @(posedge clk);
    while (!u_flash.scaled_idle()) @(posedge clk);
    flash_fast = 1;
  end
  settle();
  read_gc_stats(stats);
  $display("COVER map loads from a superblock under relocation: %0d, map relocations %0d",
           u_flash.loads_from_map_victim, u_flash.map_relocations);
  check_event("map_victims", stats.map_victims, 1);
  check_event("loads_from_map_victim", u_flash.loads_from_map_victim, 1);
  check_event("loads_behind_erase", u_flash.loads_behind_erase, tail_loads_needed);
  check_erase_count();
  audit(0);
endtask

task automatic test_gc_victim_after_map_unc();
  longint unsigned lost_page;
  longint unsigned data_id;
  bit orphan_id[longint unsigned];
  int unsigned erases_at[int unsigned];
  int unsigned waiting;
  gc_settings(RAISED_LOW, RAISED_CRITICAL);
  cache_limit_setting = 32'h0002;
  dirty_ways_setting = 0;
  wear_threshold_setting = 2;
  flash_fast = 1;
  start_up();

  // One LPN of the lost page in every three slots, so its slots share superblocks with others
  lost_page = 1;
  for (int unsigned k = 0; k < DATA_SLOTS * 12; k++) begin
    while (u_front.in_flight_count() >= 48) @(posedge clk);
    if (k % 3 == 0) write(lost_page * 4096 + k / 3, 1);
    else write(3 * 4096 + k, 1);
  end
  settle();
  read(5 * 4096, 1);
  read(6 * 4096, 1);
  settle();
  u_flash.unc_map_page[lost_page] = 1;
  read(lost_page * 4096, 4);
  settle();
  if (u_flash.map_unc_events != 1) fail("the lost map page was not loaded");

  // Superblocks holding slots whose entries the lost page took with it
  foreach (orphan_data[i]) orphan_id[orphan_data[i]] = 1;
  foreach (u_flash.slot_line[key]) begin
    data_id = u_flash.slot_line[key][191:128];
    if (orphan_id.exists(data_id)) erases_at[int'(key>>20)] = u_flash.sb_erase_count(key >> 20);
  end
  $display("COVER %0d slots of the lost page in %0d superblocks", orphan_data.size(),
           erases_at.num());
  if (erases_at.num() == 0) fail("no slot of the lost map page is in flash");

  waiting = erases_at.num();
  for (int unsigned batch = 0; batch < 80 && waiting > 0; batch++) begin
    overwrite(500, DATA_SLOTS * 12, 4, 10, 0, 0, 48, 1, 3 * 4096);
    waiting = 0;
    foreach (erases_at[sb]) if (u_flash.sb_erase_count(sb) == erases_at[sb]) waiting++;
  end
  if (waiting > 0) fail($sformatf("%0d superblocks holding lost slots were never erased", waiting));

  // The lost LPNs still take writes and trims
  write(lost_page * 4096, 8);
  trim(lost_page * 4096 + 4, 2);
  settle();
  read(lost_page * 4096, 16);
  settle();
  audit(0);
endtask

// DR-16: programs stay queued for a long time, so superblocks close with programs and swaps
// still in flight
task automatic test_gc_closed_superblock_programs_queued();
  longint unsigned span;
  int unsigned erase_target;
  if (!$value$plusargs("superblock_erases=%d", erase_target)) erase_target = 60;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  die_cap_setting = 8;
  flash_fast = 1;
  u_flash.program_extra = 3000;
  start_up();
  span = DATA_SLOTS * 10;
  fill_sequential(0, span, 16);
  while (superblock_erases() < erase_target) overwrite(500, span, 4, 20, 0, 0, 64);
  settle();
  check_erase_count();
  check_event("superblock_erases", superblock_erases(), erase_target);
  audit(0);
endtask

// DR-06: a full drive with a map cache of two slots, until every superblock is reclaimed three
// times
task automatic test_reserve_full_drive_overwrite();
  gc_stats_t stats;
  logic [31:0] count;
  gc_settings(FREE_LOW_GC, CRITICAL_MIN);
  cache_limit_setting = 32'h0002;
  flash_fast = 1;
  start_up();
  fill_sequential(0, LOGICAL_PAGES, 16);
  pool_watch = 1;
  fork
    watch_pool();
  join_none
  while (least_erased() < 3) begin
    overwrite(1000, LOGICAL_PAGES, 4, 20, 0, 0, 64);
    $display("PROGRESS superblock erases %0d, least erased %0d, pool lowest %0d",
             superblock_erases(), least_erased(), pool_lowest);
  end
  pool_watch = 0;
  settle();
  read_gc_stats(stats);
  apb_read(REG_FREE_COUNT, count);
  $display("COVER map victims %0d, map reserve opens %0d, pool lowest %0d (%0d of %0d polls at or below %0d), FREE_COUNT at the end %0d",
           stats.map_victims, stats.map_reserve_opens, pool_lowest, pool_critical_polls,
           pool_polls, free_critical_setting, count);
  if (stats.map_victims == 0) fail("STAT_MAP_VICTIMS is zero");
  if (stats.map_reserve_opens == 0) fail("STAT_MAP_RESERVE_OPENS is zero");
  if (pool_critical_polls == 0) fail("FREE_COUNT never read at or below the critical watermark");
  check_erase_count();
  audit(1);
endtask

// Half of the data slots hold cold data and the host rewrites a hot set of 1,024 LPNs. The spread
// is taken over free and closed data superblocks, which the swap rule acts on. Checkpoint
// write-backs fill a map superblock a few slots at a time, and while it stays open its erase
// count falls behind without any rule being broken, so it is only reported.
localparam int unsigned WEAR_MARGIN = 2;

task automatic test_wear_leveling();
  int unsigned lowest;
  int unsigned highest;
  int unsigned open_lowest;
  int unsigned peak;
  int unsigned all_lowest;
  int unsigned all_highest;
  int unsigned all_peak;
  logic [31:0] checkpoints;
  logic [31:0] swaps;
  int unsigned swaps_needed;
  gc_stats_t stats;
  if (!$value$plusargs("wear_swaps=%d", swaps_needed)) swaps_needed = 1;
  gc_settings(FREE_LOW_GC, CRITICAL_MIN);
  wear_threshold_setting = 1;
  flash_fast = 1;
  start_up();
  model_start(1);
  fill_sequential(0, SUPERBLOCKS * DATA_SLOTS / 2, 16);
  peak = 0;
  all_peak = 0;
  do begin
    overwrite(1000, 1024, 1, 0, 0, 0, 64);
    u_flash.wear_spread(lowest, highest, open_lowest);
    u_flash.erase_spread(all_lowest, all_highest);
    if (highest - lowest > peak) peak = highest - lowest;
    if (all_highest - all_lowest > all_peak) all_peak = all_highest - all_lowest;
    $display("PROGRESS erase counts %0d to %0d over free and closed data superblocks, lowest open %0d",
             lowest, highest, open_lowest);
    if (event_stop()) begin
      apb_read(REG_STAT_WEAR_SWAPS, swaps);
      if (swaps >= swaps_needed) break;
    end
  end while (lowest < 1);
  settle();
  u_flash.wear_spread(lowest, highest, open_lowest);
  u_flash.erase_spread(all_lowest, all_highest);
  if (highest - lowest > peak) peak = highest - lowest;
  if (all_highest - all_lowest > all_peak) all_peak = all_highest - all_lowest;
  read_gc_stats(stats);
  apb_read(REG_STAT_CHECKPOINTS, checkpoints);
  model_report();
  $display("COVER %0d checkpoints, %0d map slots programmed", checkpoints, u_flash.slots_map);
  $display("MEASURE erase_spread_peak %0d", peak);
  $display("MEASURE erase_spread_all_programmed_peak %0d", all_peak);
  $display("MEASURE erase_spread_model_peak %0d", gm_spread_peak);
  check_event("wear_swaps", stats.wear_swaps, swaps_needed);
  if (peak > 1 + WEAR_MARGIN) begin
    fail($sformatf("erase counts of free and closed data superblocks spread by %0d, more than the threshold 1 plus %0d",
                   peak, WEAR_MARGIN));
  end
  audit(0);
endtask

// A simulated week is seven overwrites of the logical capacity, audited after each day
task automatic test_gc_week();
  longint unsigned day_pages;
  longint unsigned written_at;
  int unsigned lowest;
  int unsigned highest;
  int unsigned peak;
  real rtl;
  real model;
  gc_stats_t stats;
  gc_settings(FREE_LOW_GC, CRITICAL_MIN);
  wear_threshold_setting = 8;
  flash_fast = 1;
  start_up();
  model_start(8);
  fill_sequential(0, LOGICAL_PAGES, 16);
  day_pages = LOGICAL_PAGES;
  peak = 0;
  for (int unsigned day = 1; day <= 7; day++) begin
    written_at = u_front.pages_written;
    while (u_front.pages_written - written_at < day_pages) begin
      overwrite(1000, LOGICAL_PAGES, 8, 20, 0, 0, 64);
      u_flash.erase_spread(lowest, highest);
      if (highest - lowest > peak) peak = highest - lowest;
    end
    settle();
    audit(1);
    rtl = real'(u_flash.slots_host + u_flash.slots_moved) / real'(u_flash.slots_host);
    model = gm_write_amplification(gm_host_slots, gm_gc_slots);
    $display("DAY %0d cycle %0d pages written %0d erases %0d spread %0d write amplification %0.4f model %0.4f",
             day, cycle, u_front.pages_written, superblock_erases(), highest - lowest, rtl, model);
  end
  read_gc_stats(stats);
  check_erase_count();
  model_report();
  $display("MEASURE week_write_amplification_rtl %0.4f", rtl);
  $display("MEASURE week_write_amplification_model %0.4f", model);
  $display("MEASURE week_erase_spread_peak %0d", peak);
  if (peak > 8 + WEAR_MARGIN) begin
    fail($sformatf("erase counts spread by %0d, more than the threshold 8 plus %0d", peak,
                   WEAR_MARGIN));
  end
endtask
