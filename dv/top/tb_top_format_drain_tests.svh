// FORMAT AFTER WORK OF THE OLD DRIVE
// At 32 superblocks the watermarks are 19 and 15, and other geometries keep the same distance
// below the pool.
localparam int unsigned FORMAT_DRAIN_LOW = SUPERBLOCKS - 13;
localparam int unsigned FORMAT_DRAIN_CRITICAL = SUPERBLOCKS - 17;
localparam longint unsigned FORMAT_DRAIN_SPAN = 700;
localparam int unsigned FORMAT_DRAIN_QUIET = 200;
localparam int unsigned FORMAT_DRAIN_ROUNDS = 20;
localparam int unsigned FORMAT_DRAIN_PAD = 200;

// Waits until no flash, DRAM or completion transfer has happened for the given cycles
task automatic format_drain_quiet(input int unsigned cycles);
  int unsigned idle;
  longint unsigned start;
  idle  = 0;
  start = cycle;
  while (idle < cycles) begin
    @(posedge clk);
    if ((m_fw_tvalid && m_fw_tready) || (s_fs_tvalid && s_fs_tready) ||
        (m_axi_arvalid && m_axi_arready) || (m_axi_awvalid && m_axi_awready) ||
        (m_axi_rvalid && m_axi_rready) || (m_axi_bvalid && m_axi_bready) ||
        (m_cpl_tvalid && m_cpl_tready))
      idle = 0;
    else idle++;
    if (cycle - start > 2000000) begin
      fail("ports still busy 2,000,000 cycles after CTRL = 0");
      return;
    end
  end
endtask

// Waits until no flash work has been sent for the given cycles
task automatic format_drain_work_sent(input int unsigned cycles);
  int unsigned idle;
  longint unsigned start;
  idle  = 0;
  start = cycle;
  while (idle < cycles) begin
    @(posedge clk);
    idle = (m_fw_tvalid && m_fw_tready) ? 0 : idle + 1;
    if (cycle - start > 2000000) begin
      fail("flash work still sent 2,000,000 cycles after CTRL = 0");
      return;
    end
  end
endtask

task automatic format_drain_commands_done();
  longint unsigned start;
  start = cycle;
  while (u_front.in_flight_count() != 0) begin
    @(posedge clk);
    if (cycle - start > 2000000) begin
      fail("commands still in flight 2,000,000 cycles after the traffic stopped");
      return;
    end
  end
endtask

function automatic int unsigned format_drain_programs_on_flash();
  int unsigned count;
  count = 0;
  foreach (u_flash.die_queue[d]) begin
    foreach (u_flash.die_queue[d][i]) if (u_flash.die_queue[d][i].hdr.op == FW_PROGRAM) count++;
  end
  return count + u_flash.fast_programs.size() + u_flash.fast_map_programs.size() +
      u_flash.fast_summary_programs.size();
endfunction

// Software writes CTRL = 2 with CTRL.enable clear and erases the flash once format busy is clear.
// By then the flash must be idle, since the format waits for the work of the old drive, and the
// model of the new drive starts.
task automatic format_drain_format();
  logic [31:0] status;
  longint unsigned start;
  apb_write(REG_CTRL, 32'h2);
  start = cycle;
  do begin
    apb_read(REG_STATUS, status);
    if (cycle - start > 200 && !status[1]) begin
      fail($sformatf("STATUS reads %08h, no format busy after CTRL = 2", status));
      return;
    end
  end while (!status[1]);
  do begin
    apb_read(REG_STATUS, status);
    if (cycle - start > 4000000) begin
      fail("format busy still set after 4,000,000 cycles");
      return;
    end
  end while (status[1]);
  $display("COVER format busy for %0d cycles", cycle - start);
  if (!flash_idle()) fail("flash work of the old drive still on the flash when format busy fell");
  u_flash.clear_contents();
  model_reset();
  apb_write(REG_CTRL, 32'h1);
  poll_status(3, 100000);
endtask

// The journal in DRAM in its first lap after the format. Record i lies in slot i with sequence i,
// every root names a start record in an earlier slot, and JOURNAL_FILL counts the records from
// the start that the last complete root names.
task automatic format_drain_check_journal(output int unsigned roots);
  logic [31:0] size;
  logic [31:0] fill;
  logic [127:0] record[$];
  longint unsigned slots;
  longint unsigned head;
  longint unsigned tail;
  longint unsigned start;
  line_t line;
  apb_read(REG_JOURNAL_SIZE, size);
  apb_read(REG_JOURNAL_FILL, fill);
  slots = longint'(size) / 16;
  for (longint unsigned slot = 0; slot < slots; slot++) begin
    line = dram_read((JOURNAL_BASE + slot * 16) >> 5);
    record.push_back(line[(slot%2)*128+:128]);
  end

  head = 0;
  while (head < slots && record[head] != '0) head++;
  if (head == slots) begin
    fail($sformatf("the journal of %0d slots wrapped, so its first lap cannot be checked", slots));
    return;
  end
  for (longint unsigned slot = head + 1; slot < slots; slot++) begin
    if (record[slot] != '0) begin
      fail($sformatf("slot %0d holds kind %0d sequence %0d past the head at slot %0d", slot,
                     record[slot][127:124], record[slot][123:104], head));
      break;
    end
  end

  roots = 0;
  tail  = 0;
  for (longint unsigned slot = 0; slot < head; slot++) begin
    if (longint'(record[slot][123:104]) != slot) begin
      fail($sformatf("slot %0d holds kind %0d with sequence %0d", slot, record[slot][127:124],
                     record[slot][123:104]));
    end
    if (record[slot][127:124] != 4'(JR_CKPT_ROOT)) continue;
    start = longint'(record[slot][95:76]);
    if (start >= slot || record[start][127:124] != 4'(JR_CKPT_START)) begin
      fail($sformatf("root in slot %0d names start sequence %0d, and no start record of the new journal has it",
                     slot, start));
    end else if (record[slot][72]) begin
      roots++;
      tail = start;
    end
  end
  if (longint'(fill) != head - tail) begin
    fail($sformatf("JOURNAL_FILL reads %0d with %0d records written and the tail at %0d", fill,
                   head, tail));
  end
  $display("COVER journal after the format: %0d records, %0d roots, tail %0d", head, roots, tail);
endtask

task automatic format_drain_read_span(input longint unsigned span);
  for (longint unsigned lpn = 0; lpn < span; lpn += 64) begin
    while (u_front.in_flight_count() >= 32) @(posedge clk);
    read(lpn, span - lpn < 64 ? span - lpn : 64);
  end
  settle();
endtask

// A checkpoint runs when CTRL.enable is cleared and is still running at the format. The new
// journal must hold no record of it, and its first root must name a start record of its own.
task automatic test_format_during_checkpoint();
  bit running;
  bit traffic_done;
  int unsigned rounds;
  int unsigned roots;
  int unsigned quiet;
  // A longer quiet time (+quiet) lets every program end before CTRL = 2
  if (!$value$plusargs("quiet=%d", quiet)) quiet = FORMAT_DRAIN_QUIET;
  free_low_setting = FORMAT_DRAIN_LOW;
  free_critical_setting = FORMAT_DRAIN_CRITICAL;
  ckpt_closes_setting = 2;
  pad_timeout_setting = 200 + $urandom % 3001;
  $display("COVER PAD_TIMEOUT %0d", pad_timeout_setting);
  start_up();

  // Traffic until a checkpoint starts, stopped soon after its start
  running = 0;
  for (rounds = 0; rounds < FORMAT_DRAIN_ROUNDS && !running; rounds++) begin
    traffic_done = 0;
    fork
      begin
        random_traffic(2000, 0, FORMAT_DRAIN_SPAN, 6, 32, 40, 40, 12);
        traffic_done = 1;
      end
    join_none
    while (!u_dut.u_ckpt.ckpt_csr_busy && !traffic_done) @(posedge clk);
    repeat ($urandom % 64) @(posedge clk);
    traffic_stop = 1;
    wait fork;
    traffic_stop = 0;
    format_drain_commands_done();
    apb_write(REG_CTRL, 32'h0);
    running = u_dut.u_ckpt.ckpt_csr_busy;
    if (!running) apb_write(REG_CTRL, 32'h1);
  end
  $display("COVER checkpoint running at CTRL = 0 after %0d rounds", rounds);
  check_event("checkpoint_running_at_disable", running, 1);
  if (!running) return;

  format_drain_quiet(quiet);
  check_event("checkpoint_running_at_format", u_dut.u_ckpt.ckpt_csr_busy, 1);
  format_drain_format();

  // Traffic until a checkpoint of the new drive has finished
  roots = 0;
  for (rounds = 0; rounds < FORMAT_DRAIN_ROUNDS && roots == 0; rounds++) begin
    random_traffic(300, 0, FORMAT_DRAIN_SPAN, 6, 32, 40, 40, 12);
    settle();
    format_drain_check_journal(roots);
  end
  check_event("roots_after_format", roots, 1);
  format_drain_read_span(FORMAT_DRAIN_SPAN);
  audit(0);
endtask

// Writes whose programs are still on the flash when software writes CTRL = 2. The format must end
// after their completions, and none may reach the tables of the new drive.
task automatic test_format_programs_in_flight();
  int unsigned programs;
  int unsigned slots_held;
  pad_timeout_setting = FORMAT_DRAIN_PAD;
  start_up();
  random_traffic(300, 0, FORMAT_DRAIN_SPAN, 6, 32, 0, 100, 0);
  format_drain_commands_done();
  apb_write(REG_CTRL, 32'h0);

  // Every partly filled unit has been padded, and the last programs are on the flash
  format_drain_work_sent(2 * FORMAT_DRAIN_PAD);
  programs = format_drain_programs_on_flash();
  slots_held = u_front.wb_slots - u_front.ring_free;
  $display("COVER %0d programs on the flash and %0d write-buffer slots held at the format",
           programs, slots_held);
  check_event("programs_on_flash_at_format", programs, 1);
  format_drain_format();
  if (u_front.ring_free != u_front.wb_slots) begin
    fail($sformatf("%0d write-buffer slots not released at the end of the format",
                   u_front.wb_slots - u_front.ring_free));
  end

  random_traffic(300, 0, FORMAT_DRAIN_SPAN, 6, 32, 40, 40, 12);
  settle();
  format_drain_read_span(FORMAT_DRAIN_SPAN);
  audit(0);
endtask
