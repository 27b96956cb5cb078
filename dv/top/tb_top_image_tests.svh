// CHECKPOINT IMAGES
// Image slot i holds the 4 KiB at DIR_BASE + i x 4,096 below D and the block table after it, with
// token kind 3, id 0x7FFF_FFFF and the checkpoint number above i as version. Slots past the
// image in its last unit are pads. The block table is written a second time from slot D plus
// IMAGE_COPY_OFFSET, and the slots between the two copies are pads too.
localparam longint unsigned IMAGE_DIR_SLOTS = (MAP_PAGES * 4 + 4095) / 4096;
localparam longint unsigned IMAGE_BLK_SLOTS = (BLOCKS * 8 + 4095) / 4096;
localparam longint unsigned IMAGE_UNIT_SLOTS = PLANES * 4;
localparam longint unsigned IMAGE_COPY_OFFSET = (IMAGE_BLK_SLOTS + IMAGE_UNIT_SLOTS * DIES - 1) /
    (IMAGE_UNIT_SLOTS * DIES) * IMAGE_UNIT_SLOTS * DIES;
localparam longint unsigned IMAGE_FIRST_COPY = IMAGE_DIR_SLOTS + IMAGE_COPY_OFFSET;
localparam longint unsigned IMAGE_SLOTS = IMAGE_FIRST_COPY + IMAGE_BLK_SLOTS;
localparam longint unsigned IMAGE_UNITS = (IMAGE_SLOTS + IMAGE_UNIT_SLOTS - 1) / IMAGE_UNIT_SLOTS;
localparam int unsigned IMAGE_SB_SHIFT = 2 + $clog2(PLANES) + $clog2(DIES) + $clog2(PAGES_PER_BLOCK);

bit image_watch;
int unsigned images_checked;
int unsigned image_failures;
int unsigned image_next_ckpt;
longint unsigned image_next_record;
int image_live_sb = -1;  // superblock of the image that the last acknowledged root names
bit image_sb_used[int unsigned];  // superblocks that held an image
int unsigned image_sb_moves;  // roots whose image lies in another superblock than the one before
int unsigned image_sb_erased;  // erase records of superblocks that held an image
int unsigned image_sb_victims;  // GC victims that were open checkpoint superblocks
longint unsigned image_fence_cycles;  // cycles the image waited for quiet entry writes

function automatic void image_fail(string message);
  if (image_failures++ < 8) fail(message);
  else error_count++;
endfunction

function automatic void check_image(int unsigned index, logic [30:0] first);
  longint unsigned key;
  token_t token;
  longint unsigned source;
  int unsigned sb;
  if (first == JW_NO_IMAGE) begin
    image_fail($sformatf("image: root of checkpoint %0d names no image", index));
    return;
  end
  if (first % IMAGE_UNIT_SLOTS != 0) begin
    image_fail($sformatf("image: checkpoint %0d starts at %08h, inside a program unit", index,
                         first));
  end
  sb = first >> IMAGE_SB_SHIFT;
  if (!jw_ckpt_superblock.exists(sb)) begin
    image_fail($sformatf("image: checkpoint %0d lies in superblock %0d, not opened as a checkpoint superblock",
                         index, sb));
  end
  for (longint unsigned slot = 0; slot < IMAGE_UNITS * IMAGE_UNIT_SLOTS; slot++) begin
    key = u_flash.ppa_key(longint'(first) + slot);
    if (!u_flash.slot_token.exists(key)) begin
      image_fail($sformatf("image: slot %0d of checkpoint %0d (PPA %08h) was never programmed",
                           slot, index, longint'(first) + slot));
      return;
    end
    token = u_flash.slot_token[key];
    source = u_flash.slot_source[key];
    if (slot < IMAGE_SLOTS && !(slot >= IMAGE_DIR_SLOTS + IMAGE_BLK_SLOTS &&
                                slot < IMAGE_FIRST_COPY)) begin
      if (token.kind != 2'd3 || token.id != 31'h7FFF_FFFF ||
          token.version != jw_image_version(index, slot)) begin
        image_fail($sformatf("image: slot %0d of checkpoint %0d has token %0d/%08h/%0d", slot,
                             index, token.kind, token.id, token.version));
      end
      if (source != (slot < IMAGE_DIR_SLOTS ? DIR_BASE / 4096 + slot :
                     slot >= IMAGE_FIRST_COPY ? BLK_BASE / 4096 + slot - IMAGE_FIRST_COPY :
                     BLK_BASE / 4096 + slot - IMAGE_DIR_SLOTS)) begin
        image_fail($sformatf("image: slot %0d of checkpoint %0d was read from frame %0h", slot,
                             index, source));
      end
    end else if (token.kind != 2'd3 || token.id != 0 || token.version != 0 || source != 0) begin
      image_fail($sformatf("image: pad slot %0d of checkpoint %0d has token %0d/%08h/%0d from frame %0h",
                           slot, index, token.kind, token.id, token.version, source));
    end
  end
  images_checked++;
  if (image_live_sb >= 0 && int'(sb) != image_live_sb) image_sb_moves++;
  image_live_sb = sb;
  image_sb_used[sb] = 1;
endfunction

// Images are checked at the acknowledge of their root, before their superblock can be erased
always @(posedge clk) begin
  if (image_watch) begin
    while (image_next_ckpt < jw_ckpts.size() && jw_ckpts[image_next_ckpt].root_acked != NEVER)
    begin
      check_image(image_next_ckpt, jw_ckpts[image_next_ckpt].image);
      image_next_ckpt++;
    end
    for (; image_next_record < jw_log.size(); image_next_record++) begin
      int unsigned sb;
      if (jw_log[image_next_record].kind != JW_SB_ERASE) continue;
      sb = jw_log[image_next_record].payload[11:0];
      if (int'(sb) == image_live_sb) begin
        image_fail($sformatf("image: superblock %0d erased while the last root names its image",
                             sb));
      end
      if (image_sb_used.exists(sb)) begin
        image_sb_erased++;
        image_sb_used.delete(sb);
      end
    end
    if (u_dut.u_ckpt.u_image.state_q == 4'd9) image_fence_cycles++;
    if (u_dut.u_blk.blk_gc_victim_valid && u_dut.u_blk.blk_gc_victim.found &&
        jw_ckpt_superblock.exists(int'(u_dut.u_blk.blk_gc_victim.sb))) begin
      image_sb_victims++;
      image_fail($sformatf("image: checkpoint superblock %0d picked as a GC victim",
                           u_dut.u_blk.blk_gc_victim.sb));
    end
  end
end

task automatic image_start();
  journal_start();
  image_watch = 1;
endtask

// JOURNAL_HIGH of 0 runs checkpoints back to back, and the end checks need a quiet journal
task automatic image_stop_checkpoints();
  apb_write(REG_JOURNAL_HIGH, 32'hF_FFFF);
  jw_high = jw_high_in_use(32'hF_FFFF, jw_slots * 16, jw_cache_limit, jw_cache_slots);
  while (jw_running) @(posedge clk);
  jw_high_armed = NEVER;
endtask

// Every superblock that held an image, other than the live one, must be erased once a later root
// names an image elsewhere
task automatic image_end(input int unsigned min_images, input int unsigned min_erased);
  check_journal_end();
  foreach (image_sb_used[sb]) begin
    if (int'(sb) != image_live_sb) begin
      image_fail($sformatf("image: superblock %0d held an image and was not erased after a newer root",
                           sb));
    end
  end
  $display("COVER images %0d checked (%0d slots, %0d units each), %0d moves to a new superblock, %0d image superblocks erased, %0d cycles waiting for quiet entry writes",
           images_checked, IMAGE_SLOTS, IMAGE_UNITS, image_sb_moves, image_sb_erased,
           image_fence_cycles);
  if (images_checked < min_images) begin
    fail($sformatf("only %0d images checked, %0d wanted", images_checked, min_images));
  end
  if (image_sb_erased < min_erased) begin
    fail($sformatf("only %0d image superblocks erased, %0d wanted", image_sb_erased, min_erased));
  end
  if (images_checked != jw_ckpts.size()) begin
    fail($sformatf("%0d images checked for %0d checkpoints", images_checked, jw_ckpts.size()));
  end
endtask

// Checkpoints back to back, so that images fill their superblocks and move on
task automatic test_image_checkpoints();
  longint unsigned span;
  journal_high_setting = 0;
  flash_fast = 1;
  image_start();
  start_up();
  span = DATA_SLOTS * 4;
  fill_sequential(0, span, 16);
  while (image_sb_erased < 1 && cycle < 700000) begin
    random_traffic(50, 0, span, 8, 16, 70, 25, 5);
  end
  image_stop_checkpoints();
  settle();
  image_end(longint'(DIES) * PAGES_PER_BLOCK / IMAGE_UNITS, 1);
  audit(0);
endtask

// GC runs at the critical watermark while checkpoints run back to back
task automatic test_image_gc_pressure();
  longint unsigned span;
  gc_stats_t stats;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  journal_high_setting = 0;
  flash_fast = 1;
  image_start();
  start_up();
  span = DATA_SLOTS * 10;
  fill_sequential(0, span, 16);
  while (images_checked < 30 && cycle < 900000) churn(200, span, 48);
  image_stop_checkpoints();
  settle();
  read_gc_stats(stats);
  $display("COVER %0d GC victims while %0d images were written", stats.victims, images_checked);
  image_end(30, 0);
  if (stats.victims < 4) fail($sformatf("only %0d GC victims under pressure", stats.victims));
  audit(0);
endtask

// The first two image programs fail. The image is written again from its first slot, and the root
// names the copy that completed.
task automatic test_image_program_fail();
  longint unsigned span;
  int unsigned image_fails;
  journal_high_setting = 0;
  flash_fast = 1;
  image_start();
  start_up();
  u_flash.add_fault(0, u_flash.STREAM_PADS, -1, -1, -1, 4'b0000, 2);
  span = DATA_SLOTS * 4;
  fill_sequential(0, span, 16);
  random_traffic(1500, 0, span, 16, 32, 30, 60, 5);
  image_stop_checkpoints();
  settle();
  image_fails = 0;
  foreach (u_flash.fault_log[i]) begin
    if (!u_flash.fault_log[i].erase && u_flash.fault_log[i].stream == u_flash.STREAM_PADS &&
        jw_ckpt_opens.exists(u_flash.fault_log[i].sb)) begin
      image_fails++;
    end
  end
  $display("COVER image program fails %0d, program fails in all %0d", image_fails,
           u_flash.program_fails);
  if (u_flash.fault_rules.size() != 0) fail("the image program fails were not all injected");
  if (image_fails == 0) fail("no failed program lay in a checkpoint superblock");
  image_end(5, 0);
  audit(0);
endtask

// An erase fail of a checkpoint superblock goes through mm_fail like any erase
task automatic test_image_erase_fail();
  longint unsigned span;
  int unsigned sb;
  journal_high_setting = 0;
  flash_fast = 1;
  image_start();
  start_up();
  span = DATA_SLOTS * 4;
  fill_sequential(0, span, 16);
  while (images_checked == 0 && cycle < 500000) @(posedge clk);
  sb = image_live_sb;
  u_flash.add_fault(1, STREAM_ANY_CODE, int'(sb), 1 % DIES, -1, ONE_PLANE, 1);
  while (image_sb_erased < 1 && cycle < 700000) begin
    random_traffic(50, 0, span, 8, 16, 70, 25, 5);
  end
  image_stop_checkpoints();
  settle();
  if (u_flash.fault_rules.size() != 0) fail($sformatf("superblock %0d never had its erase fail", sb));
  if (u_flash.erase_fails == 0) fail("no erase failed");
  $display("COVER erase fail of checkpoint superblock %0d", sb);
  image_end(5, 1);
  audit(0);
endtask
