// LOST SUMMARY AFTER TWO FAILS
// The sequence behind the data loss of gc_fail_mixed_random. With no spare left, a program fail on
// die 0 leaves that plane out of the superblock, and a later fail of the same superblock on the
// last die leaves that die with no plane, so its summary unit is passed over. GC must rebuild the
// summary from the tokens of the slots, move every live slot and retire the superblock.
task automatic test_gc_fail_data_then_summary_die();
  longint unsigned span;
  int unsigned rounds;
  int unsigned sb;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  spare_limit_setting = 0;
  flash_fast = 1;
  start_up();
  span = DATA_SLOTS * 12;
  fill_sequential(0, span, 16);
  u_flash.add_fault(0, STREAM_HOT, -1, 0, 2, ONE_PLANE, 1);
  rounds = 0;
  while (u_flash.fault_log.size() == 0 && rounds < 60) begin
    churn(100, span, 48);
    rounds++;
  end
  if (u_flash.fault_log.size() == 0) begin
    fail("the first program fail never came");
    return;
  end

  // Any later program of the superblock on the last die fails
  sb = u_flash.fault_log[0].sb;
  u_flash.add_fault(0, STREAM_HOT, int'(sb), DIES - 1, -1, ONE_PLANE, 1);
  gc_fail_until_retired(span);
  if (u_flash.fault_log.size() != 2 || u_flash.fault_log[1].sb != sb) begin
    fail($sformatf("%0d fails, expected two in superblock %0d", u_flash.fault_log.size(), sb));
  end
  // Every slot the summary covers is read for its token, and the live ones again to be moved
  $display("COVER superblock %0d, %0d one-slot reads while its summary was lost", sb,
           u_flash.token_reads);
  if (u_flash.token_reads < DATA_SLOTS) begin
    fail($sformatf("%0d one-slot reads of superblock %0d, fewer than its %0d data slots",
                   u_flash.token_reads, sb, DATA_SLOTS));
  end
  check_erase_count();
  check_fail_outcome();
  audit(0);
endtask
