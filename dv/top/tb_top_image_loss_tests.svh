// IMAGE LOSS
// The rebuild meets one directory slot and one block-table slot of the image that read
// uncorrectable. A map page of the directory slot without a directory record in the replay is
// lost, so an LPN of it reads its data only when the token scan finds it, and uncorrectable
// otherwise. The block-table entries take the values of a format.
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
