// TAGS IN FLIGHT ON THE PORTS
// A tag is in flight from the cycle its command is accepted to the cycle its command done is
// accepted, both included. Accepts are taken before completions of the same edge, so a command
// accepted in the cycle the command done of its tag is accepted still owes ST_TAG_BUSY.
int unsigned tag_open[int unsigned];  // commands of the tag in flight
int unsigned tag_busy_owed[int unsigned];  // of those, sent while the tag was in flight
longint unsigned tag_first_accept[int unsigned];
longint unsigned duplicates_owed_busy;
longint unsigned duplicates_executed;

always @(posedge clk) begin
  cmd_desc_t beat;
  cpl_desc_t done;
  if (!rst_n) begin
    tag_open.delete();
    tag_busy_owed.delete();
  end else begin
    if (s_cmd_tvalid && s_cmd_tready) begin
      beat = cmd_desc_t'(s_cmd_tdata);
      if (tag_open.exists(beat.tag)) begin
        tag_open[beat.tag]++;
        tag_busy_owed[beat.tag]++;
        duplicates_owed_busy++;
      end else begin
        tag_open[beat.tag] = 1;
        tag_busy_owed[beat.tag] = 0;
        tag_first_accept[beat.tag] = cycle;
      end
    end
    if (m_cpl_tvalid && m_cpl_tready) begin
      done = cpl_desc_t'(m_cpl_tdata);
      if (done.kind == CPL_CMD_DONE && tag_open.exists(done.tag)) begin
        if (done.status == ST_TAG_BUSY) begin
          if (tag_busy_owed[done.tag] > 0) tag_busy_owed[done.tag]--;
        end else if (tag_open[done.tag] <= tag_busy_owed[done.tag]) begin
          duplicates_executed++;
          fail($sformatf(
               "tag %0d: a command sent while the command accepted at cycle %0d was in flight completed with status %0d at cycle %0d, expected ST_TAG_BUSY",
               done.tag, tag_first_accept[done.tag], done.status, cycle));
          tag_busy_owed[done.tag]--;
        end
        if (tag_open[done.tag] > 1) tag_open[done.tag]--;
        else tag_open.delete(done.tag);
      end
    end
  end
end

// DUPLICATE TAG BEFORE THE FIRST COMMAND DONE
// A flush with the tag of a flush, one-page read or one-page trim follows it at every gap from
// back to back up to 40 cycles, with the completion port always ready. Most duplicates meet the
// first command in flight, and a later one finds the tag free and runs as a plain flush.
task automatic test_port_duplicate_tag();
  logic [3:0] first_opcode[3] = '{OP_FLUSH, OP_READ, OP_TRIM};
  int unsigned tag;
  longint unsigned start;
  longint unsigned accepted;

  cpl_stall_percent = 0;
  start_up();
  cpl_stall_percent = 0;
  write(200, 64);
  settle();

  tag = 100;
  foreach (first_opcode[k]) begin
    for (int gap = -1; gap < 40; gap++) begin
      accepted = u_front.accepted_count;
      command(first_opcode[k], 200 + (gap + 1), 1, 0, tag);
      if (gap >= 0) begin
        while (u_front.accepted_count == accepted) @(posedge clk);
        repeat (gap) @(posedge clk);
      end
      command(OP_FLUSH, 0, 0, 0, tag);
      start = cycle;
      while (u_front.in_flight_count() != 0 && cycle - start < 20000) @(posedge clk);
      if (u_front.in_flight_count() != 0) begin
        fail($sformatf("opcode %0d with gap %0d: commands still in flight after 20,000 cycles",
                       first_opcode[k], gap));
        return;
      end
      tag = tag + 1;
    end
  end

  $display("COVER %0d duplicates met their tag in flight, %0d of them ran", duplicates_owed_busy,
           duplicates_executed);
  check_event("duplicates_in_flight", duplicates_owed_busy, 30);
  settle();
  audit(0);
endtask

// MISSES PARKED AT THE JOURNAL RESERVE
// One map-cache way and the smallest journal keep the room near its reserve, so misses park
// with no write-back allowed. Each round is sent at once and must then complete with no further
// input. After a map load, the next load of a random one of the two pages reads uncorrectable
// with the chance +unc_loads (10 per cent unless given).
localparam longint unsigned PARKED_ROUND_LIMIT = 200000;

bit parked_unc_loads;
int unsigned parked_unc_percent;
longint unsigned parked_loads_seen;

always @(posedge clk) begin
  if (parked_unc_loads && u_flash.map_reads != parked_loads_seen) begin
    parked_loads_seen = u_flash.map_reads;
    if (chance(parked_unc_percent)) u_flash.unc_map_page[$urandom % 2] = 1;
  end
end

task automatic test_port_parked_miss_reserve();
  int unsigned rounds;
  int unsigned size;
  int unsigned roll;
  int unsigned length;
  longint unsigned lpn;
  longint unsigned start;
  logic [31:0] fill;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 60;
  if (!$value$plusargs("unc_loads=%d", parked_unc_percent)) parked_unc_percent = 10;
  cache_limit_setting = 32'h0001;
  journal_size_setting = 0;
  start_up();
  parked_loads_seen = u_flash.map_reads;
  parked_unc_loads = 1;

  for (int unsigned round = 0; round < rounds; round++) begin
    size = 1 + $urandom % 64;
    for (int unsigned i = 0; i < size; i++) begin
      roll = $urandom % 100;
      length = 1 + $urandom % 8;
      lpn = $urandom % (2 * 4096 - length);
      if (roll < 40) read(lpn, length);
      else if (roll < 70) write(lpn, length);
      else if (roll < 90) trim(lpn, length);
      else flush();
    end
    while (u_front.requests.size() != 0 || u_front.send_queue.size() != 0 ||
           u_front.sending_valid || u_front.submitting)
      @(posedge clk);

    // NO FURTHER INPUT
    start = cycle;
    while (u_front.in_flight_count() != 0 && cycle - start < PARKED_ROUND_LIMIT) @(posedge clk);
    if (u_front.in_flight_count() != 0) begin
      apb_read(REG_JOURNAL_FILL, fill);
      fail($sformatf(
           "round %0d: %0d of %0d commands still in flight %0d cycles after the last was accepted, flash idle %0d, JOURNAL_FILL %0d",
           round, u_front.in_flight_count(), size, PARKED_ROUND_LIMIT, flash_idle(), fill));
      u_front.show_in_flight(8);
      return;
    end
  end
  parked_unc_loads = 0;

  $display("COVER %0d rounds, %0d map loads, %0d read uncorrectable", rounds, u_flash.map_reads,
           u_flash.map_unc_events);
  if (parked_unc_percent != 0) check_event("uncorrectable_map_loads", u_flash.map_unc_events, 1);

  // The block-table valid counts of this traffic are not audited, because slots of map pages
  // lost to a load are counted apart (see the known issues). The LPNs are read back instead.
  settle();
  read_span(2 * 4096);
endtask

// COMMANDS IN FLIGHT WITH FLUSHES
// The completion port is held low while 1,024 commands with distinct tags are sent, about one
// in twelve a flush. Every one of them must be accepted.
localparam int unsigned HELD_COMMANDS = 1024;
localparam longint unsigned HELD_ACCEPT_LIMIT = 200000;

task automatic test_port_flushes_in_flight();
  int unsigned roll;
  int unsigned flushes;
  longint unsigned accepted_before;
  longint unsigned start;
  start_up();
  cpl_stall_percent = 100;
  accepted_before = u_front.accepted_count;
  flushes = 0;
  fork
    for (int unsigned tag = 0; tag < HELD_COMMANDS; tag++) begin
      roll = $urandom % 100;
      if (roll < 8) begin
        command(OP_FLUSH, 0, 0, 0, tag);
        flushes++;
      end else if (roll < 40) begin
        command(OP_READ, $urandom % (LOGICAL_PAGES - 8), 1 + $urandom % 8, 0, tag);
      end else if (roll < 75) begin
        command(OP_WRITE, $urandom % (LOGICAL_PAGES - 4), 1 + $urandom % 4, 0, tag);
      end else begin
        command(OP_TRIM, $urandom % (LOGICAL_PAGES - 8), 1 + $urandom % 8, 0, tag);
      end
    end
  join_none

  start = cycle;
  while (u_front.accepted_count - accepted_before < HELD_COMMANDS &&
         cycle - start < HELD_ACCEPT_LIMIT)
    @(posedge clk);
  $display("COVER %0d of %0d commands accepted with the completion port held low, %0d flushes sent",
           u_front.accepted_count - accepted_before, HELD_COMMANDS, flushes);
  if (u_front.accepted_count - accepted_before < HELD_COMMANDS) begin
    fail($sformatf(
         "command port stopped after %0d of %0d commands (%0d flushes sent) with the completion port held low for %0d cycles",
         u_front.accepted_count - accepted_before, HELD_COMMANDS, flushes, HELD_ACCEPT_LIMIT));
    return;
  end
  if (u_front.completed_count != 0) fail("a completion was accepted while the port was held low");

  cpl_stall_percent = 10;
  settle();
  audit(0);
endtask

// FLASH WORK DESCRIPTORS
// Headers and slot beats are collected as they cross the port and checked once a descriptor ends.
localparam longint unsigned SUMMARY_FRAME = SUMMARY_BASE >> 12;
localparam longint unsigned SUMMARY_FRAMES = (SLOTS_PER_SB * 4 + 4095) / 4096;  // S in frames
localparam longint unsigned WB_FRAME_FIRST = WB_BASE >> 12;

bit fw_block_watch;
bit fw_summary_watch;
bit fw_in_program;
fw_hdr_t fw_header;
fw_slot_t fw_slots[$];

longint unsigned block_field_reads;
longint unsigned block_field_programs;
longint unsigned block_field_partial_programs;
longint unsigned block_field_errors;

int stream_of_sb[int unsigned];  // 0 host-hot, 1 host-cold, 2 GC, 3 map, since the last erase
longint unsigned summaries_of_stream[4];
longint unsigned summary_slot_errors;

function automatic void check_block_fields(fw_hdr_t header);
  logic [3:0] taking_part;
  string what;
  what = header.op == FW_READ ? "read" : "erase";
  if (header.op == FW_PROGRAM) what = "program";
  if (header.op == FW_READ) begin
    taking_part = 4'b0001 << header.plane;
    block_field_reads++;
  end else begin
    taking_part = header.plane_mask;
    if (header.op == FW_PROGRAM) begin
      block_field_programs++;
      if (header.plane_mask != 4'((1 << PLANES) - 1)) block_field_partial_programs++;
    end
  end
  for (int p = 0; p < 4; p++) begin
    if (!taking_part[p] && header.block[p] != 0) begin
      block_field_errors++;
      fail($sformatf(
           "flash work: %s of die %0d page %0d (plane %0d, plane mask %b) carries block %0d in the field of plane %0d",
           what, header.die, header.page, header.plane, header.plane_mask, header.block[p], p));
    end
  end
endfunction

// The slots are passed by reference, so that the monitor does not copy them in every cycle
function automatic int program_stream_code(const ref fw_slot_t slots[$]);
  line_t line;
  foreach (slots[i]) begin
    case (slots[i].token.kind)
      TOKEN_DATA: begin
        if (u_flash.in_gc_buffer(slots[i].source)) return 2;
        line = frame_read(slots[i].source);
        return cold_data.exists(line[191:128]) ? 1 : 0;
      end
      TOKEN_MAP: return 3;
      default: ;
    endcase
  end
  return -1;
endfunction

function automatic void check_summary_program(fw_hdr_t header, const ref fw_slot_t slots[$]);
  int unsigned sb;
  int stream;
  bit summary;
  longint unsigned first;
  longint unsigned limit;
  sb = 0;
  for (int p = PLANES - 1; p >= 0; p--) begin
    if (header.plane_mask[p]) sb = u_flash.superblock_of(header.die, p, header.block[p]);
  end
  summary = 0;
  foreach (slots[i]) if (slots[i].token.kind == TOKEN_SUMMARY) summary = 1;
  if (!summary) begin
    stream = program_stream_code(slots);
    if (stream >= 0 && !stream_of_sb.exists(sb)) stream_of_sb[sb] = stream;
    return;
  end

  // A superblock whose stream the port has not shown is held to the whole region
  stream = stream_of_sb.exists(sb) ? stream_of_sb[sb] : -1;
  first = stream >= 0 ? SUMMARY_FRAME + stream * SUMMARY_FRAMES : SUMMARY_FRAME;
  limit = stream >= 0 ? first + SUMMARY_FRAMES : SUMMARY_FRAME + 4 * SUMMARY_FRAMES;
  if (stream >= 0) summaries_of_stream[stream]++;
  foreach (slots[i]) begin
    if (slots[i].token.kind == TOKEN_PAD && slots[i].token.id == 0 &&
        slots[i].token.version == 0) begin
      if (slots[i].source != 0) begin
        summary_slot_errors++;
        fail($sformatf("summary program of superblock %0d: pad slot %0d has source frame %0h",
                       sb, i, slots[i].source));
      end
    end else if (slots[i].token.kind != TOKEN_SUMMARY) begin
      summary_slot_errors++;
      fail($sformatf("summary program of superblock %0d: slot %0d holds token kind %0d", sb, i,
                     slots[i].token.kind));
    end else if (slots[i].source < first || slots[i].source >= limit) begin
      summary_slot_errors++;
      fail($sformatf(
           "summary program of superblock %0d (stream %0d): slot %0d with summary index %0d is sourced from frame %0h, outside the buffer at frames %0h to %0h",
           sb, stream, i, slots[i].token.version, slots[i].source, first, limit - 1));
    end
  end
endfunction

always @(posedge clk) begin
  fw_hdr_t header;
  if (!rst_n) begin
    fw_in_program = 0;
    fw_slots.delete();
  end else if (m_fw_tvalid && m_fw_tready) begin
    if (!fw_in_program) begin
      header = fw_hdr_t'(m_fw_tdata);
      if (fw_block_watch) check_block_fields(header);
      if (header.op == FW_ERASE) begin
        for (int p = 0; p < PLANES; p++) begin
          if (header.plane_mask[p]) begin
            stream_of_sb.delete(u_flash.superblock_of(header.die, p, header.block[p]));
          end
        end
      end
      if (header.op == FW_PROGRAM && !m_fw_tlast) begin
        fw_in_program = 1;
        fw_header = header;
        fw_slots.delete();
      end
    end else begin
      fw_slots.push_back(fw_slot_t'(m_fw_tdata));
      if (m_fw_tlast) begin
        fw_in_program = 0;
        if (fw_summary_watch) check_summary_program(fw_header, fw_slots);
      end
    end
  end
end

// BLOCK FIELDS OUTSIDE THE PLANES TAKING PART
// Host reads of one plane, map loads, and with SPARE_LIMIT 0 the programs of a superblock that
// lost a plane to a program fail
task automatic test_port_block_fields();
  longint unsigned index;
  spare_limit_setting = 0;
  cache_limit_setting = 32'h0001;
  fw_block_watch = 1;
  start_up();

  // READS AND MAP LOADS
  for (longint unsigned page = 0; page < 4; page++) write(page * 4096 + 11, 4);
  settle();
  for (longint unsigned page = 0; page < 4; page++) read(page * 4096 + 11, 4);
  settle();

  // PLANE LEFT OUT AFTER A FAIL
  u_flash.add_fault(0, STREAM_HOT, -1, 2 % DIES, 1, ONE_PLANE, 1);
  index = 0;
  stream_traffic(STREAM_HOT, 20000, index);
  settle();
  check_rules_used();

  $display("COVER block fields of %0d reads and %0d programs, %0d of them with a partial plane mask, %0d map loads",
           block_field_reads, block_field_programs, block_field_partial_programs,
           u_flash.map_reads);
  check_event("map_loads", u_flash.map_reads, 1);
  check_event("partial_mask_programs", block_field_partial_programs, 1);
  audit(0);
endtask

// SUMMARY SLOT SOURCES
// Host-hot superblocks close under sequential writes, and with one map-cache way writes that
// alternate between map pages close map superblocks. Checkpoints start far below the journal
// reserve, so that no miss parks at it with the only way dirty.
task automatic test_port_summary_sources();
  cache_limit_setting = 32'h0001;
  journal_high_setting = 512;
  fw_summary_watch = 1;
  flash_fast = 1;
  start_up();

  fill_sequential(0, 2 * DATA_SLOTS + 64, 16);
  for (longint unsigned i = 0; i < 2 * DATA_SLOTS / UNIT_SLOTS; i++) begin
    while (u_front.in_flight_count() >= 8) @(posedge clk);
    write((i % MAP_PAGES) * 4096 + 100 + i, 1);
    if (summaries_of_stream[3] > 0) break;
  end
  settle();

  $display("COVER summaries checked: host-hot %0d, host-cold %0d, GC %0d, map %0d",
           summaries_of_stream[0], summaries_of_stream[1], summaries_of_stream[2],
           summaries_of_stream[3]);
  check_event("host_summaries", summaries_of_stream[0], 1);
  check_event("map_summaries", summaries_of_stream[3], 1);
  audit(0);
endtask

// FORMAT WITHOUT A RESET
// The watermarks sit just below the pool, so that GC takes victims within the first traffic.
localparam int unsigned REFORMAT_LOW = SUPERBLOCKS - 6 - REBUILD_FLOOR;
localparam int unsigned REFORMAT_CRITICAL = SUPERBLOCKS - 10 - REBUILD_FLOOR;
localparam longint unsigned REFORMAT_SPAN = 700;
localparam int unsigned REFORMAT_QUIET = 4000;

// With checkpoints after every close, up to two checkpoint superblocks are held as well. The span
// fits in one closed superblock, and the low watermark leaves room for it and for every superblock
// that holds no closed data. A higher one can stay out of reach, and GC then moves full victims
// for ever.
localparam longint unsigned IMAGE_LOSS_SPAN = DATA_SLOTS - UNIT_SLOTS;
localparam int unsigned IMAGE_LOSS_LOW = SUPERBLOCKS - 9 - MAP_VICTIM_MIN;
localparam int unsigned IMAGE_LOSS_CRITICAL = IMAGE_LOSS_LOW - 4;

// Waits until no flash, DRAM or completion transfer has happened for the given cycles
task automatic wait_ports_quiet(input int unsigned cycles);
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
      fail("ports still busy 2,000,000 cycles after the traffic ended");
      return;
    end
  end
endtask

// CTRL = 0, every block erased in the flash model, a format, CTRL = 1. The model starts again
// from an empty drive.
task automatic format_in_place();
  logic [31:0] status;
  longint unsigned start;
  apb_write(REG_CTRL, 32'h0);
  u_flash.clear_contents();
  model_reset();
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
  apb_write(REG_CTRL, 32'h1);
  poll_status(3, 100000);
  $display("COVER format without reset took %0d cycles", cycle - start);
endtask

// Reads every LPN of the span, which the model expects to read zero unless written since
task automatic read_span(input longint unsigned span);
  for (longint unsigned lpn = 0; lpn < span; lpn += 64) begin
    while (u_front.in_flight_count() >= 32) @(posedge clk);
    read(lpn, span - lpn < 64 ? span - lpn : 64);
  end
  settle();
endtask

task automatic test_format_without_reset();
  logic [31:0] victims;
  logic [31:0] free;
  gc_settings(REFORMAT_LOW, REFORMAT_CRITICAL);
  start_up();
  random_traffic(1500, 0, REFORMAT_SPAN, 6, 32, 40, 40, 12);
  u_front.wait_quiet();
  apb_read(REG_STAT_GC_VICTIMS, victims);
  apb_read(REG_FREE_COUNT, free);
  $display("COVER before the format: %0d GC victims, %0d free superblocks", victims, free);
  check_event("gc_victims_before_format", victims, 1);
  wait_ports_quiet(REFORMAT_QUIET);

  format_in_place();
  random_traffic(500, 0, REFORMAT_SPAN, 6, 32, 40, 40, 12);
  settle();
  read_span(REFORMAT_SPAN);
  audit(0);
endtask

// A rebuild that meets an unreadable first image slot ends with REBUILD_RESULT bit 3, and the
// drive is then formatted with no reset in between.
task automatic test_format_after_image_loss();
  longint unsigned cut;
  longint unsigned image;
  longint unsigned key;
  logic [31:0] result;
  logic [31:0] victims;
  int unsigned rounds;
  int root;
  power_cut_settings();
  gc_settings(IMAGE_LOSS_LOW, IMAGE_LOSS_CRITICAL);
  ckpt_closes_setting = 1;
  start_up();
  random_traffic(900, 0, IMAGE_LOSS_SPAN, 6, 32, 40, 40, 12);
  flush_and_wait();
  u_front.wait_quiet();

  // More traffic until a root names an image
  rounds = 0;
  while ((latest_root() < 0 || jw_ckpts[latest_root()].image == IMAGE_TOKEN_ID || jw_running) &&
         rounds < 20) begin
    random_traffic(100, 0, IMAGE_LOSS_SPAN, 6, 32, 40, 40, 12);
    flush_and_wait();
    u_front.wait_quiet();
    rounds++;
  end
  $display("COVER %0d checkpoints after %0d extra rounds", jw_ckpts.size(), rounds);
  root = latest_root();
  if (root < 0 || jw_ckpts[root].image == IMAGE_TOKEN_ID) begin
    fail("no root names an image, so no image slot can be made unreadable");
    return;
  end
  image = jw_ckpts[root].image;
  key = u_flash.ppa_key(image);
  if (!u_flash.slot_token.exists(key) || u_flash.slot_token[key].kind != TOKEN_PAD ||
      u_flash.slot_token[key].id != IMAGE_TOKEN_ID ||
      u_flash.slot_token[key].version != jw_image_version(root, 0)) begin
    fail($sformatf("the first image slot at %08h holds no image token", image));
    return;
  end
  u_flash.unc_slot[key] = 1;
  apb_read(REG_STAT_GC_VICTIMS, victims);
  $display("COVER %0d GC victims before the cut", victims);
  check_event("gc_victims_before_cut", victims, 1);

  cut_power(cut);
  jw_on = 0;
  @(negedge clk) rst_n = 1'b1;
  rebuild_start_up(result);
  if (!result[3]) begin
    fail($sformatf("REBUILD_RESULT reads %08h with the first image slot unreadable", result));
    return;
  end

  // The ring and the kept trims of the cut are dropped, because the format forgets them
  u_front.keep_on_reset = 0;
  u_front.front_reset();
  traffic_stop = 0;
  format_in_place();
  random_traffic(400, 0, IMAGE_LOSS_SPAN, 6, 32, 40, 40, 12);
  settle();
  read_span(IMAGE_LOSS_SPAN);
  audit(0);
  apb_read(REG_STAT_GC_VICTIMS, victims);
  $display("COVER %0d GC victims since the rebuild", victims);
endtask
