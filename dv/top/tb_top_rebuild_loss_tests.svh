// REBUILD LOSS TESTS

// Cuts the power in the step of the rebuild given by swap_step, once the rebuild has written back
// count map pages in it. Returns 0 when the rebuild finished first.
task automatic cut_rebuild_in_step(input logic [2:0] swap_step, input int unsigned count,
                                   output bit cut_made);
  longint unsigned cut;
  longint unsigned start;
  int unsigned written_back;
  written_back = 0;
  cut_made = 0;
  rebuild_interrupt_after = NEVER;
  rebuild_posted++;
  start = cycle;
  while (rebuild_served != rebuild_posted && written_back < count && cycle - start < 6000000) begin
    @(posedge clk);
    if (u_dut.u_rebuild.state_q == 4'd9 && u_dut.u_rebuild.u_swap.step_q == swap_step &&
        u_dut.gtd_mshr_wb_done_valid)
      written_back++;
  end
  rebuild_interrupt_after = 0;
  while (rebuild_served != rebuild_posted) @(posedge clk);
  rebuild_interrupt_after = NEVER;
  if (!rebuild_running || u_dut.u_rebuild.u_swap.step_q != swap_step || written_back < count) begin
    fail($sformatf("%0d write-backs in swap step %0d before the cut, so the case is not covered",
                   written_back, swap_step));
    return;
  end
  $display("COVER cut in swap step %0d after %0d write-backs of the rebuild", swap_step,
           written_back);
  power_cut(cut);
  u_flash.rebuild_reads = 0;
  rebuild_running = 0;
  cut_made = 1;
endtask

// CUT DURING THE TRIMS
// Writes and then trims of LPNs in four map pages. With one map-cache way the trim step runs one
// pass per map page and writes each page back once, so the first rebuild is cut after the second
// of those four write-backs, when the trims of the pages still to come are applied nowhere. A second rebuild with the whole cache must apply them again.
localparam int unsigned LOSS_TRIM_ROUNDS = 40;
localparam int unsigned LOSS_PAGES = 4;

task automatic test_rebuild_cut_during_trims();
  longint unsigned cut;
  bit cut_made;
  power_cut_settings();
  ckpt_closes_setting  = 16'hFFFF;
  journal_high_setting = 32'hF_FFFF;
  start_up();
  for (longint unsigned i = 0; i < LOSS_TRIM_ROUNDS; i++) begin
    for (longint unsigned page = 0; page < LOSS_PAGES; page++) write(page * 4096 + i, 1);
  end
  wait_quiet_commands();
  for (longint unsigned i = 0; i < LOSS_TRIM_ROUNDS; i++) begin
    for (longint unsigned page = 0; page < LOSS_PAGES; page++) trim(page * 4096 + i, 1);
  end
  wait_quiet_commands();
  flush_and_wait();
  settle();
  power_cut(cut);
  gc_settings(FREE_LOW_GC, CRITICAL_MIN);
  cache_limit_setting = 32'h0001;

  cut_rebuild_in_step(3'd2, 2, cut_made);
  if (!cut_made) return;

  cache_limit_setting = -1;
  rebuild();
  if (!rebuild_ok) return;
  settle();
  audit(1);
endtask

// TRIM OVER AN UNREADABLE SLOT
// Writes in four map pages, then enough data that their superblock closes, with a checkpoint after
// every close, so that the slots of the writes lie outside the scan of the last root and the image
// names copies whose entries point at them. The slots then turn unreadable and every LPN is
// trimmed with no write-back after it. Each trim is newer than the image, so the rebuild must
// apply it although the token of the slot cannot be read.
localparam int unsigned LOSS_UNREADABLE_LPNS = 16;

task automatic test_rebuild_trim_unreadable_slot();
  longint unsigned lpns[$];
  longint unsigned cut;
  int root;
  power_cut_settings();
  ckpt_closes_setting = 1;
  journal_start();
  start_up();
  for (longint unsigned i = 0; i < LOSS_UNREADABLE_LPNS; i++) begin
    lpns.push_back((i % LOSS_PAGES) * 4096 + 100 + i);
  end
  foreach (lpns[i]) write(lpns[i], 1);
  wait_quiet_commands();
  fill_sequential(LOSS_PAGES * 4096, DATA_SLOTS * 2, 16);
  settle();
  journal_quiet();
  root = latest_root();
  if (root < 0 || jw_ckpts[root].image == IMAGE_TOKEN_ID) begin
    fail("no root names an image, so the trims meet no slot outside the scan");
    return;
  end
  apb_write(REG_CKPT_CLOSES, 32'hFFFF);
  apb_write(REG_DIRTY_WAYS, 16);

  // SLOTS OF THE WRITES
  u_front.collect_keys = 1;
  u_front.key_of_lpn.delete();
  foreach (lpns[i]) read(lpns[i], 1);
  settle();
  u_front.collect_keys = 0;
  foreach (lpns[i]) begin
    if (!u_front.key_of_lpn.exists(lpns[i])) begin
      fail($sformatf("LPN %0d did not read from flash, so its slot is not known", lpns[i]));
      return;
    end
    u_flash.unc_slot[u_front.key_of_lpn[lpns[i]]] = 1;
  end

  foreach (lpns[i]) trim(lpns[i], 1);
  wait_quiet_commands();
  flush_and_wait();
  if (latest_root() != root || jw_running) begin
    fail("a checkpoint ran after the trims, so the rebuild need not apply them");
    return;
  end
  $display("COVER %0d trims over unreadable slots outside the scan of the root of checkpoint %0d",
           lpns.size(), root);
  power_cut(cut);
  rebuild();
  if (!rebuild_ok) return;
  settle();
  audit(0);
endtask
