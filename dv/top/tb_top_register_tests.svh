// STATISTICS AND INTERRUPT REGISTERS
localparam logic [11:0] REG_STAT_SNAPSHOT = 12'h0F0;
localparam logic [11:0] SNAP_OFFSET = 12'h100;
localparam logic [31:0] SNAPSHOT_COPY = 32'h1;
localparam logic [31:0] SNAPSHOT_CLEAR = 32'h2;
localparam logic [31:0] IRQ_REBUILD_DONE = 32'h80;
localparam logic [31:0] IRQ_REBUILD_ERROR = 32'h100;
localparam logic [31:0] IRQ_EVERY_BIT = 32'hFFF;
localparam int unsigned SPARE_NUMBERS = 8191 - SUPERBLOCKS;
localparam logic [30:0] IMAGE_TOKEN_ID = 31'h7FFF_FFFF;

typedef struct {
  logic [11:0] offset;
  string name;
  bit level;  // a level is copied by a snapshot but never cleared
} statistic_t;

statistic_t statistics[$];

function automatic void list_statistics();
  statistics = '{
      '{12'h100, "STAT_COMMANDS", 0},
      '{12'h104, "STAT_PAGE_OPS", 0},
      '{12'h108, "STAT_MAP_HITS", 0},
      '{12'h10C, "STAT_MAP_MISSES", 0},
      '{12'h110, "STAT_WRITEBACKS", 0},
      '{12'h114, "STAT_PROGRAMS", 0},
      '{12'h118, "STAT_FLASH_READS", 0},
      '{12'h11C, "STAT_SLOTS_HOT", 0},
      '{12'h120, "STAT_SLOTS_COLD", 0},
      '{12'h124, "STAT_SLOTS_GC", 0},
      '{12'h128, "STAT_SLOTS_MAP", 0},
      '{12'h12C, "STAT_ERASES", 0},
      '{12'h130, "STAT_GC_VICTIMS", 0},
      '{12'h134, "STAT_MAP_VICTIMS", 0},
      '{12'h138, "STAT_WEAR_SWAPS", 0},
      '{12'h13C, "STAT_RELOCATED", 0},
      '{12'h140, "STAT_LOST_SWAPS", 0},
      '{12'h144, "STAT_MAP_RESERVE_OPENS", 0},
      '{12'h148, "STAT_PROG_FAILS", 0},
      '{12'h14C, "STAT_ERASE_FAILS", 0},
      '{12'h150, "STAT_RETIRED", 0},
      '{12'h154, "STAT_REMAPS", 0},
      '{12'h158, "STAT_MAP_LOST", 0},
      '{12'h160, "STAT_CHECKPOINTS", 0},
      '{12'h164, "STAT_JOURNAL_RECORDS", 0},
      '{12'h168, "JOURNAL_FILL", 1},
      '{12'h16C, "STAT_READ_COMMANDS", 0},
      '{12'h170, "STAT_WRITE_COMMANDS", 0},
      '{12'h174, "STAT_TRIM_COMMANDS", 0},
      '{12'h178, "STAT_FLUSH_COMMANDS", 0},
      '{12'h17C, "STAT_READ_PAGES", 0},
      '{12'h180, "STAT_WRITE_PAGES", 0},
      '{12'h184, "STAT_TRIM_PAGES", 0},
      '{12'h188, "STAT_COALESCED", 0},
      '{12'h18C, "STAT_UNC_READS", 0},
      '{12'h190, "STAT_MAP_UNC_FILLS", 0},
      '{12'h194, "SPARES_LEFT", 1}
  };
endfunction

// PORT COUNTS
// What the statistics count, taken at the ports of the block. Program slots are counted in the
// planes of the mask only, and a GC copy or a moved map page counts as done once the status of
// its plane comes back without a fail.
typedef enum int {
  OPENED_DATA,
  OPENED_MAP,
  OPENED_IMAGE
} opened_e;

typedef struct {
  int unsigned gc_slots[4];
  int unsigned moved_maps[4];
} program_note_t;

typedef struct {
  longint unsigned commands;
  longint unsigned failed_commands;
  longint unsigned commands_by_opcode[4];
  longint unsigned pages_by_opcode[3];
  longint unsigned programs;
  longint unsigned flash_reads;
  longint unsigned map_loads;
  longint unsigned slots_hot;
  longint unsigned slots_cold;
  longint unsigned slots_gc;
  longint unsigned slots_map;
  longint unsigned die_erases;
  longint unsigned map_victims;
  longint unsigned image_victims;
  longint unsigned map_opens;
  longint unsigned gc_slots_done;
  longint unsigned moved_maps_done;
  longint unsigned writebacks;
  longint unsigned program_fails;
  longint unsigned erase_fails;
  longint unsigned unc_pages;
  longint unsigned gc_unc_reads;
  longint unsigned map_unc_fills;
  longint unsigned map_lost;
  longint unsigned retired;
  longint unsigned remaps;
  longint unsigned checkpoints;
  longint unsigned journal_records;
} bench_counts_t;

bench_counts_t port_counts;
bench_counts_t no_counts;  // never written, so every field reads 0
program_note_t no_note;
program_note_t program_notes[int unsigned];  // op id -> copies waiting for their status
opened_e opened_as[int unsigned];  // superblock -> kind of its first program since its erase
// A failed plane of a write-back is programmed again with the same page and stamp, which is no
// new write-back. A repeated pair alone proves nothing, because two write-backs can carry the
// same stamp.
int unsigned replays_owed[string];  // map page and stamp -> failed copies still to be programmed
int unsigned writeback_planes[int unsigned][$];  // op id -> plane of each write-back copy
string writeback_keys[int unsigned][$];  // op id -> map page and stamp of each write-back copy
fw_hdr_t port_header;
int unsigned port_beat;
bit port_in_program;

function automatic void clear_port_counts();
  port_counts = no_counts;
  program_notes.delete();
  opened_as.delete();
  replays_owed.delete();
  writeback_planes.delete();
  writeback_keys.delete();
  port_in_program = 0;
endfunction

function automatic void count_program_beat(fw_slot_t beat, int unsigned plane, int unsigned slot);
  int unsigned sb;
  line_t line;
  string key;
  sb = u_flash.superblock_of(port_header.die, plane, port_header.block[plane]);
  if (!opened_as.exists(sb)) begin
    if (beat.token.kind == TOKEN_MAP) begin
      opened_as[sb] = OPENED_MAP;
      port_counts.map_opens++;
    end else if (beat.token.kind == TOKEN_PAD && beat.token.id == IMAGE_TOKEN_ID) begin
      opened_as[sb] = OPENED_IMAGE;
    end else begin
      opened_as[sb] = OPENED_DATA;
    end
  end
  case (beat.token.kind)
    TOKEN_DATA: begin
      if (u_flash.in_gc_buffer(beat.source)) begin
        port_counts.slots_gc++;
        program_notes[port_header.op_id].gc_slots[plane]++;
      end else begin
        line = frame_read(beat.source);
        if (cold_data.exists(line[191:128])) port_counts.slots_cold++;
        else port_counts.slots_hot++;
      end
    end
    TOKEN_MAP: begin
      port_counts.slots_map++;
      if (slot == 0 && u_flash.in_gc_buffer(beat.source)) begin
        program_notes[port_header.op_id].moved_maps[plane]++;
      end else if (slot == 0) begin
        key = $sformatf("%0d/%0d", beat.token.id, beat.token.version);
        if (replays_owed.exists(key)) begin
          replays_owed[key]--;
          if (replays_owed[key] == 0) replays_owed.delete(key);
        end else begin
          port_counts.writebacks++;
        end
        writeback_planes[port_header.op_id].push_back(plane);
        writeback_keys[port_header.op_id].push_back(key);
      end
    end
    default: ;
  endcase
endfunction

function automatic void count_erase(fw_hdr_t header);
  int unsigned sb;
  port_counts.die_erases++;
  for (int p = 0; p < PLANES; p++) begin
    if (!header.plane_mask[p]) continue;
    sb = u_flash.superblock_of(header.die, p, header.block[p]);
    if (!opened_as.exists(sb)) continue;
    if (opened_as[sb] == OPENED_MAP) port_counts.map_victims++;
    if (opened_as[sb] == OPENED_IMAGE) port_counts.image_victims++;
    opened_as.delete(sb);
  end
endfunction

function automatic void count_status(fs_desc_t status);
  if (status.status == FS_PROGRAM_FAIL) port_counts.program_fails++;
  if (status.status == FS_ERASE_FAIL) port_counts.erase_fails++;

  // Failed write-back copies
  if (writeback_keys.exists(status.op_id)) begin
    foreach (writeback_keys[status.op_id][index]) begin
      if (status.status == FS_PROGRAM_FAIL &&
          status.fail_mask[writeback_planes[status.op_id][index]]) begin
        replays_owed[writeback_keys[status.op_id][index]]++;
      end
    end
    writeback_planes.delete(status.op_id);
    writeback_keys.delete(status.op_id);
  end

  if (!program_notes.exists(status.op_id)) return;
  for (int p = 0; p < 4; p++) begin
    if (status.status == FS_PROGRAM_FAIL && status.fail_mask[p]) continue;
    port_counts.gc_slots_done += program_notes[status.op_id].gc_slots[p];
    port_counts.moved_maps_done += program_notes[status.op_id].moved_maps[p];
  end
  program_notes.delete(status.op_id);
endfunction

always @(posedge clk or negedge rst_n) begin
  fw_slot_t beat;
  if (!rst_n) begin
    port_in_program = 0;
    program_notes.delete();
    replays_owed.delete();
    writeback_planes.delete();
    writeback_keys.delete();
  end else begin
    if (m_fw_tvalid && m_fw_tready) begin
      if (!port_in_program) begin
        port_header = m_fw_tdata;
        case (port_header.op)
          FW_PROGRAM: begin
            port_counts.programs++;
            port_in_program = 1;
            port_beat = 0;
            program_notes[port_header.op_id] = no_note;
            writeback_planes.delete(port_header.op_id);
            writeback_keys.delete(port_header.op_id);
          end
          FW_READ: begin
            port_counts.flash_reads++;
            if (port_header.whole_page && !u_flash.in_gc_buffer(port_header.dest)) begin
              port_counts.map_loads++;
            end
          end
          default: count_erase(port_header);
        endcase
      end else begin
        beat = m_fw_tdata;
        if (port_header.plane_mask[port_beat/4]) count_program_beat(beat, port_beat / 4, port_beat % 4);
        port_beat++;
        if (m_fw_tlast) port_in_program = 0;
      end
    end
    if (s_fs_tvalid && s_fs_tready) count_status(fs_desc_t'(s_fs_tdata));
  end
end

// Spares the flash model handed out to a failed block with a spare left
function automatic longint unsigned owed_spares();
  longint unsigned owed;
  longint unsigned bad_key;
  owed = 0;
  foreach (u_flash.fault_log[i]) begin
    bad_key = u_flash.block_key(u_flash.fault_log[i].die, u_flash.fault_log[i].plane,
                                u_flash.fault_log[i].block);
    if (u_flash.bad_block_fault.exists(bad_key) && u_flash.bad_block_fault[bad_key] == i &&
        u_flash.fault_log[i].spare_expected)
      owed++;
  end
  return owed;
endfunction

// The port counts joined with the counts of the front end, the flash model and the journal monitor
function automatic bench_counts_t bench_counts();
  bench_counts_t counts;
  counts = port_counts;
  counts.commands = u_front.accepted_count;
  counts.failed_commands = u_front.failed_commands;
  counts.commands_by_opcode = u_front.commands_by_opcode;
  counts.pages_by_opcode = u_front.pages_by_opcode;
  counts.unc_pages = u_front.pages_read_unc;
  counts.gc_unc_reads = u_flash.gc_unc_events;
  counts.map_unc_fills = u_flash.map_unc_events + u_flash.lost_page_loads;
  counts.map_lost = u_flash.gc_map_unc_events;
  counts.retired = u_flash.retired_sb.num();
  counts.remaps = owed_spares();
  counts.checkpoints = jw_acked_checkpoints;
  counts.journal_records = jw_acked_records;
  return counts;
endfunction

function automatic bench_counts_t counts_since(bench_counts_t now, bench_counts_t earlier);
  bench_counts_t delta;
  delta = now;
  delta.commands -= earlier.commands;
  delta.failed_commands -= earlier.failed_commands;
  foreach (delta.commands_by_opcode[i]) delta.commands_by_opcode[i] -= earlier.commands_by_opcode[i];
  foreach (delta.pages_by_opcode[i]) delta.pages_by_opcode[i] -= earlier.pages_by_opcode[i];
  delta.programs -= earlier.programs;
  delta.flash_reads -= earlier.flash_reads;
  delta.map_loads -= earlier.map_loads;
  delta.slots_hot -= earlier.slots_hot;
  delta.slots_cold -= earlier.slots_cold;
  delta.slots_gc -= earlier.slots_gc;
  delta.slots_map -= earlier.slots_map;
  delta.die_erases -= earlier.die_erases;
  delta.map_victims -= earlier.map_victims;
  delta.image_victims -= earlier.image_victims;
  delta.map_opens -= earlier.map_opens;
  delta.gc_slots_done -= earlier.gc_slots_done;
  delta.moved_maps_done -= earlier.moved_maps_done;
  delta.writebacks -= earlier.writebacks;
  delta.program_fails -= earlier.program_fails;
  delta.erase_fails -= earlier.erase_fails;
  delta.unc_pages -= earlier.unc_pages;
  delta.gc_unc_reads -= earlier.gc_unc_reads;
  delta.map_unc_fills -= earlier.map_unc_fills;
  delta.map_lost -= earlier.map_lost;
  delta.retired -= earlier.retired;
  delta.remaps -= earlier.remaps;
  delta.checkpoints -= earlier.checkpoints;
  delta.journal_records -= earlier.journal_records;
  return delta;
endfunction

// REGISTER READS
logic [31:0] stat_values[int unsigned];

task automatic read_statistics(input logic [11:0] base);
  logic [31:0] value;
  stat_values.delete();
  foreach (statistics[i]) begin
    apb_read(statistics[i].offset + base, value);
    stat_values[statistics[i].offset] = value;
  end
endtask

task automatic take_snapshot(input logic [31:0] bits);
  apb_write(REG_STAT_SNAPSHOT, bits);
  read_statistics(SNAP_OFFSET);
endtask

// EXPECTED VALUES
// Exact where the bench sees every event. The rest are held to the bounds the register map
// implies, each with its reason below.
int unsigned stat_failures;

function automatic void stat_expect(string when, logic [11:0] offset, longint unsigned expected);
  if (stat_values[offset] != 32'(expected)) begin
    stat_failures++;
    fail($sformatf("%s: %s reads %0d, the bench counted %0d", when, statistic_name(offset),
                   stat_values[offset], expected));
  end
endfunction

function automatic void stat_bound(string when, bit holds, string rule);
  if (!holds) begin
    stat_failures++;
    fail($sformatf("%s: %s", when, rule));
  end
endfunction

function automatic string statistic_name(logic [11:0] offset);
  foreach (statistics[i]) if (statistics[i].offset == offset) return statistics[i].name;
  return "unknown";
endfunction

function automatic longint unsigned stat(logic [11:0] offset);
  return longint'(stat_values[offset]);
endfunction

function automatic void check_statistics(string when, bench_counts_t counts,
                                         bit with_levels);
  longint unsigned page_ops;
  longint unsigned victims;
  longint unsigned lookups;
  int unsigned lowest;
  int unsigned highest;
  int unsigned most_used;
  longint unsigned spares_left;
  page_ops = counts.pages_by_opcode[0] + counts.pages_by_opcode[1] + counts.pages_by_opcode[2];
  victims = counts.die_erases / DIES;

  // COMMANDS AND PAGES
  stat_expect(when, 12'h100, counts.commands);
  stat_expect(when, 12'h104, page_ops);
  stat_expect(when, 12'h16C, counts.commands_by_opcode[OP_READ]);
  stat_expect(when, 12'h170, counts.commands_by_opcode[OP_WRITE]);
  stat_expect(when, 12'h174, counts.commands_by_opcode[OP_TRIM]);
  stat_expect(when, 12'h178, counts.commands_by_opcode[OP_FLUSH]);
  stat_expect(when, 12'h17C, counts.pages_by_opcode[OP_READ]);
  stat_expect(when, 12'h180, counts.pages_by_opcode[OP_WRITE]);
  stat_expect(when, 12'h184, counts.pages_by_opcode[OP_TRIM]);

  // MAP CACHE
  // Every page operation takes at least one tag lookup. The swap of mm_alloc after each program
  // of a host data slot adds at most one, and GC at most a lookup and a swap per slot of each
  // victim. A coalesced miss is a miss, and a map load from flash follows only a miss that did not
  // coalesce, so the loads seen at the flash port bound the misses from below.
  lookups = stat(12'h108) + stat(12'h10C);
  stat_bound(when, lookups >= page_ops,
             $sformatf("%0d hits and misses for %0d page operations", lookups, page_ops));
  stat_bound(when, lookups <= page_ops + counts.slots_hot + counts.slots_cold +
             2 * victims * SLOTS_PER_SB,
             $sformatf("%0d hits and misses, above %0d page operations, %0d host slots programmed and two per slot of %0d victims",
                       lookups, page_ops, counts.slots_hot + counts.slots_cold, victims));
  stat_bound(when, stat(12'h188) <= stat(12'h10C),
             $sformatf("%0d coalesced misses of %0d misses", stat(12'h188), stat(12'h10C)));
  stat_bound(when, counts.map_loads + stat(12'h188) <= stat(12'h10C),
             $sformatf("%0d map loads at the flash port and %0d coalesced misses, but %0d misses",
                       counts.map_loads, stat(12'h188), stat(12'h10C)));
  stat_expect(when, 12'h110, counts.writebacks);

  // FLASH
  stat_expect(when, 12'h114, counts.programs);
  stat_expect(when, 12'h118, counts.flash_reads);
  stat_expect(when, 12'h11C, counts.slots_hot);
  stat_expect(when, 12'h120, counts.slots_cold);
  stat_expect(when, 12'h124, counts.slots_gc);
  stat_expect(when, 12'h128, counts.slots_map);
  stat_bound(when, counts.die_erases % DIES == 0,
             $sformatf("%0d die erases, not a whole number of superblocks", counts.die_erases));
  stat_expect(when, 12'h12C, victims);

  // GARBAGE COLLECTION
  // Every erase is that of a victim, released checkpoint superblocks included, since mm_gc takes
  // them on its data lane like an empty victim.
  stat_expect(when, 12'h130, victims);
  stat_expect(when, 12'h134, counts.map_victims);
  // A wear-leveling victim needs an erase-count gap above WEAR_THRESHOLD, so none is taken while
  // the flash model never saw such a gap, and otherwise they are a part of the data victims.
  u_flash.erase_spread(lowest, highest);
  if (highest - lowest <= (wear_threshold_setting >= 0 ? wear_threshold_setting : 64)) begin
    stat_expect(when, 12'h138, 0);
  end else begin
    stat_bound(when, stat(12'h138) <= victims - counts.map_victims - counts.image_victims,
               $sformatf("%0d wear swaps of %0d data victims", stat(12'h138),
                         victims - counts.map_victims - counts.image_victims));
  end
  // Each GC copy and moved map page programmed without a fail ends in one relocation swap, which
  // either wins or loses.
  stat_bound(when, stat(12'h13C) + stat(12'h140) == counts.gc_slots_done + counts.moved_maps_done,
             $sformatf("%0d relocated and %0d lost swaps, but %0d GC copies and %0d moved map pages programmed",
                       stat(12'h13C), stat(12'h140), counts.gc_slots_done, counts.moved_maps_done));
  // Each opening of the map reserve opens a superblock for the map stream
  stat_bound(when, stat(12'h144) <= counts.map_opens,
             $sformatf("%0d map reserve opens, but the map stream opened %0d superblocks",
                       stat(12'h144), counts.map_opens));

  // FAILURES
  stat_expect(when, 12'h148, counts.program_fails);
  stat_expect(when, 12'h14C, counts.erase_fails);
  stat_expect(when, 12'h150, counts.retired);
  stat_expect(when, 12'h154, counts.remaps);
  stat_expect(when, 12'h158, counts.map_lost);

  // JOURNAL
  stat_expect(when, 12'h160, counts.checkpoints);
  stat_expect(when, 12'h164, counts.journal_records);

  // UNCORRECTABLE READS
  // A GC read that fails adds one only when its swap to the uncorrectable value wins, which the
  // bench cannot see.
  stat_bound(when, stat(12'h18C) >= counts.unc_pages &&
             stat(12'h18C) <= counts.unc_pages + counts.gc_unc_reads,
             $sformatf("%0d uncorrectable reads, the front end saw %0d pages and the flash %0d failed GC reads",
                       stat(12'h18C), counts.unc_pages, counts.gc_unc_reads));
  stat_expect(when, 12'h190, counts.map_unc_fills);

  // LEVELS
  if (with_levels) begin
    stat_expect(when, 12'h168, jw_fill());
    most_used = 0;
    foreach (u_flash.spares_used[plane]) begin
      if (u_flash.spares_used[plane] > most_used) most_used = u_flash.spares_used[plane];
    end
    spares_left = spare_limit_setting >= 0 && spare_limit_setting < SPARE_NUMBERS ?
        spare_limit_setting : SPARE_NUMBERS;
    spares_left = spares_left > most_used ? spares_left - most_used : 0;
    stat_expect(when, 12'h194, spares_left);
  end
endfunction

function automatic void show_statistics(string when);
  string line;
  line = "";
  foreach (statistics[i]) begin
    line = {line, $sformatf(" %s %0d", statistics[i].name, stat_values[statistics[i].offset])};
  end
  $display("STATISTICS %s:%s", when, line);
endfunction

// TRAFFIC OVER EVERY MAP PAGE
// Each map page gets the same window of LPNs, so a small map cache misses often
localparam longint unsigned STAT_WINDOW = DATA_SLOTS * 12 / MAP_PAGES;

function automatic longint unsigned window_lpn(longint unsigned index);
  return (index % MAP_PAGES) * 4096 + (index / MAP_PAGES) % STAT_WINDOW;
endfunction

task automatic register_traffic(input longint unsigned commands, input int unsigned in_flight);
  int unsigned roll;
  int unsigned length;
  longint unsigned lpn;
  traffic_running = 1;
  for (longint unsigned i = 0; i < commands && !traffic_stop; i++) begin
    while (u_front.in_flight_count() >= in_flight && !traffic_stop) @(posedge clk);
    if (traffic_stop) break;
    roll = $urandom % 100;
    lpn = window_lpn({$urandom, $urandom} % (MAP_PAGES * STAT_WINDOW));
    length = 1 + $urandom % 8;
    if (roll < 30) begin
      read(lpn, length);
    end else if (roll < 75) begin
      write(lpn, length, chance(10));
    end else if (roll < 78) begin
      write(lpn, cold_pages_setting);
    end else if (roll < 90) begin
      trim(lpn, length);
    end else if (roll < 94) begin
      flush();
    end else if (roll < 96) begin
      command(4'd4 + 4'($urandom % 12), lpn, length);
    end else if (roll < 98) begin
      command(OP_WRITE, lpn, 0);
    end else begin
      command(OP_READ, LOGICAL_PAGES - 2, 3 + $urandom % 4);
    end
  end
  traffic_running = 0;
endtask

// Host reads of a few LPNs in flash fail once each
task automatic fail_host_reads(input int unsigned count);
  longint unsigned lpn;
  for (int unsigned i = 0; i < count; i++) begin
    lpn = window_lpn($urandom % (MAP_PAGES * STAT_WINDOW));
    u_flash.unc_lpn[lpn] = 1;
    read(lpn, 1);
  end
  settle();
endtask

// SNAPSHOTS UNDER TRAFFIC
// Copies with a clear while events arrive, added up against the bench counts of the whole run
longint unsigned snapshot_sums[int unsigned];
int unsigned snapshots_taken;
bit snapshot_watch;

task automatic watch_snapshots(input int unsigned period);
  snapshots_taken = 0;
  while (snapshot_watch) begin
    repeat (period) @(posedge clk);
    if (!snapshot_watch) break;
    take_snapshot(SNAPSHOT_COPY | SNAPSHOT_CLEAR);
    snapshots_taken++;
    foreach (statistics[i]) begin
      if (statistics[i].level) continue;
      snapshot_sums[statistics[i].offset] += stat_values[statistics[i].offset];
    end
  end
endtask

// TESTS
// A mixed run with GC, program and erase fails, uncorrectable host reads and a lost map load.
// Phase 1 is compared through a snapshot, and phase 2 through snapshots with a clear taken under
// traffic, which must add up to the counts of the phase.
task automatic test_register_statistics();
  bench_counts_t at_clear;
  bench_counts_t phase;
  logic [31:0] value;
  list_statistics();
  gc_settings(RAISED_LOW, RAISED_CRITICAL);
  cache_limit_setting = 32'h0002;
  dirty_ways_setting = 0;
  spare_limit_setting = 2;
  ckpt_closes_setting = 4;
  flash_fast = 1;
  journal_start();
  clear_port_counts();
  start_up();

  // SNAPSHOT REGISTER AFTER RESET
  apb_read(REG_STAT_SNAPSHOT, value);
  if (value != 0) fail($sformatf("STAT_SNAPSHOT reads %08h", value));
  read_statistics(SNAP_OFFSET);
  foreach (statistics[i]) begin
    if (stat_values[statistics[i].offset] != 0) begin
      fail($sformatf("SNAP of %s reads %0d before any snapshot", statistics[i].name,
                     stat_values[statistics[i].offset]));
    end
  end

  // PHASE 1
  for (longint unsigned index = 0; index < MAP_PAGES * STAT_WINDOW; index += 8) begin
    while (u_front.in_flight_count() >= 32) @(posedge clk);
    write(window_lpn(index), 1);
  end
  settle();
  u_flash.add_fault(0, STREAM_ANY_CODE, -1, -1, -1, 4'b0000, 6, 15, PAGES_PER_BLOCK / 2);
  u_flash.add_fault(1, STREAM_ANY_CODE, -1, -1, -1, 4'b0000, 2, 60);

  // With +event_stop the traffic ends once every fault has been injected and a superblock retired
  for (int unsigned part = 0; part < 12; part++) begin
    register_traffic(250, 48);
    if (event_stop() && u_flash.fault_rules.size() == 0 && u_flash.retired_sb.num() > 0) break;
  end
  settle();
  fail_host_reads(4);
  u_flash.unc_map_page[3] = 1;
  read(3 * 4096, 2);
  settle();
  register_traffic(1500, 48);
  settle();
  journal_quiet();
  if (u_flash.map_unc_events == 0) fail("the map load meant to fail never came");

  take_snapshot(SNAPSHOT_COPY);
  show_statistics("phase 1 snapshot");
  check_statistics("phase 1 snapshot", bench_counts(), 1);

  // Live counters agree with the copies on a quiet drive, and a write of neither bit does nothing
  apb_write(REG_STAT_SNAPSHOT, 32'h0);
  read_statistics(12'h000);
  check_statistics("phase 1 live", bench_counts(), 1);

  // CLEAR WITH A COPY
  at_clear = bench_counts();
  take_snapshot(SNAPSHOT_COPY | SNAPSHOT_CLEAR);
  check_statistics("snapshot with clear", at_clear, 1);
  read_statistics(12'h000);
  check_statistics("counters after the clear", counts_since(bench_counts(), at_clear), 1);

  // PHASE 2
  snapshot_sums.delete();
  foreach (statistics[i]) snapshot_sums[statistics[i].offset] = 0;
  snapshot_watch = 1;
  fork
    watch_snapshots(3000);
  join_none

  // With +event_stop the traffic ends after eight snapshots and a GC erase in the phase
  for (int unsigned part = 0; part < 12; part++) begin
    register_traffic(100, 48);
    if (event_stop() && snapshots_taken >= 8 && port_counts.die_erases > at_clear.die_erases) break;
  end
  fail_host_reads(2);
  snapshot_watch = 0;
  settle();
  journal_quiet();
  wait fork;
  take_snapshot(SNAPSHOT_COPY | SNAPSHOT_CLEAR);
  foreach (statistics[i]) begin
    if (statistics[i].level) continue;
    stat_values[statistics[i].offset] += 32'(snapshot_sums[statistics[i].offset]);
  end
  phase = counts_since(bench_counts(), at_clear);
  show_statistics("phase 2 sum of snapshots");
  check_statistics($sformatf("phase 2 sum of %0d snapshots", snapshots_taken + 1), phase, 1);
  check_event("snapshots_under_traffic", snapshots_taken, 4);

  // CLEAR BY A WRITE
  apb_write(12'h100, 32'h1234_5678);
  apb_write(12'h18C, 32'hFFFF_FFFF);
  apb_read(12'h100, value);
  if (value != 0) fail($sformatf("STAT_COMMANDS reads %0d after a write", value));
  apb_read(12'h18C, value);
  if (value != 0) fail($sformatf("STAT_UNC_READS reads %0d after a write", value));

  // UNCORRECTABLE LPN
  write(4242, 1);
  settle();
  u_flash.unc_lpn[4242] = 1;
  read(4242, 1);
  settle();
  apb_read(REG_UNC_LPN, value);
  if (value != 4242) fail($sformatf("UNC_LPN reads %0d after the failed read of LPN 4242", value));

  $display("COVER statistics: %0d program fails, %0d erase fails, %0d map victims, %0d checkpoint superblocks erased, %0d failed host pages, %0d snapshots under traffic, %0d mismatches",
           port_counts.program_fails, port_counts.erase_fails, port_counts.map_victims,
           port_counts.image_victims, u_front.pages_read_unc, snapshots_taken, stat_failures);
  check_event("program_fails", port_counts.program_fails, 1);
  check_event("erase_fails", port_counts.erase_fails, 1);
  check_event("retired_superblocks", u_flash.retired_sb.num(), 1);
  if (port_counts.die_erases == 0) fail("no GC erase in the run");
  u_flash.unc_lpn.delete();
  audit(0);
endtask

// INTERRUPT OUTPUT
// The bench keeps its own copy of IRQ_ENABLE, and with every source masked irq must stay low
logic [31:0] irq_enable_copy;
longint unsigned irq_enable_written;
bit irq_masked_watch;
int unsigned irq_masked_cycles;

always @(posedge clk) begin
  if (rst_n && irq_masked_watch && irq_enable_copy == 0 && cycle > irq_enable_written + 2) begin
    irq_masked_cycles++;
    if (irq) fail("irq is high with every interrupt source masked");
  end
end

task automatic set_irq_enable(input logic [31:0] value);
  apb_write(REG_IRQ_ENABLE, value);
  irq_enable_copy = value;
  irq_enable_written = cycle;
endtask

// The enable takes effect at the edge that ends the write and irq one edge later, and a process
// woken by an edge still sees the values from before it, so the check waits three edges
task automatic expect_irq(input bit level, input string what);
  repeat (3) @(posedge clk);
  if (irq != level) fail($sformatf("irq is %0d %s", irq, what));
endtask

// Status bit, pin and clear of one source whose bit is set on a quiet drive
task automatic check_irq_bit(input int unsigned index, input string name);
  logic [31:0] status;
  logic [31:0] after;
  logic [31:0] bit_mask;
  bit_mask = 32'h1 << index;
  apb_read(REG_IRQ_STATUS, status);
  if (!status[index]) begin
    fail($sformatf("IRQ_STATUS bit %0d (%s) is clear after its event", index, name));
    return;
  end
  set_irq_enable(bit_mask);
  expect_irq(1, $sformatf("with only %s enabled and set", name));
  set_irq_enable(IRQ_EVERY_BIT & ~bit_mask);
  expect_irq((status & ~bit_mask & IRQ_EVERY_BIT) != 0,
             $sformatf("with every source but %s enabled, IRQ_STATUS %03h", name, status));
  set_irq_enable('0);
  expect_irq(0, "with IRQ_ENABLE 0");

  // CLEAR
  apb_write(REG_IRQ_STATUS, bit_mask);
  apb_read(REG_IRQ_STATUS, after);
  if (after[index]) fail($sformatf("%s stays set after a write of 1", name));
  if ((after & ~bit_mask) != (status & ~bit_mask)) begin
    fail($sformatf("clearing %s turned IRQ_STATUS from %03h to %03h", name, status, after));
  end
  set_irq_enable(bit_mask);
  expect_irq(0, $sformatf("with %s enabled after its clear", name));
  set_irq_enable('0);
  $display("COVER interrupt %0d (%s) raised masked, driven when enabled and cleared", index, name);
endtask

// Raises the sources in order with every one masked, then checks them one by one
task automatic test_register_interrupts();
  logic [31:0] status;
  logic [31:0] result;
  longint unsigned cut;
  longint unsigned mark;
  int unsigned rounds;
  longint unsigned image_key;
  gc_settings(RAISED_LOW, RAISED_CRITICAL);
  cache_limit_setting = 32'h0002;
  dirty_ways_setting = 0;
  spare_limit_setting = 0;
  ckpt_closes_setting = 1;
  journal_size_setting = JOURNAL_BYTES;
  flash_fast = 1;
  journal_start();
  start_up();
  set_irq_enable('0);
  apb_write(REG_IRQ_STATUS, IRQ_EVERY_BIT);
  irq_masked_watch = 1;

  // POOL EMPTY
  // Sequential rewrites leave every victim empty, so GC erases as fast as the host fills and the
  // pool never reaches FREE_CRITICAL. Random rewrites leave live data in the victims, and GC
  // falls behind until a host take is refused.
  fill_sequential(0, DATA_SLOTS * 12, 16);
  fork
    random_traffic(1000000, 0, DATA_SLOTS * 12, 8, 64, 0, 100, 0);
  join_none
  mark = cycle;
  do begin
    repeat (500) @(posedge clk);
    apb_read(REG_IRQ_STATUS, status);
  end while (!status[0] && cycle - mark < 2000000);
  traffic_stop = 1;
  while (traffic_running) @(posedge clk);
  traffic_stop = 0;
  settle();
  $display("COVER pool empty after %0d cycles of random rewrites, %0d GC copies", cycle - mark,
           u_flash.gc_reads);

  // UNCORRECTABLE HOST READ
  mark = u_front.pages_read_unc;
  write(777, 1);
  settle();
  u_flash.unc_lpn[777] = 1;
  read(777, 1);
  settle();
  if (u_front.pages_read_unc == mark) fail("the host read meant to fail read its data");

  // UNCORRECTABLE MAP LOAD
  // Two cache ways, so reads of three other map pages push map page 5 out
  mark = u_flash.map_unc_events;
  write(5 * 4096 + 1, 1);
  settle();
  u_flash.unc_map_page[5] = 1;
  rounds = 0;
  while (u_flash.map_unc_events == mark && rounds < 4) begin
    for (int unsigned page = 0; page < 3; page++) read(page * 4096 + 9, 1);
    settle();
    read(5 * 4096 + 1, 1);
    settle();
    rounds++;
  end
  if (u_flash.map_unc_events == mark) fail("the map load meant to fail never came");

  // PROGRAM FAIL WITHOUT A SPARE
  // SPARE_LIMIT is 0, so the failed plane finds no spare and the spares bit rises too
  u_flash.add_fault(0, STREAM_ANY_CODE, -1, -1, -1, ONE_PLANE, 1, 1000, PAGES_PER_BLOCK / 2);
  rounds = 0;
  while (u_flash.fault_rules.size() != 0 && rounds < 20) begin
    fill_sequential(DATA_SLOTS * 12, 256, 8);
    rounds++;
  end
  settle();

  // ERASE FAIL
  u_flash.add_fault(1, STREAM_ANY_CODE, -1, -1, -1, ONE_PLANE, 1);
  rounds = 0;
  while (u_flash.fault_rules.size() != 0 && rounds < 20) begin
    fill_sequential(0, DATA_SLOTS * 12, 16);
    rounds++;
  end
  settle();
  check_rules_used();

  // EACH SOURCE ALONE
  apb_read(REG_IRQ_STATUS, status);
  $display("COVER IRQ_STATUS %03h with every source masked, irq sampled low in %0d cycles", status,
           irq_masked_cycles);
  if (status & (IRQ_REBUILD_DONE | IRQ_REBUILD_ERROR)) fail("a rebuild bit is set with no rebuild");
  check_irq_bit(0, "POOL_EMPTY");
  check_irq_bit(1, "READ_UNC");
  check_irq_bit(2, "MAP_UNC");
  check_irq_bit(3, "PROGRAM_FAIL");
  check_irq_bit(4, "ERASE_FAIL");
  check_irq_bit(5, "SPARES_OUT");
  // The superblock marked by the program fail is retired at the erase that GC gives it
  if (u_flash.retired_sb.num() == 0) fail("no superblock was retired, so RETIRED is not raised");
  check_irq_bit(9, "RETIRED");

  // RAISED WHILE ENABLED
  irq_masked_watch = 0;
  apb_write(REG_IRQ_STATUS, IRQ_EVERY_BIT);
  set_irq_enable(IRQ_READ_UNC);
  expect_irq(0, "with READ_UNC enabled before its event");
  u_flash.unc_lpn[777] = 1;
  read(777, 1);
  mark = cycle;
  while (!irq && cycle - mark < 100000) @(posedge clk);
  if (!irq) fail("irq did not rise for an uncorrectable read with READ_UNC enabled");
  settle();
  apb_write(REG_IRQ_STATUS, IRQ_READ_UNC);
  expect_irq(0, "after the clear of READ_UNC");
  set_irq_enable('0);
  irq_masked_watch = 1;
  audit(0);

  // REBUILD WITH A BAD IMAGE SLOT
  // Traffic until the newest root names an image, then slot 0 of that image gets a wrong version
  // in its token before the cut. The rebuild takes the slot as lost and writes its entries with
  // the lost-page marker.
  traffic_stop = 0;
  rounds = 0;
  while ((latest_root() < 0 || jw_ckpts[latest_root()].image == IMAGE_TOKEN_ID || jw_running) &&
         rounds < 20) begin
    fill_sequential(0, DATA_SLOTS * 4, 16);
    settle();
    journal_quiet();
    rounds++;
  end
  if (latest_root() < 0 || jw_ckpts[latest_root()].image == IMAGE_TOKEN_ID) begin
    fail("no root names an image, so the bad image slot is not covered");
  end
  image_key = u_flash.ppa_key(jw_ckpts[latest_root()].image);
  if (!u_flash.slot_token.exists(image_key) || u_flash.slot_token[image_key].kind != TOKEN_PAD ||
      u_flash.slot_token[image_key].id != IMAGE_TOKEN_ID ||
      u_flash.slot_token[image_key].version != jw_image_version(latest_root(), 0))
  begin
    fail($sformatf("the newest root names %08h, which holds no slot 0 of an image",
                   jw_ckpts[latest_root()].image));
  end
  u_flash.slot_token[image_key].version = u_flash.slot_token[image_key].version + 1;
  cut_power(cut);
  jw_on = 0;
  irq_masked_watch = 0;
  @(negedge clk) rst_n = 1'b1;
  apb_read(REG_IRQ_STATUS, status);
  if (status != 0) fail($sformatf("IRQ_STATUS reads %03h after reset", status));
  apb_read(REG_IRQ_ENABLE, status);
  if (status != 0) fail($sformatf("IRQ_ENABLE reads %03h after reset", status));
  rebuild_start_up(result);
  set_irq_enable('0);
  irq_masked_watch = 1;
  $display("COVER rebuild with a wrong token in image slot 0 at %08h, REBUILD_RESULT %08h",
           jw_ckpts[latest_root()].image, result);
  if (!result[3]) fail($sformatf("REBUILD_RESULT reads %08h with a wrong image token", result));
  apb_read(REG_IRQ_STATUS, status);
  if ((status & (IRQ_REBUILD_DONE | IRQ_REBUILD_ERROR)) != (IRQ_REBUILD_DONE | IRQ_REBUILD_ERROR)) begin
    fail($sformatf("IRQ_STATUS reads %03h after a rebuild with a bad image slot", status));
  end
  apb_write(REG_IRQ_STATUS, status & ~(IRQ_REBUILD_DONE | IRQ_REBUILD_ERROR));
  check_irq_bit(7, "REBUILD_DONE");
  check_irq_bit(8, "REBUILD_ERROR");

  // REBUILD OF A FRESH DRIVE
  // A new flash, a format, reads only, then a cut. The rebuild finds no root, so bit 7 rises
  // alone.
  irq_masked_watch = 0;
  u_flash.keep_contents = 0;
  u_front.keep_on_reset = 0;
  // The format of the new drive rewrites every table entry, which the journal monitor of the
  // rebuilt drive would take for changes without a record
  jw_on = 0;
  jw_entries_on = 0;
  reset_pulse(20);
  model_reset();
  fill_base  = 0;
  fill_limit = 0;
  traffic_stop = 0;
  start_up();
  for (int unsigned i = 0; i < 16; i++) read(($urandom % (LOGICAL_PAGES - 8)), 8);
  settle();
  cut_power(cut);
  jw_on = 0;
  @(negedge clk) rst_n = 1'b1;
  rebuild_start_up(result);
  set_irq_enable('0);
  irq_masked_watch = 1;
  apb_read(REG_IRQ_STATUS, status);
  if (!status[7] || status[8] != (result[2] || result[3])) begin
    fail($sformatf("IRQ_STATUS reads %03h after a rebuild with REBUILD_RESULT %08h", status, result));
  end
  if (result[3:2] != 0) fail($sformatf("REBUILD_RESULT reads %08h for a fresh drive", result));
  apb_write(REG_IRQ_STATUS, status & ~IRQ_REBUILD_DONE);
  check_irq_bit(7, "REBUILD_DONE");
  irq_masked_watch = 0;
  enable_after_rebuild();
  traffic_stop = 0;
  random_traffic(300, 0, DATA_SLOTS * 4, 8, 32, 40, 50, 10);
  settle();
  audit(0);
endtask
