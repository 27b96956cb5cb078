// TAG RULE
// A command holds its tag from its accept to the accept of its command done, including one that
// completes at once with an error status. The completion port is held, so that the first
// command stays in flight while a second of its tag is sent.
localparam longint unsigned TAG_BASE = 3000;
localparam longint unsigned TAG_PROBE_FRAME = (READ_BASE >> 12) + longint'(MM_COMMANDS) * 256;
localparam int unsigned TAG_HOLD_CYCLES = 300;
localparam longint unsigned TAG_ROUND_LIMIT = 100000;

typedef enum int {
  HOLDER_OPCODE,
  HOLDER_COUNT,
  HOLDER_RANGE,
  HOLDER_BUSY,
  HOLDER_WRITE
} tag_holder_e;

// Statistics of the command port: STAT_COMMANDS, the four command counters, STAT_PAGE_OPS and
// the three page counters
localparam int unsigned COUNTERS = 9;
localparam int unsigned COUNT_COMMANDS = 0;
localparam int unsigned COUNT_PAGE_OPS = 5;
localparam logic [11:0] COUNTER_OFFSETS[COUNTERS] = '{
    12'h100, 12'h16C, 12'h170, 12'h174, 12'h178, 12'h104, 12'h17C, 12'h180, 12'h184
};

typedef logic [31:0] counter_set_t[COUNTERS];

int tag_watch = -1;
cpl_desc_t tag_watch_dones[$];
longint unsigned busy_holder_rounds;
longint unsigned probes_refused;

always @(posedge clk) begin
  cpl_desc_t done;
  if (rst_n && m_cpl_tvalid && m_cpl_tready) begin
    done = cpl_desc_t'(m_cpl_tdata);
    if (done.kind == CPL_CMD_DONE && int'(done.tag) == tag_watch) tag_watch_dones.push_back(done);
  end
end

task automatic read_counters(output counter_set_t values);
  foreach (COUNTER_OFFSETS[i]) apb_read(COUNTER_OFFSETS[i], values[i]);
endtask

task automatic wait_accepted(input longint unsigned count, input string what);
  longint unsigned start;
  start = cycle;
  while (u_front.accepted_count < count && cycle - start < TAG_ROUND_LIMIT) @(posedge clk);
  if (u_front.accepted_count < count) fail($sformatf("%s was not accepted", what));
endtask

task automatic wait_no_command(input longint unsigned limit, input string what);
  longint unsigned start;
  start = cycle;
  while (u_front.in_flight_count() != 0 && cycle - start < limit) @(posedge clk);
  if (u_front.in_flight_count() != 0) begin
    fail($sformatf("%s: %0d commands still in flight after %0d cycles", what,
                   u_front.in_flight_count(), limit));
  end
endtask

function automatic string opcode_name(logic [3:0] opcode);
  case (opcode)
    OP_READ: return "read";
    OP_WRITE: return "write";
    OP_TRIM: return "trim";
    OP_FLUSH: return "flush";
    default: return $sformatf("opcode %0d", opcode);
  endcase
endfunction

task automatic tag_round(input tag_holder_e holder, input logic [3:0] kind, input int unsigned tag);
  counter_set_t first;
  counter_set_t last;
  int unsigned added[COUNTERS];
  logic [3:0] holder_opcode;
  longint unsigned accepted;
  longint unsigned probe_lpn;
  longint unsigned third_lpn;
  int unsigned busy_expected;
  int unsigned busy_seen;
  string round;
  line_t line;

  round = $sformatf("tag %0d, %0s against a %0s %0s", tag, opcode_name(kind),
                    holder == HOLDER_WRITE ? "running" : "refused", holder.name());
  u_front.wait_quiet();
  read_counters(first);
  foreach (added[i]) added[i] = 0;
  tag_watch = tag;
  tag_watch_dones.delete();
  u_front.cpl_allow = 0;

  // HOLDER
  holder_opcode = kind == OP_FLUSH ? OP_TRIM : kind;
  accepted = u_front.accepted_count;
  case (holder)
    HOLDER_OPCODE: command(4'd4 + 4'(tag % 12), TAG_BASE, 1, 0, tag);
    HOLDER_COUNT: command(holder_opcode, TAG_BASE, 0, 0, tag);
    HOLDER_RANGE: command(holder_opcode, LOGICAL_PAGES - 1, 2, 0, tag);
    HOLDER_BUSY: begin
      command(4'd9, TAG_BASE, 1, 0, tag);
      command(OP_READ, TAG_BASE, 1, 0, tag);
    end
    default: begin
      command(OP_WRITE, TAG_BASE + (tag % 16) * 4, 4, 0, tag);
      added[1+OP_WRITE] = 1;
      added[COUNT_PAGE_OPS] = 4;
      added[COUNT_PAGE_OPS+1+OP_WRITE] = 4;
    end
  endcase
  added[COUNT_COMMANDS] = holder == HOLDER_BUSY ? 2 : 1;
  wait_accepted(accepted + added[COUNT_COMMANDS], {round, ": holder"});
  repeat (TAG_HOLD_CYCLES) @(posedge clk);

  // The command done of the refused opcode is taken alone, so that only the busy refusal holds
  // the tag. The round counts when that command done came first on the port.
  if (holder == HOLDER_BUSY) begin
    u_front.cpl_allow = 1;
    accepted = cycle;
    while (u_front.cpl_allow != 0 && cycle - accepted < TAG_ROUND_LIMIT) @(posedge clk);
    if (tag_watch_dones.size() == 1 && tag_watch_dones[0].status == ST_BAD_OPCODE) begin
      busy_holder_rounds++;
    end else begin
      $display("COVER %s: the first command done of the tag was not the refused opcode", round);
    end
  end

  // PROBE
  probe_lpn = TAG_BASE + tag % 60;
  u_front.probe_read_frame = TAG_PROBE_FRAME;
  u_front.probe_write_slot = (u_front.ring_head + u_front.wb_slots / 2) % u_front.wb_slots;
  accepted = u_front.accepted_count;
  command(kind, probe_lpn, 3, 0, tag);
  added[COUNT_COMMANDS]++;
  wait_accepted(accepted + 1, {round, ": second command"});
  repeat (TAG_HOLD_CYCLES) @(posedge clk);
  u_front.cpl_allow = -1;
  wait_no_command(TAG_ROUND_LIMIT, round);
  u_front.probe_read_frame = 0;
  u_front.probe_write_slot = -1;
  if (kind == OP_READ) begin
    for (int i = 0; i < 3; i++) begin
      line = frame_read(TAG_PROBE_FRAME + i);
      if (line[255:224] != MARK_POISON) begin
        fail($sformatf("%s: frame %0d of the refused read was written", round, i));
      end
    end
  end
  busy_expected = holder == HOLDER_BUSY ? 2 : 1;
  busy_seen = 0;
  foreach (tag_watch_dones[i]) if (tag_watch_dones[i].status == ST_TAG_BUSY) busy_seen++;
  probes_refused += busy_seen;
  if (busy_seen != busy_expected) begin
    fail($sformatf("%s: %0d command dones with ST_TAG_BUSY, expected %0d", round, busy_seen,
                   busy_expected));
  end

  // THIRD COMMAND
  third_lpn = TAG_BASE + (tag * 7) % 60;
  tag_watch_dones.delete();
  command(kind, third_lpn, 2, 0, tag);
  wait_no_command(TAG_ROUND_LIMIT, {round, ": third command"});
  if (tag_watch_dones.size() != 1 || tag_watch_dones[0].status != ST_OK) begin
    fail($sformatf("%s: the command after the completions did not complete with ST_OK", round));
  end
  added[COUNT_COMMANDS]++;
  added[1+kind[1:0]]++;
  if (kind != OP_FLUSH) begin
    added[COUNT_PAGE_OPS] += 2;
    added[COUNT_PAGE_OPS+1+kind[1:0]] += 2;
  end
  tag_watch = -1;

  // COUNTERS
  repeat (20) @(posedge clk);
  read_counters(last);
  foreach (COUNTER_OFFSETS[i]) begin
    if (last[i] - first[i] != added[i]) begin
      fail($sformatf("%s: %s rose by %0d, expected %0d", round,
                     statistic_name(COUNTER_OFFSETS[i]), last[i] - first[i], added[i]));
    end
  end
endtask

// +first_holder=N starts at another holder, to see the rounds behind a failing one
task automatic test_format_check_tag_rule();
  logic [3:0] kinds[4] = '{OP_READ, OP_WRITE, OP_TRIM, OP_FLUSH};
  int unsigned tag;
  int first;
  if (!$value$plusargs("first_holder=%d", first)) first = HOLDER_OPCODE;
  list_statistics();
  start_up();
  write(TAG_BASE, 64);
  settle();
  tag = 300;
  for (int holder = first; holder <= HOLDER_WRITE; holder++) begin
    foreach (kinds[k]) begin
      tag_round(tag_holder_e'(holder), kinds[k], tag);
      tag++;
      if (error_count + checker_errors() > 0) return;
    end
  end
  $display("COVER %0d rounds, %0d commands refused with ST_TAG_BUSY, %0d rounds held by a busy refusal alone",
           tag - 300, probes_refused, busy_holder_rounds);
  check_event("busy_holder_rounds", busy_holder_rounds, 4);
  check_event("busy_refusals", probes_refused, 24);
  settle();
  audit(0);
endtask

// FORMAT WITHOUT A RESET
// Software stops the traffic, clears CTRL.enable and writes CTRL.format without changing any
// setting. Whatever the old drive still has at the flash, in the journal or in DRAM when the
// format is written must be gone once format busy clears.
localparam int unsigned FORMAT_HIGH = 64;  // JOURNAL_HIGH, so that a few trims start a checkpoint
localparam longint unsigned FORMAT_JOURNAL_BYTES = 32'h1_0000;
localparam longint unsigned FORMAT_SPAN = 4 * 4096;  // four map pages
localparam longint unsigned FORMAT_COMMANDS = 600;
localparam longint unsigned FORMAT_PHASE_LIMIT = 100000;
localparam longint unsigned FORMAT_LIMIT = 200000;

// Held work is let go this long after the format write, or at the end of the format if that
// comes first. A format that waits for the old drive therefore waits this long.
localparam longint unsigned FORMAT_RELEASE_CYCLES = 20000;

bit format_gap;  // from the end of the format to CTRL.enable
longint unsigned format_gap_beats;
longint unsigned format_held_work;  // held programs and root responses at the format write

always @(posedge clk) begin
  if (format_gap && m_fw_tvalid && m_fw_tready) format_gap_beats++;
end

task automatic format_settings();
  journal_size_setting = FORMAT_JOURNAL_BYTES;
  journal_high_setting = FORMAT_HIGH;
  flash_fast = 1;
  ack_watch_base = JOURNAL_BASE;
  ack_watch_limit = JOURNAL_BASE + 2 * FORMAT_JOURNAL_BYTES;
  journal_start();
  list_statistics();
endtask

function automatic int unsigned held_work();
  return u_flash.held_ops.size() +
      (dram_hold_roots && u_dram.responses.size() > 0 && u_dram.responses[0].root);
endfunction

function automatic void release_holds();
  u_flash.release_held();
  dram_hold_roots = 0;
endfunction

// Registers a format keeps: the RW registers, and with every_value set also the interrupt status,
// UNC_LPN, REBUILD_RESULT, every counter and every snapshot copy. STATUS, FREE_COUNT and the two
// levels are checked against their own values.
function automatic void kept_offsets(input bit every_value, ref logic [11:0] offsets[$]);
  offsets = {12'h000, 12'h004, 12'h010, 12'h09C, 12'h0A4, 12'h0A8, 12'h0F0};
  for (logic [11:0] offset = 12'h020; offset <= 12'h078; offset += 4) offsets.push_back(offset);
  for (logic [11:0] offset = 12'h080; offset <= 12'h098; offset += 4) offsets.push_back(offset);
  if (!every_value) return;
  offsets.push_back(12'h00C);
  offsets.push_back(12'h014);
  offsets.push_back(12'h0A0);
  foreach (statistics[i]) begin
    if (!statistics[i].level) offsets.push_back(statistics[i].offset);
    offsets.push_back(statistics[i].offset + SNAP_OFFSET);
  end
endfunction

function automatic string register_name(logic [11:0] offset);
  if (offset >= 12'h100) return $sformatf("%03h (%s)", offset, statistic_name(offset));
  return $sformatf("%03h", offset);
endfunction

task automatic expect_level(input logic [11:0] offset, input string name,
                            input logic [31:0] expected);
  logic [31:0] value;
  apb_read(offset, value);
  if (value != expected) begin
    fail($sformatf("%s reads %0d after the format, expected %0d", name, value, expected));
  end
endtask

// The flash is taken as erased by software once format busy clears, which is the first point at
// which software can know that the old drive has no flash work left. Every program and erase of
// the old drive must have finished by then, since the pool sweep takes every superblock as erased.
task automatic checked_format(input bit every_value);
  logic [11:0] offsets[$];
  logic [31:0] kept[$];
  logic [31:0] value;
  logic [31:0] status;
  logic [31:0] spare_limit;
  logic [31:0] irq_bits;
  line_t line;
  longint unsigned start;
  longint unsigned busy_cycles;
  int unsigned programs[6];
  int unsigned images;
  int unsigned erases_now;
  int unsigned gc_reads_now;
  int unsigned old_programs;
  int unsigned in_flight;
  bit irq_before;
  bit released;

  // BEFORE
  apb_write(REG_CTRL, 32'h0);
  kept_offsets(every_value, offsets);
  foreach (offsets[i]) begin
    apb_read(offsets[i], value);
    kept.push_back(value);
  end
  irq_before = irq;
  jw_entries_on = 0;
  jw_rearm_at_clear(journal_size_setting >= 0 ? journal_size_setting : 32'h1_0000,
                    journal_high_setting >= 0 ? journal_high_setting : JW_RESET_HIGH,
                    ckpt_closes_setting >= 0 ? ckpt_closes_setting : JW_RESET_CLOSES);
  format_held_work = held_work();
  $display("COVER format written at cycle %0d with %0d held programs (summary %0d pad %0d map %0d image %0d GC %0d) and %0d held root responses",
           cycle, u_flash.held_ops.size(), u_flash.held_count[u_flash.HOLD_SUMMARY],
           u_flash.held_count[u_flash.HOLD_PAD], u_flash.held_count[u_flash.HOLD_MAP],
           u_flash.held_count[u_flash.HOLD_IMAGE], u_flash.held_count[u_flash.HOLD_GC],
           format_held_work - u_flash.held_ops.size());

  // FORMAT
  start = cycle;
  apb_write(REG_CTRL, 32'h2);
  apb_read(REG_STATUS, status);
  if (!status[1]) fail($sformatf("STATUS reads %08h just after CTRL.format, no format busy", status));
  released = 0;
  while (status[1] && cycle - start < FORMAT_LIMIT) begin
    if (!released && cycle - start >= FORMAT_RELEASE_CYCLES) begin
      release_holds();
      released = 1;
    end
    apb_read(REG_STATUS, status);
  end
  busy_cycles = cycle - start;
  if (status[1]) begin
    fail($sformatf("format busy still set %0d cycles after CTRL.format", FORMAT_LIMIT));
    return;
  end

  // END OF THE FORMAT
  u_flash.activity(programs, images, erases_now, gc_reads_now);
  old_programs = images;
  foreach (programs[i]) old_programs += programs[i];
  in_flight = u_flash.op_in_flight.num();
  $display("COVER format busy for %0d cycles, %0d record halves of the old drive written before the clear, %0d flash operations still in flight at its end",
           busy_cycles, jw_before_clear, in_flight);
  if (old_programs != 0 || erases_now != 0) begin
    fail($sformatf("format busy cleared %0d cycles after CTRL.format with %0d programs and %0d erases of the old drive still at the flash (%0d of them held)",
                   busy_cycles, old_programs, erases_now, u_flash.held_ops.size()));
  end else if (in_flight != 0) begin
    fail($sformatf("format busy cleared with %0d reads of the old drive still at the flash",
                   in_flight));
  end
  if (!released && held_work() != 0) begin
    fail($sformatf("format busy cleared with %0d held programs or root responses of the old drive never answered",
                   held_work()));
  end
  release_holds();
  void'(u_flash.forget_in_flight());
  u_flash.clear_contents();
  model_reset();
  u_front.keep_on_reset = 0;
  u_front.front_reset();
  u_front.trim_log.delete();
  u_front.flush_log.delete();
  flushes_checked = 0;

  // JOURNAL
  if (jw_rearm) begin
    fail("format busy cleared with no zero written into the journal");
    jw_rearm = 0;
    jw_begin(JOURNAL_BASE, jw_rearm_size, jw_rearm_high, jw_rearm_closes, SUPERBLOCKS);
  end
  for (longint unsigned slot = 0; slot < jw_slots; slot += 2) begin
    line = dram_read((JOURNAL_BASE + slot * 16) >> 5);
    if (line != '0) begin
      fail($sformatf("journal slots %0d and %0d are not zero after the format (kinds %0d and %0d)",
                     slot, slot + 1, line[127:124], line[255:252]));
      break;
    end
  end
  if (jw_log.size() != 0) fail($sformatf("%0d records written before CTRL.enable", jw_log.size()));
  jw_begin_entries(DIR_BASE, MAP_PAGES, BLK_BASE, BLOCKS);
  apb_read(REG_STAT_CHECKPOINTS, value);
  stat_checkpoints_base = value;
  apb_read(REG_STAT_JOURNAL_RECORDS, value);
  stat_records_base = value;

  // REGISTERS
  foreach (offsets[i]) begin
    apb_read(offsets[i], value);
    if (value != kept[i]) begin
      fail($sformatf("register %s reads %08h after the format, %08h before it",
                     register_name(offsets[i]), value, kept[i]));
    end
  end
  expect_level(REG_STATUS, "STATUS", 32'h5);
  expect_level(REG_FREE_COUNT, "FREE_COUNT", SUPERBLOCKS - 2 - REBUILD_FLOOR);
  expect_level(REG_JOURNAL_FILL, "JOURNAL_FILL", 0);
  apb_read(REG_SPARE_LIMIT, spare_limit);
  expect_level(12'h194, "SPARES_LEFT", spare_limit < SPARE_NUMBERS ? spare_limit : SPARE_NUMBERS);
  if (every_value) begin
    apb_read(REG_IRQ_STATUS, irq_bits);
    apb_read(REG_IRQ_ENABLE, value);
    if (irq != irq_before || irq != ((irq_bits & value) != 0)) begin
      fail($sformatf("irq is %0d after the format and was %0d, with IRQ_STATUS %03h and IRQ_ENABLE %03h",
                     irq, irq_before, irq_bits, value));
    end
  end

  // ENABLE
  format_gap = 1;
  apb_write(REG_CTRL, 32'h1);
  format_gap = 0;
  poll_status(3, 100000);
  if (format_gap_beats != 0) begin
    fail($sformatf("%0d flash work beats between the end of the format and CTRL.enable",
                   format_gap_beats));
  end
endtask

// Traffic against the model on the new drive, the journal since the format, then a cut, the
// rebuild and the read-back of the whole drive
task automatic after_format(input longint unsigned span);
  bit recovered;
  traffic_stop = 0;
  random_traffic(FORMAT_COMMANDS, 0, span, 8, 32, 35, 45, 15);
  flush_and_wait();
  settle();
  check_journal_end();
  if (jw_ckpts.size() > 0 && jw_ckpts[0].root_acked != NEVER) begin
    $display("COVER first root after the format: checkpoint number %0d, start record %0d, root part 0 at record %0d",
             jw_ckpts[0].number, jw_ckpts[0].start, jw_ckpts[0].root_first);
  end
  check_event("checkpoints_after_format", jw_acked_checkpoints, 1);
  if (error_count + checker_errors() > 0) return;
  cut_and_recover(1, recovered);
  if (!recovered) fail("no rebuild after the cut on the formatted drive");
endtask

task automatic wait_held(input int kind, input string what);
  longint unsigned start;
  start = cycle;
  while (u_flash.held_count[kind] == 0 && cycle - start < FORMAT_PHASE_LIMIT) @(posedge clk);
  if (u_flash.held_count[kind] == 0) begin
    fail($sformatf("no %s reached the flash within %0d cycles", what, FORMAT_PHASE_LIMIT));
  end
endtask

// Held work can keep commands from completing, so the traffic is stopped first and a held
// phase is reached with single commands that complete regardless
task automatic stop_for_format(input string what);
  traffic_stop = 1;
  while (traffic_running) @(posedge clk);
  wait_no_command(FORMAT_PHASE_LIMIT, {"stop before ", what});
  traffic_stop = 0;
endtask

// One-page trims, each completed before the next, until a start record is written
task automatic trim_until_checkpoint();
  int unsigned trims;
  trims = 0;
  while (!jw_running && trims < 4 * FORMAT_HIGH) begin
    trim({$urandom} % FORMAT_SPAN, 1);
    wait_no_command(FORMAT_PHASE_LIMIT, "trim before the checkpoint");
    trims++;
  end
  if (!jw_running) fail($sformatf("no checkpoint started after %0d trims", trims));
endtask

// A checkpoint in the write-back of its dirty map pages, in its image or waiting for its root
task automatic test_format_check_checkpoint(input int phase);
  longint unsigned start;
  format_settings();
  start_up();
  random_traffic(FORMAT_COMMANDS, 0, FORMAT_SPAN, 8, 32, 30, 50, 15);
  stop_for_format("the checkpoint");
  journal_quiet();
  u_flash.hold_left[phase == 0 ? u_flash.HOLD_MAP : u_flash.HOLD_IMAGE] = 1000;
  trim_until_checkpoint();
  wait_held(phase == 0 ? u_flash.HOLD_MAP : u_flash.HOLD_IMAGE,
            phase == 0 ? "write-back of the checkpoint" : "image program");

  // The root is written once the image programs finish, and its write response waits
  if (phase == 2) begin
    dram_hold_roots = 1;
    u_flash.release_held();
    start = cycle;
    while (u_dram.root_held_cycles == 0 && cycle - start < FORMAT_PHASE_LIMIT) @(posedge clk);
    if (u_dram.root_held_cycles == 0) fail("no root record was written after the image");
  end
  $display("COVER checkpoint %0d running at the format, %0d records written since its start",
           jw_ckpts.size() - 1, jw_log.size() - jw_ckpts[$].start);
  check_event("held_checkpoint_work", held_work(), 1);
  if (!jw_running) fail("the checkpoint ended before the format");
  if (error_count + checker_errors() > 0) return;
  checked_format(0);
  after_format(FORMAT_SPAN);
endtask

// Data slots left in the open host-hot superblock, from the programs the flash has seen in it
function automatic longint unsigned hot_slots_left();
  foreach (u_flash.sb_episodes[sb]) begin
    if (u_flash.sb_episodes[sb].size() == 0 || u_flash.sb_episodes[sb][$].erased != NEVER ||
        u_flash.sb_episodes[sb][$].full != NEVER || u_flash.opened_stream(sb) != int'(STREAM_HOT))
      continue;
    return (longint'(DIES) * PAGES_PER_BLOCK - u_flash.sb_episodes[sb][$].programs) * UNIT_SLOTS -
        SUMMARY_SLOTS;
  end
  return 0;
endfunction

// A pad program, a summary program and a map write-back program still at the flash. With
// DIRTY_WAYS at 0 every update starts a write-back.
task automatic test_format_check_programs();
  longint unsigned left;
  format_settings();
  dirty_ways_setting = 0;
  start_up();
  fill_sequential(0, DATA_SLOTS - 2 * UNIT_SLOTS, UNIT_SLOTS);
  settle();

  // PAD
  // A lone cold write is the oldest unreleased slot in a partly filled unit
  u_flash.hold_left[u_flash.HOLD_PAD] = 1;
  write(FORMAT_SPAN - 1, 1, 1);
  wait_held(u_flash.HOLD_PAD, "pad program");
  wait_no_command(FORMAT_PHASE_LIMIT, "the cold write");

  // SUMMARY
  left = hot_slots_left();
  $display("COVER %0d data slots left in the host-hot superblock", left);
  u_flash.hold_left[u_flash.HOLD_SUMMARY] = 1;
  for (longint unsigned lpn = 0; lpn < left; lpn += 8) begin
    write(DATA_SLOTS + lpn, left - lpn < 8 ? left - lpn : 8);
  end
  wait_held(u_flash.HOLD_SUMMARY, "summary program");
  wait_no_command(FORMAT_PHASE_LIMIT, "the writes that fill the superblock");

  // MAP
  // A way pinned by its own update is not written back, so reads of unwritten LPNs of the page
  // follow the trim until one of them finds the way dirty and unpinned. They need no flash read,
  // which a held program can delay.
  u_flash.hold_left[u_flash.HOLD_MAP] = 1000;
  trim(7, 1);
  wait_no_command(FORMAT_PHASE_LIMIT, "the trim");
  for (int i = 0; i < 20 && u_flash.held_count[u_flash.HOLD_MAP] == 0; i++) begin
    read(4000 + i, 1);
    wait_no_command(FORMAT_PHASE_LIMIT, "a read after the trim");
    repeat (200) @(posedge clk);
  end
  wait_held(u_flash.HOLD_MAP, "map write-back program");
  check_event("held_pad_programs", u_flash.held_count[u_flash.HOLD_PAD], 1);
  check_event("held_summary_programs", u_flash.held_count[u_flash.HOLD_SUMMARY], 1);
  check_event("held_map_programs", u_flash.held_count[u_flash.HOLD_MAP], 1);
  if (error_count + checker_errors() > 0) return;
  checked_format(0);
  after_format(FORMAT_SPAN);
endtask

// GC holds a victim: the erase that ends it is held at the flash
task automatic test_format_check_gc_victim();
  logic [31:0] victims;
  format_settings();
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  start_up();
  fill_sequential(0, DATA_SLOTS * 12, 16);
  u_flash.hold_left[u_flash.HOLD_ERASE] = 1000;
  fork
    churn(1000000, DATA_SLOTS * 12, 48);
  join_none
  wait_held(u_flash.HOLD_ERASE, "victim erase");
  stop_for_format("with a GC victim");
  apb_read(REG_STAT_GC_VICTIMS, victims);
  $display("COVER %0d GC victims taken, %0d GC reads and %0d erases seen before the format",
           victims, u_flash.gc_reads, u_flash.erases);
  check_event("held_victim_erases", u_flash.held_count[u_flash.HOLD_ERASE], 1);
  if (error_count + checker_errors() > 0) return;
  checked_format(0);
  after_format(FORMAT_SPAN);
endtask

// WHAT A FORMAT KEEPS
// Nonzero counters and copies, an uncorrectable read and a program fail in the interrupt status,
// and a spare taken, on a quiet block
task automatic test_format_check_keeps();
  longint unsigned start;
  logic [31:0] value;
  format_settings();
  start_up();
  random_traffic(300, 0, FORMAT_SPAN, 8, 32, 35, 45, 15);
  settle();

  // UNCORRECTABLE READ
  u_flash.unc_lpn[FORMAT_SPAN + 7] = 1;
  write(FORMAT_SPAN + 7, 1);
  settle();
  read(FORMAT_SPAN + 7, 1);
  settle();

  // PROGRAM FAIL
  u_flash.add_fault(0, int'(STREAM_HOT), -1, 1, -1, 4'h0, 1, 1000, PAGES_PER_BLOCK - 2);
  start = cycle;
  while (u_flash.fault_rules.size() > 0 && cycle - start < FORMAT_PHASE_LIMIT) begin
    while (u_front.in_flight_count() >= 16) @(posedge clk);
    write(FORMAT_SPAN + 100 + (cycle % 1000), 4);
  end
  settle();
  apb_write(REG_STAT_SNAPSHOT, SNAPSHOT_COPY);
  random_traffic(100, 0, FORMAT_SPAN, 8, 32, 35, 45, 15);
  settle();
  journal_quiet();
  apb_read(REG_IRQ_STATUS, value);
  $display("COVER before the format: IRQ_STATUS %03h, irq %0d", value, irq);
  check_event("interrupt_bits_before_format", $countones(value & (IRQ_READ_UNC | IRQ_PROGRAM_FAIL)),
              2);
  apb_read(12'h194, value);
  check_event("spares_taken_before_format", SPARE_NUMBERS - value, 1);
  checked_format(1);
  traffic_stop = 0;
  random_traffic(FORMAT_COMMANDS, 0, FORMAT_SPAN, 8, 32, 35, 45, 15);
  settle();
  check_journal_end();
  audit(0);
endtask
