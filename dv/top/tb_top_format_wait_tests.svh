// FORMAT BEHIND WORK THAT WAITS FOR THE JOURNAL
localparam longint unsigned FORMAT_WAIT_SPAN = 700;
localparam longint unsigned FORMAT_WAIT_SETUP_LIMIT = 2000000;
// The format ends within about 45,000 cycles at top_small when every read is good
localparam longint unsigned FORMAT_WAIT_LIMIT = 150000;

// Journal records of the first lap after the format, as DRAM holds them
int unsigned format_wait_slot;  // first slot not yet seen written
int unsigned format_wait_kinds[16];
longint unsigned format_wait_start_slot;  // slot of the first start record, NEVER before it
int unsigned format_wait_opens;  // opens of stream superblocks after the first start record
int unsigned format_wait_erase_records;  // erase and erase-start records after it

function automatic void format_wait_journal_reset();
  format_wait_slot = 0;
  foreach (format_wait_kinds[k]) format_wait_kinds[k] = 0;
  format_wait_start_slot = NEVER;
  format_wait_opens = 0;
  format_wait_erase_records = 0;
endfunction

function automatic logic [127:0] format_wait_record(longint unsigned slot);
  line_t line;
  line = dram_read((JOURNAL_BASE + slot * 16) >> 5);
  return line[(slot%2)*128+:128];
endfunction

// Walks the slots written since the last call. A slot is written once its kind is not zero.
// Bit 23 of an open record marks a checkpoint superblock.
function automatic void format_wait_journal_scan(longint unsigned slots);
  logic [127:0] record;
  logic [3:0] kind;
  while (format_wait_slot < slots) begin
    record = format_wait_record(format_wait_slot);
    kind = record[127:124];
    if (kind == 0) break;
    format_wait_kinds[kind]++;
    if (format_wait_start_slot != NEVER) begin
      if (kind == JW_SB_OPEN && !record[23]) format_wait_opens++;
      if (kind == JW_SB_ERASE || kind == JW_SB_ERASE_START) format_wait_erase_records++;
    end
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

task automatic format_wait_poll_fill(input logic [31:0] target, output logic [31:0] fill);
  longint unsigned start;
  start = cycle;
  forever begin
    repeat (32) @(posedge clk);
    apb_read(REG_JOURNAL_FILL, fill);
    if (fill >= target) return;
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
  u_flash.release_held();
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
  format_wait_poll_fill(high - 48, fill);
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
  // With +good_reads the reads stay good, which gives the format time of the same case
  apb_write(REG_CTRL, 32'h0);
  u_flash.unc_gc_data = !$test$plusargs("good_reads");
  repeat (4) @(posedge clk);
  format_wait_format(slots, ended);
  $display("COVER %0d GC reads answered uncorrectable", u_flash.gc_unc_events);
  if (u_flash.unc_gc_data) check_event("uncorrectable_relocation_reads", u_flash.gc_unc_events, 1);
  if (!ended) return;
  format_wait_timing(20, 80, 60, 250);
  format_wait_new_drive();
endtask

// Writes or trims over [first, first + count) in commands of up to 64 pages
task automatic format_wait_fill(input logic [3:0] opcode, input longint unsigned first,
                                input longint unsigned count);
  for (longint unsigned lpn = first; lpn < first + count; lpn += 64) begin
    command(opcode, lpn, first + count - lpn < 64 ? first + count - lpn : 64);
    while (u_front.in_flight_count() >= 16) @(posedge clk);
  end
  settle();
endtask

// Writes LPNs 0 to span - 1 again and again, in commands of 63 pages
task automatic format_wait_overwrite(input longint unsigned span, input int unsigned passes);
  for (longint unsigned page = 0; page < span * passes; page += 63) begin
    while (u_front.in_flight_count() >= 16) @(posedge clk);
    write(page % span, span - page % span < 63 ? span - page % span : 63);
  end
  settle();
endtask

// A checkpoint holds its image at the flash while GC takes victims. Empty victims cost GC two
// erase records each and no open, so it meets the limit of 32 erase records. Full victims cost it
// a GC superblock each, so it meets the limit of 10 opens in mm_alloc first. Software then
// formats with no command in flight.
task automatic test_format_wait_held(input bit empty_victims);
  logic [31:0] value;
  logic [31:0] free;
  longint unsigned slots;
  bit ended;

  // SET-UP
  free_low_setting = 4;
  free_critical_setting = 3;
  ckpt_closes_setting = 16'hFFFF;
  flash_fast = 1;
  format_wait_journal_reset();
  start_up();
  apb_read(REG_JOURNAL_SIZE, value);
  slots = value / 16;

  // CLOSED SUPERBLOCKS
  // Trims would write a record for each page, so the empty victims are made by overwrites
  if (empty_victims) format_wait_overwrite(252, 20);
  else format_wait_fill(OP_WRITE, 0, 3024);
  apb_read(REG_FREE_COUNT, free);
  format_wait_journal_scan(slots);
  format_wait_show_journal("before the checkpoint");
  $display("COVER %0d free superblocks before the checkpoint", free);

  // CHECKPOINT AND GC
  // The image program is held, so the root cannot come before the format.
  u_flash.hold_left[u_flash.HOLD_IMAGE] = 1;
  apb_write(REG_CTRL, 32'h0);
  apb_write(REG_FREE_LOW, SUPERBLOCKS - 5);
  apb_write(REG_JOURNAL_HIGH, 32'h0);
  apb_write(REG_CTRL, 32'h1);
  poll_status(3, 100000);
  format_drain_work_sent(3000);
  format_wait_journal_scan(slots);
  format_wait_show_journal("with GC waiting");
  $display("COVER %0d stream opens and %0d erase records after the start, %0d victims read and not erased",
           format_wait_opens, format_wait_erase_records, u_flash.gc_read_first.num());
  check_event("image_program_held", u_flash.held_count[u_flash.HOLD_IMAGE], 1);
  check_event("no_root_before_format", format_wait_kinds[JW_CKPT_ROOT] == 0, 1);
  check_event("victim_held_by_gc", u_flash.gc_read_first.num(), 1);
  if (empty_victims) check_event("erase_records_after_start", format_wait_erase_records, 32);
  else check_event("opens_after_start", format_wait_opens, 10);
  if (error_count != 0) return;

  // FORMAT
  apb_write(REG_CTRL, 32'h0);
  repeat (4) @(posedge clk);
  format_wait_format(slots, ended);
  if (!ended) return;
  apb_write(REG_FREE_LOW, free_low_setting);
  apb_write(REG_JOURNAL_HIGH, JW_RESET_HIGH);
  format_wait_new_drive();
endtask

// The checkpoint has finished its write-back and holds its image at the flash, and a relocation
// read of GC turns uncorrectable while the room is at R. Its mark waits at the reserve before
// software clears CTRL.enable.
task automatic test_format_wait_mark_at_reserve();
  logic [31:0] value;
  logic [31:0] fill;
  longint unsigned slots;
  longint unsigned start;
  longint unsigned trims;
  bit ended;

  // SET-UP
  free_low_setting = 4;
  free_critical_setting = 3;
  journal_size_setting = 0;
  ckpt_closes_setting = 16'hFFFF;
  flash_fast = 1;
  format_wait_journal_reset();
  start_up();
  apb_read(REG_JOURNAL_SIZE, value);
  slots = value / 16;

  // VALID DATA AND TRIMS TO JUST BELOW JOURNAL_HIGH
  format_wait_fill(OP_WRITE, 0, 2016);
  apb_read(REG_JOURNAL_FILL, fill);
  trims = fill < 240 ? 240 - fill : 0;
  format_wait_fill(OP_TRIM, 1500, trims);
  apb_read(REG_JOURNAL_FILL, fill);
  $display("COVER fill %0d before GC starts", fill);

  // GC UNTIL THE IMAGE IS HELD, THEN AN UNCORRECTABLE READ
  u_flash.hold_left[u_flash.HOLD_IMAGE] = 1;
  apb_write(REG_CTRL, 32'h0);
  apb_write(REG_FREE_LOW, SUPERBLOCKS - 5);
  apb_write(REG_CTRL, 32'h1);
  poll_status(3, 100000);
  start = cycle;
  while (u_flash.held_count[u_flash.HOLD_IMAGE] == 0 && cycle - start < FORMAT_WAIT_SETUP_LIMIT) begin
    @(posedge clk);
  end
  u_flash.unc_gc_data = 1;
  format_drain_work_sent(3000);
  format_wait_journal_scan(slots);
  format_wait_show_journal("with the mark waiting");
  apb_read(REG_JOURNAL_FILL, fill);
  $display("COVER fill %0d, %0d reads answered uncorrectable, %0d victims read and not erased",
           fill, u_flash.gc_unc_events, u_flash.gc_read_first.num());
  check_event("image_program_held", u_flash.held_count[u_flash.HOLD_IMAGE], 1);
  check_event("uncorrectable_relocation_reads", u_flash.gc_unc_events, 1);
  check_event("no_mark_written", format_wait_kinds[JW_UNC] == 0, 1);
  check_event("no_root_before_format", format_wait_kinds[JW_CKPT_ROOT] == 0, 1);
  check_event("room_at_reserve", fill >= 256, 1);
  check_event("victim_held_by_gc", u_flash.gc_read_first.num(), 1);
  if (error_count != 0) return;

  // FORMAT
  apb_write(REG_CTRL, 32'h0);
  repeat (4) @(posedge clk);
  format_wait_format(slots, ended);
  if (!ended) return;
  apb_write(REG_FREE_LOW, free_low_setting);
  format_wait_new_drive();
endtask
