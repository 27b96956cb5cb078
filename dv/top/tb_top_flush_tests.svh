// CHECKPOINT OBSERVERS
// Opens taken by the journal between a start record and the return to idle, per checkpoint
int unsigned ckpt_opens;
int unsigned ckpt_opens_max;
int unsigned ckpt_count;
bit ckpt_starting_q;

always @(posedge clk) begin
  ckpt_starting_q <= rst_n && u_dut.u_ckpt.u_seq.state_q == 1;
  if (!rst_n) begin
    ckpt_opens <= 0;
  end else if (u_dut.u_ckpt.u_seq.state_q == 1) begin
    if (!ckpt_starting_q) ckpt_count <= ckpt_count + 1;
    ckpt_opens <= 0;
  end else if (u_dut.u_ckpt.u_seq.state_q != 0 && u_dut.u_ckpt.a1_valid_q &&
               u_dut.u_ckpt.a1_record_q.kind == JR_SB_OPEN) begin
    ckpt_opens <= ckpt_opens + 1;
    if (ckpt_opens + 1 > ckpt_opens_max) ckpt_opens_max <= ckpt_opens + 1;
  end
end

// Write-back passes asked for by a checkpoint, and the translations answered meanwhile
bit pass_watch;
longint unsigned pass_started;
longint unsigned pass_cycles[$];
longint unsigned pass_translations[$];
longint unsigned pass_writebacks[$];
longint unsigned pass_translations_now;
longint unsigned pass_writebacks_now;
longint unsigned translations_seen;

always @(posedge clk) begin
  if (rst_n && u_dut.xlt_cmd_rsp_valid) translations_seen++;
  if (pass_watch && rst_n) begin
    if (u_dut.ckpt_mshr_writeback) begin
      pass_started = cycle;
      pass_translations_now = 0;
      pass_writebacks_now = 0;
    end else if (pass_started != NEVER) begin
      if (u_dut.xlt_cmd_rsp_valid) pass_translations_now++;
      if (u_dut.mshr_csr_stat.writeback) pass_writebacks_now++;
      if (u_dut.mshr_ckpt_writeback_done) begin
        pass_cycles.push_back(cycle - pass_started);
        pass_translations.push_back(pass_translations_now);
        pass_writebacks.push_back(pass_writebacks_now);
        pass_started = NEVER;
      end
    end
  end
end

// HOLD OF OPENS DURING A WRITE-BACK
// Small superblocks, a checkpoint after every close and map programs 100,000 cycles long let the
// streams open more superblocks during one write-back than the hold allows. The map stream must
// still get its superblock, or the write-back, and with it every stream, stops.
task automatic test_checkpoint_opens_during_writeback();
  longint unsigned span;
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  ckpt_closes_setting = 1;
  flash_fast = 1;
  u_flash.map_program_extra = 100000;
  start_up();
  span = DATA_SLOTS * 12;
  fork
    begin
      for (int unsigned round = 0; round < 6; round++) begin
        // Sequential writes fill superblocks quickly, and writes over every map page keep each
        // write-back busy
        for (longint unsigned lpn = 0; lpn < span; lpn += 16) begin
          while (u_front.in_flight_count() >= 48) @(posedge clk);
          write(lpn, 16);
          if (lpn % (16 * 32) == 0) write(($urandom % MAP_PAGES) * 4096 + $urandom % 4096, 1);
          if (event_stop() && ckpt_opens_max >= 10) break;
        end
        if (event_stop() && ckpt_opens_max >= 10) break;
      end
    end
  join
  u_flash.map_program_extra = 0;
  settle();
  $display("COVER %0d checkpoints, at most %0d opens taken during one of them", ckpt_count,
           ckpt_opens_max);
  if (ckpt_count == 0) fail("no checkpoint ran");
  check_event("opens_during_checkpoint", ckpt_opens_max, 10);
  audit(0);
endtask

// WRITE-BACK ON REQUEST UNDER READS
// Dirty map pages across the cache, reads that hit them, and one checkpoint started by lowering
// JOURNAL_HIGH. The pass is timed from the request to mm_mshr to its done, and the translations
// answered during it are set against a window of the same reads before it.
task automatic test_writeback_pass_reads();
  longint unsigned lpns[$];
  longint unsigned base;
  longint unsigned window_start;
  longint unsigned before_translations;
  longint unsigned before_cycles;
  bit reading;
  ckpt_closes_setting = 16'hFFFF;
  dirty_ways_setting = 16;
  flash_fast = 1;
  start_up();
  pass_started = NEVER;

  // One LPN in each of 900 map pages, so most ways of the 1,024-slot cache are dirty
  for (int unsigned page = 0; page < 900; page++) begin
    base = longint'(page) * 4096 + ($urandom % 4000);
    while (u_front.in_flight_count() >= 64) @(posedge clk);
    write(base, 4);
    for (int unsigned i = 0; i < 4; i++) lpns.push_back(base + i);
  end
  settle();

  // Reads alone
  reading = 1;
  fork
    while (reading) begin
      while (u_front.in_flight_count() >= 64) @(posedge clk);
      read(lpns[$urandom%lpns.size()], 1);
    end
    begin
      repeat (5000) @(posedge clk);
      window_start = cycle;
      before_translations = translations_seen;
      repeat (40000) @(posedge clk);
      before_translations = translations_seen - before_translations;
      before_cycles = cycle - window_start;

      // One checkpoint under the same reads
      pass_watch = 1;
      apb_write(REG_JOURNAL_HIGH, 0);
      while (!u_dut.u_ckpt.ckpt_csr_busy) @(posedge clk);
      apb_write(REG_JOURNAL_HIGH, 32'hF_FFFF);
      while (pass_cycles.size() == 0 && cycle - window_start < 3000000) @(posedge clk);
      pass_watch = 0;
      repeat (2000) @(posedge clk);
      reading = 0;
    end
  join
  settle();
  if (pass_cycles.size() == 0) begin
    fail("no write-back pass finished");
  end else begin
    $display("MEASURE writeback_pass_cycles %0d", pass_cycles[0]);
    $display("MEASURE writeback_pass_pages %0d", pass_writebacks[0]);
    $display("MEASURE writeback_pass_translations_per_cycle %0.4f",
             real'(pass_translations[0]) / real'(pass_cycles[0]));
    $display("MEASURE reads_alone_translations_per_cycle %0.4f",
             real'(before_translations) / real'(before_cycles));
    if (pass_writebacks[0] == 0) fail("the pass wrote back no page");
    if (pass_translations[0] == 0) fail("no translation answered during the pass");
  end
  audit(0);
endtask
