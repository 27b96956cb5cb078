// MAP-PAGE STAMP TESTS

// Starts a write-back of every dirty map page. A read that passes the tag row of a set with a
// dirty way starts one write-back at DIRTY_WAYS = 0, so a few rounds over every page are enough.
task automatic write_back_map_pages();
  for (int unsigned round = 0; round < 3; round++) begin
    for (longint unsigned page = 0; page < MAP_PAGES; page++) read(page * 4096, 1);
    settle();
  end
endtask

// Overwrites of single LPNs spread over every map page, then a trim in each page. GC must erase
// superblocks at the power-cut watermarks, because the rebuild loads only the superblocks that the
// replay saw erased as free, and its write-backs take their superblocks from them.
task automatic stamp_test_traffic(input longint unsigned commands);
  longint unsigned stride;
  stride = LOGICAL_PAGES / (DATA_SLOTS * 6);
  overwrite(commands, DATA_SLOTS * 6, 1, 10, 0, 0, 32, stride);
  for (longint unsigned page = 0; page < MAP_PAGES; page++) trim(page * 4096 + stride * 3, 1);
  wait_quiet_commands();
endtask

// STAMPS ACROSS A RESET
// Many write-backs of every map page, a cut and a rebuild, then one more write and write-back of
// each page before a second cut. Both rebuilds run without a root, so the second one scans the
// copies from before the first cut next to the new ones and must take the new ones.
task automatic test_rebuild_map_stamp_after_reset();
  bit recovered;
  power_cut_settings();
  ckpt_closes_setting  = 16'hFFFF;
  journal_high_setting = 32'hF_FFFF;
  dirty_ways_setting   = 0;
  start_up();
  stamp_test_traffic(3000);
  write_back_map_pages();
  flush_and_wait();

  // GC erases before the cut fill the pool that the rebuild loads, and it stays idle after it
  gc_settings(FREE_LOW_GC, CRITICAL_MIN);
  cut_and_recover(1, recovered);
  if (!recovered) return;

  // ONE COPY MORE PER PAGE
  traffic_stop = 0;
  for (longint unsigned page = 0; page < MAP_PAGES; page++) begin
    write(page * 4096 + 17, 2);
    trim(page * 4096 + 40, 3);
  end
  wait_quiet_commands();
  write_back_map_pages();
  flush_and_wait();
  cut_and_recover(1, recovered);
  $display("COVER %0d map-page copies programmed over both cuts", u_flash.map_images);
endtask

// CUT DURING THE SWAPS
// No checkpoint runs and no map page is written back before the cut, so the token swaps of the
// rebuild carry the whole map, and GC erases enough superblocks for the pool that the rebuild
// loads. The rebuild runs with one map-cache way, so its swaps take one map page per pass and each
// pass evicts the page of the pass before. It is cut once 3 of those write-backs have reached the
// directory while tokens are still left.
// A rebuild with the whole cache follows and must bring back every write and trim.
task automatic test_rebuild_cut_during_swaps();
  longint unsigned cut;
  longint unsigned start;
  int unsigned written_back;
  longint unsigned commands;
  if (!$value$plusargs("commands=%d", commands)) commands = 9000;
  power_cut_settings();
  ckpt_closes_setting  = 16'hFFFF;
  journal_high_setting = 32'hF_FFFF;
  start_up();
  stamp_test_traffic(commands);
  flush_and_wait();
  settle();
  power_cut(cut);
  gc_settings(FREE_LOW_GC, CRITICAL_MIN);
  cache_limit_setting = 32'h0001;

  // REBUILD UP TO THE SWAPS
  written_back = 0;
  rebuild_interrupt_after = NEVER;
  rebuild_posted++;
  start = cycle;
  while (rebuild_served != rebuild_posted && written_back < 3 && cycle - start < 6000000) begin
    @(posedge clk);
    if (u_dut.u_rebuild.state_q == 4'd9 && u_dut.u_rebuild.u_swap.step_q == 3'd1 &&
        u_dut.gtd_mshr_wb_done_valid)
      written_back++;
  end
  rebuild_interrupt_after = 0;
  while (rebuild_served != rebuild_posted) @(posedge clk);
  rebuild_interrupt_after = NEVER;
  if (!rebuild_running || u_dut.u_rebuild.u_swap.step_q != 3'd1 || written_back < 3) begin
    fail($sformatf("%0d write-backs in the token swaps before the cut, so the case is not covered",
                   written_back));
    return;
  end
  $display("COVER cut in the token swaps after %0d write-backs of the rebuild", written_back);
  power_cut(cut);
  u_flash.rebuild_reads = 0;
  rebuild_running = 0;

  cache_limit_setting = -1;
  rebuild();
  if (!rebuild_ok) return;
  settle();
  audit(1);
endtask
