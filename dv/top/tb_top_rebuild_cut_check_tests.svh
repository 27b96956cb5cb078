// REBUILD CUT CASES CHECKED FROM THE SPECIFICATION

// PPA of a flash slot key of the flash model
function automatic longint unsigned key_ppa(longint unsigned key);
  return u_flash.make_ppa((key >> 4) & 255, (key >> 2) & 3, key >> 20, (key >> 12) & 255, key & 3);
endfunction

// Entry of an LPN in a map-page copy on flash, all ones when the copy is not there
function automatic logic [31:0] copy_entry(longint unsigned copy, longint unsigned lpn);
  longint unsigned index;
  longint unsigned key;
  line_t line;
  index = lpn % MM_ENTRIES_PER_MAP_PAGE;
  key = u_flash.ppa_key(copy + index / 1024);
  if (!u_flash.slot_image.exists(key)) return '1;
  line = u_flash.slot_image[key][(index % 1024) / 8];
  return line[(index % 8) * 32 +: 32];
endfunction

// Single pages to fresh LPNs with every unit padded at once, until the pool is at FREE_LOW, then
// the newest root once no checkpoint runs
task automatic pool_down_to_free_low(output int root);
  longint unsigned start;
  longint unsigned written;
  root = -1;
  start = cycle;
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
    root = -1;
  end
endtask

// No checkpoint and no write-back from here on, and full units again
task automatic stop_checkpoints_and_writebacks();
  apb_write(REG_CKPT_CLOSES, 32'hFFFF);
  apb_write(REG_DIRTY_WAYS, 16);
  dirty_ways_setting = 16;
  pad_timeout_setting = 512;
  die_cap_setting = 2;
  apb_write(REG_PAD_TIMEOUT, pad_timeout_setting);
  apb_write(REG_DIE_CAP, die_cap_setting);
endtask

// Rewrites that rotate over the map pages, one LPN index after another
task automatic rotate_rewrites(input longint unsigned first, input longint unsigned count);
  for (longint unsigned i = first; i < first + count; i++) begin
    while (u_front.in_flight_count() >= 32) @(posedge clk);
    write((i % REUSE_MAP_PAGES) * MM_ENTRIES_PER_MAP_PAGE + i / REUSE_MAP_PAGES, 1);
  end
  wait_quiet_commands();
endtask

task automatic wait_ring_released();
  longint unsigned start;
  start = cycle;
  while (u_front.ring_free != u_front.wb_slots && cycle - start < 200000) @(posedge clk);
  if (u_front.ring_free != u_front.wb_slots) fail("ring slots still unreleased");
endtask

// Starts the rebuild posted here and cuts it once its swaps have finished the given number of
// map-page write-backs
task automatic cut_after_swap_writebacks(input int unsigned writebacks, output bit cut_made);
  longint unsigned start;
  int unsigned seen;
  seen = 0;
  rebuild_interrupt_after = NEVER;
  rebuild_posted++;
  start = cycle;
  while (rebuild_served != rebuild_posted && seen < writebacks && cycle - start < rebuild_limit)
  begin
    @(posedge clk);
    if (u_dut.rebuild_busy && u_dut.u_rebuild.state_q == REBUILD_STEP_SWAP &&
        u_dut.gtd_mshr_wb_done_valid)
      seen++;
  end
  cut_running_rebuild(cut_made);
  $display("COVER rebuild cut after %0d write-backs of its swaps, %0d cycles after its start",
           seen, cycle - start);
  if (cut_made && seen < writebacks) begin
    fail($sformatf("%0d write-backs in the swaps before the cut, the case needs %0d", seen,
                   writebacks));
    cut_made = 0;
  end
endtask

// UNREADABLE FINISHED SLOT OF A REUSED SUPERBLOCK
// After a root, GC erases superblocks and the host stream opens them again. One LPN is written
// once early and then until its newest write lands in such a reused superblock, and a write-back
// journals a map-page copy that names that slot. The slot turns unreadable before the rebuild,
// while an older write of the LPN still reads in a scanned superblock. The flush holds the block
// to the newest write, so the LPN must read uncorrectable and never the older write.
localparam longint unsigned REUSED_LPN = 6 * MM_ENTRIES_PER_MAP_PAGE + 1000;
localparam int unsigned REUSED_TRIES = 6;
localparam longint unsigned REUSED_REBUILD_LIMIT = 250000;

// Erased after the given cycle and programmed again since
function automatic bit reused_since(int unsigned sb, longint unsigned after);
  int unsigned lives;
  if (!u_flash.sb_episodes.exists(sb)) return 0;
  lives = u_flash.sb_episodes[sb].size();
  return lives > 1 && u_flash.sb_episodes[sb][lives-1].erased == NEVER &&
      u_flash.sb_episodes[sb][lives-2].erased != NEVER &&
      u_flash.sb_episodes[sb][lives-2].erased > after;
endfunction

function automatic bit scanned_after(int root, int unsigned sb);
  if (jw_listed(jw_ckpts[root].listed, sb)) return 1;
  return u_flash.sb_episodes.exists(sb) && u_flash.sb_episodes[sb].size() > 0 &&
      u_flash.sb_episodes[sb][$].first > jw_ckpts[root].start_written;
endfunction

task automatic test_rebuild_reused_finished_unc_check();
  longint unsigned older[$];
  longint unsigned newest;
  longint unsigned key;
  longint unsigned copy;
  longint unsigned cut;
  longint unsigned root_cycle;
  longint unsigned frames[$];
  longint unsigned target[$];
  logic [31:0] entry;
  int unsigned older_scanned;
  int root;
  int sb;
  bit placed;
  power_cut_settings();
  gc_settings(CRITICAL_MIN + 1, CRITICAL_MIN);
  journal_size_setting = 32'h4000;
  pad_timeout_setting = 0;
  die_cap_setting = POOL_FILL_DIE_CAP;
  journal_start();
  start_up();
  pool_down_to_free_low(root);
  if (root < 0) return;
  root_cycle = jw_ckpts[root].root_acked;
  stop_checkpoints_and_writebacks();

  // OLDER WRITE, THEN REWRITES
  write(REUSED_LPN, 1);
  wait_quiet_commands();
  wait_programmed(REUSED_LPN, sb);
  if (sb < 0) return;
  older.push_back(last_data_id(REUSED_LPN));
  rotate_rewrites(0, REUSE_REWRITES);

  // NEWEST WRITE IN A REUSED SUPERBLOCK
  placed = 0;
  for (int unsigned attempt = 0; attempt < REUSED_TRIES && !placed; attempt++) begin
    write(REUSED_LPN, 1);
    wait_quiet_commands();
    wait_programmed(REUSED_LPN, sb);
    if (sb < 0) return;
    newest = last_data_id(REUSED_LPN);
    placed = reused_since(sb, root_cycle);
    if (placed) break;
    older.push_back(newest);
    rotate_rewrites(REUSE_REWRITES + attempt * DATA_SLOTS, DATA_SLOTS);
  end
  if (!placed) begin
    fail("no write of the LPN landed in a superblock erased and opened again after the root");
    return;
  end

  // COPY THAT NAMES THE SLOT
  wait_ring_released();
  dirty_ways_setting = 0;
  apb_write(REG_DIRTY_WAYS, 0);
  write_back_map_pages();
  dirty_ways_setting = 16;
  apb_write(REG_DIRTY_WAYS, 16);
  flush_and_wait();
  wait_ring_released();
  key = data_slot_key(newest);
  copy = u_flash.map_newest_ppa.exists(REUSED_LPN >> 12) ? u_flash.map_newest_ppa[REUSED_LPN >> 12]
      : NEVER;
  entry = copy == NEVER ? '1 : copy_entry(copy, REUSED_LPN);
  if (key == NEVER || entry != 32'(key_ppa(key))) begin
    fail($sformatf("the newest copy of map page %0d holds %08h for LPN %0d, not its newest slot",
                   REUSED_LPN >> 12, entry, REUSED_LPN));
    return;
  end
  sb = ppa_superblock(31'(key_ppa(key)));
  if (!reused_since(sb, root_cycle) || latest_root() != root || jw_running) begin
    fail("the slot moved or a checkpoint started before the cut, so the case is not covered");
    return;
  end
  older_scanned = 0;
  foreach (older[i]) begin
    longint unsigned older_key = data_slot_key(older[i]);
    if (older_key == NEVER || !u_flash.slot_usable(older_key)) continue;
    if (scanned_after(root, ppa_superblock(31'(key_ppa(older_key))))) older_scanned++;
  end
  $display("COVER LPN %0d: newest write at %08h in reused superblock %0d, named by the copy at %08h, %0d older writes",
           REUSED_LPN, key_ppa(key), sb, copy, older.size());
  check_event("older_writes_readable_in_scan", older_scanned, 1);
  power_cut(cut);

  // REBUILD OVER THE UNREADABLE SLOT
  u_flash.unc_slot[key] = 1;
  lpn_ops[REUSED_LPN].push_back('{value: VALUE_UNC, accepted: 0, done: cut});
  rebuild_limit = REUSED_REBUILD_LIMIT;
  rebuild();
  rebuild_limit = REBUILD_LIMIT;
  if (!rebuild_ok) return;

  // A read that still reaches the slot keeps it counted as valid in the audit
  foreach (flash_read_key[frame]) if (flash_read_key[frame] == key) frames.push_back(frame);
  foreach (frames[i]) flash_read_key.delete(frames[i]);
  target = '{REUSED_LPN};
  expect_status(target, int'(ST_UNCORRECTABLE));
  parked_live_slots = 0;
  foreach (flash_read_key[frame]) if (flash_read_key[frame] == key) parked_live_slots = 1;
  audit(0);
  parked_live_slots = 0;
endtask

// LOST BLOCK-TABLE SLOT OVER A REMAPPED BLOCK
// An erase of a data victim fails, its block takes a spare from page 0, and GC or a host stream
// puts live data on the spare. A checkpoint starts after that and its root is acknowledged, so
// only the image holds the remap. The image slot with the block-table entry of that block reads
// uncorrectable at the rebuild. The flash model flags every access to a block whose erase
// failed, which stands for a read that could return an old page of another write. An LPN whose
// data lies on the spare may read uncorrectable, and every other LPN reads as the model gives.
localparam longint unsigned REMAP_WAIT = 2000000;

function automatic void live_on_block(int unsigned die, int unsigned plane, int unsigned block,
                                      ref longint unsigned lpns[$]);
  longint unsigned lpn;
  lpns.delete();
  foreach (u_flash.slot_line[key]) begin
    if ((key >> 20) != block || ((key >> 4) & 255) != die || ((key >> 2) & 3) != plane) continue;
    lpn = u_flash.slot_line[key][223:192];
    if (u_flash.slot_usable(key) && model_only_value(lpn, u_flash.slot_line[key][191:128]))
      lpns.push_back(lpn);
  end
endfunction

task automatic test_rebuild_image_loss_remapped_check();
  longint unsigned span;
  longint unsigned start;
  longint unsigned live_at;
  longint unsigned cut;
  longint unsigned image;
  longint unsigned index;
  longint unsigned slot;
  longint unsigned key;
  longint unsigned dir_slots;
  longint unsigned live[$];
  logic [31:0] result;
  int unsigned faults;
  int unsigned die;
  int unsigned plane;
  int unsigned block;
  int unsigned sb;
  int unsigned spare;
  int root;
  power_cut_settings();
  journal_size_setting = CHECK_JOURNAL_BYTES;
  ckpt_closes_setting = 1;
  journal_start();
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  traffic_stop = 0;
  fork
    churn(1000000, span, 32);
  join_none

  // ERASE FAIL OF A DATA VICTIM
  start = cycle;
  while (u_flash.erases == 0 && cycle - start < REMAP_WAIT) @(posedge clk);
  faults = u_flash.fault_log.size();
  u_flash.add_fault(1, -1, -1, -1, -1, 4'b0000, 1);
  while (!(u_flash.fault_log.size() > faults && u_flash.fault_log[$].reported != 0) &&
         cycle - start < REMAP_WAIT)
    @(posedge clk);
  if (u_flash.fault_log.size() == faults || u_flash.fault_log[$].reported == 0) begin
    fail("no erase failed");
    return;
  end
  die = u_flash.fault_log[$].die;
  plane = u_flash.fault_log[$].plane;
  block = u_flash.fault_log[$].block;
  sb = u_flash.fault_log[$].sb;
  if (u_flash.opened_stream(sb) == int'(STREAM_MAP) || jw_ckpt_superblock.exists(sb) ||
      !u_flash.spare_of_grown.exists(u_flash.block_key(die, plane, block))) begin
    fail($sformatf("the failed erase of superblock %0d took no spare or was not of a data victim",
                   sb));
    return;
  end
  spare = u_flash.spare_of_grown[u_flash.block_key(die, plane, block)];

  // LIVE DATA ON THE SPARE, THEN A ROOT
  do begin
    repeat (2000) @(posedge clk);
    live_on_block(die, plane, spare, live);
  end while (live.size() == 0 && cycle - start < REMAP_WAIT);
  live_at = cycle;
  while (!(latest_root() >= 0 && jw_ckpts[latest_root()].start_written > live_at) &&
         cycle - start < REMAP_WAIT)
    @(posedge clk);
  apb_write(REG_CKPT_CLOSES, 32'hFFFF);
  apb_write(REG_DIRTY_WAYS, 16);
  stop_traffic();
  flush_and_wait();
  start = cycle;
  while (jw_running && cycle - start < 1000000) @(posedge clk);
  root = latest_root();
  live_on_block(die, plane, spare, live);
  $display("COVER erase fail of die %0d plane %0d block %0d (superblock %0d), spare %0d with %0d live LPNs",
           die, plane, block, sb, spare, live.size());
  if (root < 0 || jw_running || jw_ckpts[root].start_written <= live_at ||
      jw_ckpts[root].image == IMAGE_TOKEN_ID) begin
    fail("no root names an image taken after the spare held live data");
    return;
  end
  check_event("live_lpns_on_spare", live.size(), 1);
  image = jw_ckpts[root].image;

  // UNREADABLE BLOCK-TABLE SLOT
  dir_slots = (MAP_PAGES * 4 + 4095) / 4096;
  index = (longint'(sb) * DIES + die) * PLANES + plane;
  slot = dir_slots + index * 8 / 4096;
  key = u_flash.ppa_key(image + slot);
  if (!u_flash.slot_token.exists(key) || u_flash.slot_token[key].kind != TOKEN_PAD ||
      u_flash.slot_token[key].id != IMAGE_TOKEN_ID ||
      u_flash.slot_token[key].version != jw_image_version(root, slot)) begin
    fail($sformatf("image slot %0d at %08h holds no image token", slot, image + slot));
    return;
  end
  u_flash.unc_slot[key] = 1;
  image_bad_answers = 0;

  cut_power(cut);
  if (!check_journal_region(cut)) return;
  jw_on = 0;
  @(negedge clk) rst_n = 1'b1;
  rebuild_start_up(result);
  $display("COVER image at %08h, block-table slot %0d unreadable, REBUILD_RESULT %08h", image, slot,
           result);
  if (result[3] || result[5])
    fail($sformatf("REBUILD_RESULT reads %08h although the second copy of the slot reads", result));
  check_rebuild_result(result & ~32'h8);
  check_event("unreadable_image_slots", image_bad_answers, 1);

  // MODEL
  foreach (live[i]) lpn_ops[live[i]].push_back('{value: VALUE_UNC, accepted: 0, done: cut});
  recover_and_audit(cut);
endtask

// REPEATED CUTS BEFORE THE FIRST ROOT
// Trims bring a small journal to its reserve and the power is cut once the checkpoint they start
// has its start record acknowledged. Each rebuild then runs with one map-cache way, the block is
// enabled, a trim waits at the reserve, and the power is cut again as soon as the first checkpoint
// after the rebuild writes its start record, before any root part. The records of every rebuild
// and of each cut checkpoint stay in the journal. The last rebuild must finish, and the whole
// drive is read back.
localparam int unsigned REPEAT_CUTS = 3;
localparam longint unsigned REPEAT_REBUILD_LIMIT = 300000;
localparam longint unsigned REPEAT_START_WAIT = 200000;
localparam int unsigned REPEAT_CUT_SPREAD = 30;

task automatic trims_to_reserve(input int unsigned checkpoints);
  longint unsigned start;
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
  if (!jw_running || jw_ckpts.size() < checkpoints) fail("no checkpoint started at the reserve");
endtask

function automatic int unsigned watched_of_kind(logic [3:0] kind, int unsigned from);
  int unsigned count;
  count = 0;
  for (int unsigned i = from; i < watched_records.size(); i++) begin
    if (watched_records[i].kind == kind) count++;
  end
  return count;
endfunction

task automatic test_rebuild_repeat_cut_check();
  longint unsigned cut;
  longint unsigned start;
  longint unsigned enabled;
  int unsigned from;
  power_cut_settings();
  cache_limit_setting = 32'h0008;
  journal_size_setting = 32;
  journal_high_setting = 32'hF_FFFF;
  ckpt_closes_setting = 16'hFFFF;
  journal_start();
  start_up();
  fill_sequential(0, DATA_SLOTS * 2, 16);
  write_alternating(DATA_SLOTS * 2, DATA_SLOTS * 2);
  trims_to_reserve(1);
  if (error_count != 0) return;
  $display("COVER first cut at fill %0d of %0d records, reserve %0d", jw_fill(), jw_slots,
           jw_reserve);
  power_cut(cut);
  cache_limit_setting = 32'h0001;

  for (int unsigned round = 0; round < REPEAT_CUTS; round++) begin
    rebuild_hold_enable = 1;
    rebuild_limit = REPEAT_REBUILD_LIMIT;
    rebuild();
    rebuild_hold_enable = 0;
    rebuild_limit = REBUILD_LIMIT;
    if (!rebuild_ok) return;

    // CUT AT THE NEXT START RECORD
    from = watched_records.size();
    enabled = cycle;
    apb_write(REG_CTRL, 32'h1);
    trim(LOGICAL_PAGES - 3000 - round, 1);
    start = cycle;
    while (watched_of_kind(4'd10, from) == 0 && cycle - start < REPEAT_START_WAIT) @(posedge clk);
    repeat ($urandom % REPEAT_CUT_SPREAD) @(posedge clk);
    if (watched_of_kind(4'd10, from) == 0) begin
      fail($sformatf("no checkpoint started within %0d cycles of CTRL.enable", REPEAT_START_WAIT));
      return;
    end
    if (watched_of_kind(4'd11, from) != 0) begin
      fail("a root part was written before the cut, so the case is not covered");
      return;
    end
    $display("COVER cut %0d, %0d cycles after CTRL.enable and before the first root",
             round + 2, cycle - enabled);
    power_cut(cut);
  end
  check_event("cuts_before_the_first_root", cuts_done - 1, REPEAT_CUTS);

  rebuild_limit = REPEAT_REBUILD_LIMIT;
  rebuild();
  rebuild_limit = REBUILD_LIMIT;
  if (!rebuild_ok) return;
  settle();
  audit(1);
endtask

// SECOND CUT WITH THE POOL LOW
// The set-up of rebuild_swaps_few_free brings the pool to FREE_LOW and leaves the swaps of the
// rebuild many tokens to apply over seven map pages. The rebuild runs with one map-cache way, and
// the power is cut once its swaps have written back several map pages, so the map superblocks
// they took are no longer free at the second rebuild. That rebuild must finish, and the whole
// drive is read back.
localparam int unsigned LOW_POOL_WRITEBACKS = 4;
localparam longint unsigned LOW_POOL_REBUILD_LIMIT = 400000;

task automatic test_rebuild_second_cut_low_pool_check();
  longint unsigned cut;
  int unsigned free_at_cut;
  int root;
  bit cut_made;
  power_cut_settings();
  gc_settings(CRITICAL_MIN + 1, CRITICAL_MIN);
  journal_size_setting = 32'h4000;
  pad_timeout_setting = 0;
  die_cap_setting = POOL_FILL_DIE_CAP;
  journal_start();
  start_up();
  pool_down_to_free_low(root);
  if (root < 0) return;
  stop_checkpoints_and_writebacks();
  rotate_rewrites(0, POOL_REWRITES);
  flush_and_wait();
  if (latest_root() != root) begin
    fail("a checkpoint ran after the rewrites, so the swaps have little to write back");
    return;
  end
  free_at_cut = u_dut.blk_sched_free_count;
  $display("COVER %0d free superblocks at the first cut", free_at_cut);
  if (free_at_cut > free_low_setting + 1) fail("the pool is not near FREE_LOW at the cut");
  power_cut(cut);

  // FIRST REBUILD, CUT IN ITS SWAPS
  cache_limit_setting = 32'h0001;
  rebuild_limit = LOW_POOL_REBUILD_LIMIT;
  cut_after_swap_writebacks(LOW_POOL_WRITEBACKS, cut_made);
  if (!cut_made) begin
    rebuild_limit = REBUILD_LIMIT;
    fail("the first rebuild finished before its cut, so the case is not covered");
    return;
  end

  // SECOND REBUILD
  rebuild();
  rebuild_limit = REBUILD_LIMIT;
  if (!rebuild_ok) return;
  settle();
  audit(1);
endtask

// MANY UNCORRECTABLE MAP FILLS
// Every map page holds written LPNs and has copies on flash. Trims bring a small journal to its
// reserve twice, and the power is cut in the second checkpoint once its start record is
// acknowledged. Every flash copy of three map pages then reads uncorrectable, so each of their
// fills during the rebuild fails. The rebuild must finish, and every LPN of those pages must read
// uncorrectable until it is written again.
localparam int unsigned UNC_FILL_PAGES = 3;
localparam int unsigned UNC_FILL_LPNS = 72;
localparam longint unsigned UNC_FILL_REBUILD_LIMIT = 1000000;

task automatic test_rebuild_unc_map_fills_check();
  longint unsigned cut;
  longint unsigned loads_before;
  longint unsigned fills;
  longint unsigned marked;
  longint unsigned lpns[$];
  int unsigned copies[longint unsigned];
  power_cut_settings();
  cache_limit_setting = 32'h0008;
  journal_size_setting = 32;
  journal_high_setting = 32'hF_FFFF;
  ckpt_closes_setting = 16'hFFFF;
  journal_start();
  start_up();
  for (longint unsigned page = 0; page < MAP_PAGES; page++) begin
    fill_sequential(page * MM_ENTRIES_PER_MAP_PAGE + 100, UNC_FILL_LPNS, 8);
  end
  wait_quiet_commands();
  trims_to_reserve(2);
  if (error_count != 0) return;
  $display("COVER cut at fill %0d of %0d records, reserve %0d", jw_fill(), jw_slots, jw_reserve);
  power_cut(cut);

  // UNREADABLE MAP PAGES
  foreach (u_flash.slot_token[key]) begin
    if (u_flash.slot_token[key].kind != TOKEN_MAP || u_flash.slot_token[key].id < 1 ||
        u_flash.slot_token[key].id > UNC_FILL_PAGES)
      continue;
    u_flash.unc_slot[key] = 1;
    if ((key & 3) == 0) copies[u_flash.slot_token[key].id]++;
  end
  check_event("map_pages_with_unreadable_copies", copies.num(), UNC_FILL_PAGES);

  loads_before = u_flash.lost_page_loads;
  rebuild_hold_enable = 1;
  rebuild_limit = UNC_FILL_REBUILD_LIMIT;
  rebuild();
  rebuild_hold_enable = 0;
  rebuild_limit = REBUILD_LIMIT;
  if (!rebuild_ok) return;
  fills = u_flash.lost_page_loads - loads_before;
  $display("COVER %0d uncorrectable map fills during a rebuild of %0d cycles", fills,
           last_rebuild_cycles);
  check_event("uncorrectable_map_fills", fills, UNC_FILL_PAGES);

  // MODEL
  // The pages are lost from the end of the rebuild on, and only a later write or trim shows
  marked = 0;
  for (longint unsigned page = 1; page <= UNC_FILL_PAGES; page++) begin
    unc_since[page] = cycle;
    u_flash.lost_map_page[page] = 1;
  end
  foreach (lpn_ops[lpn]) begin
    if ((lpn >> 12) < 1 || (lpn >> 12) > UNC_FILL_PAGES) continue;
    lpn_ops[lpn].push_back('{value: VALUE_UNC, accepted: cycle, done: cycle});
    marked++;
  end
  $display("COVER %0d written LPNs of the lost map pages", marked);
  apb_write(REG_CTRL, 32'h1);
  poll_status(STATUS_READY, 100000);
  u_front.replay();
  settle();
  audit(1);

  // A new write of one LPN reads back, and another of its page stays uncorrectable
  lpns = '{MM_ENTRIES_PER_MAP_PAGE + 100};
  write(lpns[0], 1);
  wait_quiet_commands();
  expect_status(lpns, int'(ST_OK));
  lpns = '{MM_ENTRIES_PER_MAP_PAGE + 100 + UNC_FILL_LPNS / 2};
  if (!model_only_value(lpns[0], VALUE_UNC)) begin
    fail($sformatf("the model allows LPN %0d more than the uncorrectable value", lpns[0]));
    return;
  end
  expect_status(lpns, int'(ST_UNCORRECTABLE));
endtask
