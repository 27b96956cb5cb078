// REBUILDS THAT MUST NOT HANG
localparam longint unsigned HANG_REBUILD_LIMIT = 1500000;
localparam longint unsigned HANG_PAIRS = DATA_SLOTS * 4;

// FULL DRIVE AT THE CUT
// The drive is filled once, so that GC holds the pool near FREE_LOW, and after a root the rewrites
// alternate between two map pages with no checkpoint and no write-back. The rebuild then runs with
// one map-cache way, and its write-backs take map superblocks from the pool. GC runs only after
// CTRL.enable, so the pool at the cut must last.
task automatic test_rebuild_swaps_full_drive();
  longint unsigned cut;
  longint unsigned start;
  int root;
  int unsigned free_at_cut;
  power_cut_settings();
  gc_settings(FREE_LOW_GC, CRITICAL_MIN);
  ckpt_closes_setting = 4;
  flash_fast = 1;
  start_up();
  fill_sequential(0, LOGICAL_PAGES, 64);
  settle();

  // The newest root, once no checkpoint runs
  start = cycle;
  while (jw_running && cycle - start < 1000000) @(posedge clk);
  root = latest_root();
  if (root < 0 || jw_running) begin
    fail("no checkpoint completed during the fill");
    return;
  end

  // REWRITES AFTER THE ROOT
  apb_write(REG_CKPT_CLOSES, 32'hFFFF);
  apb_write(REG_DIRTY_WAYS, 16);
  write_alternating(0, HANG_PAIRS);
  flush_and_wait();
  if (latest_root() != root) begin
    fail("a checkpoint ran after the rewrites, so the swaps have little to write back");
    return;
  end
  free_at_cut = u_dut.blk_sched_free_count;
  $display("COVER %0d free superblocks at the cut, %0d rewrites after the root", free_at_cut,
           2 * HANG_PAIRS);
  if (free_at_cut > 2 * FREE_LOW_GC) fail("the pool is not near FREE_LOW at the cut");
  power_cut(cut);

  // REBUILD
  cache_limit_setting = 32'h0001;
  rebuild_limit = HANG_REBUILD_LIMIT;
  rebuild();
  rebuild_limit = REBUILD_LIMIT;
  if (!rebuild_ok) return;
  settle();
  audit(1);
endtask
