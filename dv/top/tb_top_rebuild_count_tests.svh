// VALID COUNTS OVER A REUSED SUPERBLOCK
localparam int unsigned REUSE_MAP_PAGES = 7;
localparam longint unsigned REUSE_REWRITES = 2500;
localparam longint unsigned REUSE_REBUILD_LIMIT = 250000;
localparam int unsigned REUSE_SB_SLOTS = DIES * PLANES * PAGES_PER_BLOCK * MM_SLOTS_PER_PAGE;

// Highest valid count that the count pipeline wrote for each superblock during the rebuild
int unsigned rebuild_count_peak[int unsigned];

always @(posedge clk) begin
  int unsigned sb;
  int unsigned count;
  if (rst_n && u_dut.rebuild_busy && u_dut.u_blk.u_count.valid_s2) begin
    sb = 32'(u_dut.u_blk.u_count.op_s2.sb);
    count = 32'(u_dut.u_blk.u_count.new_word_s2.count);
    if (!rebuild_count_peak.exists(sb) || count > rebuild_count_peak[sb]) begin
      rebuild_count_peak[sb] = count;
    end
  end
end

// Data superblocks that GC erased after the root and that took host writes again before the cut
function automatic int unsigned reused_superblocks(longint unsigned root_cycle);
  int unsigned reused;
  reused = 0;
  foreach (u_flash.sb_events[sb]) begin
    if (u_flash.opened_stream(sb) == int'(STREAM_MAP)) continue;
    if (erased_between(sb, root_cycle, cycle) && u_flash.sb_events[sb][$].kind != JR_SB_ERASE) begin
      reused++;
    end
  end
  return reused;
endfunction

// Before the cut the pool is brought to FREE_LOW with padded single-page writes. After the root the
// rewrites rotate over seven map pages with no write-back and no checkpoint, while GC erases the
// superblocks they empty and the host streams reopen them. The map-page copies of the root still
// name the slots of the first life of such a superblock, and the recount counts those entries
// there. The rebuild keeps every set of the map cache, which gives the token swaps a single pass.
task automatic test_rebuild_count_reused();
  longint unsigned cut;
  longint unsigned start;
  longint unsigned written;
  longint unsigned root_cycle;
  int root;
  int unsigned reused;
  int unsigned peak;
  int unsigned peak_sb;
  power_cut_settings();
  gc_settings(CRITICAL_MIN + 1, CRITICAL_MIN);
  journal_size_setting = 32'h4000;
  pad_timeout_setting = 0;
  die_cap_setting = 4;
  journal_start();
  start_up();

  // POOL DOWN TO FREE_LOW
  start   = cycle;
  written = 0;
  while (u_dut.blk_sched_free_count > free_low_setting && cycle - start < 2000000) begin
    while (u_front.in_flight_count() >= 8) @(posedge clk);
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
  root_cycle = jw_ckpts[root].root_acked;

  // REWRITES AFTER THE ROOT
  apb_write(REG_CKPT_CLOSES, 32'hFFFF);
  apb_write(REG_DIRTY_WAYS, 16);
  pad_timeout_setting = 512;
  die_cap_setting = 2;
  apb_write(REG_PAD_TIMEOUT, pad_timeout_setting);
  apb_write(REG_DIE_CAP, die_cap_setting);
  for (longint unsigned i = 0; i < REUSE_REWRITES; i++) begin
    while (u_front.in_flight_count() >= 32) @(posedge clk);
    write((i % REUSE_MAP_PAGES) * MM_ENTRIES_PER_MAP_PAGE + i / REUSE_MAP_PAGES, 1);
  end
  wait_quiet_commands();
  flush_and_wait();
  if (latest_root() != root) begin
    fail("a checkpoint ran after the rewrites");
    return;
  end
  reused = reused_superblocks(root_cycle);
  $display("COVER %0d data superblocks erased and reopened after the root", reused);
  if (reused == 0) fail("GC reopened no superblock that it erased after the root");
  power_cut(cut);

  // REBUILD
  rebuild_count_peak.delete();
  rebuild_limit = REUSE_REBUILD_LIMIT;
  rebuild();
  rebuild_limit = REBUILD_LIMIT;
  if (!rebuild_ok) return;
  peak = 0;
  peak_sb = 0;
  foreach (rebuild_count_peak[sb]) begin
    if (rebuild_count_peak[sb] > peak) begin
      peak = rebuild_count_peak[sb];
      peak_sb = sb;
    end
  end
  $display("COVER peak valid count %0d of superblock %0d during the rebuild, %0d slots", peak,
           peak_sb, REUSE_SB_SLOTS);
  settle();
  audit(0);

  // The audit runs first, so that a failing run still shows whether the counts were exact once
  // the rebuild ended
  if (peak > REUSE_SB_SLOTS) begin
    fail($sformatf(
         "superblock %0d counted %0d valid slots during the rebuild, it has %0d",
         peak_sb,
         peak,
         REUSE_SB_SLOTS
         ));
  end
endtask

// UNREADABLE SLOT OF A REUSED SUPERBLOCK
// Journal run of the cut, as the rebuild replays it: 1 when it erases the superblock and its last
// superblock record is a close, so every program of the fill after the erase had finished
function automatic bit replay_closed_again(int unsigned sb);
  longint unsigned run[$];
  int head;
  bit erased;
  journal_kind_e last;
  cut_records = new[jw_slots];
  for (int unsigned i = 0; i < jw_slots; i++) cut_records[i] = journal_record(i);
  head = journal_head();
  if (head < 0) return 0;
  journal_run(head, run);
  erased = 0;
  last = JR_NONE;
  foreach (run[i]) begin
    if (!(cut_records[run[i]].kind inside {JR_SB_OPEN, JR_SB_CLOSE, JR_SB_ERASE, JR_SB_RETIRE,
                                           JR_SB_ERASE_START}))
      continue;
    if (cut_records[run[i]].payload[11:0] != 12'(sb)) continue;
    if (cut_records[run[i]].kind == JR_SB_ERASE) erased = 1;
    last = cut_records[run[i]].kind;
  end
  return erased && last == JR_SB_CLOSE;
endfunction

// The rewrites of the count test run after the root until the write of LPN REUSE_LPN lands in a
// superblock that GC erased after the root and a stream opened again, with older writes of the
// LPN in the scan. Once that superblock is closed and the map page of the LPN written back, the
// slot turns unreadable. Its program finished before the close record, so the LPN must read
// uncorrectable after the rebuild rather than one of its older writes.
localparam longint unsigned REUSE_LPN = 4000;
localparam longint unsigned REUSE_LPN_EVERY = 50;

task automatic test_rebuild_reused_unreadable_finished();
  longint unsigned cut;
  longint unsigned start;
  longint unsigned written;
  longint unsigned root_cycle;
  longint unsigned key;
  longint unsigned older[$];
  longint unsigned lpns[$];
  int root;
  int sb;
  int older_kept;
  bit landed;
  power_cut_settings();
  gc_settings(CRITICAL_MIN + 1, CRITICAL_MIN);
  journal_size_setting = 32'h4000;
  pad_timeout_setting = 0;
  die_cap_setting = 4;
  journal_start();
  start_up();

  // POOL DOWN TO FREE_LOW
  start   = cycle;
  written = 0;
  while (u_dut.blk_sched_free_count > free_low_setting && cycle - start < 2000000) begin
    while (u_front.in_flight_count() >= 8) @(posedge clk);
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
  root_cycle = jw_ckpts[root].root_acked;

  // REWRITES UNTIL THE LPN LANDS IN A REUSED SUPERBLOCK
  apb_write(REG_CKPT_CLOSES, 32'hFFFF);
  apb_write(REG_DIRTY_WAYS, 16);
  pad_timeout_setting = 512;
  die_cap_setting = 2;
  apb_write(REG_PAD_TIMEOUT, pad_timeout_setting);
  apb_write(REG_DIE_CAP, die_cap_setting);
  landed = 0;
  sb = -1;
  for (longint unsigned i = 0; i < 4 * REUSE_REWRITES && !landed; i++) begin
    while (u_front.in_flight_count() >= 32) @(posedge clk);
    write((i % REUSE_MAP_PAGES) * MM_ENTRIES_PER_MAP_PAGE + i / REUSE_MAP_PAGES, 1);
    if (i % REUSE_LPN_EVERY == 0) begin
      write(REUSE_LPN, 1);
      wait_programmed(REUSE_LPN, sb);
      if (sb < 0) return;
      landed = erased_between(sb, root_cycle, cycle) && older.size() > 0;
      if (!landed) older.push_back(last_data_id(REUSE_LPN));
    end
  end
  if (!landed) begin
    fail("no write of the LPN landed in a superblock erased and opened again after the root");
    return;
  end

  // CLOSE AND WRITE-BACK
  // The LPNs of the rewrites go on into other map pages until the superblock is full, and a
  // threshold of no dirty way then writes the page of the LPN back
  start = cycle;
  for (longint unsigned i = 0; !superblock_closed(sb) && cycle - start < 1000000; i++) begin
    while (u_front.in_flight_count() >= 32) @(posedge clk);
    write((i % REUSE_MAP_PAGES) * MM_ENTRIES_PER_MAP_PAGE + MM_ENTRIES_PER_MAP_PAGE / 2 +
          i / REUSE_MAP_PAGES, 1);
  end
  wait_quiet_commands();
  apb_write(REG_DIRTY_WAYS, 0);
  write_back_map_pages();
  flush_and_wait();
  settle();
  if (!superblock_closed(sb) || data_superblock(last_data_id(REUSE_LPN)) != sb) begin
    fail($sformatf("superblock %0d did not close with the write of the LPN in it", sb));
    return;
  end
  older_kept = 0;
  foreach (older[i]) if (data_slot_key(older[i]) != NEVER) older_kept++;
  if (older_kept == 0) begin
    fail("no older write of the LPN is left in flash");
    return;
  end
  if (latest_root() != root || jw_running) begin
    fail("a checkpoint ran after the rewrites");
    return;
  end

  // UNREADABLE SLOT
  key = data_slot_key(last_data_id(REUSE_LPN));
  u_flash.unc_slot[key] = 1;
  power_cut(cut);
  if (!replay_closed_again(sb)) begin
    fail($sformatf("the journal does not close superblock %0d after its erase", sb));
    return;
  end
  $display("COVER LPN %0d in superblock %0d, closed again after its erase, %0d older writes in flash",
           REUSE_LPN, sb, older_kept);

  rebuild_limit = REUSE_REBUILD_LIMIT;
  rebuild();
  rebuild_limit = REBUILD_LIMIT;
  if (!rebuild_ok) return;
  lpns.push_back(REUSE_LPN);
  expect_status(lpns, int'(ST_UNCORRECTABLE));

  // The unreadable slot stays named by the map and counted until the LPN is written again, which
  // the audit then reads back
  write(REUSE_LPN, 1);
  wait_quiet_commands();
  settle();
  audit(0);
endtask
