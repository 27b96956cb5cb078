// Journal monitor of the top-level bench, fed with every DRAM write beat and write response.
package tb_top_journal_pkg;
  import mm_pkg::*;
  import tb_top_pkg::*;

  localparam int unsigned JW_SEQ_MOD = 1 << MM_JOURNAL_SEQ_W;
  localparam int unsigned JW_RESERVE = MM_JOURNAL_RESERVE;
  localparam int unsigned JW_CKPT_ONLY = 8;  // last slots, for start and root records only

  // A start must follow a trigger within this many records. The arbiter serves eight requesters
  // round robin, so twice that leaves room for the trigger's own latency.
  localparam int unsigned JW_TRIGGER_SLACK = 32;

  // The start record reaches DRAM a little after it is accepted. An entry change later than the
  // start write less this margin may belong to the next checkpoint.
  localparam longint unsigned JW_START_MARGIN = 200;

  // RECORDS AND CHECKPOINTS
  typedef struct {
    journal_kind_e kind;
    int unsigned seq;
    logic [95:0] payload;
    int unsigned slot;
    longint unsigned written;
    longint unsigned acked;
    longint unsigned fill;  // from the tail known at its write, itself included
  } jw_record_t;

  typedef struct {
    longint unsigned start;  // record number of the start record
    logic [2:0] cause;
    logic [31:0] number;
    longint unsigned start_written;
    longint unsigned root_first;  // record number of part 0
    longint unsigned root_written;  // cycle part 0 was written
    longint unsigned root_done;  // cycle the last part was written
    longint unsigned root_acked;  // cycle the last part was acknowledged
    int unsigned parts;
    int unsigned listed[$];
    int unsigned expected[$];  // open at the start or opened before part 0
    int unsigned allowed[$];  // opened between the root parts
    int unsigned dir_deltas;
    int unsigned blk_deltas;
  } jw_ckpt_t;

  bit jw_on;
  longint unsigned jw_base;
  longint unsigned jw_slots;
  longint unsigned jw_high;
  longint unsigned jw_closes;
  int unsigned jw_superblocks;

  jw_record_t jw_log[$];  // every record written since the format, by record number
  jw_ckpt_t jw_ckpts[$];
  bit jw_cleared[longint unsigned];  // slots zeroed by the format
  longint unsigned jw_tail;  // record number of the tail
  longint unsigned jw_acked_records;
  longint unsigned jw_acked_checkpoints;
  bit jw_running;  // from a start write to the acknowledge of its root
  bit jw_in_root;  // a root part has been written
  int unsigned jw_open[int unsigned];  // superblock -> record number of its open
  longint unsigned jw_close_count;  // close records since the last start
  longint unsigned jw_high_armed;  // record number that armed the trigger, NEVER when idle
  longint unsigned jw_closes_armed;
  longint unsigned jw_starts_by_cause[3];
  longint unsigned jw_reserve_records;  // records other than trims written past N - 64
  int unsigned jw_errors_shown;

  // Pending flushes as the front end sees them
  int unsigned flush_pending;
  int unsigned trim_pages_open;

  // OPEN RECORDS BY SUPERBLOCK
  typedef struct {
    longint unsigned number;
    longint unsigned written;
  } jw_open_record_t;

  jw_open_record_t jw_open_records[int unsigned][$];

  // DIRECTORY AND BLOCK-TABLE ENTRIES
  // Each tracked entry keeps the values it took in DRAM, from the end of the format on, and the
  // journal keeps the newest value its delta records gave it.
  typedef struct {
    longint unsigned cycle;
    logic [63:0] value;
  } jw_change_t;

  bit jw_entries_on;
  longint unsigned jw_dir_base;
  longint unsigned jw_map_pages;
  longint unsigned jw_blk_base;
  longint unsigned jw_blocks;
  jw_change_t jw_history[longint unsigned][$];  // key: entry index, block entries after the directory
  logic [63:0] jw_delta_value[longint unsigned];

  typedef struct {
    longint unsigned key;
    logic [63:0] value;
    int unsigned first;  // history index the value must reach
    int unsigned checkpoint;
  } jw_pending_t;

  jw_pending_t jw_pending[$];
  longint unsigned jw_delta_checks;

  function automatic void jw_fail(string message);
    jw_errors_shown++;
    if (jw_errors_shown <= 20) fail({"journal: ", message});
    else error_count++;
  endfunction

  // CRC-8, polynomial 0x07, initial 0xFF, from bit 127 down
  function automatic logic [7:0] jw_crc(logic [119:0] bits);
    logic [7:0] crc;
    logic feedback;
    crc = 8'hFF;
    for (int i = 119; i >= 0; i--) begin
      feedback = crc[7] ^ bits[i];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc = crc ^ 8'h07;
    end
    return crc;
  endfunction

  // Payload width of each kind; bits above it must be zero
  function automatic int unsigned jw_payload_width(journal_kind_e kind);
    case (kind)
      JR_TRIM: return 79;
      JR_UNC: return 80;
      JR_SB_OPEN, JR_SB_CLOSE: return 15;
      JR_SB_ERASE: return 31;
      JR_SB_RETIRE: return 12;
      JR_REMAP: return 59;
      JR_DIR_DELTA, JR_MAP_LOST: return 50;
      JR_BLK_DELTA: return 86;
      JR_CKPT_START: return 83;
      JR_CKPT_ROOT: return 88;
      default: return 96;
    endcase
  endfunction

  // SET-UP
  // Called before the format, so that the clear of the journal is seen
  function automatic void jw_begin(longint unsigned base, longint unsigned size_bytes,
                                   longint unsigned high, longint unsigned closes,
                                   int unsigned superblocks);
    jw_on = 1;
    jw_base = base;
    jw_slots = size_bytes / 16;
    jw_high = high;
    jw_closes = closes;
    jw_superblocks = superblocks;
    jw_log.delete();
    jw_ckpts.delete();
    jw_cleared.delete();
    jw_open.delete();
    jw_open_records.delete();
    jw_tail = 0;
    jw_acked_records = 0;
    jw_acked_checkpoints = 0;
    jw_running = 0;
    jw_in_root = 0;
    jw_close_count = 0;
    jw_high_armed = NEVER;
    jw_closes_armed = NEVER;
    jw_starts_by_cause = '{0, 0, 0};
    jw_reserve_records = 0;
  endfunction

  // Called once the format is done: the entries as the format left them
  function automatic void jw_begin_entries(longint unsigned dir_base, longint unsigned map_pages,
                                           longint unsigned blk_base, longint unsigned blocks);
    jw_dir_base = dir_base;
    jw_map_pages = map_pages;
    jw_blk_base = blk_base;
    jw_blocks = blocks;
    jw_history.delete();
    jw_delta_value.delete();
    jw_pending.delete();
    jw_delta_checks = 0;
    for (longint unsigned m = 0; m < map_pages; m++) begin
      jw_history[m].push_back('{cycle: cycle, value: 64'(dram_word(dir_base + m * 4))});
    end
    for (longint unsigned b = 0; b < blocks; b++) begin
      jw_history[map_pages+b].push_back(
          '{cycle: cycle, value: {dram_word(blk_base + b * 8 + 4), dram_word(blk_base + b * 8)}});
    end
    jw_entries_on = 1;
  endfunction

  function automatic longint unsigned jw_fill();
    return jw_log.size() - jw_tail;
  endfunction

  function automatic string jw_entry_name(longint unsigned key);
    if (key < jw_map_pages) return $sformatf("directory entry of map page %0d", key);
    return $sformatf("block-table entry %0d", key - jw_map_pages);
  endfunction

  // ENTRY CHANGES
  function automatic void jw_note_value(longint unsigned key, logic [63:0] value);
    if (jw_history[key][$].value != value)
      jw_history[key].push_back('{cycle: cycle, value: value});
  endfunction

  function automatic void jw_entry_beat(longint unsigned line_addr, line_t after);
    longint unsigned byte_addr;
    longint unsigned index;
    byte_addr = line_addr << 5;
    for (int w = 0; w < 8; w++) begin
      if (byte_addr + w * 4 >= jw_dir_base && byte_addr + w * 4 < jw_dir_base + jw_map_pages * 4)
        begin
        index = (byte_addr + w * 4 - jw_dir_base) / 4;
        jw_note_value(index, 64'(after[w*32+:32]));
      end
    end
    for (int e = 0; e < 4; e++) begin
      if (byte_addr + e * 8 >= jw_blk_base && byte_addr + e * 8 < jw_blk_base + jw_blocks * 8) begin
        index = (byte_addr + e * 8 - jw_blk_base) / 8;
        jw_note_value(jw_map_pages + index, after[e*64+:64]);
      end
    end
  endfunction

  // Index of the value an entry held in DRAM at a cycle
  function automatic int unsigned jw_history_index(longint unsigned key, longint unsigned at);
    for (int i = jw_history[key].size() - 1; i > 0; i--) begin
      if (jw_history[key][i].cycle <= at) return i;
    end
    return 0;
  endfunction

  function automatic bit jw_value_from(longint unsigned key, logic [63:0] value,
                                       int unsigned first);
    for (int i = first; i < jw_history[key].size(); i++) begin
      if (jw_history[key][i].value == value) return 1;
    end
    return 0;
  endfunction

  // At the root of a checkpoint, the journal must know each entry at least as new as DRAM held it
  // at the checkpoint's start. A value DRAM takes only later is allowed, because the on-chip copy
  // runs ahead of DRAM, and is looked for again at the end of the test.
  function automatic void jw_check_deltas(int unsigned index);
    longint unsigned at;
    int unsigned first;
    logic [63:0] known;
    if (!jw_entries_on) return;
    at = jw_ckpts[index].start_written > JW_START_MARGIN ?
        jw_ckpts[index].start_written - JW_START_MARGIN : 0;
    foreach (jw_history[key]) begin
      first = jw_history_index(key, at);
      known = jw_delta_value.exists(key) ? jw_delta_value[key] : jw_history[key][0].value;
      jw_delta_checks++;
      if (!jw_value_from(key, known, first)) begin
        jw_pending.push_back('{key: key, value: known, first: first, checkpoint: index});
      end
    end
  endfunction

  function automatic void jw_final_delta_check();
    int unsigned shown;
    shown = 0;
    foreach (jw_pending[i]) begin
      if (jw_value_from(jw_pending[i].key, jw_pending[i].value, jw_pending[i].first)) continue;
      shown++;
      if (shown > 10) begin
        error_count++;
        continue;
      end
      jw_fail($sformatf(
              "checkpoint %0d (start record %0d): the journal holds %0s as %016h, %0s than the %016h it held in DRAM at the start",
              jw_pending[i].checkpoint,
              jw_ckpts[jw_pending[i].checkpoint].start,
              jw_entry_name(
                  jw_pending[i].key
              ),
              jw_pending[i].value,
              jw_value_from(
                  jw_pending[i].key, jw_pending[i].value, 0
              ) ? "older" : "a value DRAM never held, other",
              jw_history[jw_pending[i].key][jw_pending[i].first].value
              ));
    end
  endfunction

  // RECORDS
  function automatic bit jw_listed(int unsigned list[$], int unsigned sb);
    foreach (list[i]) if (list[i] == sb) return 1;
    return 0;
  endfunction

  function automatic void jw_start(longint unsigned number, logic [95:0] payload);
    jw_ckpt_t ckpt;
    journal_start_t start;
    start = journal_start_t'(payload[$bits(journal_start_t)-1:0]);
    if (jw_running) jw_fail($sformatf("start record %0d while a checkpoint runs", number));
    if (jw_ckpts.size() > 0 && start.number != jw_ckpts[$].number + 1) begin
      jw_fail($sformatf(
              "start record %0d has checkpoint number %0d after %0d",
              number,
              start.number,
              jw_ckpts[$].number
              ));
    end
    if (start.cause[0] && flush_pending == 0) begin
      jw_fail($sformatf("start record %0d names a flush, and no flush is pending", number));
    end
    if (start.cause[2] && jw_closes == 0) begin
      jw_fail($sformatf("start record %0d names superblock closes with CKPT_CLOSES 0", number));
    end
    for (int c = 0; c < 3; c++) if (start.cause[c]) jw_starts_by_cause[c]++;
    ckpt.start = number;
    ckpt.cause = start.cause;
    ckpt.number = start.number;
    ckpt.start_written = cycle;
    ckpt.root_first = NEVER;
    ckpt.root_written = NEVER;
    ckpt.root_done = NEVER;
    ckpt.root_acked = NEVER;
    ckpt.parts = 0;
    ckpt.listed = {};
    ckpt.expected = {};
    ckpt.allowed = {};
    ckpt.dir_deltas = 0;
    ckpt.blk_deltas = 0;
    foreach (jw_open[sb]) ckpt.expected.push_back(sb);
    jw_ckpts.push_back(ckpt);
    jw_running = 1;
    jw_in_root = 0;
    jw_close_count = 0;
    jw_high_armed = NEVER;
    jw_closes_armed = NEVER;
  endfunction

  function automatic void jw_root(longint unsigned number, logic [95:0] payload);
    journal_root_t root;
    int unsigned   index;
    root = journal_root_t'(payload[87:0]);
    if (!jw_running || jw_ckpts[$].root_done != NEVER) begin
      jw_fail($sformatf("root record %0d with no checkpoint running", number));
      return;
    end
    index = jw_ckpts.size() - 1;
    if (int'(root.start) != int'(jw_ckpts[index].start % JW_SEQ_MOD)) begin
      jw_fail($sformatf(
              "root record %0d names start sequence %0d, the start record has %0d",
              number,
              root.start,
              jw_ckpts[index].start % JW_SEQ_MOD
              ));
    end
    if (root.part != jw_ckpts[index].parts) begin
      jw_fail(
          $sformatf(
          "root record %0d is part %0d, expected part %0d", number, root.part, jw_ckpts[index].parts
          ));
    end
    if (root.count > MM_JOURNAL_ROOT_SBS || (!root.last && root.count != MM_JOURNAL_ROOT_SBS)) begin
      jw_fail(
          $sformatf(
          "root record %0d lists %0d superblocks with last part %0d", number, root.count, root.last
          ));
    end
    if (jw_ckpts[index].parts == 0) begin
      jw_ckpts[index].root_first   = number;
      jw_ckpts[index].root_written = cycle;
    end
    jw_ckpts[index].parts++;
    jw_in_root = 1;
    for (int i = 0; i < int'(root.count) && i < MM_JOURNAL_ROOT_SBS; i++) begin
      if (root.sbs[i] >= jw_superblocks) begin
        jw_fail($sformatf("root record %0d lists superblock %0d", number, root.sbs[i]));
      end
      jw_ckpts[index].listed.push_back(root.sbs[i]);
    end
    if (root.last) begin
      jw_ckpts[index].root_done = cycle;
      jw_check_root_list(index);
      jw_check_deltas(index);
    end
  endfunction

  // The root against the open, close and retire records of the journal itself
  function automatic void jw_check_root_list(int unsigned index);
    foreach (jw_ckpts[index].expected[i]) begin
      if (!jw_listed(jw_ckpts[index].listed, jw_ckpts[index].expected[i])) begin
        jw_fail($sformatf(
                "root of checkpoint %0d leaves out superblock %0d, open at its start or opened before its root",
                index,
                jw_ckpts[index].expected[i]
                ));
      end
    end
    foreach (jw_ckpts[index].listed[i]) begin
      if (!jw_listed(
              jw_ckpts[index].expected, jw_ckpts[index].listed[i]
          ) && !jw_listed(
              jw_ckpts[index].allowed, jw_ckpts[index].listed[i]
          )) begin
        jw_fail($sformatf(
                "root of checkpoint %0d lists superblock %0d, which the journal does not show open",
                index,
                jw_ckpts[index].listed[i]
                ));
      end
    end
  endfunction

  function automatic void jw_superblock_record(longint unsigned number, journal_kind_e kind,
                                               logic [95:0] payload);
    int unsigned sb;
    sb = payload[11:0];
    if (sb >= jw_superblocks) begin
      jw_fail($sformatf("%0s record %0d names superblock %0d", kind.name(), number, sb));
      return;
    end
    case (kind)
      JR_SB_OPEN: begin
        if (jw_open.exists(sb)) begin
          jw_fail($sformatf("superblock %0d opened again at record %0d without a close", sb, number
                  ));
        end
        jw_open[sb] = number;
        jw_open_records[sb].push_back('{number: number, written: cycle});
        if (jw_running && jw_ckpts[$].root_done == NEVER) begin
          if (jw_in_root) jw_ckpts[$].allowed.push_back(sb);
          else jw_ckpts[$].expected.push_back(sb);
        end
      end
      // Closes count only between checkpoints, which is the least any reading of the rule gives
      JR_SB_CLOSE: begin
        jw_open.delete(sb);
        if (!jw_running) jw_close_count++;
        if (jw_closes != 0 && jw_close_count == jw_closes && !jw_running) jw_closes_armed = number;
      end
      JR_SB_RETIRE: jw_open.delete(sb);
      default: ;
    endcase
  endfunction

  function automatic void jw_delta(longint unsigned number, journal_kind_e kind,
                                   logic [95:0] payload);
    longint unsigned key;
    if (!jw_running || jw_in_root) begin
      jw_fail($sformatf("%0s record %0d outside the delta step of a checkpoint", kind.name(), number
              ));
    end
    if (kind == JR_DIR_DELTA) begin
      if (payload[49:31] >= jw_map_pages) begin
        jw_fail($sformatf("directory delta %0d names map page %0d", number, payload[49:31]));
        return;
      end
      key = payload[49:31];
      jw_delta_value[key] = 64'(payload[30:0]);
      if (jw_running) jw_ckpts[$].dir_deltas++;
    end else begin
      if (payload[85:64] >= jw_blocks) begin
        jw_fail($sformatf("block-table delta %0d names block %0d", number, payload[85:64]));
        return;
      end
      key = jw_map_pages + payload[85:64];
      jw_delta_value[key] = payload[63:0];
      if (jw_running) jw_ckpts[$].blk_deltas++;
    end
  endfunction

  // One 16-byte record slot written. Returns the record number, or NEVER for a zero slot.
  function automatic longint unsigned jw_record(int unsigned slot, logic [127:0] bits);
    jw_record_t record;
    longint unsigned number;
    longint unsigned limit;
    number = jw_log.size();
    if (bits == '0) begin
      if (number != 0)
        jw_fail($sformatf("zeros written over slot %0d after record %0d", slot, number - 1));
      jw_cleared[slot] = 1;
      return NEVER;
    end
    if (number == 0 && jw_cleared.num() != jw_slots) begin
      jw_fail($sformatf(
              "first record written with %0d of %0d slots cleared by the format",
              jw_cleared.num(),
              jw_slots
              ));
    end
    record.kind = journal_kind_e'(bits[127:124]);
    record.seq = bits[123:104];
    record.payload = bits[103:8];
    record.slot = slot;
    record.written = cycle;
    record.acked = NEVER;
    record.fill = number + 1 - jw_tail;
    if (bits[127:124] < 1 || bits[127:124] > 12) begin
      jw_fail($sformatf("record %0d in slot %0d has kind %0d", number, slot, bits[127:124]));
    end else if (jw_crc(bits[127:8]) != bits[7:0]) begin
      jw_fail($sformatf(
              "record %0d (%0s) in slot %0d has check %02h, expected %02h",
              number,
              record.kind.name(),
              slot,
              bits[7:0],
              jw_crc(
                  bits[127:8]
              )
              ));
    end
    if (slot != number % jw_slots || record.seq != number % JW_SEQ_MOD) begin
      jw_fail($sformatf("record %0d written to slot %0d with sequence %0d", number, slot, record.seq
              ));
    end
    if ((record.payload >> jw_payload_width(record.kind)) != 0) begin
      jw_fail($sformatf(
              "%0s record %0d has payload bits set above bit %0d",
              record.kind.name(),
              number,
              jw_payload_width(
                  record.kind
              ) - 1
              ));
    end

    // ROOM
    limit = record.kind inside {JR_TRIM, JR_UNC} ? jw_slots - JW_RESERVE :
        record.kind inside {JR_CKPT_START, JR_CKPT_ROOT} ? jw_slots : jw_slots - JW_CKPT_ONLY;
    if (record.fill > limit) begin
      jw_fail($sformatf(
              "%0s record %0d written at fill %0d, its limit is %0d",
              record.kind.name(),
              number,
              record.fill,
              limit
              ));
    end
    if (!(record.kind inside {JR_TRIM, JR_UNC}) && record.fill > jw_slots - JW_RESERVE) begin
      jw_reserve_records++;
    end
    jw_log.push_back(record);

    case (record.kind)
      JR_CKPT_START: jw_start(number, record.payload);
      JR_CKPT_ROOT: jw_root(number, record.payload);
      JR_SB_OPEN, JR_SB_CLOSE, JR_SB_RETIRE:
      jw_superblock_record(number, record.kind, record.payload);
      JR_DIR_DELTA, JR_BLK_DELTA: jw_delta(number, record.kind, record.payload);
      default: ;
    endcase

    // TRIGGERS
    if (!jw_running && jw_high_armed == NEVER && record.fill >= jw_high) jw_high_armed = number;
    if (jw_high_armed != NEVER && number - jw_high_armed > JW_TRIGGER_SLACK) begin
      jw_fail($sformatf(
              "no start record within %0d records of the fill reaching JOURNAL_HIGH %0d at record %0d",
              JW_TRIGGER_SLACK,
              jw_high,
              jw_high_armed
              ));
      jw_high_armed = NEVER;
    end
    if (jw_closes_armed != NEVER && number - jw_closes_armed > JW_TRIGGER_SLACK) begin
      jw_fail($sformatf(
              "no start record within %0d records of close %0d at record %0d",
              JW_TRIGGER_SLACK,
              jw_closes,
              jw_closes_armed
              ));
      jw_closes_armed = NEVER;
    end
    return number;
  endfunction

  // A DRAM write beat as it is applied. Returns the record numbers it wrote, for the response.
  function automatic void jw_beat(longint unsigned line_addr, line_t after,
                                  logic [MM_DRAM_STRB_W-1:0] strb, ref longint unsigned numbers[$]);
    longint unsigned byte_addr;
    longint unsigned number;
    logic [15:0] half;
    numbers.delete();
    if (!jw_on) return;
    if (jw_entries_on) jw_entry_beat(line_addr, after);
    byte_addr = line_addr << 5;
    if (byte_addr < jw_base || byte_addr >= jw_base + jw_slots * 16) return;
    for (int h = 0; h < 2; h++) begin
      half = strb[h*16+:16];
      if (half == 0) continue;
      if (half != '1) begin
        jw_fail($sformatf(
                "write of slot %0d with strobes %04h", (byte_addr - jw_base) / 16 + h, half));
      end
      number = jw_record(int'((byte_addr - jw_base) / 16 + h), after[h*128+:128]);
      if (number != NEVER) numbers.push_back(number);
    end
  endfunction

  // The write response of a beat, first visible to the block at cycle when
  function automatic void jw_ack(longint unsigned numbers[$], longint unsigned when);
    journal_root_t root;
    foreach (numbers[i]) begin
      jw_log[numbers[i]].acked = when;
      jw_acked_records++;
      if (jw_log[numbers[i]].kind != JR_CKPT_ROOT) continue;
      root = journal_root_t'(jw_log[numbers[i]].payload[87:0]);
      if (!root.last) continue;
      foreach (jw_ckpts[k]) begin
        if (jw_ckpts[k].root_done != NEVER && jw_ckpts[k].root_acked == NEVER &&
            jw_ckpts[k].root_first <= numbers[i]) begin
          jw_ckpts[k].root_acked = when;
          jw_acked_checkpoints++;
          jw_tail = jw_ckpts[k].start;
          if (k == jw_ckpts.size() - 1) begin
            jw_running = 0;
            jw_close_count = 0;
          end
          break;
        end
      end
    end
  endfunction

endpackage
