// IMAGE LOSS
// The rebuild meets one directory slot and one block-table slot of the image that read
// uncorrectable. A map page of the directory slot without a directory record in the replay is
// lost, so an LPN of it reads its data only when the token scan finds it, and uncorrectable
// otherwise. The block-table slot is read from its second copy.
localparam int unsigned LOSS_LPNS_PER_PAGE = 128;
localparam int unsigned LOSS_REWRITES = 64;

// Image slots that the loader of the rebuild found unreadable
longint unsigned image_bad_answers;

always @(posedge clk) begin
  if (rst_n && u_dut.u_rebuild.u_image.busy && u_dut.u_rebuild.u_image.done_valid &&
      u_dut.u_rebuild.u_image.done.status != FS_OK) begin
    image_bad_answers++;
  end
end

task automatic test_rebuild_image_loss();
  longint unsigned cut;
  longint unsigned image;
  longint unsigned key;
  longint unsigned dir_slots;
  longint unsigned slot_pages;
  bit lost_page[longint unsigned];
  longint unsigned rewritten[$];
  longint unsigned unreadable;
  longint unsigned lost_unc;
  longint unsigned lost_data;
  logic [31:0] result;
  int unsigned rounds;
  int root;

  power_cut_settings();
  cache_limit_setting = 32'h0002;
  ckpt_closes_setting = 1;
  dirty_ways_setting = 0;
  journal_start();
  start_up();

  // ROOT WITH AN IMAGE
  // The upper map pages but the last are written once and written back, and the last map page is
  // never written. Every superblock close starts a checkpoint, so the rounds over the lower pages
  // give a root that names an image and that the upper pages reach only through its image.
  for (longint unsigned page = MAP_PAGES / 2; page < MAP_PAGES - 1; page++) begin
    fill_sequential(page * 4096, LOSS_LPNS_PER_PAGE, 16);
  end
  settle();
  journal_quiet();
  rounds = 0;
  while ((rounds < 3 || latest_root() < 0 || jw_ckpts[latest_root()].image == IMAGE_TOKEN_ID ||
          jw_running) && rounds < 20) begin
    for (longint unsigned page = 0; page < MAP_PAGES / 2; page++) begin
      fill_sequential(page * 4096 + rounds * LOSS_LPNS_PER_PAGE, LOSS_LPNS_PER_PAGE, 16);
    end
    settle();
    journal_quiet();
    rounds++;
  end
  root = latest_root();
  if (root < 0 || jw_ckpts[root].image == IMAGE_TOKEN_ID) begin
    fail("no root names an image, so no image slot can be made unreadable");
    return;
  end
  image = jw_ckpts[root].image;

  // REWRITES AFTER THE ROOT
  // No checkpoint and no write-back may follow, so these writes lie only in superblocks that the
  // rebuild scans, and no directory record brings an upper page back
  apb_write(REG_CKPT_CLOSES, 32'hFFFF);
  apb_write(REG_DIRTY_WAYS, 16);
  $display("COVER rewrites start at cycle %0d, after the root of checkpoint %0d", cycle, root);
  for (longint unsigned i = 0; i < LOSS_REWRITES; i++) begin
    rewritten.push_back((i % (MAP_PAGES - 1)) * 4096 + i);
  end
  foreach (rewritten[i]) write(rewritten[i], 1);
  wait_quiet_commands();
  flush_and_wait();
  if (latest_root() != root || jw_running) begin
    fail("a checkpoint ran after the rewrites, so they are not only in scanned superblocks");
    return;
  end

  // UNREADABLE SLOTS
  // Slot 0 holds the directory entries of the first 1,024 map pages, and slot dir_slots the first
  // block-table entries
  dir_slots = (MAP_PAGES * 4 + 4095) / 4096;
  unreadable = 0;
  for (longint unsigned slot = 0; slot <= dir_slots; slot += dir_slots) begin
    key = u_flash.ppa_key(image + slot);
    if (!u_flash.slot_token.exists(key) || u_flash.slot_token[key].kind != TOKEN_PAD ||
        u_flash.slot_token[key].id != IMAGE_TOKEN_ID ||
        u_flash.slot_token[key].version != jw_image_version(root, slot)) begin
      fail($sformatf("image slot %0d at %08h holds no image token", slot, image + slot));
      return;
    end
    u_flash.unc_slot[key] = 1;
    unreadable++;
  end
  image_bad_answers = 0;

  cut_power(cut);
  if (!check_journal_region(cut)) return;
  jw_on = 0;
  @(negedge clk) rst_n = 1'b1;
  rebuild_start_up(result);
  $display("COVER rebuild from an image with unreadable slots at %08h, REBUILD_RESULT %08h", image,
           result);
  if (!result[3]) fail($sformatf("REBUILD_RESULT reads %08h with unreadable image slots", result));
  check_rebuild_result(result & ~32'h8);
  check_event("unreadable_image_slots", image_bad_answers, unreadable);

  // MODEL
  // An LPN of a lost map page may read uncorrectable, and one that was never written must
  slot_pages = MAP_PAGES < 1024 ? MAP_PAGES : 1024;
  for (longint unsigned page = 0; page < slot_pages; page++) lost_page[page] = 1;
  for (longint unsigned n = cut_tail; n <= cut_head; n++) begin
    if (jw_log[n].kind == JW_DIR_DELTA || jw_log[n].kind == JW_MAP_LOST) begin
      longint unsigned page = jw_log[n].kind == JW_MAP_LOST ? jw_log[n].payload[78:48] :
          jw_log[n].payload[49:31];
      $display("COVER replayed directory record %0d of map page %0d, written at cycle %0d", n,
               page, jw_log[n].written);
      lost_page.delete(page);
    end
  end
  foreach (lost_page[page]) begin
    unc_since[page] = cut;
    u_flash.lost_map_page[page] = 1;
  end
  foreach (lpn_ops[lpn]) begin
    if (lost_page.exists(lpn >> 12)) begin
      lpn_ops[lpn].push_back('{value: VALUE_UNC, accepted: 0, done: cut});
    end
  end
  check_event("lost_map_pages", lost_page.num(), 1);
  recover_and_audit(cut);

  // OUTCOME
  // The rewrites must read back from flash, because the token scan finds them
  foreach (rewritten[i]) begin
    if (!u_front.key_of_lpn.exists(rewritten[i])) begin
      fail($sformatf("LPN %0d, written after the root, did not read back from flash", rewritten[i]));
    end
  end
  lost_unc  = 0;
  lost_data = 0;
  foreach (lost_page[page]) begin
    for (longint unsigned lpn = page * 4096; lpn < (page + 1) * 4096 && lpn < LOGICAL_PAGES; lpn++) begin
      if (u_front.key_of_lpn.exists(lpn)) lost_data++;
      else lost_unc++;
    end
  end
  $display("COVER %0d lost map pages: %0d LPNs read from flash, %0d did not", lost_page.num(),
           lost_data, lost_unc);
  check_event("lost_lpns_not_from_flash", lost_unc, 1);
endtask

// Image reads past the first copy of the block table, which only the second copy lies beyond
longint unsigned image_copy_reads;

always @(posedge clk) begin
  if (rst_n && u_dut.u_rebuild.u_image.busy && u_dut.u_rebuild.u_image.read_valid &&
      u_dut.u_rebuild.u_image.read_ready &&
      longint'(u_dut.u_rebuild.u_image.read.ctx) >= IMAGE_DIR_SLOTS + IMAGE_BLK_SLOTS) begin
    image_copy_reads++;
  end
end

// Makes the first copy of the own-table slot of the image that root names unreadable
function automatic bit lose_own_table_slot(int root);
  longint unsigned image;
  longint unsigned slot;
  longint unsigned key;
  image = jw_ckpts[root].image;
  slot = (MAP_PAGES * 4 + 4095) / 4096 + (image >> IMAGE_SB_SHIFT) * DIES * PLANES * 8 / 4096;
  key = u_flash.ppa_key(image + slot);
  if (!u_flash.slot_token.exists(key) || u_flash.slot_token[key].id != IMAGE_TOKEN_ID ||
      u_flash.slot_token[key].version != jw_image_version(root, slot)) begin
    fail($sformatf("image slot %0d at %08h holds no image token", slot, image + slot));
    return 0;
  end
  u_flash.unc_slot[key] = 1;
  $display("COVER own-table slot %0d of the image at %08h made unreadable", slot, image);
  return 1;
endfunction

// IMAGE LOSS WITH A REMAPPED BLOCK
// A host program fails on die 0 at page 2, so that block serves from a spare from its switch page
// on. The traffic runs until a root whose start record follows the JR_REMAP, so that only the
// image holds the remap, and the block-table slot of that image then reads uncorrectable. Every
// LPN must read back its own data after the rebuild.
task automatic test_rebuild_image_loss_remapped();
  longint unsigned span;
  longint unsigned next;
  longint unsigned remap_record;
  longint unsigned spare_reads;
  longint unsigned cut;
  int unsigned rounds;
  int root;
  bit remapped;

  power_cut_settings();
  ckpt_closes_setting = 1;
  dirty_ways_setting = 0;
  start_up();

  // REMAP IN THE IMAGE ONLY
  u_flash.add_fault(0, STREAM_HOT, -1, 0, 2, ONE_PLANE, 1);
  span = DATA_SLOTS / 2;
  fill_sequential(0, span, 16);
  wait_quiet_commands();
  if (u_flash.fault_log.size() == 0 || !u_flash.fault_log[0].spare_expected) begin
    fail("no host program failed with a spare left");
    return;
  end
  remapped = 0;
  remap_record = 0;
  foreach (jw_log[n]) begin
    if (!remapped && jw_log[n].kind == JW_REMAP) begin
      remap_record = n;
      remapped = 1;
    end
  end
  if (!remapped) begin
    fail("the program fail wrote no JR_REMAP");
    return;
  end
  next = span;
  rounds = 0;
  root = latest_root();
  while ((root < 0 || jw_ckpts[root].start <= remap_record ||
          jw_ckpts[root].image == IMAGE_TOKEN_ID || jw_running) && rounds < 20) begin
    fill_sequential(next % (DATA_SLOTS * 2), 64, 16);
    next += 64;
    settle();
    journal_quiet();
    rounds++;
    root = latest_root();
  end
  apb_write(REG_CKPT_CLOSES, 32'hFFFF);
  journal_quiet();
  root = latest_root();
  if (root < 0 || jw_ckpts[root].start <= remap_record || jw_running) begin
    fail($sformatf("no root follows the JR_REMAP of record %0d", remap_record));
    return;
  end
  $display("COVER remap of block %0d die %0d page %0d in record %0d, root of checkpoint %0d from record %0d",
           u_flash.fault_log[0].block, u_flash.fault_log[0].die, u_flash.fault_log[0].page,
           remap_record, root, jw_ckpts[root].start);

  // CUT
  if (!lose_own_table_slot(root)) return;
  image_copy_reads = 0;
  power_cut(cut);
  rebuild();
  if (!rebuild_ok) return;
  check_event("image_copy_reads", image_copy_reads, 1);
  settle();
  spare_reads = u_flash.spare_accesses;
  audit(1);
  check_event("spare_reads_of_the_audit", u_flash.spare_accesses - spare_reads, 1);
endtask

// LOST OWN-TABLE SLOT OF AN IMAGE ON A SPARE
// As in test_rebuild_image_on_spare, a root names an image on a spare of its checkpoint
// superblock, and the own-table slot of that image then reads uncorrectable. The directory slots
// on the spare must still be read from the spare.
task automatic test_rebuild_image_loss_own_table();
  longint unsigned start;
  longint unsigned image;
  longint unsigned spare_reads;
  longint unsigned cut;
  int k;
  int fault;
  int unsigned sb;
  int unsigned die;
  int unsigned page;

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
  u_flash.add_fault(0, u_flash.STREAM_PADS, int'(sb), -1, -1, 4'b0000, 1);

  // IMAGE ON THE SPARE
  fault = -1;
  while (fault < 0 && cycle - start < 2000000) begin
    @(posedge clk);
    if (u_flash.fault_log.size() > 0 && u_flash.fault_log[0].reported != 0) fault = 0;
  end
  if (fault < 0 || !u_flash.fault_log[0].spare_expected) begin
    fail($sformatf("no image program in checkpoint superblock %0d failed with a spare left", sb));
    return;
  end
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
  $display("COVER image of checkpoint %0d at %08h on die %0d page %0d, failed at page %0d", k,
           image, die, page, u_flash.fault_log[0].page);

  // CUT
  image_watch = 0;
  journal_high_setting = 32'hF_FFFF;
  apb_write(REG_JOURNAL_HIGH, 32'hF_FFFF);
  if (latest_root() != k || jw_running) begin
    fail($sformatf("a checkpoint followed the root of checkpoint %0d", k));
    return;
  end
  if (!lose_own_table_slot(k)) return;
  image_copy_reads = 0;
  spare_reads = u_flash.spare_accesses;
  power_cut(cut);
  rebuild();
  if (!rebuild_ok) return;
  check_event("image_copy_reads", image_copy_reads, 1);
  check_event("spare_reads_of_the_rebuild", u_flash.spare_accesses - spare_reads, 1);
  settle();
  audit(1);
endtask
