// REBUILD AND LOST-SUMMARY CASES
localparam longint unsigned SPEC_JOURNAL_BYTES = 64'h1_0000;
localparam int unsigned SPEC_SB_SHIFT =
    2 + mm_log2(PLANES) + mm_log2(DIES) + mm_log2(PAGES_PER_BLOCK);

// Slot of the flash copy of a data id, or NEVER
function automatic longint unsigned data_slot_key(longint unsigned data_id);
  foreach (u_flash.slot_line[key]) begin
    if (u_flash.slot_line[key][191:128] == data_id) return key;
  end
  return NEVER;
endfunction

function automatic bit superblock_closed(int unsigned sb);
  return u_flash.sb_episodes.exists(sb) && u_flash.sb_episodes[sb].size() > 0 &&
      u_flash.sb_episodes[sb][$].erased == NEVER && u_flash.sb_episodes[sb][$].full != NEVER;
endfunction

// Waits until the data of the LPN's last write sits in a flash slot, and returns its superblock
task automatic wait_programmed(input longint unsigned lpn, output int sb);
  longint unsigned start;
  start = cycle;
  sb = data_superblock(last_data_id(lpn));
  while (sb < 0 && cycle - start < 200000) begin
    repeat (100) @(posedge clk);
    sb = data_superblock(last_data_id(lpn));
  end
  if (sb < 0) fail($sformatf("the write of LPN %0d never reached flash", lpn));
endtask

// One-page reads of the listed LPNs, each of which must complete with the given status. The front
// end checks the value of every read that completes without an error.
task automatic expect_status(input longint unsigned lpns[$], input int status);
  u_front.done_log.delete();
  u_front.log_done = 1;
  foreach (lpns[i]) read(lpns[i], 1);
  settle();
  u_front.log_done = 0;
  foreach (u_front.done_log[i]) begin
    if (int'(u_front.done_log[i].status) != status) begin
      fail($sformatf("LPN %0d completed with status %0d, expected %0d", u_front.done_log[i].lpn,
                     u_front.done_log[i].status, status));
    end
  end
  if (u_front.done_log.size() != lpns.size()) begin
    fail($sformatf("%0d of %0d reads completed", u_front.done_log.size(), lpns.size()));
  end
endtask

// TWO FAULTS IN ONE SUPERBLOCK
// The summary read of a data victim is uncorrectable, and then the token read of one of its live
// slots fails too. The hook is armed on every cold LPN whose only copy lies in that victim once
// the summary read has failed, so the token read is the first GC read that can meet it.
bit token_fault_armed;
int token_fault_sb = -1;
int unsigned token_fault_candidates;
int unsigned token_fault_erases;

always @(posedge clk) begin
  if (token_fault_armed && u_flash.gc_summary_unc_events != 0) begin
    token_fault_armed = 0;
    token_fault_sb = u_flash.gc_summary_unc_sb;
    token_fault_erases = u_flash.sb_erase_count(token_fault_sb);
    arm_live_token_faults(token_fault_sb);
  end
end

function automatic void arm_live_token_faults(int unsigned sb);
  longint unsigned key;
  longint unsigned lpn;
  for (longint unsigned slot = 0; slot < SLOTS_PER_SB; slot++) begin
    key = u_flash.ppa_key((longint'(sb) << SPEC_SB_SHIFT) | slot);
    if (!u_flash.slot_line.exists(key) || !u_flash.slot_usable(key)) continue;
    if (u_flash.slot_token[key].kind != TOKEN_DATA) continue;
    lpn = u_flash.slot_token[key].id;
    if (lpn % 8 != 0 || !model_only_value(lpn, u_flash.slot_line[key][191:128])) continue;
    u_flash.unc_gc_lpn[lpn] = 1;
    token_fault_candidates++;
  end
endfunction

task automatic test_gc_summary_token_unc();
  longint unsigned span;
  longint unsigned lpn;
  longint unsigned erases_after;
  longint unsigned lpns[$];
  int unsigned rounds;
  int unsigned sb;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  flash_fast = 1;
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
  if (u_flash.gc_summary_unc_events == 0) begin
    fail("GC never read the summary of a data victim");
    return;
  end
  if (token_fault_candidates == 0) begin
    fail($sformatf("victim %0d held no cold live slot to fail", token_fault_sb));
    return;
  end
  if (u_flash.gc_unc_events == 0) begin
    fail($sformatf("no token read of the %0d live cold slots of victim %0d failed",
                   token_fault_candidates, token_fault_sb));
    return;
  end
  lpn = u_flash.gc_unc_lpn;
  sb  = u_flash.gc_unc_ppa >> SPEC_SB_SHIFT;
  $display("COVER summary of superblock %0d lost, token read of LPN %0d at PPA %08h failed, %0d candidates",
           token_fault_sb, lpn, u_flash.gc_unc_ppa, token_fault_candidates);
  if (int'(sb) != token_fault_sb) begin
    fail($sformatf("the failed token read lay in superblock %0d, not in victim %0d", sb,
                   token_fault_sb));
  end

  // PARKED VICTIM
  // The victim must outlast four later victims unerased while the map names the slot, and it is
  // erased once the new write of the LPN has taken its count to zero
  erases_after = u_flash.erases + 4 * DIES;
  rounds = 0;
  while (u_flash.erases < erases_after && rounds < 60) begin
    churn(500, span, 48);
    rounds++;
  end
  settle();
  show_summary_victim(token_fault_sb);
  check_victim_had_live_slots(token_fault_sb);
  if (u_flash.erases < erases_after) fail("GC erased no later victim");
  if (u_flash.sb_erase_count(token_fault_sb) != token_fault_erases) begin
    fail($sformatf("victim %0d was erased while the map named its slot of LPN %0d",
                   token_fault_sb, lpn));
  end
  lpns = '{lpn};
  expect_status(lpns, int'(ST_UNCORRECTABLE));
  write(lpn, 1);
  rounds = 0;
  while (u_flash.sb_erase_count(token_fault_sb) == token_fault_erases && rounds < 20) begin
    settle();
    rounds++;
  end
  if (u_flash.sb_erase_count(token_fault_sb) == token_fault_erases) begin
    fail($sformatf("victim %0d with the failed token read was never erased", token_fault_sb));
  end
  audit(0);
endtask

// SUMMARY PROGRAM THAT FAILS AT THE CLOSE
// A cold superblock is filled and its data overwritten, so that it holds a few live slots when it
// closes and is the emptiest victim at once. Its summary program is held at the flash and fails.
// GC may read the superblock only after the fail has been reported and marked, and never its
// summary page.
localparam longint unsigned SUMMARY_HOLD = 40000;
localparam longint unsigned SUMMARY_KEEP = 4;

int summary_target = -1;
longint unsigned summary_target_read = NEVER;
int unsigned victims_during_hold;

always @(posedge clk) begin
  if (summary_target >= 0 && summary_target_read == NEVER &&
      u_flash.gc_read_first.exists(summary_target)) begin
    summary_target_read = u_flash.gc_read_first[summary_target];
  end
  if (summary_target >= 0 && rst_n && u_dut.u_blk.blk_gc_victim_valid &&
      u_dut.u_blk.blk_gc_victim.found && u_flash.summary_arrived.exists(summary_target) &&
      !summary_fail_reported()) begin
    victims_during_hold++;
    $display("COVER victim %0d picked at cycle %0d while the summary of %0d is held",
             u_dut.u_blk.blk_gc_victim.sb, cycle, summary_target);
  end
end

// Acknowledge of the close record of the target, or NEVER
function automatic longint unsigned summary_close_acked();
  for (int n = int'(jw_log.size()) - 1; n >= 0; n--) begin
    if (jw_log[n].kind == JW_SB_CLOSE && int'(jw_log[n].payload[11:0]) == summary_target) begin
      return jw_log[n].acked;
    end
  end
  return NEVER;
endfunction

function automatic bit summary_fail_reported();
  foreach (u_flash.fault_log[i]) begin
    if (u_flash.fault_log[i].sb == summary_target && u_flash.fault_log[i].reported != 0) return 1;
  end
  return 0;
endfunction

task automatic test_gc_summary_fail_at_close();
  longint unsigned span;
  longint unsigned base;
  longint unsigned start;
  longint unsigned block;
  longint unsigned marked;
  int unsigned rounds;
  int unsigned erased_before;
  int fault;
  int target;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  flash_fast = 1;
  journal_start();
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  rounds = 0;
  while (superblock_erases() == 0 && rounds < 60) begin
    churn(500, span, 48);
    rounds++;
  end

  // TARGET
  base = span;
  fill_sequential(base, DATA_SLOTS - SUMMARY_KEEP, 16, 1);
  wait_quiet_commands();
  wait_programmed(base, target);
  if (target < 0) return;
  erased_before = u_flash.sb_erase_count(target);
  u_flash.summary_program_extra = SUMMARY_HOLD;
  u_flash.add_fault(0, u_flash.STREAM_SUMMARY, target, -1, -1, 4'b0000, 1);
  fill_sequential(base, DATA_SLOTS - SUMMARY_KEEP, 16);
  wait_quiet_commands();
  summary_target = target;
  fill_sequential(base + DATA_SLOTS, SUMMARY_KEEP * 3, SUMMARY_KEEP, 1);

  // GC ON THE TARGET
  rounds = 0;
  while (u_flash.sb_erase_count(target) == erased_before && rounds < 60) begin
    churn(300, span, 48);
    rounds++;
  end
  settle();
  u_flash.summary_program_extra = 0;
  fault = -1;
  foreach (u_flash.fault_log[i]) begin
    if (u_flash.fault_log[i].sb == target && u_flash.fault_log[i].stream == u_flash.STREAM_SUMMARY)
      fault = i;
  end
  if (fault < 0) begin
    fail($sformatf("the summary program of superblock %0d never failed", target));
    return;
  end
  start = u_flash.summary_arrived.exists(target) ? u_flash.summary_arrived[target] : 0;
  block = (longint'(target) * DIES + u_flash.fault_log[fault].die) * PLANES +
      u_flash.fault_log[fault].plane;
  marked = NEVER;
  if (jw_remap_records.exists(block)) marked = jw_log[jw_remap_records[block][$]].acked;
  $display("COVER summary of superblock %0d arrived at %0d, fail reported at %0d, remap acknowledged at %0d, close acknowledged at %0d, first GC read at %0d",
           target, start, u_flash.fault_log[fault].reported, marked, summary_close_acked(),
           summary_target_read);
  if (marked == NEVER) fail($sformatf("no acknowledged remap record of the summary fail of %0d",
                                      target));
  if (summary_target_read == NEVER) begin
    fail($sformatf("GC never read superblock %0d", target));
  end else if (u_flash.fault_log[fault].reported == 0 ||
               summary_target_read < u_flash.fault_log[fault].reported ||
               summary_target_read < marked) begin
    fail($sformatf("GC read superblock %0d at cycle %0d, before its summary fail was marked",
                   target, summary_target_read));
  end
  if (u_flash.sb_erase_count(target) == erased_before) begin
    fail($sformatf("superblock %0d with the failed summary was never erased", target));
  end
  show_summary_victim(target);
  check_victim_had_live_slots(target);
  check_event("victims_during_summary_hold", victims_during_hold, 1);
  check_erase_count();
  audit(0);
endtask

// STAMP OF A WRITE-BACK AFTER A RESET
// The version counter is raised before a first cut. After its rebuild an LPN is written and
// trimmed, and a checkpoint that starts after the trim writes its map page back and completes.
// The trim record is then out of the replay, and the only thing that keeps the scanned token of
// the write out of the map after a second cut is the stamp of that write-back.
task automatic test_rebuild_stamp_trim_after_reset();
  longint unsigned lpn;
  longint unsigned key;
  longint unsigned cut;
  longint unsigned start;
  logic [31:0] roots;
  int sb;
  bit recovered;
  power_cut_settings();
  journal_size_setting = SPEC_JOURNAL_BYTES;
  gc_settings(FREE_LOW_GC, CRITICAL_MIN);
  ckpt_closes_setting  = 16'hFFFF;
  journal_high_setting = 32'hF_FFFF;
  start_up();
  fill_sequential(0, DATA_SLOTS * 4, 16);
  wait_quiet_commands();
  flush_and_wait();
  cut_and_recover(1, recovered);
  if (!recovered) return;

  // WRITE AND TRIM AFTER THE RESET
  traffic_stop = 0;
  lpn = 4096 + 1234;
  write(lpn, 1, 1);
  wait_quiet_commands();
  wait_programmed(lpn, sb);
  if (sb < 0) return;
  key = data_slot_key(last_data_id(lpn));
  trim(lpn, 1);
  wait_quiet_commands();

  // ROOT AFTER THE TRIM
  apb_write(REG_CKPT_CLOSES, 32'h1);
  fill_sequential(DATA_SLOTS * 4, DATA_SLOTS * 2, 16);
  start = cycle;
  do begin
    repeat (1000) @(posedge clk);
    apb_read(REG_STAT_CHECKPOINTS, roots);
  end while (roots == 0 && cycle - start < 2000000);
  apb_write(REG_CKPT_CLOSES, 32'hFFFF);
  if (roots == 0) begin
    fail("no checkpoint completed after the trim");
    return;
  end
  wait_quiet_commands();
  flush_and_wait();
  foreach (u_front.kept_trims[i]) begin
    if (u_front.kept_trims[i].lpn == lpn) fail("the trim is still kept by the front end");
  end
  $display("COVER LPN %0d written into superblock %0d and trimmed after the first rebuild, %0d roots since",
           lpn, sb, roots);
  power_cut(cut);
  u_flash.rebuild_read_keys.delete();
  u_flash.note_rebuild_reads = 1;
  rebuild();
  u_flash.note_rebuild_reads = 0;
  if (!rebuild_ok) return;
  if (!u_flash.rebuild_read_keys.exists(key)) begin
    fail($sformatf("the second rebuild never read the token of LPN %0d", lpn));
  end
  settle();
  audit(1);
  check_event("power_cuts", cuts_done, 2);
endtask

// MAP PAGE LOST BEFORE A CUT
// LPNs of map page 1 are written, and the page is written back into a map superblock. With one
// map-cache way and traffic on other pages only, the page is not resident when GC relocates that
// superblock after its close, and the relocation read fails (DR-17). No root is ever written, so
// the scan reads the writes from before the loss. After the cut every one of them must read
// uncorrectable.
localparam longint unsigned LOST_PAGE = 1;

task automatic other_page_writes(input int unsigned count, inout longint unsigned next);
  longint unsigned page;
  for (int unsigned i = 0; i < count; i++) begin
    while (u_front.in_flight_count() >= 8) @(posedge clk);
    page = next % 5;
    if (page >= LOST_PAGE) page++;
    write(page * 4096 + (next * 37) % 2800, 1);
    next++;
  end
  wait_quiet_commands();
endtask

task automatic test_rebuild_lost_page_old_writes();
  longint unsigned lpns[$];
  longint unsigned next;
  logic [31:0] free;
  int unsigned rounds;
  bit recovered;
  power_cut_settings();
  journal_size_setting = 32'h2_0000;
  gc_settings(FREE_LOW_GC, CRITICAL_MIN);
  ckpt_closes_setting = 16'hFFFF;
  journal_high_setting = 32'hF_FFFF;
  cache_limit_setting = 32'h0001;
  dirty_ways_setting = 0;
  journal_start();
  start_up();
  for (int unsigned i = 0; i < 8; i++) lpns.push_back(LOST_PAGE * 4096 + 3 + 300 * i);
  foreach (lpns[i]) write(lpns[i], 1);
  wait_quiet_commands();

  // COPY IN FLASH
  next = 0;
  rounds = 0;
  while (!u_flash.map_newest_ppa.exists(LOST_PAGE) && rounds < 100) begin
    other_page_writes(16, next);
    rounds++;
  end
  if (!u_flash.map_newest_ppa.exists(LOST_PAGE)) begin
    fail($sformatf("map page %0d was never written back", LOST_PAGE));
    return;
  end

  // LOSS
  // The hook is armed before the map superblock closes, because GC takes it as a victim soon
  // after its close and moves the copy on. FREE_LOW just above the pool makes GC take the
  // emptiest closed superblock.
  u_flash.unc_gc_map_page[LOST_PAGE] = 1;
  apb_read(REG_FREE_COUNT, free);
  apb_write(REG_FREE_LOW, free + 2);
  rounds = 0;
  while (u_flash.gc_map_unc_events == 0 && rounds < 200) begin
    other_page_writes(16, next);
    rounds++;
  end
  apb_write(REG_FREE_LOW, free_low_setting);
  if (u_flash.gc_map_unc_events == 0 || u_flash.gc_map_unc_page != LOST_PAGE) begin
    fail($sformatf("GC never lost map page %0d", LOST_PAGE));
    return;
  end
  $display("COVER map page %0d lost in superblock %0d at cycle %0d, %0d other writes", LOST_PAGE,
           u_flash.gc_map_unc_sb, cycle, next);
  settle();
  flush_and_wait();
  cut_and_recover(1, recovered);
  if (!recovered) return;
  expect_status(lpns, int'(ST_UNCORRECTABLE));
endtask

// IMAGE ON A SPARE
// An image program fails in a checkpoint superblock, so the block of that die serves from a spare
// from the failed page on. Checkpoints run back to back until a root names an image on that die
// above the failed page, and the power is cut before a later root completes.
task automatic test_rebuild_image_on_spare();
  longint unsigned span;
  longint unsigned start;
  longint unsigned image;
  int k;
  int fault;
  int unsigned sb;
  int unsigned die;
  int unsigned page;
  longint unsigned spare_reads;
  longint unsigned cut;
  power_cut_settings();
  journal_size_setting = SPEC_JOURNAL_BYTES;
  journal_high_setting = 0;
  gc_settings(FREE_LOW_GC, CRITICAL_MIN);
  image_start();
  start_up();
  span = DATA_SLOTS * 2;
  fill_sequential(0, span, 16);
  wait_quiet_commands();
  flush_and_wait();
  start = cycle;
  while (images_checked == 0 && cycle - start < 1000000) @(posedge clk);
  if (images_checked == 0) begin
    fail("no image was written");
    return;
  end
  sb = image_live_sb;
  u_flash.add_fault(0, u_flash.STREAM_PADS, int'(sb), -1, -1, 4'b0000, 1);

  // FAIL OF AN IMAGE PROGRAM
  fault = -1;
  while (fault < 0 && cycle - start < 2000000) begin
    @(posedge clk);
    if (u_flash.fault_log.size() > 0 && u_flash.fault_log[0].reported != 0) fault = 0;
  end
  if (fault < 0) begin
    fail($sformatf("no image program in checkpoint superblock %0d failed", sb));
    return;
  end
  if (!u_flash.fault_log[0].spare_expected) fail("the failed image block got no spare");

  // ROOT WITH AN IMAGE ON THE SPARE
  k = -1;
  while (cycle - start < 3000000) begin
    @(posedge clk);
    k = latest_root();
    if (k < 0 || jw_ckpts[k].root_acked <= u_flash.fault_log[0].reported) continue;
    image = jw_ckpts[k].image;
    die  = (image >> (2 + mm_log2(PLANES))) & (DIES - 1);
    page = (image >> (2 + mm_log2(PLANES) + mm_log2(DIES))) & (PAGES_PER_BLOCK - 1);
    if ((image >> SPEC_SB_SHIFT) == sb && die == u_flash.fault_log[0].die &&
        page > u_flash.fault_log[0].page)
      break;
    k = -1;
  end
  if (k < 0) begin
    fail($sformatf("no root named an image on die %0d of superblock %0d above page %0d",
                   u_flash.fault_log[0].die, sb, u_flash.fault_log[0].page));
    return;
  end
  $display("COVER image of checkpoint %0d at %08h on die %0d page %0d, failed at page %0d, spare %0d",
           k, image, die, page, u_flash.fault_log[0].page,
           u_flash.spare_of_grown[u_flash.block_key(die, u_flash.fault_log[0].plane,
                                                    u_flash.fault_log[0].block)]);
  foreach (jw_log[n]) begin
    if (jw_log[n].kind == JW_REMAP) begin
      $display("COVER remap record %0d, start record of checkpoint %0d is record %0d", n, k,
               jw_ckpts[k].start);
    end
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

function automatic int unsigned erases_of(longint unsigned block_key);
  return u_flash.block_erases.exists(block_key) ? u_flash.block_erases[block_key] : 0;
endfunction

// IMAGE ON A SPARE OF ITS OWN CHECKPOINT
// One image program fails on each die in turn, so the same checkpoint writes its image again
// until an attempt lies on the spares, and every remap of the checkpoint superblock lies after its
// start record. An attempt of IMAGE_UNITS units takes that many of the fails. The power is cut after the root that names this image, or before that root, when
// the rebuild loads the image before it and replays the remaps. Traffic after the rebuild erases
// the checkpoint superblock, which must reach the spares.
task automatic test_rebuild_image_spare_same_checkpoint(bit before_root);
  longint unsigned start;
  longint unsigned image;
  longint unsigned final_key;
  longint unsigned spare_reads;
  longint unsigned cut;
  int unsigned sb;
  int unsigned die;
  int unsigned page;
  int unsigned unit;  // program unit of the last attempt
  int unsigned spare;
  longint unsigned spare_key;
  int unsigned spare_erases;
  int running;
  power_cut_settings();
  journal_size_setting = SPEC_JOURNAL_BYTES;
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
  sb = image_live_sb;
  u_flash.add_fault(0, u_flash.STREAM_PADS, int'(sb), -1, -1, 4'b0000, DIES);

  // FAILS IN ONE CHECKPOINT
  while (cycle - start < 2000000 &&
         !(u_flash.fault_log.size() >= DIES && u_flash.fault_log[DIES-1].reported != 0)) begin
    @(posedge clk);
  end
  if (u_flash.fault_log.size() < DIES || u_flash.fault_log[DIES-1].reported == 0) begin
    fail($sformatf("%0d image programs of superblock %0d failed, %0d needed",
                   u_flash.fault_log.size(), sb, DIES));
    return;
  end
  running = jw_ckpts.size() - 1;
  for (int unsigned f = 0; f < DIES; f++) begin
    if (u_flash.fault_log[f].cycle <= jw_ckpts[running].start_written ||
        u_flash.fault_log[f].die != (u_flash.fault_log[0].die + f) % DIES ||
        !u_flash.fault_log[f].spare_expected) begin
      fail($sformatf("fail %0d on die %0d page %0d is not one of %0d fails with spares in checkpoint %0d",
                     f, u_flash.fault_log[f].die, u_flash.fault_log[f].page, DIES, running));
      return;
    end
  end
  if (jw_ckpts[running].root_written != NEVER) begin
    fail($sformatf("checkpoint %0d wrote its root before its last image fail", running));
    return;
  end
  unit = u_flash.fault_log[0].page * DIES + u_flash.fault_log[0].die +
      (DIES + IMAGE_UNITS - 1) / IMAGE_UNITS * IMAGE_UNITS;
  die = unit % DIES;
  page = unit / DIES;
  image = (longint'(sb) << SPEC_SB_SHIFT) | (longint'(page) << (2 + mm_log2(PLANES) + mm_log2(DIES))) |
      (longint'(die) << (2 + mm_log2(PLANES)));
  spare = u_flash.spare_of_grown[u_flash.block_key(
      die, 0, u_flash.fault_log[(die+DIES-u_flash.fault_log[0].die)%DIES].block)];
  final_key = u_flash.slot_key(die, 0, spare, page, 0);

  // CUT
  if (before_root) begin
    while (!u_flash.slot_token.exists(final_key) && cycle - start < 3000000) @(posedge clk);
    if (!u_flash.slot_token.exists(final_key)) begin
      fail($sformatf("no image was programmed on spare %0d of die %0d", spare, die));
      return;
    end
  end else begin
    while (jw_ckpts[running].root_acked == NEVER && cycle - start < 3000000) @(posedge clk);
    if (jw_ckpts[running].root_acked == NEVER || jw_ckpts[running].image != 31'(image)) begin
      fail($sformatf("the root of checkpoint %0d names %08h, the last attempt lies at %08h",
                     running, jw_ckpts[running].image, image));
      return;
    end
  end
  $display("COVER image of checkpoint %0d at %08h on spare %0d of die %0d page %0d, %0d fails from record %0d",
           running, image, spare, die, page, DIES, jw_ckpts[running].start);
  image_watch = 0;
  journal_high_setting = 32'hF_FFFF;
  power_cut(cut);
  if (before_root && jw_ckpts[running].root_written != NEVER) begin
    fail($sformatf("the root of checkpoint %0d was written before the cut", running));
    return;
  end
  spare_key = u_flash.block_key(die, 0, spare);
  spare_erases = erases_of(spare_key);
  spare_reads = u_flash.spare_accesses;
  rebuild();
  if (!rebuild_ok) return;
  if (!before_root) begin
    check_event("spare_reads_of_the_rebuild", u_flash.spare_accesses - spare_reads, 1);
  end
  settle();

  // ERASE OF THE CHECKPOINT SUPERBLOCK
  // The next root releases the superblock of the image that the rebuild kept
  apb_write(REG_JOURNAL_HIGH, 32'h0);
  start = cycle;
  while (erases_of(spare_key) == spare_erases && cycle - start < 400000) @(posedge clk);
  apb_write(REG_JOURNAL_HIGH, 32'hF_FFFF);
  if (erases_of(spare_key) == spare_erases) begin
    fail($sformatf("spare %0d of die %0d was not erased after the rebuild", spare, die));
  end
  settle();
  audit(1);
endtask

// TRIMS AGAINST SLOTS OUTSIDE THE SCAN
// Four LPNs are written into a superblock that closes before a checkpoint starts, so the root
// does not list it. After the root all four are trimmed, and two of them are written again. The
// old slots of one trimmed and one rewritten LPN read uncorrectable after the cut. Every trim is
// newer than the stamp of the copy the root names, so the trimmed LPNs must read zeros and the
// rewritten ones their new data.
task automatic test_rebuild_trims_outside_scan();
  longint unsigned lpns[$];
  longint unsigned old_data[4];
  longint unsigned key;
  longint unsigned cut;
  int sb;
  int k;
  power_cut_settings();
  journal_size_setting = SPEC_JOURNAL_BYTES;
  gc_settings(FREE_LOW_GC, CRITICAL_MIN);
  ckpt_closes_setting = 1;
  dirty_ways_setting  = 0;
  journal_start();
  start_up();
  for (int unsigned i = 0; i < 4; i++) begin
    lpns.push_back(2 * 4096 + 10 * (i + 1));
    write(lpns[i], 1);
  end
  wait_quiet_commands();
  foreach (lpns[i]) old_data[i] = last_data_id(lpns[i]);

  // ROOT WITHOUT THE OLD SUPERBLOCK
  fill_sequential(10000, DATA_SLOTS * 3, 16);
  settle();
  apb_write(REG_CKPT_CLOSES, 32'hFFFF);
  apb_write(REG_DIRTY_WAYS, 32'd16);
  ckpt_closes_setting = 16'hFFFF;
  dirty_ways_setting  = 16;
  while (jw_running) @(posedge clk);
  k = latest_root();
  if (k < 0) begin
    fail("no checkpoint completed after the old writes");
    return;
  end
  foreach (lpns[i]) begin
    sb = data_superblock(old_data[i]);
    if (sb < 0 || jw_listed(jw_ckpts[k].listed, sb)) begin
      fail($sformatf("the old write of LPN %0d lies in superblock %0d, which the scan reads",
                     lpns[i], sb));
      return;
    end
  end

  // TRIMS AND REWRITES
  foreach (lpns[i]) trim(lpns[i], 1);
  wait_quiet_commands();
  write(lpns[2], 1);
  write(lpns[3], 1);
  wait_quiet_commands();
  flush_and_wait();
  while (u_front.ring_free != u_front.wb_slots) @(posedge clk);
  if (latest_root() != k || jw_running) begin
    fail("a checkpoint ran after the trims");
    return;
  end

  // UNREADABLE OLD SLOTS
  for (int i = 1; i < 4; i += 2) begin
    key = data_slot_key(old_data[i]);
    if (key == NEVER) begin
      fail($sformatf("no flash slot holds the old write of LPN %0d", lpns[i]));
      return;
    end
    u_flash.unc_slot[key] = 1;
  end
  $display("COVER root %0d leaves out superblock %0d of the old writes, trims and rewrites since",
           k, data_superblock(old_data[0]));
  power_cut(cut);
  rebuild();
  if (!rebuild_ok) return;
  expect_status(lpns, int'(ST_OK));
  audit(1);
endtask
