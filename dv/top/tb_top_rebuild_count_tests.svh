// VALID COUNTS OVER A REUSED SUPERBLOCK
localparam int unsigned REUSE_MAP_PAGES = 7;
localparam longint unsigned REUSE_REWRITES = 2500;
localparam longint unsigned REUSE_REBUILD_LIMIT = 250000;
localparam int unsigned REUSE_SB_SLOTS = DIES * PLANES * PAGES_PER_BLOCK * MM_SLOTS_PER_PAGE;

// Highest valid count that the count pipeline wrote for each superblock during the rebuild
int unsigned rebuild_count_peak[int unsigned];

always @(posedge clk) begin
  int unsigned sb;
  int unsigned count;
  if (rst_n && u_dut.rebuild_busy && u_dut.u_blk.u_count.valid_s2) begin
    sb = 32'(u_dut.u_blk.u_count.op_s2.sb);
    count = 32'(u_dut.u_blk.u_count.new_word_s2.count);
    if (!rebuild_count_peak.exists(sb) || count > rebuild_count_peak[sb]) begin
      rebuild_count_peak[sb] = count;
    end
  end
end

// Data superblocks that GC erased after the root and that took host writes again before the cut
function automatic int unsigned reused_superblocks(longint unsigned root_cycle);
  int unsigned reused;
  reused = 0;
  foreach (u_flash.sb_events[sb]) begin
    if (u_flash.opened_stream(sb) == int'(STREAM_MAP)) continue;
    if (erased_between(sb, root_cycle, cycle) && u_flash.sb_events[sb][$].kind != JR_SB_ERASE) begin
      reused++;
    end
  end
  return reused;
endfunction

// Before the cut the pool is brought to FREE_LOW with padded single-page writes. After the root the
// rewrites rotate over seven map pages with no write-back and no checkpoint, while GC erases the
// superblocks they empty and the host streams reopen them. The map-page copies of the root still
// name the slots of the first life of such a superblock, and the recount counts those entries
// there. The rebuild keeps every set of the map cache, which gives the token swaps a single pass.
task automatic test_rebuild_count_reused();
  longint unsigned cut;
  longint unsigned start;
  longint unsigned written;
  longint unsigned root_cycle;
  int root;
  int unsigned reused;
  int unsigned peak;
  int unsigned peak_sb;
  power_cut_settings();
  gc_settings(CRITICAL_MIN + 1, CRITICAL_MIN);
  journal_size_setting = 32'h4000;
  pad_timeout_setting = 0;
  die_cap_setting = 4;
  journal_start();
  start_up();

  // POOL DOWN TO FREE_LOW
  start   = cycle;
  written = 0;
  while (u_dut.blk_sched_free_count > free_low_setting && cycle - start < 2000000) begin
    while (u_front.in_flight_count() >= 8) @(posedge clk);
    write(written, 1);
    written++;
  end
  wait_quiet_commands();
  if (u_dut.blk_sched_free_count > free_low_setting) begin
    fail("the pool did not fall to FREE_LOW");
    return;
  end

  start = cycle;
  while (jw_running && cycle - start < 1000000) @(posedge clk);
  root = latest_root();
  if (root < 0 || jw_running) begin
    fail("no checkpoint completed before the rewrites");
    return;
  end
  root_cycle = jw_ckpts[root].root_acked;

  // REWRITES AFTER THE ROOT
  apb_write(REG_CKPT_CLOSES, 32'hFFFF);
  apb_write(REG_DIRTY_WAYS, 16);
  pad_timeout_setting = 512;
  die_cap_setting = 2;
  apb_write(REG_PAD_TIMEOUT, pad_timeout_setting);
  apb_write(REG_DIE_CAP, die_cap_setting);
  for (longint unsigned i = 0; i < REUSE_REWRITES; i++) begin
    while (u_front.in_flight_count() >= 32) @(posedge clk);
    write((i % REUSE_MAP_PAGES) * MM_ENTRIES_PER_MAP_PAGE + i / REUSE_MAP_PAGES, 1);
  end
  wait_quiet_commands();
  flush_and_wait();
  if (latest_root() != root) begin
    fail("a checkpoint ran after the rewrites");
    return;
  end
  reused = reused_superblocks(root_cycle);
  $display("COVER %0d data superblocks erased and reopened after the root", reused);
  if (reused == 0) fail("GC reopened no superblock that it erased after the root");
  power_cut(cut);

  // REBUILD
  rebuild_count_peak.delete();
  rebuild_limit = REUSE_REBUILD_LIMIT;
  rebuild();
  rebuild_limit = REBUILD_LIMIT;
  if (!rebuild_ok) return;
  peak = 0;
  peak_sb = 0;
  foreach (rebuild_count_peak[sb]) begin
    if (rebuild_count_peak[sb] > peak) begin
      peak = rebuild_count_peak[sb];
      peak_sb = sb;
    end
  end
  $display("COVER peak valid count %0d of superblock %0d during the rebuild, %0d slots", peak,
           peak_sb, REUSE_SB_SLOTS);
  settle();
  audit(0);

  // The audit runs first, so that a failing run still shows whether the counts were exact once
  // the rebuild ended
  if (peak > REUSE_SB_SLOTS) begin
    fail($sformatf(
         "superblock %0d counted %0d valid slots during the rebuild, it has %0d",
         peak_sb,
         peak,
         REUSE_SB_SLOTS
         ));
  end
endtask
