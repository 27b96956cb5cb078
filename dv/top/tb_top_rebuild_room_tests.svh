// REBUILDS FROM A TIGHT START
// Each test starts a rebuild from a state in which a step of it can wait for good, and fails at
// the rebuild watchdog if it does.
localparam longint unsigned ROOM_REBUILD_LIMIT = 2000000;

// Writes that alternate between two map pages, so that in PPA order every token lies in another
// map page than the one before it
task automatic write_alternating(input longint unsigned first, input longint unsigned pairs);
  for (longint unsigned i = 0; i < pairs; i++) begin
    while (u_front.in_flight_count() >= 32) @(posedge clk);
    write(first + i, 1);
    write(4096 + first + i, 1);
  end
  wait_quiet_commands();
endtask

// JOURNAL AT ITS RESERVE
// Trims fill a small journal until one waits at the reserve and a checkpoint starts, and the power
// is cut once its start record is acknowledged. The rebuild then finds the room at or below the
// reserve. With unc set the first map load of the recount reads uncorrectable. Otherwise the
// rebuild runs with one map-cache way, so that its swaps write map pages back.
bit trimming;

task automatic test_rebuild_journal_at_reserve(input bit unc);
  longint unsigned start;
  longint unsigned cut;
  int unsigned checkpoints;
  power_cut_settings();
  cache_limit_setting = 32'h0008;
  journal_size_setting = 32;
  journal_high_setting = 32'hF_FFFF;
  ckpt_closes_setting = 16'hFFFF;
  journal_start();
  start_up();
  fill_sequential(0, DATA_SLOTS * 2, 16);
  if (!unc) write_alternating(DATA_SLOTS * 2, DATA_SLOTS * 2);
  wait_quiet_commands();

  // TRIMS TO THE RESERVE
  // With unc set a first checkpoint at the reserve completes, so that the directory names copies
  // of the map pages, and the cut falls in the second.
  checkpoints = unc ? 2 : 1;
  trimming = 1;
  start = cycle;
  fork
    for (int unsigned i = 0; trimming; i++) begin
      while (u_front.in_flight_count() >= 16 && trimming) @(posedge clk);
      if (trimming) trim(LOGICAL_PAGES - 1 - i % 2000, 1);
    end
  join_none
  while (!(jw_running && jw_ckpts.size() >= checkpoints &&
           jw_log[jw_ckpts[$].start].acked != NEVER) && cycle - start < 2000000)
    @(posedge clk);
  trimming = 0;
  if (!jw_running || jw_ckpts.size() < checkpoints) begin
    fail("no checkpoint started at the reserve");
    return;
  end
  $display("COVER cut at fill %0d of %0d records, reserve %0d", jw_fill(), jw_slots, jw_reserve);
  if (jw_fill() < jw_slots - jw_reserve) fail("the journal is above its reserve at the cut");
  power_cut(cut);

  // REBUILD
  if (unc) u_flash.unc_map_page[0] = 1;
  else cache_limit_setting = 32'h0001;
  rebuild_limit = ROOM_REBUILD_LIMIT;
  rebuild();
  rebuild_limit = REBUILD_LIMIT;
  if (!rebuild_ok) return;
  if (unc && u_flash.map_unc_events == 0) fail("no map load of the rebuild read uncorrectable");
  settle();
  audit(1);
endtask

// FEW ERASES IN THE REPLAY
// A checkpoint completes after the data is written, so the replay holds no erase and most of the
// drive is free at the cut. The rebuild runs with one map-cache way, so its swaps write map pages
// back and need map superblocks. Every superblock free at the cut must reach the pool without an
// erase.
task automatic test_rebuild_few_erases();
  longint unsigned start;
  longint unsigned cut;
  int unsigned free_at_cut[int unsigned];
  int unsigned erased_again;
  int k;
  power_cut_settings();
  gc_settings(FREE_LOW_GC, CRITICAL_MIN);
  ckpt_closes_setting = 2;
  dirty_ways_setting  = 0;
  start_up();
  write_alternating(0, DATA_SLOTS * 2);
  settle();

  // A checkpoint that starts after the writes, with two closes
  k = jw_ckpts.size();
  write_alternating(DATA_SLOTS * 2, DATA_SLOTS);
  start = cycle;
  while (latest_root() < k && cycle - start < 2000000) @(posedge clk);
  if (latest_root() < k) begin
    fail("no checkpoint completed after the writes");
    return;
  end
  write_alternating(DATA_SLOTS * 3, DATA_SLOTS / 2);
  flush_and_wait();

  // FREE AT THE CUT
  for (int unsigned sb = 0; sb < SUPERBLOCKS; sb++) begin
    if (u_flash.retired_sb.exists(sb)) continue;
    if (u_flash.sb_episodes.exists(sb) && u_flash.sb_episodes[sb].size() > 0 &&
        u_flash.sb_episodes[sb][$].erased == NEVER)
      continue;
    free_at_cut[sb] = u_flash.sb_block_erases.exists(sb) ? u_flash.sb_block_erases[sb] : 0;
  end
  power_cut(cut);

  // REBUILD
  cache_limit_setting = 32'h0001;
  rebuild_limit = ROOM_REBUILD_LIMIT;
  rebuild();
  rebuild_limit = REBUILD_LIMIT;
  if (!rebuild_ok) return;
  settle();
  erased_again = 0;
  foreach (free_at_cut[sb]) begin
    if ((u_flash.sb_block_erases.exists(sb) ? u_flash.sb_block_erases[sb] : 0) == free_at_cut[sb])
      continue;
    if (erased_again++ < 5) $display("superblock %0d was free at the cut and was erased again", sb);
  end
  $display("COVER %0d superblocks free at the cut, %0d erased again after the rebuild",
           free_at_cut.num(), erased_again);
  if (free_at_cut.num() < SUPERBLOCKS / 2) fail("less than half of the drive was free at the cut");
  if (erased_again > 0) fail($sformatf("%0d superblocks free at the cut were erased again",
                                       erased_again));
  audit(1);
endtask

// ALL WAYS DIRTY DURING THE RECOUNT
// With one map-cache way, the first map load of the recount reads uncorrectable, so the page is
// installed dirty and fills its set. Every later lookup of the recount misses in that set.
task automatic test_rebuild_dirty_set_recount();
  longint unsigned cut;
  longint unsigned start;
  power_cut_settings();
  cache_limit_setting = 32'h0001;
  ckpt_closes_setting = 1;
  dirty_ways_setting = 0;
  journal_start();
  start_up();
  fill_sequential(0, DATA_SLOTS * 2, 16);
  write(4096, 16);
  wait_quiet_commands();

  // A root whose directory names a copy of map page 0
  start = cycle;
  while ((latest_root() < 0 || dram_word(DIR_BASE) >= 32'h7FFF_FFFE) && cycle - start < 2000000)
    @(posedge clk);
  if (latest_root() < 0 || dram_word(DIR_BASE) >= 32'h7FFF_FFFE) begin
    fail("no checkpoint wrote map page 0 back");
    return;
  end
  flush_and_wait();
  power_cut(cut);
  u_flash.unc_map_page[0] = 1;
  rebuild_limit = ROOM_REBUILD_LIMIT;
  rebuild();
  rebuild_limit = REBUILD_LIMIT;
  if (!rebuild_ok) return;
  if (u_flash.map_unc_events == 0) fail("no map load of the rebuild read uncorrectable");
  settle();
  audit(1);
endtask
