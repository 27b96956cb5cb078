// CHECKPOINT IMAGES
// Stream code that the flash model gives a program holding pads only, which is what an image
// program looks like at the port
localparam int PADS_STREAM = 5;
localparam longint unsigned MONITOR_DIR_SLOTS = (MAP_PAGES * 4 + 4095) / 4096;
localparam longint unsigned MONITOR_BLK_SLOTS = (BLOCKS * 8 + 4095) / 4096;
localparam longint unsigned MONITOR_COPY_OFFSET = (MONITOR_BLK_SLOTS + UNIT_SLOTS * DIES - 1) /
    (UNIT_SLOTS * DIES) * UNIT_SLOTS * DIES;
localparam longint unsigned MONITOR_IMAGE_UNITS =
    (MONITOR_DIR_SLOTS + MONITOR_COPY_OFFSET + MONITOR_BLK_SLOTS + UNIT_SLOTS - 1) / UNIT_SLOTS;
localparam longint unsigned IMAGES_PER_SB = SLOTS_PER_SB / UNIT_SLOTS / MONITOR_IMAGE_UNITS;

// A small JOURNAL_HIGH, so that a few trim records start the next checkpoint and the stream of
// checkpoints stops when the traffic does
localparam int unsigned IMAGE_JOURNAL_HIGH = 8;

task automatic monitor_start();
  journal_start();
  jw_keep_changes = 1;
  u_image.watch = 1;
endtask

task automatic monitor_finish(input int unsigned least_images);
  check_journal_end();
  u_image.finish(least_images);
endtask

// Checkpoint superblock opened last, -1 before the first
function automatic int newest_ckpt_superblock();
  for (int n = int'(jw_log.size()) - 1; n >= 0; n--) begin
    if (jw_log[n].kind == JW_SB_OPEN && jw_log[n].payload[15]) return int'(jw_log[n].payload[11:0]);
  end
  return -1;
endfunction

// Trims of a few pages and single writes. Each trim page is a record, so with IMAGE_JOURNAL_HIGH
// the checkpoints follow each other closely.
task automatic trim_and_write(input longint unsigned commands, input longint unsigned span);
  longint unsigned lpn;
  for (longint unsigned i = 0; i < commands; i++) begin
    while (u_front.in_flight_count() >= 4) @(posedge clk);
    lpn = {$urandom, $urandom} % (span - 8);
    if (chance(60)) trim(lpn, 1 + $urandom % 4);
    else write(lpn, 1);
  end
endtask

task automatic run_checkpoints(input longint unsigned count, input longint unsigned span,
                               input longint unsigned limit);
  longint unsigned start;
  start = cycle;
  while (jw_acked_checkpoints < count && cycle - start < limit) trim_and_write(20, span);
  if (jw_acked_checkpoints < count) begin
    fail($sformatf("%0d checkpoints after %0d cycles, the test needs %0d", jw_acked_checkpoints,
                   cycle - start, count));
  end
endtask

// Several images under mixed traffic with GC
task automatic test_image_mixed_traffic();
  longint unsigned span;
  int unsigned commands;
  if (!$value$plusargs("commands=%d", commands)) commands = 3000;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  ckpt_closes_setting = 2;
  flash_fast = 1;
  monitor_start();
  start_up();
  span = DATA_SLOTS * 10;
  fill_sequential(0, span, 16);
  random_traffic(commands, 0, span, 16, 48, 30, 55, 10);
  settle();
  check_event("checkpoints", jw_ckpts.size(), 4);
  monitor_finish(4);
  audit(0);
endtask

// Checkpoints in a row until the images have filled checkpoint superblocks (one unless
// +rollovers says otherwise), so that an image finds no room in the units left, starts a new
// superblock and the old one is erased
task automatic test_image_rollover();
  int unsigned rollovers;
  longint unsigned images;
  if (!$value$plusargs("rollovers=%d", rollovers)) rollovers = 1;
  images = rollovers * IMAGES_PER_SB + 4;
  journal_high_setting = IMAGE_JOURNAL_HIGH;
  flash_fast = 1;
  monitor_start();
  start_up();
  $display("COVER %0d images of %0d units in a checkpoint superblock", IMAGES_PER_SB, MONITOR_IMAGE_UNITS);
  run_checkpoints(images, DATA_SLOTS * 4, 3000000);
  settle();
  monitor_finish(images);
  if (u_image.ckpt_erases < rollovers) begin
    fail($sformatf("%0d checkpoint superblocks erased after %0d checkpoints", u_image.ckpt_erases,
                   jw_acked_checkpoints));
  end
  audit(0);
endtask

// A failed program of an image. With a spare the image is written again at the next unit, and
// without one in a new checkpoint superblock, and the root names the copy that completed.
task automatic test_image_check_program_fail(input bit no_spare);
  int sb;
  longint unsigned start;
  journal_high_setting = IMAGE_JOURNAL_HIGH;
  if (no_spare) spare_limit_setting = 0;
  flash_fast = 1;
  monitor_start();
  start_up();
  start = cycle;
  do trim_and_write(10, DATA_SLOTS * 4); while (newest_ckpt_superblock() < 0 && cycle - start < 500000);
  sb = newest_ckpt_superblock();
  if (sb < 0) begin
    fail("no checkpoint superblock was opened");
    settle();
    return;
  end
  u_flash.add_fault(0, PADS_STREAM, sb, -1, -1, ONE_PLANE, 1);
  start = cycle;
  while (u_flash.fault_rules.size() != 0 && cycle - start < 1000000) trim_and_write(20, DATA_SLOTS * 4);
  check_rules_used();
  run_checkpoints(jw_acked_checkpoints + 6, DATA_SLOTS * 4, 1000000);
  settle();
  monitor_finish(4);
  if (no_spare && !u_flash.retired_sb.exists(sb) && !u_flash.retire_mark.exists(sb)) begin
    fail($sformatf("checkpoint superblock %0d lost a plane and is not marked for retirement", sb));
  end
  check_fail_outcome();
  audit(0);
endtask

// A failed erase of a checkpoint superblock once its images are no longer live
task automatic test_image_check_erase_fail();
  int sb;
  longint unsigned start;
  longint unsigned bad_key;
  journal_high_setting = IMAGE_JOURNAL_HIGH;
  flash_fast = 1;
  monitor_start();
  start_up();
  start = cycle;
  do trim_and_write(10, DATA_SLOTS * 4); while (newest_ckpt_superblock() < 0 && cycle - start < 500000);
  sb = newest_ckpt_superblock();
  if (sb < 0) begin
    fail("no checkpoint superblock was opened");
    settle();
    return;
  end
  u_flash.add_fault(1, STREAM_ANY_CODE, sb, 1 % DIES, -1, ONE_PLANE, 1);
  start = cycle;
  while (u_flash.fault_rules.size() != 0 && cycle - start < 3000000) trim_and_write(20, DATA_SLOTS * 4);
  check_rules_used();
  run_checkpoints(jw_acked_checkpoints + 6, DATA_SLOTS * 4, 1000000);
  settle();
  monitor_finish(IMAGES_PER_SB);
  if (u_flash.fault_log.size() > 0) begin
    bad_key = u_flash.block_key(u_flash.fault_log[0].die, u_flash.fault_log[0].plane,
                                u_flash.fault_log[0].block);
    $display("COVER erase fail of checkpoint superblock %0d die %0d plane %0d, spare %0d", sb,
             u_flash.fault_log[0].die, u_flash.fault_log[0].plane,
             u_flash.spare_of_grown.exists(bad_key) ? int'(u_flash.spare_of_grown[bad_key]) : -1);
  end
  check_fail_outcome();
  audit(0);
endtask

// GC at the critical watermark while checkpoint superblocks open, fill and close. A checkpoint
// superblock holds no valid slot, so to a greedy choice it would be the best victim of all.
task automatic test_image_check_gc_pressure();
  longint unsigned span;
  gc_stats_t stats;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  journal_high_setting = IMAGE_JOURNAL_HIGH;
  flash_fast = 1;
  monitor_start();
  start_up();
  span = DATA_SLOTS * 10;
  fill_sequential(0, span, 16);
  fork
    churn(6000, span, 48);
    trim_and_write(1500, span);
  join
  run_checkpoints(IMAGES_PER_SB + 4, span, 3000000);
  settle();
  monitor_finish(IMAGES_PER_SB + 4);
  read_gc_stats(stats);
  if (stats.victims < 20) fail($sformatf("only %0d GC victims", stats.victims));
  if (u_image.ckpt_closes == 0) fail("no checkpoint superblock was closed");
  audit(0);
endtask

// GROWN BAD BLOCKS KEPT ACROSS A FORMAT
logic [31:0] fresh_free_count;  // FREE_COUNT after the first format
bit remap_watch;
longint unsigned remap_cursor;
int unsigned remaps_in_order;
int unsigned retire_records;  // remap records that carry the retired bit

// The spare of every JR_REMAP must be the one the flash model handed out for that position,
// which it takes in the order of the fail statuses and counts across a kept format
always @(posedge clk) begin
  if (remap_watch) begin
    if (jw_log.size() < remap_cursor) remap_cursor = 0;
    while (remap_cursor < jw_log.size()) begin
      if (jw_log[remap_cursor].kind == JW_REMAP) check_remap_spare(remap_cursor);
      remap_cursor++;
    end
  end
end

function automatic void check_remap_spare(longint unsigned number);
  logic [95:0] payload;
  longint unsigned position;
  longint unsigned bad_key;
  bit found;
  payload = jw_log[number].payload;
  position = u_flash.block_key(payload[46:39], payload[38:37], payload[58:47]);

  // A remap that found no spare carries the retired bit instead
  if (payload[36]) begin
    if (u_flash.retire_mark.exists(payload[58:47]) || u_flash.retired_sb.exists(payload[58:47])) begin
      retire_records++;
    end else begin
      fail($sformatf("remap record %0d sets the retired bit of superblock %0d, which the flash model holds no fail without a spare for",
                     number, payload[58:47]));
    end
    return;
  end
  found = 0;
  if (u_flash.bad_of_position.exists(position)) begin
    foreach (u_flash.bad_of_position[position][i]) begin
      bad_key = u_flash.bad_of_position[position][i];
      if (u_flash.spare_of_grown.exists(bad_key) && u_flash.spare_of_grown[bad_key] == payload[25:13])
        found = 1;
    end
  end
  if (found) remaps_in_order++;
  else begin
    fail($sformatf(
         "remap record %0d gives die %0d plane %0d of superblock %0d spare %0d, not the next spare of the plane",
         number, payload[46:39], payload[38:37], payload[58:47], payload[25:13]));
  end
endfunction

// Block serving page 0 of a position once its superblock has been erased
function automatic int unsigned serving_block(int unsigned die, int unsigned plane,
                                              int unsigned sb);
  int unsigned block;
  longint unsigned bad_key;
  block = u_flash.physical_block(die, plane, sb);
  bad_key = u_flash.block_key(die, plane, block);
  while (u_flash.spare_of_grown.exists(bad_key) && u_flash.switch_point.exists(bad_key) &&
         u_flash.switch_point[bad_key] == 0) begin
    block = u_flash.spare_of_grown[bad_key];
    bad_key = u_flash.block_key(die, plane, block);
  end
  return block;
endfunction

// The flash is taken as erased by software before a format, as before the first one. With keep
// set the model keeps its bad blocks: spares serve whole blocks and retire marks become
// retirements. Without it the model forgets the grown bad blocks, because the block does.
function automatic void forget_flash(input bit keep);
  if (keep) begin
    for (int unsigned sb = 0; sb < SUPERBLOCKS; sb++) u_flash.leave_bad_blocks(sb);
    foreach (u_flash.retire_mark[sb]) u_flash.retired_sb[sb] = 1;
    u_flash.retire_mark.delete();
  end else begin
    u_flash.bad_block_fault.delete();
    u_flash.bad_of_position.delete();
    u_flash.switch_point.delete();
    u_flash.spare_of_grown.delete();
    u_flash.owner_of_spare.delete();
    u_flash.spare_programmed.delete();
    u_flash.replaced_block.delete();
    u_flash.retire_mark.delete();
    u_flash.retired_sb.delete();
    u_flash.spare_of_bad.delete();
    u_flash.sb_of_spare.delete();
    u_flash.spares_used.delete();
    u_flash.fault_log.delete();
  end
  u_flash.slot_token.delete();
  u_flash.slot_line.delete();
  u_flash.slot_image.delete();
  u_flash.next_page.delete();
  u_flash.map_newest_image.delete();
  u_flash.map_newest_ppa.delete();
  u_flash.copies_of_data.delete();
  u_flash.image_of_slot.delete();
  u_flash.image_of_frame.delete();
  u_flash.version_written.delete();
  u_flash.failed_slot.delete();
  u_flash.unc_slot.delete();
  u_flash.summary_lost.delete();
  u_flash.lost_map_page.delete();
  u_flash.sb_events.delete();
  u_flash.sb_open_seen.delete();
  u_flash.sb_episodes.delete();
  u_flash.data_history.delete();
  u_flash.erase_arrivals.delete();
endfunction

// Blocks that must see no program or erase after a kept format: every block that failed, and
// every block of a retired superblock
function automatic void mark_bad_for_monitor();
  u_image.bad_block.delete();
  u_image.retired_sb.delete();
  foreach (u_flash.bad_block_fault[bad_key]) u_image.bad_block[bad_key] = 1;
  foreach (u_flash.spare_of_bad[bad_key]) u_image.bad_block[bad_key] = 1;
  foreach (u_flash.retired_sb[sb]) u_image.retired_sb[sb] = 1;
endfunction

// A reset and a second start-up, whose format sets CTRL bit 2 when keep is. The flash model keeps
// its contents over the reset, and forget_flash then takes them as erased.
task automatic reformat(input bit keep);
  logic [31:0] value;
  blk_remap_t factory_kept[$];
  settle();
  journal_quiet();
  u_flash.keep_contents = 1;
  reset_pulse(20);
  u_flash.keep_contents = 0;
  fill_base  = 0;
  fill_limit = 0;
  jw_entries_on = 0;
  forget_flash(keep);
  model_reset();
  u_image.bad_block.delete();
  u_image.retired_sb.delete();

  // Software lists no factory block for a format that keeps the old table, whose entries
  // already hold them. A listed block would take a new spare.
  factory_kept = bad_blocks;
  if (keep) bad_blocks.delete();
  format_keep_bad = keep;
  start_up();
  format_keep_bad = 0;
  bad_blocks = factory_kept;

  check_formatted_table(keep);
  apb_read(REG_FREE_COUNT, value);
  if (value != fresh_free_count - (keep ? 32'(u_flash.retired_sb.num()) : 0)) begin
    fail($sformatf("FREE_COUNT reads %0d after the %0s format, %0d after the first with %0d superblocks retired",
                   value, keep ? "kept" : "plain", fresh_free_count,
                   keep ? u_flash.retired_sb.num() : 0));
  end
  if (keep) mark_bad_for_monitor();
endtask

// The block table the format leaves. An entry whose block the bench knows to be served by a spare
// is remapped with that spare at switch page 0, and every other entry is fresh. A kept format
// keeps the retired bit, which at least one entry of each retired superblock holds.
function automatic void check_formatted_table(input bit keep);
  logic [63:0] entry;
  logic [63:0] want;
  logic [63:0] mask;
  int unsigned block;
  int unsigned shown_entries;
  int unsigned remapped;
  bit retired_bit;
  shown_entries = 0;
  remapped = 0;
  for (int unsigned sb = 0; sb < SUPERBLOCKS; sb++) begin
    mask = keep && u_flash.retired_sb.exists(sb) ? ~(64'd1 << 36) : '1;
    retired_bit = 0;
    for (int unsigned die = 0; die < DIES; die++) begin
      for (int unsigned plane = 0; plane < PLANES; plane++) begin
        block = serving_block(die, plane, sb);
        want = 64'(sb);
        want[25:13] = 13'h1FFF;
        if (block != sb) begin
          want[25:13] = 13'(block);
          want[34] = 1'b1;
          remapped++;
        end
        entry = jw_entry_now[MAP_PAGES+(longint'(sb)*DIES+die)*PLANES+plane];
        if (entry[36]) retired_bit = 1;
        if (((entry ^ want) & mask) != 0 && shown_entries++ < 8) begin
          fail($sformatf("block-table entry of superblock %0d die %0d plane %0d reads %016h after the %0s format, expected %016h",
                         sb, die, plane, entry, keep ? "kept" : "plain", want));
        end
      end
    end
    if (keep && u_flash.retired_sb.exists(sb) && !retired_bit) begin
      fail($sformatf("no entry of retired superblock %0d holds the retired bit after the kept format", sb));
    end
  end
  $display("COVER %0s format: %0d remapped entries expected, %0d retired superblocks",
           keep ? "kept" : "plain", remapped, keep ? u_flash.retired_sb.num() : 0);
endfunction

// Program and erase fails that remap and retire under traffic, then a format that keeps them,
// then traffic with GC and a full read-back. With plain set a format without bit 2 follows, after
// which the grown bad blocks are forgotten and the spares start again after the factory ones.
task automatic test_keep_bad_format(input bit plain);
  longint unsigned span;
  int unsigned rounds;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  flash_fast = 1;
  choose_bad_blocks(1);
  monitor_start();
  u_image.judge_images = 0;
  remap_watch = 1;
  start_up();
  apb_read(REG_FREE_COUNT, fresh_free_count);
  span = DATA_SLOTS * 10;
  fill_sequential(0, span, 16);

  // FAILS BEFORE THE FORMAT
  u_flash.add_fault(0, STREAM_HOT, -1, 1 % DIES, -1, ONE_PLANE, 1, 1000, PAGES_PER_BLOCK - 1);
  u_flash.add_fault(1, STREAM_ANY_CODE, -1, 2 % DIES, -1, ONE_PLANE, 1);
  // A fail on the last page has no switch page left, so the superblock is marked for retirement
  u_flash.add_fault(0, STREAM_HOT, -1, 0, PAGES_PER_BLOCK - 1, ONE_PLANE, 1);
  rounds = 0;
  while (u_flash.fault_rules.size() != 0 && rounds < 60) begin
    churn(500, span, 48);
    rounds++;
  end
  check_rules_used();
  settle();
  check_fail_outcome();
  $display("COVER before the format: %0d remaps in order, %0d superblocks retired, %0d marked",
           remaps_in_order, u_flash.retired_sb.num(), u_flash.retire_mark.num());

  // KEPT FORMAT
  reformat(1);
  u_flash.add_fault(0, STREAM_HOT, -1, 3 % DIES, -1, ONE_PLANE, 1, 1000, PAGES_PER_BLOCK - 1);
  fill_sequential(0, span, 16);
  rounds = 0;
  while (u_flash.fault_rules.size() != 0 && rounds < 60) begin
    churn(500, span, 48);
    rounds++;
  end
  check_rules_used();
  churn(4000, span, 48);
  settle();
  check_journal_end();
  u_image.finish(0);
  foreach (u_image.retired_sb[sb]) begin
    if (jw_open_records.exists(sb)) fail($sformatf("retired superblock %0d opened after the format", sb));
  end
  audit(1);

  if (!plain) return;

  // PLAIN FORMAT
  reformat(0);
  u_flash.add_fault(0, STREAM_HOT, -1, 1 % DIES, -1, ONE_PLANE, 1, 1000, PAGES_PER_BLOCK - 1);
  fill_sequential(0, span, 16);
  rounds = 0;
  while (u_flash.fault_rules.size() != 0 && rounds < 60) begin
    churn(500, span, 48);
    rounds++;
  end
  check_rules_used();
  churn(3000, span, 48);
  settle();
  check_journal_end();
  $display("COVER %0d remaps in order and %0d with the retired bit over the test", remaps_in_order,
           retire_records);
  audit(1);
endtask
