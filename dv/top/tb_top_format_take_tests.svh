// FORMAT BEHIND A HOST TAKE AT THE CRITICAL WATERMARK
// FREE_CRITICAL sits above the whole pool from the start, so the first host page finds no
// superblock. Its write completes once the map holds it, and the page then waits in mm_alloc for
// a take that the pool refuses. Software formats with no command in flight.
task automatic test_format_wait_host_critical();
  logic [31:0] value;
  logic [31:0] free;
  longint unsigned slots;
  bit ended;

  // SET-UP
  free_low_setting = 4;
  free_critical_setting = SUPERBLOCKS;
  ckpt_closes_setting = 16'hFFFF;
  flash_fast = 1;
  format_wait_journal_reset();
  start_up();
  apb_read(REG_JOURNAL_SIZE, value);
  slots = value / 16;
  apb_read(REG_FREE_COUNT, free);

  // ONE WRITE THAT FINDS NO HOST SUPERBLOCK
  write(0, 16);
  format_drain_commands_done();
  repeat (2000) @(posedge clk);
  apb_read(REG_IRQ_STATUS, value);
  format_wait_journal_scan(slots);
  format_wait_show_journal("with the host take refused");
  $display("COVER %0d free superblocks, IRQ_STATUS %08h", free, value);
  check_event("host_take_refused", value[0], 1);
  check_event("no_open_before_format", format_wait_kinds[JW_SB_OPEN] == 0, 1);
  if (error_count != 0) return;

  // FORMAT
  apb_write(REG_CTRL, 32'h0);
  repeat (4) @(posedge clk);
  format_wait_format(slots, ended);
  if (!ended) return;
  apb_write(REG_FREE_CRITICAL, 3);
  apb_write(REG_IRQ_STATUS, 32'h1);
  format_wait_new_drive();
endtask
