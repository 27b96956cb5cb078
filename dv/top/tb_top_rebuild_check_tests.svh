// REBUILD CASES FROM THE SPECIFICATION
localparam longint unsigned CHECK_JOURNAL_BYTES = 64'h1_0000;
localparam longint unsigned CHECK_REBUILD_LIMIT = 2000000;

// Hands the rebuild started by rebuild_posted back at its next poll, and cuts the power if it is
// still running. Returns 0 in cut_made when the rebuild had finished first.
task automatic cut_running_rebuild(output bit cut_made);
  longint unsigned cut;
  rebuild_interrupt_after = 0;
  while (rebuild_served != rebuild_posted) @(posedge clk);
  rebuild_interrupt_after = NEVER;
  cut_made = rebuild_running;
  if (!cut_made) return;
  power_cut(cut);
  u_flash.rebuild_reads = 0;
  rebuild_running = 0;
endtask

// TRIM OVER A SCANNED SLOT THAT CANNOT BE READ
// No checkpoint runs, so every superblock opened since the format is scanned. Six LPNs of one map
// page are written and the page is written back, so the copy that the replay names points at
// their slots. All six are trimmed with no write-back after it, and the last two are written
// again. The old slots of the even LPNs then read uncorrectable. Every trim is newer than the
// copy and was flushed, so the trimmed LPNs must read zeros and the rewritten ones their new data.
localparam longint unsigned CHECK_TRIM_PAGE = 3;
localparam int unsigned CHECK_TRIM_LPNS = 6;

task automatic test_rebuild_trim_scanned_unreadable();
  longint unsigned lpns[$];
  longint unsigned old_data[$];
  longint unsigned unreadable[$];
  longint unsigned copy;
  longint unsigned key;
  longint unsigned cut;
  int unsigned scanned;
  int sb;
  power_cut_settings();
  journal_size_setting = CHECK_JOURNAL_BYTES;
  gc_settings(FREE_LOW_GC, CRITICAL_MIN);
  ckpt_closes_setting  = 16'hFFFF;
  journal_high_setting = 32'hF_FFFF;
  dirty_ways_setting   = 0;
  journal_start();
  start_up();
  for (int unsigned i = 0; i < CHECK_TRIM_LPNS; i++) begin
    lpns.push_back(CHECK_TRIM_PAGE * 4096 + 40 + 97 * i);
    write(lpns[i], 1);
  end
  wait_quiet_commands();
  foreach (lpns[i]) begin
    wait_programmed(lpns[i], sb);
    if (sb < 0) return;
    old_data.push_back(last_data_id(lpns[i]));
  end
  while (u_front.ring_free != u_front.wb_slots) @(posedge clk);

  // COPY NAMED BY THE REPLAY
  settle();
  write_back_map_pages();
  if (!u_flash.map_newest_ppa.exists(CHECK_TRIM_PAGE)) begin
    fail($sformatf("map page %0d was never written back", CHECK_TRIM_PAGE));
    return;
  end
  copy = u_flash.map_newest_ppa[CHECK_TRIM_PAGE];
  apb_write(REG_DIRTY_WAYS, 32'd16);
  dirty_ways_setting = 16;

  // TRIMS AND REWRITES
  foreach (lpns[i]) trim(lpns[i], 1);
  wait_quiet_commands();
  write(lpns[CHECK_TRIM_LPNS-2], 1);
  write(lpns[CHECK_TRIM_LPNS-1], 1);
  wait_quiet_commands();
  flush_and_wait();
  while (u_front.ring_free != u_front.wb_slots) @(posedge clk);
  if (u_flash.map_newest_ppa[CHECK_TRIM_PAGE] != copy || jw_ckpts.size() != 0) begin
    fail("map page written back or a checkpoint started after the trims");
    return;
  end

  // UNREADABLE OLD SLOTS
  for (int i = 0; i < CHECK_TRIM_LPNS; i += 2) begin
    key = data_slot_key(old_data[i]);
    if (key == NEVER) begin
      fail($sformatf("no flash slot holds the old write of LPN %0d", lpns[i]));
      return;
    end
    u_flash.unc_slot[key] = 1;
    unreadable.push_back(key);
  end
  $display(
      "COVER %0d LPNs of map page %0d trimmed after the copy at %08h, %0d old slots unreadable",
      lpns.size(), CHECK_TRIM_PAGE, copy, unreadable.size());
  power_cut(cut);
  u_flash.rebuild_read_keys.delete();
  u_flash.note_rebuild_reads = 1;
  rebuild();
  u_flash.note_rebuild_reads = 0;
  if (!rebuild_ok) return;
  scanned = 0;
  foreach (unreadable[i]) if (u_flash.rebuild_read_keys.exists(unreadable[i])) scanned++;
  check_event("unreadable_slots_scanned", scanned, unreadable.size());
  expect_status(lpns, int'(ST_OK));
  audit(1);
endtask

// UNCORRECTABLE MAP FILL DURING THE SWAPS
// Eight LPNs of one map page are written and every page is written back, so the replayed copy of
// the page holds all its writes. Later writes go to the other pages only, with no write-back.
// The rebuild runs with one map-cache way, and the first load of the page once the swaps have
// started reads uncorrectable. The power is cut again before the page is written back, or just
// after it, and a second rebuild follows. Every LPN of the page must read uncorrectable after it.
localparam longint unsigned SWAP_UNC_PAGE = 2;
localparam int unsigned SWAP_UNC_LPNS = 8;
localparam logic [3:0] REBUILD_STEP_SWAP = 4'd9;

localparam longint unsigned SWAP_UNC_FILL_CYCLES = 600;

bit swap_unc_arm;
longint unsigned swap_unc_armed_at = NEVER;  // uncorrectable map loads before the hook was armed
longint unsigned swap_unc_acked = NEVER;  // acknowledge of the JR_UNC of the fill

always @(posedge clk) begin
  if (swap_unc_arm && rst_n && u_dut.rebuild_busy && u_dut.u_rebuild.state_q == REBUILD_STEP_SWAP)
  begin
    swap_unc_arm = 0;
    swap_unc_armed_at = u_flash.map_unc_events;
    u_flash.unc_map_page[SWAP_UNC_PAGE] = 1;
  end
  if (swap_unc_armed_at != NEVER && swap_unc_acked == NEVER && rst_n &&
      u_flash.map_unc_events > swap_unc_armed_at && u_dut.ckpt_mshr_event_ack)
    swap_unc_acked = cycle;
end

task automatic test_rebuild_swap_map_unc_check(input bit after_writeback);
  longint unsigned lpns[$];
  longint unsigned rewritten[$];
  longint unsigned copy;
  longint unsigned start;
  longint unsigned cut;
  longint unsigned acked_at;
  bit cut_made;
  power_cut_settings();
  journal_size_setting = CHECK_JOURNAL_BYTES;
  gc_settings(FREE_LOW_GC, CRITICAL_MIN);
  ckpt_closes_setting  = 16'hFFFF;
  journal_high_setting = 32'hF_FFFF;
  dirty_ways_setting   = 0;
  start_up();

  // WRITES INSIDE THE COPY
  for (int unsigned i = 0; i < SWAP_UNC_LPNS; i++) begin
    lpns.push_back(SWAP_UNC_PAGE * 4096 + 11 + 301 * i);
    write(lpns[i], 1);
  end
  for (longint unsigned page = 0; page < MAP_PAGES; page++) begin
    if (page == SWAP_UNC_PAGE) continue;
    for (int unsigned i = 0; i < 16; i++) write(page * 4096 + 500 + 7 * i, 1);
  end
  wait_quiet_commands();
  settle();
  write_back_map_pages();
  if (!u_flash.map_newest_ppa.exists(SWAP_UNC_PAGE)) begin
    fail($sformatf("map page %0d was never written back", SWAP_UNC_PAGE));
    return;
  end
  copy = u_flash.map_newest_ppa[SWAP_UNC_PAGE];
  apb_write(REG_DIRTY_WAYS, 32'd16);
  dirty_ways_setting = 16;

  // WRITES AFTER THE COPY
  // They give the passes after the page tokens to apply, so a later pass evicts it
  for (longint unsigned page = 0; page < MAP_PAGES; page++) begin
    if (page == SWAP_UNC_PAGE) continue;
    for (int unsigned i = 0; i < 16; i++) write(page * 4096 + 900 + i, 1);
  end
  wait_quiet_commands();
  flush_and_wait();
  while (u_front.ring_free != u_front.wb_slots) @(posedge clk);
  if (u_flash.map_newest_ppa[SWAP_UNC_PAGE] != copy) begin
    fail($sformatf("map page %0d was written back after its copy at %08h", SWAP_UNC_PAGE, copy));
    return;
  end
  power_cut(cut);

  // FIRST REBUILD, CUT
  // The cut comes a while after the JR_UNC of the fill is acknowledged, so that the page is
  // installed, or once its new copy is programmed
  cache_limit_setting = 32'h0001;
  swap_unc_arm = 1;
  swap_unc_armed_at = NEVER;
  swap_unc_acked = NEVER;
  rebuild_interrupt_after = NEVER;
  rebuild_posted++;
  start = cycle;
  while (rebuild_served != rebuild_posted && cycle - start < CHECK_REBUILD_LIMIT) begin
    @(posedge clk);
    if (swap_unc_acked == NEVER) continue;
    if (after_writeback ? u_flash.map_newest_ppa[SWAP_UNC_PAGE] != copy :
        cycle - swap_unc_acked >= SWAP_UNC_FILL_CYCLES)
      break;
  end
  swap_unc_arm = 0;
  acked_at = swap_unc_acked;
  if (after_writeback) repeat (200) @(posedge clk);
  cut_running_rebuild(cut_made);
  if (!cut_made) begin
    fail("the first rebuild finished before its cut, so the case is not covered");
    return;
  end
  $display(
      "COVER map page %0d read uncorrectable in the swaps, JR_UNC acknowledged at %0d, cut with its newest copy at %08h (named copy %08h)",
      SWAP_UNC_PAGE, acked_at, u_flash.map_newest_ppa[SWAP_UNC_PAGE], copy);
  check_event("acknowledged_map_unc_in_swaps", acked_at != NEVER, 1);
  if (after_writeback == (u_flash.map_newest_ppa[SWAP_UNC_PAGE] == copy)) begin
    fail($sformatf(
         "map page %0d %0s written back before the cut",
         SWAP_UNC_PAGE,
         after_writeback ? "was not" : "was"
         ));
    return;
  end

  // SECOND REBUILD
  cache_limit_setting = -1;
  rebuild_limit = CHECK_REBUILD_LIMIT;
  rebuild();
  rebuild_limit = REBUILD_LIMIT;
  if (!rebuild_ok) return;
  settle();
  expect_status(lpns, int'(ST_UNCORRECTABLE));
  audit(1);

  // A new write of one LPN reads back, and the others stay uncorrectable
  rewritten = '{lpns.pop_front()};
  write(rewritten[0], 1);
  wait_quiet_commands();
  expect_status(rewritten, int'(ST_OK));
  expect_status(lpns, int'(ST_UNCORRECTABLE));
endtask

// JOURNAL NEAR FULL AT THE CUT
// Trims fill a journal of 520 records until one waits at the reserve and a checkpoint starts,
// while GC erases. Map programs are held, so the checkpoint stays in its write-back step, and
// erase fails and program fails add JR_REMAP records beside the erase, open and close records.
// The power is cut once the room has stopped falling, because the other streams wait for the
// root after ten opens and GC after 32 erase records. The rebuild runs with one map-cache way and
// GC idle, and the first checkpoint after CTRL.enable must complete.
localparam longint unsigned FULL_JOURNAL_BYTES = 520 * 16;
localparam longint unsigned FULL_USED_MIN = 80;
localparam longint unsigned FULL_ROOM_LOW = 24;
localparam longint unsigned FULL_STILL_CYCLES = 30000;
localparam int unsigned FULL_MAP_HOLD = 800000;
localparam longint unsigned FULL_REMAP_LIMIT = 400000;
localparam longint unsigned FULL_CHECKPOINT_LIMIT = 1000000;

// Program fails are placed on pages 0 and 1 only. The flash model expects a spare for a fail
// whose report comes after the stream has handed out the last page of its die, where mm_fail
// rightly finds no switch page, and a backlog of fails makes such a late report likely.
localparam int FULL_FAIL_PAGES = 2;

function automatic longint unsigned journal_room();
  return jw_slots - jw_fill();
endfunction

task automatic test_rebuild_journal_near_full();
  longint unsigned start;
  longint unsigned cut;
  longint unsigned span;
  longint unsigned remaps;
  longint unsigned room_at_start;
  longint unsigned room_at_cut;
  longint unsigned room_seen;
  longint unsigned still;
  logic [31:0] roots;
  int k;
  power_cut_settings();
  cache_limit_setting  = 32'h0008;
  journal_size_setting = FULL_JOURNAL_BYTES;
  journal_high_setting = 32'hF_FFFF;
  ckpt_closes_setting  = 16'hFFFF;
  journal_start();
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  churn(3000, span, 48);
  wait_quiet_commands();
  flush_and_wait();

  // TRIMS TO THE RESERVE
  u_flash.map_program_extra = FULL_MAP_HOLD;
  trimming = 1;
  start = cycle;
  fork
    for (int unsigned i = 0; trimming; i++) begin
      while (u_front.in_flight_count() >= 16 && trimming) @(posedge clk);
      if (trimming) trim(LOGICAL_PAGES - 1 - i % 2000, 1);
    end
  join_none
  while (!(jw_running && jw_ckpts.size() > 0 && jw_log[jw_ckpts[$].start].acked != NEVER) &&
         cycle - start < 2000000)
    @(posedge clk);
  trimming = 0;
  if (!jw_running) begin
    fail("no checkpoint started at the reserve");
    return;
  end
  k = jw_ckpts.size() - 1;
  room_at_start = journal_room();

  // REMAPS WHILE THE CHECKPOINT RUNS
  // Up to 16 trims still wait at the reserve for the root, so the writes are allowed past them
  u_flash.add_fault(1, -1, -1, -1, -1, 4'b0000, 100000);
  u_flash.add_fault(0, int'(STREAM_HOT), -1, -1, -1, 4'b0000, 100000, 1000, FULL_FAIL_PAGES);
  u_flash.add_fault(0, int'(STREAM_GC), -1, -1, -1, 4'b0000, 100000, 1000, FULL_FAIL_PAGES);
  start = cycle;
  traffic_stop = 0;
  fork
    churn(1000000, span, 48);
  join_none
  room_seen = journal_room();
  still = 0;
  while (journal_room() > FULL_ROOM_LOW && still < FULL_STILL_CYCLES && jw_running &&
         cycle - start < FULL_REMAP_LIMIT) begin
    @(posedge clk);
    still = journal_room() < room_seen ? 0 : still + 1;
    if (journal_room() < room_seen) room_seen = journal_room();
  end
  // A write blocked on ring room stays blocked until the root, so the churn is not waited for
  u_flash.fault_rules.delete();
  traffic_stop = 1;
  repeat (5000) @(posedge clk);
  room_at_cut = journal_room();
  remaps = 0;
  for (longint unsigned n = jw_ckpts[k].start; n < jw_log.size(); n++) begin
    if (jw_log[n].kind == JW_REMAP) remaps++;
  end
  $display(
      "COVER checkpoint %0d started with %0d records of room, %0d at the cut after %0d remaps, reserve %0d",
      k, room_at_start, room_at_cut, remaps, jw_reserve);
  if (!jw_running || jw_in_root || jw_ckpts.size() - 1 != k) begin
    fail("the checkpoint left its write-back step before the cut");
    return;
  end
  if (room_at_cut < FULL_ROOM_LOW) begin
    fail($sformatf(
         "%0d records of room at the cut, below the %0d that the rebuild and the next checkpoint need",
         room_at_cut,
         FULL_ROOM_LOW
         ));
    return;
  end
  check_event("reserve_records_used", room_at_start - room_at_cut, FULL_USED_MIN);
  power_cut(cut);
  u_flash.map_program_extra = 0;

  // REBUILD AND THE NEXT CHECKPOINT
  cache_limit_setting = 32'h0001;
  gc_settings(FREE_LOW_GC, CRITICAL_MIN);
  rebuild_limit = CHECK_REBUILD_LIMIT;
  rebuild();
  rebuild_limit = REBUILD_LIMIT;
  if (!rebuild_ok) return;
  start = cycle;
  do begin
    repeat (2000) @(posedge clk);
    apb_read(REG_STAT_CHECKPOINTS, roots);
  end while (roots == 0 && cycle - start < FULL_CHECKPOINT_LIMIT);
  $display("COVER first checkpoint after the rebuild done %0d cycles after CTRL.enable",
           cycle - start);
  check_event("checkpoints_after_rebuild", roots, 1);
  settle();
  audit(1);
endtask

// POOL AT THE CRITICAL WATERMARK
// The pool is brought down to FREE_LOW with the lowest watermarks, a root follows, and rewrites
// over all map pages keep GC busy. The power is cut in the first cycle in which the pool is at
// FREE_CRITICAL. The rebuild runs with one map-cache way. When it is done the pool and the two
// reserves must hold every superblock that was free at the cut, less those that its write-backs
// took, and none of them may be erased again before it is programmed.
localparam longint unsigned CRITICAL_REWRITES = 6000;

int unsigned free_at_rebuild_done;
bit check_busy_q;

always @(posedge clk) begin
  check_busy_q <= rst_n && u_dut.rebuild_busy;
  if (check_busy_q && rst_n && !u_dut.rebuild_busy)
    free_at_rebuild_done = u_dut.blk_sched_free_count;
end

// Free at the cut: erased last at the flash, not retired, and no erase start in the journal that
// lacks its acknowledged erase record
function automatic bit free_at(int unsigned sb, longint unsigned cut);
  longint unsigned started;
  longint unsigned erased;
  if (u_flash.retired_sb.exists(sb)) return 0;
  if (u_flash.sb_episodes.exists(
          sb
      ) && u_flash.sb_episodes[sb].size() > 0 && u_flash.sb_episodes[sb][$].erased == NEVER)
    return 0;
  started = 0;
  erased  = 0;
  if (jw_erase_starts.exists(sb) && jw_erase_starts[sb].size() > 0) begin
    started = jw_erase_starts[sb][$] + 1;
  end
  if (jw_erase_records.exists(sb)) begin
    foreach (jw_erase_records[sb][i]) begin
      if (jw_acked_by(jw_erase_records[sb][i], cut)) erased = jw_erase_records[sb][i] + 1;
    end
  end
  return erased >= started;
endfunction

function automatic int unsigned opened_after(int unsigned sb, longint unsigned after);
  if (!u_flash.sb_episodes.exists(sb)) return 0;
  foreach (u_flash.sb_episodes[sb][i]) if (u_flash.sb_episodes[sb][i].first > after) return 1;
  return 0;
endfunction

task automatic test_rebuild_pool_at_critical();
  longint unsigned cut;
  longint unsigned start;
  longint unsigned written;
  longint unsigned done_at;
  int unsigned free_sbs[int unsigned];
  int unsigned taken;
  int unsigned pool_expected;
  int unsigned erased_again;
  int unsigned pool_at_cut;
  int root;
  power_cut_settings();
  gc_settings(CRITICAL_MIN + 1, CRITICAL_MIN);
  journal_size_setting = 32'h4000;
  pad_timeout_setting = 0;
  die_cap_setting = POOL_FILL_DIE_CAP;
  journal_start();
  start_up();

  // POOL DOWN TO FREE_LOW
  start   = cycle;
  written = 0;
  while (u_dut.blk_sched_free_count > free_low_setting && cycle - start < 2000000) begin
    while (u_front.in_flight_count() >= POOL_FILL_DEPTH) @(posedge clk);
    write(written, 1);
    written++;
  end
  wait_quiet_commands();
  if (u_dut.blk_sched_free_count > free_low_setting) begin
    fail("the pool did not fall to FREE_LOW");
    return;
  end
  start = cycle;
  while (jw_running && cycle - start < 1000000) @(posedge clk);
  root = latest_root();
  if (root < 0 || jw_running) begin
    fail("no checkpoint completed before the rewrites");
    return;
  end

  // REWRITES UNTIL THE POOL IS AT FREE_CRITICAL
  apb_write(REG_CKPT_CLOSES, 32'hFFFF);
  apb_write(REG_DIRTY_WAYS, 16);
  pad_timeout_setting = 512;
  die_cap_setting = 2;
  apb_write(REG_PAD_TIMEOUT, pad_timeout_setting);
  apb_write(REG_DIE_CAP, die_cap_setting);
  traffic_stop = 0;
  traffic_running = 1;
  fork
    begin
      for (longint unsigned i = 0; i < CRITICAL_REWRITES && !traffic_stop; i++) begin
        while (u_front.in_flight_count() >= 32 && !traffic_stop) @(posedge clk);
        if (!traffic_stop) begin
          write((i % POOL_MAP_PAGES) * MM_ENTRIES_PER_MAP_PAGE + i / POOL_MAP_PAGES, 1);
        end
      end
      traffic_running = 0;
    end
  join_none
  start = cycle;
  while (u_dut.blk_sched_free_count > free_critical_setting && cycle - start < 3000000)
    @(posedge clk);
  pool_at_cut = u_dut.blk_sched_free_count;
  if (pool_at_cut > free_critical_setting) begin
    fail("the pool never fell to FREE_CRITICAL during the rewrites");
    return;
  end
  if (latest_root() != root) $display("COVER a later root completed during the rewrites");

  // FREE AT THE CUT
  @(negedge clk);
  for (int unsigned sb = 0; sb < SUPERBLOCKS; sb++) begin
    if (free_at(sb, cycle)) begin
      free_sbs[sb] = u_flash.sb_block_erases.exists(sb) ? u_flash.sb_block_erases[sb] : 0;
    end
  end
  power_cut(cut);
  $display("COVER pool at %0d at the cut, %0d superblocks free with the reserves", pool_at_cut,
           free_sbs.num());

  // REBUILD
  cache_limit_setting = 32'h0001;
  rebuild_limit = POOL_REBUILD_LIMIT;
  free_at_rebuild_done = '1;
  rebuild();
  rebuild_limit = REBUILD_LIMIT;
  if (!rebuild_ok) return;
  done_at = cycle;
  taken   = 0;
  foreach (free_sbs[sb]) taken += opened_after(sb, cut);
  $display("COVER pool at %0d when the rebuild was done, %0d free superblocks taken by it",
           free_at_rebuild_done, taken);
  // FREE_COUNT counts the pool above the rebuild floor only
  pool_expected = free_sbs.num() - 2 - taken;
  pool_expected = pool_expected > REBUILD_FLOOR ? pool_expected - REBUILD_FLOOR : 0;
  if (free_at_rebuild_done != pool_expected) begin
    fail($sformatf(
         "FREE_COUNT %0d after the rebuild, with two reserves, %0d taken and a floor of %0d, for %0d free at the cut",
         free_at_rebuild_done,
         taken,
         REBUILD_FLOOR,
         free_sbs.num()
         ));
  end

  // NO ERASE OF A FREE SUPERBLOCK
  settle();
  erased_again = 0;
  foreach (free_sbs[sb]) begin
    if ((u_flash.sb_block_erases.exists(sb) ? u_flash.sb_block_erases[sb] : 0) == free_sbs[sb])
      continue;
    if (opened_after(sb, cut)) continue;
    if (erased_again++ < 5) $display("superblock %0d was free at the cut and was erased again", sb);
  end
  if (erased_again > 0)
    fail($sformatf("%0d superblocks free at the cut were erased again", erased_again));
  check_event("free_superblocks_at_cut", free_sbs.num(), free_critical_setting);
  audit(1);
endtask

// IMAGE ON A SPARE FROM THE SAME CHECKPOINT
// Checkpoints run back to back. Four image programs in a row fail in the open checkpoint
// superblock, one on each die, so the image is written again above them, where the blocks serve
// from their spares. The power is cut once the root of that same
// checkpoint is acknowledged, so its JR_REMAP records lie after the start record of the root.
localparam int unsigned SPARE_IMAGE_FAILS = 4;

task automatic test_rebuild_image_spare_check();
  longint unsigned start;
  longint unsigned first_fail;
  longint unsigned image;
  longint unsigned spare_reads;
  longint unsigned cut;
  int unsigned sb;
  int unsigned die;
  int unsigned page;
  bit on_spare;
  int k;
  power_cut_settings();
  journal_size_setting = CHECK_JOURNAL_BYTES;
  journal_high_setting = 0;
  gc_settings(FREE_LOW_GC, CRITICAL_MIN);
  image_start();
  start_up();
  fill_sequential(0, DATA_SLOTS * 2, 16);
  wait_quiet_commands();
  flush_and_wait();
  start = cycle;
  while (images_checked == 0 && cycle - start < 1000000) @(posedge clk);
  if (images_checked == 0) begin
    fail("no image was written");
    return;
  end

  // FAILS OF ONE IMAGE
  sb = image_live_sb;
  u_flash.add_fault(0, u_flash.STREAM_PADS, int'(sb), -1, -1, 4'b0000, SPARE_IMAGE_FAILS);
  while (!(u_flash.fault_log.size() >= SPARE_IMAGE_FAILS &&
           u_flash.fault_log[SPARE_IMAGE_FAILS-1].reported != 0) && cycle - start < 2000000)
    @(posedge clk);
  if (u_flash.fault_log.size() < SPARE_IMAGE_FAILS) begin
    fail($sformatf(
         "%0d of %0d image programs in superblock %0d failed",
         u_flash.fault_log.size(),
         SPARE_IMAGE_FAILS,
         sb
         ));
    return;
  end
  first_fail = u_flash.fault_log[0].cycle;
  for (int i = 0; i < SPARE_IMAGE_FAILS; i++) begin
    if (u_flash.fault_log[i].sb != sb || !u_flash.fault_log[i].spare_expected) begin
      fail($sformatf(
           "image fail %0d lay in superblock %0d or got no spare", i, u_flash.fault_log[i].sb));
      return;
    end
  end

  // ROOT OF THE SAME CHECKPOINT
  k = -1;
  while (k < 0 && cycle - start < 3000000) begin
    @(posedge clk);
    for (int i = jw_ckpts.size() - 1; i >= 0; i--) begin
      if (jw_ckpts[i].start_written < first_fail && jw_ckpts[i].root_acked != NEVER &&
          jw_ckpts[i].root_acked > first_fail) begin
        k = i;
        break;
      end
    end
  end
  if (k < 0) begin
    fail("the checkpoint of the image fails never completed");
    return;
  end
  image = jw_ckpts[k].image;
  die   = (image >> (2 + mm_log2(PLANES))) & (DIES - 1);
  page  = (image >> (2 + mm_log2(PLANES) + mm_log2(DIES))) & (PAGES_PER_BLOCK - 1);
  $display(
      "COVER image of checkpoint %0d at %08h on die %0d page %0d, first fail on die %0d page %0d",
      k, image, die, page, u_flash.fault_log[0].die, u_flash.fault_log[0].page);
  on_spare = 0;
  for (int i = 0; i < SPARE_IMAGE_FAILS; i++) begin
    if (u_flash.fault_log[i].die == die && page > u_flash.fault_log[i].page) on_spare = 1;
  end
  if ((image >> SPEC_SB_SHIFT) != sb || !on_spare) begin
    fail($sformatf("the root of checkpoint %0d names an image off the spare of die %0d", k, die));
    return;
  end
  if (latest_root() != k) begin
    fail("a later root completed before the cut");
    return;
  end
  image_watch = 0;
  journal_high_setting = 32'hF_FFFF;
  power_cut(cut);
  spare_reads = u_flash.spare_accesses;
  rebuild();
  if (!rebuild_ok) return;
  check_event("spare_reads_of_the_rebuild", u_flash.spare_accesses - spare_reads, 1);
  settle();
  audit(1);
endtask

// TWO FAULTS IN ONE SUPERBLOCK, THEN A CUT
// The summary read of a data victim is uncorrectable, and the token read of one of its live cold
// slots fails too. No unit learns the LPN, so the victim is parked with the slot counted and the
// map naming it, and no JR_UNC is written. The power is cut while it is parked. After the rebuild
// the LPN must read uncorrectable, and once it is written again GC must erase the victim.
localparam int unsigned PARKED_ERASES = 2;

task automatic test_rebuild_summary_token_unc_cut();
  longint unsigned span;
  longint unsigned lpn;
  longint unsigned lpns[$];
  longint unsigned erases_before;
  int unsigned rounds;
  int root;
  bit recovered;
  power_cut_settings();
  journal_size_setting = CHECK_JOURNAL_BYTES;
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  u_flash.unc_gc_summary = 1;
  token_fault_armed = 1;
  rounds = 0;
  while (u_flash.gc_unc_events == 0 && rounds < 60) begin
    churn(200, span, 48);
    rounds++;
  end
  token_fault_armed = 0;
  if (u_flash.gc_summary_unc_events == 0 || u_flash.gc_unc_events == 0) begin
    fail($sformatf(
         "%0d summary reads and %0d token reads of a data victim failed",
         u_flash.gc_summary_unc_events,
         u_flash.gc_unc_events
         ));
    return;
  end
  lpn = u_flash.gc_unc_lpn;
  if (int'(u_flash.gc_unc_ppa >> SPEC_SB_SHIFT) != token_fault_sb) begin
    fail($sformatf("the failed token read lay outside victim %0d", token_fault_sb));
    return;
  end

  // PARKED VICTIM AT THE CUT
  erases_before = u_flash.erases;
  rounds = 0;
  while (u_flash.erases < erases_before + PARKED_ERASES * DIES && rounds < 40) begin
    churn(300, span, 48);
    rounds++;
  end
  wait_quiet_commands();
  flush_and_wait();
  $display(
      "COVER summary of superblock %0d lost, token read of LPN %0d failed, cut after %0d later die erases",
      token_fault_sb, lpn, u_flash.erases - erases_before);
  if (u_flash.sb_erase_count(token_fault_sb) != token_fault_erases) begin
    fail($sformatf("victim %0d was erased before the cut", token_fault_sb));
    return;
  end
  if (lpn_ops[lpn][$].value != VALUE_UNC) begin
    fail($sformatf("LPN %0d was written again before the cut", lpn));
    return;
  end
  check_event("superblock_erases_while_parked", (u_flash.erases - erases_before) / DIES,
              PARKED_ERASES);
  root = latest_root();
  $display("COVER victim %0d listed by the root of checkpoint %0d: %0d, LPN %0d at PPA %08h",
           token_fault_sb, root, root >= 0 && jw_listed(jw_ckpts[root].listed, token_fault_sb),
           lpn, u_flash.gc_unc_ppa);
  foreach (jw_log[n]) begin
    if (jw_log[n].kind == JW_UNC && !jw_log[n].payload[79] && jw_log[n].payload[78:48] == lpn)
      fail($sformatf("record %0d marks LPN %0d, whose token no unit could read", n, lpn));
  end
  parked_live_slots = 1;
  cut_and_recover(1, recovered);
  if (!recovered) return;
  lpns = '{lpn};
  expect_status(lpns, int'(ST_UNCORRECTABLE));

  // VICTIM AFTER THE REWRITE
  traffic_stop = 0;
  write(lpn, 1);
  wait_quiet_commands();
  parked_live_slots = 0;
  rounds = 0;
  while (u_flash.sb_erase_count(
      token_fault_sb
  ) == token_fault_erases && rounds < 30) begin
    churn(300, span, 48);
    rounds++;
  end
  settle();
  if (u_flash.sb_erase_count(token_fault_sb) == token_fault_erases) begin
    fail($sformatf("victim %0d was never erased after the rebuild", token_fault_sb));
  end
  audit(1);
endtask
