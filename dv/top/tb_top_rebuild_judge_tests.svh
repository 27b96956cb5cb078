// REBUILD JUDGE TESTS

localparam int unsigned JUDGE_LPNS = 16;
localparam int unsigned JUDGE_ROUNDS = 40;
localparam longint unsigned JUDGE_PAGE = 2;

// Writes JUDGE_ROUNDS LPNs in each of the first LOSS_PAGES map pages and writes every map page
// back, so that the directory names a copy of each page whose entries point at flash slots. No
// root is written, so every superblock is scanned.
task automatic judge_copies_of_writes();
  power_cut_settings();
  ckpt_closes_setting  = 16'hFFFF;
  journal_high_setting = 32'hF_FFFF;
  dirty_ways_setting   = 0;
  start_up();
  for (longint unsigned i = 0; i < JUDGE_ROUNDS; i++) begin
    for (longint unsigned page = 0; page < LOSS_PAGES; page++) write(page * 4096 + i, 1);
  end
  wait_quiet_commands();
  flush_and_wait();
  settle();
  write_back_map_pages();
  apb_write(REG_DIRTY_WAYS, 16);
  dirty_ways_setting = 16;
endtask

// TRIM OVER AN UNREADABLE SCANNED SLOT
// The LPNs are trimmed after the write-back of their map pages, and no page is written back after
// the trims. Their slots then turn unreadable. Each trim is newer than the copy that the replay
// names and that the map-page step keeps, so the LPNs must read zeros.
task automatic test_rebuild_trim_unreadable_scanned();
  longint unsigned lpns[$];
  longint unsigned key;
  longint unsigned cut;
  longint unsigned copies;
  judge_copies_of_writes();
  for (longint unsigned i = 0; i < JUDGE_LPNS; i++) lpns.push_back((i % LOSS_PAGES) * 4096 + i);

  // UNREADABLE SLOTS AND TRIMS
  foreach (lpns[i]) begin
    key = data_slot_key(last_data_id(lpns[i]));
    if (key == NEVER) begin
      fail($sformatf("no flash slot holds the write of LPN %0d", lpns[i]));
      return;
    end
    u_flash.unc_slot[key] = 1;
  end
  copies = u_flash.map_images;
  foreach (lpns[i]) trim(lpns[i], 1);
  wait_quiet_commands();
  flush_and_wait();
  if (u_flash.map_images != copies) begin
    fail("a map page was written back after the trims, so the rebuild need not apply them");
    return;
  end
  $display("COVER %0d trims over unreadable scanned slots, %0d map-page copies", lpns.size(),
           copies);
  power_cut(cut);

  rebuild();
  if (!rebuild_ok) return;
  expect_status(lpns, int'(ST_OK));
  audit(1);
endtask

// UNCORRECTABLE MAP FILL DURING THE SWAPS
// Half of the LPNs are written again after the write-back, so the token swaps carry newer data
// into the page under test. The rebuild runs with one map-cache way, and the first load of that
// page in the swaps reads uncorrectable. Every LPN of the page must read uncorrectable after the
// rebuild, and after a second rebuild when the first is cut. cut_at selects no cut (0), a cut after
// the mark and before the page is written back (1), or a cut after its write-back (2).
task automatic test_rebuild_swap_map_unc(input int unsigned cut_at);
  longint unsigned cut;
  longint unsigned start;
  longint unsigned marks;
  bit armed;
  bit acked;
  bit written_back;
  bit stop;
  judge_copies_of_writes();
  for (longint unsigned i = 0; i < JUDGE_ROUNDS; i += 2) begin
    for (longint unsigned page = 0; page < LOSS_PAGES; page++) write(page * 4096 + i, 1);
  end
  wait_quiet_commands();
  flush_and_wait();
  settle();
  power_cut(cut);
  gc_settings(FREE_LOW_GC, CRITICAL_MIN);
  cache_limit_setting = 32'h0001;

  // FIRST REBUILD
  armed = 0;
  acked = 0;
  written_back = 0;
  stop = 0;
  marks = u_flash.map_unc_events;
  rebuild_interrupt_after = NEVER;
  rebuild_posted++;
  start = cycle;
  while (rebuild_served != rebuild_posted && !stop && cycle - start < 6000000) begin
    @(posedge clk);
    if (!armed && u_dut.u_rebuild.state_q == 4'd9) begin
      u_flash.unc_map_page[JUDGE_PAGE] = 1;
      armed = 1;
    end
    if (u_flash.map_unc_events > marks && u_dut.ckpt_mshr_event_ack) acked = 1;
    if (acked && u_dut.gtd_mshr_wb_done_valid && 64'(u_dut.gtd_mshr_wb_done.mpn) == JUDGE_PAGE)
      written_back = 1;
    stop = cut_at == 1 ? acked : cut_at == 2 ? written_back : 0;
  end
  if (cut_at != 0) begin
    rebuild_interrupt_after = 0;
    while (rebuild_served != rebuild_posted) @(posedge clk);
    rebuild_interrupt_after = NEVER;
    if (!rebuild_running || !acked || written_back != (cut_at == 2)) begin
      fail($sformatf("rebuild running %0d, mark acknowledged %0d, page written back %0d at the cut",
                     rebuild_running, acked, written_back));
      return;
    end
    $display("COVER cut in rebuild step %0d, swap step %0d, after the mark of map page %0d%s",
             u_dut.u_rebuild.state_q, u_dut.u_rebuild.u_swap.step_q, JUDGE_PAGE,
             written_back ? " and its write-back" : "");
    power_cut(cut);
    u_flash.rebuild_reads = 0;
    rebuild_running = 0;

    // SECOND REBUILD
    cache_limit_setting = -1;
    rebuild();
  end else begin
    while (rebuild_served != rebuild_posted) @(posedge clk);
  end
  if (!rebuild_ok) return;
  if (!acked) begin
    fail("no map load of the swaps read uncorrectable");
    return;
  end
  settle();
  audit(1);
endtask
