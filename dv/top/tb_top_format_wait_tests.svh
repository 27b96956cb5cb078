// FORMAT BEHIND WORK THAT WAITS FOR THE JOURNAL
localparam longint unsigned FORMAT_WAIT_SPAN = 700;
localparam longint unsigned FORMAT_WAIT_SETUP_LIMIT = 2000000;
// The format ends within about 45,000 cycles at top_small when every read is good
localparam longint unsigned FORMAT_WAIT_LIMIT = 150000;

// Journal records of the first lap after the format, as DRAM holds them
int unsigned format_wait_slot;  // first slot not yet seen written
int unsigned format_wait_kinds[16];
longint unsigned format_wait_start_slot;  // slot of the first start record, NEVER before it

function automatic void format_wait_journal_reset();
  format_wait_slot = 0;
  foreach (format_wait_kinds[k]) format_wait_kinds[k] = 0;
  format_wait_start_slot = NEVER;
endfunction

function automatic logic [3:0] format_wait_kind(longint unsigned slot);
  line_t line;
  line = dram_read((JOURNAL_BASE + slot * 16) >> 5);
  return line[(slot%2)*128+124+:4];
endfunction

// Walks the slots written since the last call. A slot is written once its kind is not zero.
function automatic void format_wait_journal_scan(longint unsigned slots);
  logic [3:0] kind;
  while (format_wait_slot < slots) begin
    kind = format_wait_kind(format_wait_slot);
    if (kind == 0) break;
    format_wait_kinds[kind]++;
    if (kind == JW_CKPT_START && format_wait_start_slot == NEVER) begin
      format_wait_start_slot = format_wait_slot;
    end
    format_wait_slot++;
  end
endfunction

function automatic void format_wait_show_journal(string when);
  $display("COVER journal %s: %0d records, %0d starts, %0d roots, %0d marks, %0d trims, %0d opens, %0d closes, %0d erase starts, %0d erases",
           when, format_wait_slot, format_wait_kinds[JW_CKPT_START],
           format_wait_kinds[JW_CKPT_ROOT], format_wait_kinds[JW_UNC], format_wait_kinds[JW_TRIM],
           format_wait_kinds[JW_SB_OPEN], format_wait_kinds[JW_SB_CLOSE],
           format_wait_kinds[JW_SB_ERASE_START], format_wait_kinds[JW_SB_ERASE]);
endfunction

function automatic void format_wait_timing(int unsigned read_min, int unsigned read_max,
                                           int unsigned program_min, int unsigned program_max);
  u_flash.drawn_timing = 1;
  u_flash.read_min = read_min;
  u_flash.read_max = read_max;
  u_flash.relocation_read_min = read_min;
  u_flash.relocation_read_max = read_max;
  u_flash.program_min = program_min;
  u_flash.program_max = program_max;
endfunction

task automatic format_wait_poll_fill(input logic [31:0] target, input bit stop_at_start,
                                     output logic [31:0] fill);
  longint unsigned start;
  start = cycle;
  forever begin
    repeat (32) @(posedge clk);
    apb_read(REG_JOURNAL_FILL, fill);
    if (fill >= target) return;
    if (stop_at_start && format_wait_start_slot != NEVER) return;
    if (cycle - start > FORMAT_WAIT_SETUP_LIMIT) begin
      fail($sformatf("JOURNAL_FILL still %0d after %0d cycles of traffic", fill,
                     FORMAT_WAIT_SETUP_LIMIT));
      return;
    end
  end
endtask

// CTRL = 2 with CTRL.enable clear. Format busy must fall within FORMAT_WAIT_LIMIT, and the flash
// is then idle and taken as erased, so the model of the new drive starts empty.
task automatic format_wait_format(input longint unsigned slots, output bit ended);
  logic [31:0] status;
  longint unsigned start;
  ended = 0;
  apb_write(REG_CTRL, 32'h2);
  start = cycle;
  do begin
    apb_read(REG_STATUS, status);
    if (cycle - start > FORMAT_WAIT_LIMIT) begin
      format_wait_journal_scan(slots);
      format_wait_show_journal("at the format watchdog");
      fail($sformatf("format busy still set %0d cycles after CTRL = 2 (STATUS %08h)",
                     FORMAT_WAIT_LIMIT, status));
      return;
    end
  end while (status[1]);
  $display("MEASURE format_busy_cycles %0d", cycle - start);
  if (!flash_idle()) fail("flash work of the old drive still on the flash when format busy fell");
  ended = 1;
endtask

// The new drive reads zero over the span, and then takes writes and reads them back
task automatic format_wait_new_drive();
  format_wait_timing(20, 80, 60, 250);
  u_flash.unc_gc_data = 0;
  u_flash.clear_contents();
  model_reset();
  apb_write(REG_CTRL, 32'h1);
  poll_status(3, 100000);
  format_drain_read_span(FORMAT_WAIT_SPAN);
  random_traffic(150, 0, FORMAT_WAIT_SPAN, 6, 16, 0, 100, 0);
  settle();
  format_drain_read_span(FORMAT_WAIT_SPAN);
  audit(0);
endtask

// GC holds a victim whose relocation reads turn uncorrectable after CTRL = 0, while the journal
// room is at R and a checkpoint is in its write-back. The marks can only be accepted after the
// root of that checkpoint, which the format drops.
task automatic test_format_unc_mark_hang();
  logic [31:0] value;
  logic [31:0] high;
  logic [31:0] fill;
  logic [31:0] free;
  logic [31:0] victims;
  longint unsigned slots;
  longint unsigned start;
  int unsigned images;
  bit ended;

  // SET-UP
  free_low_setting = 16;
  free_critical_setting = 12;
  journal_size_setting = 0;
  ckpt_closes_setting = 16'hFFFF;
  wb_slots_setting = 256;
  pad_timeout_setting = 4096;
  format_wait_timing(20, 80, 60, 250);
  format_wait_journal_reset();
  start_up();
  apb_read(REG_JOURNAL_SIZE, value);
  apb_read(REG_JOURNAL_HIGH, high);
  slots = value / 16;
  if (value != 1792 * 16 || high != 256) begin
    fail($sformatf("JOURNAL_SIZE reads %0d and JOURNAL_HIGH %0d, expected 28672 and 256", value,
                   high));
    return;
  end

  // MIXED TRAFFIC TO 48 RECORDS BELOW JOURNAL_HIGH
  fork
    random_traffic(1000000, 0, FORMAT_WAIT_SPAN, 6, 32, 30, 50, 10);
  join_none
  format_wait_poll_fill(high - 48, 0, fill);
  traffic_stop = 1;
  wait fork;
  traffic_stop = 0;
  format_drain_commands_done();
  apb_read(REG_JOURNAL_FILL, fill);
  apb_read(REG_FREE_COUNT, free);
  format_wait_journal_scan(slots);
  format_wait_show_journal("after the mixed traffic");
  $display("COVER fill %0d and %0d free superblocks after the mixed traffic", fill, free);
  if (format_wait_start_slot != NEVER) begin
    fail($sformatf("a checkpoint started during the mixed traffic (fill %0d)", fill));
    return;
  end

  // WRITES UNTIL THE START RECORD
  u_flash.relocation_read_min = 1500;
  u_flash.relocation_read_max = 3000;
  fork
    random_traffic(1000000, 0, FORMAT_WAIT_SPAN, 6, 12, 0, 100, 0);
  join_none
  start = cycle;
  while (format_wait_start_slot == NEVER && cycle - start < FORMAT_WAIT_SETUP_LIMIT) begin
    @(posedge clk);
    format_wait_journal_scan(slots);
  end
  traffic_stop = 1;
  u_flash.program_min = 3000;
  u_flash.program_max = 6000;
  images = u_flash.image_arrivals.size();
  apb_read(REG_FREE_COUNT, free);
  apb_read(REG_STAT_GC_VICTIMS, victims);
  wait fork;
  traffic_stop = 0;
  $display("COVER start record in slot %0d, %0d free superblocks and %0d GC victims",
           format_wait_start_slot, free, victims);
  check_event("start_record", format_wait_start_slot != NEVER, 1);
  check_event("pool_below_free_low", free < 16, 1);
  if (format_wait_start_slot == NEVER) return;

  // QUIET PORT, RELOCATION READ ON THE FLASH, NO IMAGE
  start = cycle;
  while (u_front.in_flight_count() != 0 || u_flash.relocation_reads_on_flash() == 0) begin
    @(posedge clk);
    if (u_flash.image_arrivals.size() != images || cycle - start > FORMAT_WAIT_SETUP_LIMIT) break;
  end
  format_wait_journal_scan(slots);
  format_wait_show_journal("at CTRL = 0");
  $display("COVER %0d relocation reads on the flash and %0d commands in flight at CTRL = 0",
           u_flash.relocation_reads_on_flash(), u_front.in_flight_count());
  check_event("relocation_read_at_disable", u_flash.relocation_reads_on_flash(), 1);
  check_event("no_image_program_at_disable", u_flash.image_arrivals.size() == images, 1);
  check_event("no_root_at_disable", format_wait_kinds[JW_CKPT_ROOT] == 0, 1);
  if (u_front.in_flight_count() != 0) fail("commands still in flight at CTRL = 0");
  if (error_count != 0) return;

  // FORMAT
  apb_write(REG_CTRL, 32'h0);
  u_flash.unc_gc_data = 1;
  repeat (4) @(posedge clk);
  format_wait_format(slots, ended);
  $display("COVER %0d GC reads answered uncorrectable", u_flash.gc_unc_events);
  check_event("uncorrectable_relocation_reads", u_flash.gc_unc_events, 1);
  if (!ended) return;
  format_wait_new_drive();
endtask
