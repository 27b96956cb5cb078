// SWAPS WITH FEW FREE SUPERBLOCKS
localparam longint unsigned POOL_REBUILD_LIMIT = 600000;
localparam longint unsigned POOL_REWRITES = 2500;
localparam int unsigned POOL_MAP_PAGES = 7;
localparam int unsigned POOL_FILL_DEPTH = 8;
localparam int unsigned POOL_FILL_DIE_CAP = 4;

int unsigned rebuild_map_writebacks;

always @(posedge clk) begin
  if (rst_n && u_dut.rebuild_busy && u_dut.xlt_mshr_wb_valid) rebuild_map_writebacks++;
end

// Before the cut single pages are written to fresh LPNs and every partly filled unit is padded at
// once, so a write takes most of a unit and the pool falls to FREE_LOW long before the drive is
// full. After a root the rewrites rotate over seven map pages with no write-back. The rebuild runs
// with one map-cache way, so nearly every group of swaps in flight evicts a dirty page.
task automatic test_rebuild_swaps_few_free();
  longint unsigned cut;
  longint unsigned start;
  longint unsigned written;
  int root;
  int unsigned free_at_cut;
  power_cut_settings();
  gc_settings(CRITICAL_MIN + 1, CRITICAL_MIN);
  journal_size_setting = 32'h4000;
  pad_timeout_setting = 0;
  die_cap_setting = POOL_FILL_DIE_CAP;
  journal_start();
  start_up();

  // POOL DOWN TO FREE_LOW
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
  $display("COVER pool at FREE_LOW after %0d writes in %0d cycles", written, cycle - start);

  // The newest root, once no checkpoint runs
  start = cycle;
  while (jw_running && cycle - start < 1000000) @(posedge clk);
  root = latest_root();
  if (root < 0 || jw_running) begin
    fail("no checkpoint completed before the rewrites");
    return;
  end

  // REWRITES AFTER THE ROOT
  apb_write(REG_CKPT_CLOSES, 32'hFFFF);
  apb_write(REG_DIRTY_WAYS, 16);
  pad_timeout_setting = 512;
  die_cap_setting = 2;
  apb_write(REG_PAD_TIMEOUT, pad_timeout_setting);
  apb_write(REG_DIE_CAP, die_cap_setting);
  for (longint unsigned i = 0; i < POOL_REWRITES; i++) begin
    while (u_front.in_flight_count() >= 32) @(posedge clk);
    write((i % POOL_MAP_PAGES) * MM_ENTRIES_PER_MAP_PAGE + i / POOL_MAP_PAGES, 1);
  end
  wait_quiet_commands();
  flush_and_wait();
  if (latest_root() != root) begin
    fail("a checkpoint ran after the rewrites, so the swaps have little to write back");
    return;
  end
  free_at_cut = u_dut.blk_sched_free_count;
  $display("COVER %0d free superblocks at the cut, %0d rewrites after the root", free_at_cut,
           POOL_REWRITES);
  if (free_at_cut > free_low_setting + 1) fail("the pool is not near FREE_LOW at the cut");
  power_cut(cut);

  // REBUILD
  cache_limit_setting = 32'h0001;
  rebuild_limit = POOL_REBUILD_LIMIT;
  rebuild_map_writebacks = 0;
  rebuild();
  rebuild_limit = REBUILD_LIMIT;
  if (!rebuild_ok) return;
  $display("COVER %0d map write-backs during the rebuild", rebuild_map_writebacks);
  if (rebuild_map_writebacks < POOL_MAP_PAGES - 1) begin
    fail("the swaps wrote back fewer map pages than their passes evict");
  end
  settle();
  audit(0);
endtask
