// Journal monitor of the top-level bench, fed with every DRAM write beat and write response.
package tb_top_journal_pkg;
  import mm_pkg::*;
  import tb_top_pkg::*;

  // Record fields are decoded from the bit positions of interface.rst, not from the structs of
  // mm_pkg, so that a wrong struct in the design does not also change the expectation.
  localparam int unsigned JW_SEQ_MOD = 1 << 20;
  localparam logic [3:0] JW_TRIM = 4'd1;
  localparam logic [3:0] JW_UNC = 4'd2;
  localparam logic [3:0] JW_SB_OPEN = 4'd3;
  localparam logic [3:0] JW_SB_CLOSE = 4'd4;
  localparam logic [3:0] JW_SB_ERASE = 4'd5;
  localparam logic [3:0] JW_SB_RETIRE = 4'd6;
  localparam logic [3:0] JW_REMAP = 4'd7;
  localparam logic [3:0] JW_DIR_DELTA = 4'd8;
  localparam logic [3:0] JW_BLK_DELTA = 4'd9;
  localparam logic [3:0] JW_CKPT_START = 4'd10;
  localparam logic [3:0] JW_CKPT_ROOT = 4'd11;
  localparam logic [3:0] JW_MAP_LOST = 4'd12;
  localparam logic [3:0] JW_SB_ERASE_START = 4'd13;

  // ROOM AND REGISTER RULES
  localparam longint unsigned JW_REBUILD_ROOM = 256;  // below the reserve, for a rebuild only
  localparam longint unsigned JW_FIXED_RESERVE = 256 + JW_REBUILD_ROOM;
  localparam longint unsigned JW_ROOM_EXTRA = 256;  // smallest journal past the reserve
  localparam longint unsigned JW_CKPT_ONLY = 16;  // last slots, for start and root records only
  localparam longint unsigned JW_RESET_SIZE = 32'h20_0000;
  localparam longint unsigned JW_RESET_HIGH = 65024;
  localparam longint unsigned JW_RESET_CLOSES = 16;
  localparam logic [31:0] JW_RESET_CACHE_LIMIT = 32'h1F10;
  localparam int unsigned JW_OPENS_PER_CKPT = 16;
  localparam int unsigned JW_ERASES_PER_CKPT = 32;  // erase and erase-start records together
  localparam int unsigned JW_ROOT_PARTS = 8;
  localparam int unsigned JW_ROOT_SBS = 5;
  localparam logic [30:0] JW_NO_IMAGE = 31'h7FFF_FFFF;

  // The monitor sees records as they are written, and up to 34 records accepted before a trigger
  // can still be on their way, so a start may trail its trigger by 16 + 34 written records.
  localparam int unsigned JW_TRIGGER_SLACK = 50;

  // RECORDS AND CHECKPOINTS
  typedef struct {
    logic [3:0] kind;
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
    logic [47:0] version;
    longint unsigned start_written;
    longint unsigned root_first;  // record number of part 0
    longint unsigned root_written;  // cycle part 0 was written
    longint unsigned root_done;  // cycle the last part was written
    longint unsigned root_acked;  // cycle the last part was acknowledged
    int unsigned parts;
    logic [30:0] image;
    logic [12:0] table_block[2];  // blocks of the image slots with its own superblock's entries
    int unsigned listed[$];
    int unsigned expected[$];  // open at the start or opened before part 0
    int unsigned allowed[$];  // opened between the root parts
    int unsigned dir_records;
    int unsigned opens;
    int unsigned erases;
    longint unsigned fill_max;
  } jw_ckpt_t;

  bit jw_on;
  longint unsigned jw_base;
  longint unsigned jw_slots;
  longint unsigned jw_reserve;
  longint unsigned jw_high;
  longint unsigned jw_closes;
  int unsigned jw_superblocks;

  // Geometry, set by the bench before the format
  logic [31:0] jw_cache_limit = JW_RESET_CACHE_LIMIT;
  longint unsigned jw_cache_slots;
  int unsigned jw_dies;
  int unsigned jw_planes;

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
  longint unsigned jw_reserve_records;  // records other than trims written past N - R
  logic [47:0] jw_version_max;  // highest version of a trim or mark written so far
  bit jw_version_seen;
  longint unsigned jw_version_checks;
  int unsigned jw_errors_shown;

  // Pending flushes as the front end sees them
  int unsigned flush_pending;
  int unsigned trim_pages_open;

  // RECORDS BY SUPERBLOCK, BLOCK AND MAP PAGE
  typedef struct {
    longint unsigned number;
    longint unsigned written;
  } jw_open_record_t;

  jw_open_record_t jw_open_records[int unsigned][$];
  longint unsigned jw_erase_records[int unsigned][$];  // superblock -> record numbers
  longint unsigned jw_erase_starts[int unsigned][$];  // superblock -> record numbers
  int unsigned jw_erase_count[int unsigned];  // superblock -> count after its last erase record
  bit jw_ckpt_superblock[int unsigned];  // opened with the checkpoint flag
  longint unsigned jw_ckpt_opens[int unsigned][$];  // cycles of the checkpoint-flag opens
  longint unsigned jw_remap_records[longint unsigned][$];  // block index -> record numbers
  longint unsigned jw_dir_records[longint unsigned][$];  // map page -> record numbers
  longint unsigned jw_lost_records[longint unsigned][$];

  // DIRECTORY AND BLOCK-TABLE ENTRIES
  // Every change of an entry in DRAM after the format is judged against the records acknowledged
  // before it. Directory changes are handed to the bench, which can tell a relocation by its
  // flash tokens.
  typedef struct {
    longint unsigned map_page;
    logic [31:0] old_entry;
    logic [31:0] new_entry;
    longint unsigned cycle;
  } jw_dir_change_t;

  bit jw_entries_on;
  longint unsigned jw_dir_base;
  longint unsigned jw_map_pages;
  longint unsigned jw_blk_base;
  longint unsigned jw_blocks;
  logic [63:0] jw_entry_now[longint unsigned];  // key: map page, or map pages + block index
  jw_dir_change_t jw_dir_changes[$];

  // Every entry change, for the image monitor, kept while jw_keep_changes is set
  typedef struct {
    longint unsigned key;
    logic [63:0] old_value;
    logic [63:0] new_value;
    longint unsigned cycle;
  } jw_entry_change_t;

  bit jw_keep_changes;
  jw_entry_change_t jw_entry_changes[$];
  longint unsigned jw_blk_checked;
  longint unsigned jw_blk_by_erase;
  longint unsigned jw_blk_by_remap;
  int unsigned jw_write_ahead_shown;

  // FORMAT WITHOUT A RESET
  // The monitor starts again at the first zero slot that the clear of a later format writes.
  // Records of the old drive written before it are only counted, and every record number carries
  // the epoch of the monitor, so that a late write response of the old drive is not taken for a
  // record of the new one.
  localparam int unsigned JW_EPOCH_SHIFT = 40;
  localparam longint unsigned JW_NUMBER_MASK = (64'd1 << JW_EPOCH_SHIFT) - 1;
  bit jw_rearm;
  longint unsigned jw_rearm_size;
  longint unsigned jw_rearm_high;
  longint unsigned jw_rearm_closes;
  longint unsigned jw_before_clear;  // record halves written between the rearm and the clear
  longint unsigned jw_epoch;
  longint unsigned jw_ckpt_first;  // checkpoint number of the first start record monitored

  // The self-test of the monitor counts failures here instead of reporting them
  bit jw_count_only;
  int unsigned jw_failures;

  function automatic void jw_fail(string message);
    jw_failures++;
    if (jw_count_only) return;
    jw_errors_shown++;
    if (jw_errors_shown <= 20) fail({"journal: ", message});
    else error_count++;
  endfunction

  function automatic string jw_kind_name(logic [3:0] kind);
    case (kind)
      JW_TRIM: return "JR_TRIM";
      JW_UNC: return "JR_UNC";
      JW_SB_OPEN: return "JR_SB_OPEN";
      JW_SB_CLOSE: return "JR_SB_CLOSE";
      JW_SB_ERASE: return "JR_SB_ERASE";
      JW_SB_RETIRE: return "JR_SB_RETIRE";
      JW_REMAP: return "JR_REMAP";
      JW_DIR_DELTA: return "JR_DIR_DELTA";
      JW_BLK_DELTA: return "JR_BLK_DELTA";
      JW_CKPT_START: return "JR_CKPT_START";
      JW_CKPT_ROOT: return "JR_CKPT_ROOT";
      JW_MAP_LOST: return "JR_MAP_LOST";
      JW_SB_ERASE_START: return "JR_SB_ERASE_START";
      default: return $sformatf("kind %0d", kind);
    endcase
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
  function automatic int unsigned jw_payload_width(logic [3:0] kind);
    case (kind)
      JW_TRIM: return 79;
      JW_UNC: return 80;
      JW_SB_OPEN, JW_SB_CLOSE: return 16;
      JW_SB_ERASE: return 32;
      JW_SB_ERASE_START: return 14;
      JW_SB_RETIRE: return 12;
      JW_REMAP: return 59;
      JW_DIR_DELTA: return 50;
      JW_MAP_LOST: return 80;
      JW_CKPT_START: return 83;
      JW_CKPT_ROOT: return 88;
      default: return 96;
    endcase
  endfunction

  // REGISTER RULES
  function automatic longint unsigned jw_ways_in_limit(logic [31:0] cache_limit,
                                                       longint unsigned cache_slots);
    int unsigned set_bits;
    int unsigned used_bits;
    set_bits  = $clog2(cache_slots / 16);
    used_bits = cache_limit[12:8];
    if (used_bits > set_bits) used_bits = set_bits;
    return longint'(cache_limit[4:0]) << used_bits;
  endfunction

  function automatic longint unsigned jw_reserve_of(logic [31:0] cache_limit,
                                                    longint unsigned cache_slots);
    return jw_ways_in_limit(cache_limit, cache_slots) + JW_FIXED_RESERVE;
  endfunction

  function automatic longint unsigned jw_size_in_use(longint unsigned written,
                                                     logic [31:0] cache_limit,
                                                     longint unsigned cache_slots);
    longint unsigned least;
    least = jw_reserve_of(cache_limit, cache_slots) + JW_ROOM_EXTRA;
    if (least % 2 != 0) least++;
    return written < least * 16 ? least * 16 : written;
  endfunction

  function automatic longint unsigned jw_high_in_use(longint unsigned written,
                                                     longint unsigned size_bytes,
                                                     logic [31:0] cache_limit,
                                                     longint unsigned cache_slots);
    longint unsigned most;
    most = size_bytes / 16 - jw_reserve_of(cache_limit, cache_slots);
    return written > most ? most : written;
  endfunction

  function automatic longint unsigned jw_closes_in_use(longint unsigned written);
    return written[15:0] == 0 ? 1 : longint'(written[15:0]);
  endfunction

  // SET-UP
  // Called before the format with the values software wrote, so that the clear of the journal
  // is seen
  function automatic void jw_begin(longint unsigned base, longint unsigned size_written,
                                   longint unsigned high_written, longint unsigned closes_written,
                                   int unsigned superblocks);
    longint unsigned size_bytes;
    size_bytes = jw_size_in_use(size_written, jw_cache_limit, jw_cache_slots);
    jw_on = 1;
    jw_epoch++;
    jw_base = base;
    jw_slots = size_bytes / 16;
    jw_reserve = jw_reserve_of(jw_cache_limit, jw_cache_slots);
    jw_high = jw_high_in_use(high_written, size_bytes, jw_cache_limit, jw_cache_slots);
    jw_closes = jw_closes_in_use(closes_written);
    jw_superblocks = superblocks;
    jw_log.delete();
    jw_ckpts.delete();
    jw_ckpt_first = 0;
    jw_cleared.delete();
    jw_open.delete();
    jw_open_records.delete();
    jw_erase_records.delete();
    jw_erase_starts.delete();
    jw_erase_count.delete();
    jw_ckpt_superblock.delete();
    jw_ckpt_opens.delete();
    jw_remap_records.delete();
    jw_dir_records.delete();
    jw_lost_records.delete();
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
    jw_version_max = '0;
    jw_version_seen = 0;
    jw_version_checks = 0;
  endfunction

  // Called before a format without a reset, with the values software wrote at the start-up
  function automatic void jw_rearm_at_clear(longint unsigned size_written,
                                            longint unsigned high_written,
                                            longint unsigned closes_written);
    jw_rearm = 1;
    jw_rearm_size = size_written;
    jw_rearm_high = high_written;
    jw_rearm_closes = closes_written;
    jw_before_clear = 0;
  endfunction

  // Called once the format is done: the entries as the format left them
  function automatic void jw_begin_entries(longint unsigned dir_base, longint unsigned map_pages,
                                           longint unsigned blk_base, longint unsigned blocks);
    jw_dir_base = dir_base;
    jw_map_pages = map_pages;
    jw_blk_base = blk_base;
    jw_blocks = blocks;
    jw_entry_now.delete();
    jw_dir_changes.delete();
    jw_entry_changes.delete();
    jw_blk_checked = 0;
    jw_blk_by_erase = 0;
    jw_blk_by_remap = 0;
    jw_write_ahead_shown = 0;
    for (longint unsigned m = 0; m < map_pages; m++) begin
      jw_entry_now[m] = 64'(dram_word(dir_base + m * 4));
    end
    for (longint unsigned b = 0; b < blocks; b++) begin
      jw_entry_now[map_pages+b] = {dram_word(blk_base + b * 8 + 4), dram_word(blk_base + b * 8)};
    end
    jw_entries_on = 1;
  endfunction

  function automatic longint unsigned jw_fill();
    return jw_log.size() - jw_tail;
  endfunction

  function automatic bit jw_acked_by(longint unsigned number, longint unsigned at);
    return jw_log[number].acked != NEVER && jw_log[number].acked <= at;
  endfunction

  function automatic void jw_write_ahead_fail(string message);
    if (jw_count_only) begin
      jw_fail(message);
      return;
    end
    jw_write_ahead_shown++;
    if (jw_write_ahead_shown <= 10) jw_fail(message);
    else error_count++;
  endfunction

  function automatic bit jw_remap_acked(longint unsigned block, logic [36:0] bits,
                                        longint unsigned at);
    if (!jw_remap_records.exists(block)) return 0;
    foreach (jw_remap_records[block][i]) begin
      if (jw_acked_by(jw_remap_records[block][i], at) &&
          jw_log[jw_remap_records[block][i]].payload[36:0] == bits) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // ENTRY CHANGES (write-ahead rule)
  // A block-table entry may change in DRAM, other than in its valid count, only after the record
  // of the event has been acknowledged: an erase with the new erase count (which also clears the
  // switch page of an entry that names a spare), or a remap with the new bits 36:0.
  function automatic void jw_block_change(longint unsigned block, logic [63:0] old_value,
                                          logic [63:0] new_value);
    int unsigned sb;
    bit found;
    logic [63:0] cleared;
    if (old_value[52:0] == new_value[52:0]) return;
    jw_blk_checked++;
    sb = block / (jw_dies * jw_planes);
    found = 0;
    if (old_value[52:37] != new_value[52:37]) begin
      cleared = old_value;
      if (old_value[25:13] != 13'h1FFF) cleared[33:26] = '0;
      if (jw_erase_records.exists(sb)) begin
        foreach (jw_erase_records[sb][i]) begin
          if (jw_acked_by(jw_erase_records[sb][i], cycle) &&
              jw_log[jw_erase_records[sb][i]].payload[31:16] == new_value[52:37]) begin
            found = 1;
          end
        end
      end
      if (found && new_value[36:0] != old_value[36:0] && new_value[36:0] != cleared[36:0] &&
          !jw_remap_acked(block, new_value[36:0], cycle)) begin
        found = 0;
      end
      if (found) jw_blk_by_erase++;
      else begin
        jw_write_ahead_fail($sformatf(
                            "block-table entry %0d (superblock %0d) changed from %016h to %016h at cycle %0d with no acknowledged JR_SB_ERASE of erase count %0d that explains it",
                            block, sb, old_value, new_value, cycle, new_value[52:37]));
      end
      return;
    end
    found = jw_remap_acked(block, new_value[36:0], cycle);
    if (found) jw_blk_by_remap++;
    else begin
      jw_write_ahead_fail($sformatf(
                          "block-table entry %0d (superblock %0d) changed from %016h to %016h at cycle %0d with no acknowledged JR_REMAP carrying bits 36:0 = %010h",
                          block, sb, old_value, new_value, cycle, new_value[36:0]));
    end
  endfunction

  function automatic void jw_note_value(longint unsigned key, logic [63:0] value);
    logic [63:0] old_value;
    old_value = jw_entry_now[key];
    if (old_value == value) return;
    jw_entry_now[key] = value;
    if (jw_keep_changes) begin
      jw_entry_changes.push_back('{key: key, old_value: old_value, new_value: value, cycle: cycle});
    end
    if (key < jw_map_pages) begin
      jw_dir_changes.push_back('{map_page: key, old_entry: old_value[31:0], new_entry: value[31:0],
                                 cycle: cycle});
    end else begin
      jw_block_change(key - jw_map_pages, old_value, value);
    end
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

  // RECORDS
  // Kept out of line, so that its queue argument is not built in every cycle of its callers
  function automatic bit jw_listed(int unsigned list[$], int unsigned sb);
    /* verilator no_inline_task */
    foreach (list[i]) if (list[i] == sb) return 1;
    return 0;
  endfunction

  function automatic void jw_arm_triggers(longint unsigned number, longint unsigned fill);
    if (jw_running) return;
    if (jw_high_armed == NEVER && fill >= jw_high) jw_high_armed = number;
    if (jw_closes_armed == NEVER && jw_close_count >= jw_closes) jw_closes_armed = number;
  endfunction

  function automatic void jw_start(longint unsigned number, logic [95:0] payload,
                                   longint unsigned fill);
    jw_ckpt_t ckpt;
    logic [47:0] version;
    logic [2:0] cause;
    logic [31:0] checkpoint;
    version = payload[82:35];
    cause = payload[34:32];
    checkpoint = payload[31:0];
    if (jw_running) jw_fail($sformatf("start record %0d while a checkpoint runs", number));
    if (checkpoint != 32'(jw_ckpt_first + jw_ckpts.size())) begin
      jw_fail($sformatf("start record %0d has checkpoint number %0d, expected %0d", number,
                        checkpoint, jw_ckpt_first + jw_ckpts.size()));
    end
    if (cause == 0) jw_fail($sformatf("start record %0d names no cause", number));
    if (cause[0] && fill <= jw_slots - jw_reserve) begin
      jw_fail($sformatf(
              "start record %0d names a trim at the reserve, and the fill before it was %0d, below the reserve at %0d",
              number, fill - 1, jw_slots - jw_reserve));
    end
    if (cause[1] && fill - 1 < jw_high) begin
      jw_fail($sformatf("start record %0d names JOURNAL_HIGH %0d with the fill at %0d", number,
                        jw_high, fill - 1));
    end
    if (cause[2] && jw_close_count < jw_closes) begin
      jw_fail($sformatf("start record %0d names closes after %0d of %0d closes", number,
                        jw_close_count, jw_closes));
    end
    if (jw_version_seen) begin
      jw_version_checks++;
      if (version <= jw_version_max) begin
        jw_fail($sformatf(
                "start record %0d carries version counter %0d, not above version %0d of an earlier trim or mark",
                number, version, jw_version_max));
      end
    end
    for (int c = 0; c < 3; c++) if (cause[c]) jw_starts_by_cause[c]++;
    ckpt.start = number;
    ckpt.cause = cause;
    ckpt.number = checkpoint;
    ckpt.version = version;
    ckpt.start_written = cycle;
    ckpt.root_first = NEVER;
    ckpt.root_written = NEVER;
    ckpt.root_done = NEVER;
    ckpt.root_acked = NEVER;
    ckpt.parts = 0;
    ckpt.image = JW_NO_IMAGE;
    ckpt.listed = {};
    ckpt.expected = {};
    ckpt.allowed = {};
    ckpt.dir_records = 0;
    ckpt.opens = 0;
    ckpt.erases = 0;
    ckpt.fill_max = fill;
    foreach (jw_open[sb]) if (!jw_ckpt_superblock.exists(sb)) ckpt.expected.push_back(sb);
    jw_ckpts.push_back(ckpt);
    jw_running = 1;
    jw_in_root = 0;
    jw_close_count = 0;
    jw_high_armed = NEVER;
    jw_closes_armed = NEVER;
  endfunction

  // The root against the open, close and retire records of the journal itself
  function automatic void jw_check_root_list(int unsigned index);
    foreach (jw_ckpts[index].expected[i]) begin
      if (!jw_listed(jw_ckpts[index].listed, jw_ckpts[index].expected[i])) begin
        jw_fail($sformatf(
                "root of checkpoint %0d leaves out superblock %0d, open at its start or opened before its root",
                index, jw_ckpts[index].expected[i]));
      end
    end
    foreach (jw_ckpts[index].listed[i]) begin
      if (!jw_listed(jw_ckpts[index].expected, jw_ckpts[index].listed[i]) &&
          !jw_listed(jw_ckpts[index].allowed, jw_ckpts[index].listed[i])) begin
        jw_fail($sformatf(
                "root of checkpoint %0d lists superblock %0d, which the journal does not show open",
                index, jw_ckpts[index].listed[i]));
      end
    end
  endfunction

  // Token version of image slot i of checkpoint k
  function automatic logic [47:0] jw_image_version(int k, longint unsigned slot);
    if (k < 0 || k >= jw_ckpts.size()) return '1;
    return {jw_ckpts[k].number, 16'(slot)};
  endfunction

  function automatic void jw_root(longint unsigned number, logic [95:0] payload);
    int unsigned index;
    int unsigned start;
    int unsigned part;
    bit last;
    int unsigned count;
    start = payload[87:68];
    part = payload[67:65];
    last = payload[64];
    count = payload[63:60];
    if (!jw_running || jw_ckpts[$].root_done != NEVER) begin
      jw_fail($sformatf("root record %0d with no checkpoint running", number));
      return;
    end
    index = jw_ckpts.size() - 1;
    if (start != int'(jw_ckpts[index].start % JW_SEQ_MOD)) begin
      jw_fail($sformatf("root record %0d names start sequence %0d, the start record has %0d",
                        number, start, jw_ckpts[index].start % JW_SEQ_MOD));
    end
    if (part != jw_ckpts[index].parts) begin
      jw_fail($sformatf("root record %0d is part %0d, expected part %0d", number, part,
                        jw_ckpts[index].parts));
    end
    if (part == 0) begin
      // Part 0 names the image and the blocks of its own table slots, and lists no superblock
      if (count != 0 || payload[59:57] != 0) begin
        jw_fail($sformatf("root part 0 (record %0d) has count %0d and bits 59:57 %0h", number,
                          count, payload[59:57]));
      end
      jw_ckpts[index].image = payload[30:0];
      jw_ckpts[index].table_block[0] = payload[43:31];
      jw_ckpts[index].table_block[1] = payload[56:44];
      jw_ckpts[index].root_first = number;
      jw_ckpts[index].root_written = cycle;
    end else begin
      if (count == 0 || count > JW_ROOT_SBS || (!last && count != JW_ROOT_SBS)) begin
        jw_fail($sformatf("root record %0d lists %0d superblocks with last part %0d", number,
                          count, last));
      end
      for (int i = 0; i < JW_ROOT_SBS; i++) begin
        if (i >= int'(count)) begin
          if (payload[i*12+:12] != 0) begin
            jw_fail($sformatf("root record %0d has superblock field %0d set past its count",
                              number, i));
          end
          continue;
        end
        if (payload[i*12+:12] >= jw_superblocks) begin
          jw_fail($sformatf("root record %0d lists superblock %0d", number, payload[i*12+:12]));
        end
        jw_ckpts[index].listed.push_back(payload[i*12+:12]);
      end
    end
    jw_ckpts[index].parts++;
    if (jw_ckpts[index].parts > JW_ROOT_PARTS) begin
      jw_fail($sformatf("root of checkpoint %0d has more than %0d parts", index, JW_ROOT_PARTS));
    end
    jw_in_root = 1;
    if (last) begin
      jw_ckpts[index].root_done = cycle;
      jw_check_root_list(index);
    end
  endfunction

  function automatic void jw_superblock_record(longint unsigned number, logic [3:0] kind,
                                               logic [95:0] payload);
    int unsigned sb;
    sb = payload[11:0];
    if (sb >= jw_superblocks) begin
      jw_fail($sformatf("%0s record %0d names superblock %0d", jw_kind_name(kind), number, sb));
      return;
    end
    case (kind)
      JW_SB_OPEN: begin
        if (payload[14] != 0) jw_fail($sformatf("open record %0d has the erase-fail bit", number));
        if (payload[15] && payload[13:12] != 0) begin
          jw_fail($sformatf("open record %0d of a checkpoint superblock names stream %0d", number,
                            payload[13:12]));
        end
        if (jw_open.exists(sb)) begin
          jw_fail($sformatf("superblock %0d opened again at record %0d without a close", sb,
                            number));
        end
        jw_open[sb] = number;
        if (payload[15]) begin
          jw_ckpt_superblock[sb] = 1;
          jw_ckpt_opens[sb].push_back(cycle);
        end
        jw_open_records[sb].push_back('{number: number, written: cycle});
        // Roots list no checkpoint superblock, and the open limit leaves them out
        if (jw_running && jw_ckpts[$].root_done == NEVER && !payload[15]) begin
          if (jw_in_root) jw_ckpts[$].allowed.push_back(sb);
          else jw_ckpts[$].expected.push_back(sb);
        end
        if (jw_running && !payload[15]) begin
          jw_ckpts[$].opens++;
          if (jw_ckpts[$].opens > JW_OPENS_PER_CKPT) begin
            jw_fail($sformatf("open record %0d is open %0d since start record %0d", number,
                              jw_ckpts[$].opens, jw_ckpts[$].start));
          end
        end
      end
      JW_SB_CLOSE: begin
        if (payload[14] != 0) jw_fail($sformatf("close record %0d has the erase-fail bit", number));
        jw_open.delete(sb);
        jw_close_count++;
      end
      JW_SB_ERASE: begin
        if (payload[15] != 0 || payload[13:12] != 0) begin
          jw_fail($sformatf("erase record %0d has bits 15:12 = %0h", number, payload[15:12]));
        end
        if (payload[31:16] != 16'(jw_erase_count.exists(sb) ? jw_erase_count[sb] + 1 : 1)) begin
          jw_fail($sformatf("erase record %0d of superblock %0d carries erase count %0d after %0d",
                            number, sb, payload[31:16],
                            jw_erase_count.exists(sb) ? jw_erase_count[sb] : 0));
        end
        jw_erase_count[sb] = payload[31:16];
        jw_erase_records[sb].push_back(number);
        jw_ckpt_superblock.delete(sb);
        if (jw_running) begin
          jw_ckpts[$].erases++;
          if (jw_ckpts[$].erases > JW_ERASES_PER_CKPT) begin
            jw_fail($sformatf("erase record %0d is erase %0d since start record %0d", number,
                              jw_ckpts[$].erases, jw_ckpts[$].start));
          end
        end
      end
      JW_SB_ERASE_START: begin
        if (jw_open.exists(sb)) begin
          jw_fail($sformatf("erase-start record %0d of superblock %0d, which is open", number, sb));
        end
        jw_erase_starts[sb].push_back(number);
        if (jw_running) begin
          jw_ckpts[$].erases++;
          if (jw_ckpts[$].erases > JW_ERASES_PER_CKPT) begin
            jw_fail($sformatf("erase-start record %0d is erase %0d since start record %0d",
                              number, jw_ckpts[$].erases, jw_ckpts[$].start));
          end
        end
      end
      JW_SB_RETIRE: jw_open.delete(sb);
      default: ;
    endcase
  endfunction

  function automatic void jw_map_record(longint unsigned number, logic [3:0] kind,
                                        logic [95:0] payload);
    longint unsigned map_page;
    map_page = kind == JW_MAP_LOST ? payload[78:48] : payload[49:31];
    if (map_page >= jw_map_pages) begin
      jw_fail($sformatf("%0s record %0d names map page %0d", jw_kind_name(kind), number, map_page));
      return;
    end
    if (kind == JW_DIR_DELTA) begin
      jw_dir_records[map_page].push_back(number);
      if (jw_running && !jw_in_root) jw_ckpts[$].dir_records++;
    end else begin
      jw_lost_records[map_page].push_back(number);
    end
  endfunction

  function automatic void jw_remap_record(longint unsigned number, logic [95:0] payload);
    longint unsigned block;
    if (payload[58:47] >= jw_superblocks || payload[46:39] >= jw_dies ||
        payload[38:37] >= jw_planes) begin
      jw_fail($sformatf("remap record %0d names superblock %0d, die %0d, plane %0d", number,
                        payload[58:47], payload[46:39], payload[38:37]));
      return;
    end
    block = (longint'(payload[58:47]) * jw_dies + payload[46:39]) * jw_planes + payload[38:37];
    jw_remap_records[block].push_back(number);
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
      jw_fail($sformatf("first record written with %0d of %0d slots cleared by the format",
                        jw_cleared.num(), jw_slots));
    end
    record.kind = bits[127:124];
    record.seq = bits[123:104];
    record.payload = bits[103:8];
    record.slot = slot;
    record.written = cycle;
    record.acked = NEVER;
    record.fill = number + 1 - jw_tail;
    if (record.kind < 1 || record.kind > JW_SB_ERASE_START || record.kind == JW_BLK_DELTA) begin
      jw_fail($sformatf("record %0d in slot %0d has kind %0d", number, slot, record.kind));
    end else if (jw_crc(bits[127:8]) != bits[7:0]) begin
      jw_fail($sformatf("record %0d (%0s) in slot %0d has check %02h, expected %02h", number,
                        jw_kind_name(record.kind), slot, bits[7:0], jw_crc(bits[127:8])));
    end
    if (slot != number % jw_slots || record.seq != number % JW_SEQ_MOD) begin
      jw_fail($sformatf("record %0d written to slot %0d with sequence %0d", number, slot,
                        record.seq));
    end
    if ((record.payload >> jw_payload_width(record.kind)) != 0) begin
      jw_fail($sformatf("%0s record %0d has payload bits set above bit %0d",
                        jw_kind_name(record.kind), number, jw_payload_width(record.kind) - 1));
    end

    // ROOM
    // The monitor stops at the first cut, so it sees no rebuild, which alone may use the last
    // JW_REBUILD_ROOM slots
    limit = record.kind inside {JW_TRIM, JW_UNC} ? jw_slots - jw_reserve :
        record.kind inside {JW_CKPT_START, JW_CKPT_ROOT} ? jw_slots - JW_REBUILD_ROOM :
        jw_slots - JW_CKPT_ONLY - JW_REBUILD_ROOM;
    if (record.fill > limit) begin
      jw_fail($sformatf("%0s record %0d written at fill %0d, its limit is %0d",
                        jw_kind_name(record.kind), number, record.fill, limit));
    end
    if (!(record.kind inside {JW_TRIM, JW_UNC}) && record.fill > jw_slots - jw_reserve) begin
      jw_reserve_records++;
    end
    jw_log.push_back(record);
    if (jw_running && record.fill > jw_ckpts[$].fill_max) jw_ckpts[$].fill_max = record.fill;

    case (record.kind)
      JW_TRIM, JW_UNC: begin
        if (!jw_version_seen || record.payload[47:0] > jw_version_max) begin
          jw_version_max = record.payload[47:0];
        end
        jw_version_seen = 1;
      end
      JW_CKPT_START: jw_start(number, record.payload, record.fill);
      JW_CKPT_ROOT: jw_root(number, record.payload);
      JW_SB_OPEN, JW_SB_CLOSE, JW_SB_ERASE, JW_SB_RETIRE, JW_SB_ERASE_START:
      jw_superblock_record(number, record.kind, record.payload);
      JW_DIR_DELTA, JW_MAP_LOST: jw_map_record(number, record.kind, record.payload);
      JW_REMAP: jw_remap_record(number, record.payload);
      default: ;
    endcase

    // TRIGGERS
    jw_arm_triggers(number, record.fill);
    if (jw_high_armed != NEVER && number - jw_high_armed > JW_TRIGGER_SLACK) begin
      jw_fail($sformatf(
              "no start record within %0d records of the fill reaching JOURNAL_HIGH %0d at record %0d",
              JW_TRIGGER_SLACK, jw_high, jw_high_armed));
      jw_high_armed = NEVER;
    end
    if (jw_closes_armed != NEVER && number - jw_closes_armed > JW_TRIGGER_SLACK) begin
      jw_fail($sformatf("no start record within %0d records of close %0d at record %0d",
                        JW_TRIGGER_SLACK, jw_closes, jw_closes_armed));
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
    bit zero_half;
    longint unsigned first;
    numbers.delete();
    if (!jw_on) return;
    if (jw_entries_on) jw_entry_beat(line_addr, after);
    byte_addr = line_addr << 5;
    if (byte_addr < jw_base || byte_addr >= jw_base + jw_slots * 16) return;
    if (jw_rearm) begin
      zero_half = 0;
      for (int h = 0; h < 2; h++) begin
        if (strb[h*16+:16] != 0 && after[h*128+:128] == '0) zero_half = 1;
      end
      if (!zero_half) begin
        for (int h = 0; h < 2; h++) if (strb[h*16+:16] != 0) jw_before_clear++;
        return;
      end
      jw_rearm = 0;
      first = jw_ckpt_first + jw_ckpts.size();
      jw_begin(jw_base, jw_rearm_size, jw_rearm_high, jw_rearm_closes, jw_superblocks);

      // Checkpoint numbers go on from the last one handed out before the format
      jw_ckpt_first = first;
    end
    for (int h = 0; h < 2; h++) begin
      half = strb[h*16+:16];
      if (half == 0) continue;
      if (half != '1) begin
        jw_fail($sformatf("write of slot %0d with strobes %04h", (byte_addr - jw_base) / 16 + h,
                          half));
      end
      number = jw_record(int'((byte_addr - jw_base) / 16 + h), after[h*128+:128]);
      if (number != NEVER) numbers.push_back(number | (jw_epoch << JW_EPOCH_SHIFT));
    end
  endfunction

  // The write response of a beat, first visible to the block at cycle when
  function automatic void jw_ack(longint unsigned numbers[$], longint unsigned when);
    longint unsigned number;
    foreach (numbers[i]) begin
      if ((numbers[i] >> JW_EPOCH_SHIFT) != jw_epoch) continue;
      number = numbers[i] & JW_NUMBER_MASK;
      jw_log[number].acked = when;
      jw_acked_records++;
      if (jw_log[number].kind != JW_CKPT_ROOT || !jw_log[number].payload[64]) continue;
      foreach (jw_ckpts[k]) begin
        if (jw_ckpts[k].root_done != NEVER && jw_ckpts[k].root_acked == NEVER &&
            jw_ckpts[k].root_first <= number) begin
          jw_ckpts[k].root_acked = when;
          jw_acked_checkpoints++;
          jw_tail = jw_ckpts[k].start;
          if (k == jw_ckpts.size() - 1) begin
            jw_running = 0;
            // A trigger that held while the checkpoint ran is due now
            jw_arm_triggers(jw_log.size(), jw_fill());
          end
          break;
        end
      end
    end
  endfunction

endpackage
