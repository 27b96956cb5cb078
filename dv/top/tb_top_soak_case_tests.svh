// SOAK CASE TESTS

// A data victim that GC relocated and erased after the latest root is opened again, and the cut
// stops a program on a page that held one of its relocated slots. The map-page copies on flash
// still name that slot, which now reads uncorrectable, and the rebuild must apply the relocated
// copy over it (DR-20).
task automatic test_power_cut_reused_victim();
  longint unsigned start;
  int unsigned checkpoints;
  bit recovered;
  power_cut_settings();
  ckpt_closes_setting = 4;
  start_up();
  fill_sequential(0, DATA_SLOTS * 8, 16);
  traffic_stop = 0;
  fork
    overwrite(1000000, DATA_SLOTS * 8, 8, 10, 0, 0, 32);
  join_none

  // ONE ROOT, THEN NO CHECKPOINT
  // The copies that the replay names stay those of this root, so every relocation after it
  // leaves a stale entry on flash
  start = cycle;
  while (latest_root() < 0 && cycle - start < 2000000) @(posedge clk);
  if (latest_root() < 0) begin
    fail("no root was acknowledged");
    return;
  end
  ckpt_closes_setting  = 16'hFFFF;
  journal_high_setting = 32'hF_FFFF;
  dirty_ways_setting   = 16;
  apb_write(REG_CKPT_CLOSES, ckpt_closes_setting);
  apb_write(REG_JOURNAL_HIGH, journal_high_setting);
  apb_write(REG_DIRTY_WAYS, dirty_ways_setting);
  jw_closes = jw_closes_in_use(ckpt_closes_setting);
  jw_high = jw_high_in_use(journal_high_setting, jw_slots * 16, jw_cache_limit, jw_cache_slots);
  jw_high_armed = NEVER;
  while (!checkpoint_idle() && cycle - start < 2000000) @(posedge clk);
  checkpoints = jw_ckpts.size();

  // WAIT FOR THE REUSED PAGE
  u_flash.watch_relocations = 1;
  while (u_flash.reused_page_arrival == 0 && cycle - start < 3000000) @(posedge clk);
  u_flash.watch_relocations = 0;
  if (u_flash.reused_page_arrival == 0) begin
    fail("no page of a relocated and erased victim was programmed again");
    return;
  end
  if (jw_ckpts.size() != checkpoints) begin
    fail("a checkpoint started after the root the test waited for");
    return;
  end
  $display("COVER program on die %0d page %0d of block %0d, %0d cycles after the relocation read",
           (u_flash.reused_page_key >> 4) & 255, (u_flash.reused_page_key >> 12) & 255,
           u_flash.reused_page_key >> 20,
           u_flash.reused_page_arrival - u_flash.relocation_read_at[u_flash.reused_page_key]);

  cut_and_recover(1, recovered);
endtask
