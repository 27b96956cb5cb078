// TWO FAULTS IN ONE SUPERBLOCK
// The summary read of a data victim fails, and so does the token read of a live cold LPN of the
// same victim. GC cannot learn that LPN, so the victim must never be erased while the map names
// its slot. The LPN then reads uncorrectable, and a new write of it reads back.
task automatic test_gc_token_unc_live_slot();
  longint unsigned span;
  longint unsigned lpn;
  longint unsigned erases_after;
  int unsigned sb;
  int unsigned erased_before;
  int unsigned rounds;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  flash_fast = 1;
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  u_flash.unc_gc_summary = 1;
  u_flash.unc_token_cold = 1;
  rounds = 0;
  while (u_flash.gc_unc_events == 0 && rounds < 60) begin
    churn(200, span, 48);
    rounds++;
  end
  if (!u_flash.unc_token_armed) begin
    fail("the victim with the uncorrectable summary held no live cold LPN");
    return;
  end
  if (u_flash.gc_unc_events == 0) begin
    fail("GC never read the token of the armed LPN");
    return;
  end
  sb = u_flash.gc_summary_unc_sb;
  lpn = u_flash.unc_token_lpn;
  erased_before = u_flash.sb_erase_count(sb);

  // LATER VICTIMS
  erases_after = u_flash.erases + 4 * DIES;
  rounds = 0;
  while (u_flash.erases < erases_after && rounds < 60) begin
    churn(500, span, 48);
    rounds++;
  end
  settle();
  show_summary_victim(sb);
  if (u_flash.erases < erases_after) begin
    fail("GC erased no further victim after it gave up on the superblock");
  end
  if (u_flash.sb_erase_count(sb) != erased_before) begin
    fail($sformatf("superblock %0d was erased while the map named its slot of LPN %0d", sb, lpn));
  end

  // READ-BACK
  read(lpn, 1);
  settle();
  write(lpn, 1);
  settle();
  read(lpn, 1);
  audit(0);
  $display("EVENT token of LPN %0d in superblock %0d unreadable, superblock erased %0d times",
           lpn, sb, u_flash.sb_erase_count(sb) - erased_before);
endtask
