// SUMMARY PAGES THAT CANNOT BE READ
// The victim held live slots when GC started on it, so the erase check of the flash model had
// something to catch
function automatic void check_victim_had_live_slots(int unsigned sb);
  if (!u_flash.live_at_gc_start.exists(sb)) begin
    fail($sformatf("GC never read superblock %0d after its summary was lost", sb));
  end else if (u_flash.live_at_gc_start[sb] == 0) begin
    fail($sformatf("superblock %0d held no live slot when GC started on it", sb));
  end
endfunction

function automatic void show_summary_victim(int unsigned sb);
  $display("COVER superblock %0d without a summary: %0d live slots at the first GC read, erased %0d times, %0d token reads, %0d slots erased while live",
           sb, u_flash.live_at_gc_start.exists(sb) ? int'(u_flash.live_at_gc_start[sb]) : -1,
           u_flash.sb_erase_count(sb), u_flash.token_reads, u_flash.live_data_erased);
endfunction

// The whole-page read of the summary of a data victim is uncorrectable. The summary is not
// written again, so GC must find the live slots from their tokens and move every one of them
// before the erase.
task automatic test_gc_summary_read_uncorrectable();
  longint unsigned span;
  int unsigned sb;
  int unsigned erased_before;
  int unsigned rounds;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  flash_fast = 1;
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  u_flash.unc_gc_summary = 1;
  rounds = 0;
  while (u_flash.gc_summary_unc_events == 0 && rounds < 60) begin
    churn(200, span, 48);
    rounds++;
  end
  if (u_flash.gc_summary_unc_events == 0) begin
    fail("GC never read the summary of a data victim");
    return;
  end
  sb = u_flash.gc_summary_unc_sb;
  erased_before = u_flash.sb_erase_count(sb);

  // VICTIM
  rounds = 0;
  while (u_flash.sb_erase_count(sb) == erased_before && rounds < 60) begin
    churn(500, span, 48);
    rounds++;
  end
  settle();
  show_summary_victim(sb);
  check_victim_had_live_slots(sb);
  if (u_flash.sb_erase_count(sb) == erased_before) begin
    fail($sformatf("victim %0d with the uncorrectable summary was never erased", sb));
  end
  check_erase_count();
  audit(0);
endtask

// SPARE_LIMIT 0 and a program fail on every plane of the last die, which holds the summary unit.
// The die has no plane left, so the unit is passed over, and the superblock is retired at its
// erase.
task automatic test_gc_summary_die_no_plane();
  longint unsigned span;
  int unsigned sb;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  spare_limit_setting = 0;
  flash_fast = 1;
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  u_flash.add_fault(0, STREAM_HOT, -1, DIES - 1, 1, 4'b0000, 1);
  gc_fail_until_retired(span);
  if (u_flash.fault_log.size() == 0) return;
  sb = u_flash.fault_log[0].sb;
  show_summary_victim(sb);
  check_victim_had_live_slots(sb);
  check_erase_count();
  check_fail_outcome();
  audit(0);
endtask
