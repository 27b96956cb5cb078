// Journal writer bench: producers, a DRAM model and an independent model of the record format.
module tb_ckpt;
  import mm_pkg::*;

  localparam int unsigned PRODUCERS = 7;
  localparam int unsigned P_CMD = 0;
  localparam int unsigned P_MSHR = 1;
  localparam int unsigned P_GC = 2;
  localparam int unsigned P_ALLOC = 3;
  localparam int unsigned P_BLK = 4;
  localparam int unsigned P_GTD = 5;
  localparam int unsigned P_FAIL = 6;
  localparam longint unsigned JOURNAL_BASE = 64'h00_B800_0000;
  localparam longint unsigned BLK_BASE = 64'h00_9000_0000;
  localparam int unsigned SEQ_RANGE = 1 << MM_JOURNAL_SEQ_W;
  localparam int unsigned IN_FLIGHT_RECORDS = 32;
  localparam int unsigned EXTRA_SBS = 16;  // opens taken between a start record and its root
  localparam int unsigned ERASES = 32;  // erase and erase-start records from a start to its root
  localparam int unsigned EVENT_ROOM = 16;  // slots that only start and root records take
  localparam int unsigned REBUILD_ROOM = 8;  // slots below those, open only after a head take-up

  // A small geometry, so that images fill checkpoint superblocks within one test
  localparam int unsigned CHANNELS = 4;
  localparam int unsigned WAYS = 2;
  localparam int unsigned PLANES = 4;
  localparam int unsigned PAGES_PER_BLOCK = 4;
  localparam int unsigned SUPERBLOCKS = 256;
  localparam int unsigned LOGICAL_PAGES = 1000000;
  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned UNIT_SLOTS = PLANES * 4;
  localparam int unsigned SB_UNITS = DIES * PAGES_PER_BLOCK;
  localparam int unsigned MAP_PAGES = (LOGICAL_PAGES + 4095) / 4096;
  localparam int unsigned IMAGE_DIR_SLOTS = (MAP_PAGES * 4 + 4095) / 4096;
  localparam int unsigned IMAGE_BLK_SLOTS = (SUPERBLOCKS * DIES * PLANES * 8 + 4095) / 4096;
  localparam int unsigned IMAGE_COPY_OFFSET = (IMAGE_BLK_SLOTS + UNIT_SLOTS * DIES - 1) /
      (UNIT_SLOTS * DIES) * UNIT_SLOTS * DIES;
  localparam int unsigned IMAGE_SLOTS = IMAGE_DIR_SLOTS + IMAGE_COPY_OFFSET + IMAGE_BLK_SLOTS;
  localparam int unsigned IMAGE_UNITS = (IMAGE_SLOTS + UNIT_SLOTS - 1) / UNIT_SLOTS;
  localparam int unsigned SB_ENTRIES = DIES * PLANES;
  localparam int unsigned TABLE_SLOTS = (SB_ENTRIES * 8 + 4095) / 4096;
  localparam int unsigned FIRST_CKPT_SB = 200;  // checkpoint superblocks the bench grants
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  typedef struct {
    journal_event_t event_data;
    longint unsigned presented;
    longint unsigned accepted;
    bit committed;
    longint unsigned seq;
    bit entry;  // the record changes a DRAM table entry
    longint unsigned landed;  // cycle from which that entry write is answered
  } sent_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic csr_ckpt_format;
  logic csr_ckpt_format_busy;
  logic ckpt_csr_settled;

  logic [PRODUCERS-1:0] event_valid;
  logic [PRODUCERS-1:0] event_ready;
  logic [PRODUCERS-1:0] event_ack;
  journal_event_t event_data[PRODUCERS];

  logic cmd_ckpt_flush_valid;
  logic cmd_ckpt_flush_ready;
  logic ckpt_cmd_flush_done;
  logic ckpt_mshr_writeback;
  logic mshr_ckpt_writeback_done;
  logic ckpt_mshr_reserve;
  logic ckpt_alloc_open_hold;
  logic ckpt_enable_hold;
  journal_seq_t csr_ckpt_reserve;
  version_t xlt_ckpt_version;
  version_t version_at_trigger;

  logic ckpt_dram_ar_valid;
  logic ckpt_dram_ar_ready;
  dram_a_t ckpt_dram_ar;
  logic dram_ckpt_r_valid;
  dram_r_t dram_ckpt_r;
  logic ckpt_dram_aw_valid;
  logic ckpt_dram_aw_ready;
  dram_a_t ckpt_dram_aw;
  logic ckpt_dram_w_valid;
  logic ckpt_dram_w_ready;
  dram_w_t ckpt_dram_w;
  logic dram_ckpt_b_valid;
  dram_b_t dram_ckpt_b;

  ckpt_stat_t ckpt_csr_stat;
  journal_seq_t ckpt_csr_fill;
  logic ckpt_csr_busy;

  logic ckpt_blk_take_valid;
  logic ckpt_blk_take_ready;
  logic blk_ckpt_grant_valid;
  sb_t blk_ckpt_grant;
  logic ckpt_blk_release_valid;
  logic ckpt_blk_release_ready;
  sb_t ckpt_blk_release;
  logic ckpt_alloc_image_valid;
  logic ckpt_alloc_image_ready;
  image_unit_t ckpt_alloc_image;
  logic alloc_ckpt_image_done_valid;
  logic alloc_ckpt_image_failed;
  logic alloc_ckpt_image_fail_busy;
  logic alloc_ckpt_image_no_spare;
  logic ckpt_gtd_fence;
  logic gtd_ckpt_fenced;
  logic blk_ckpt_settled;
  logic gc_blk_erased_valid;
  logic gc_blk_erased_ready;

  // SETTINGS
  string test;
  int unsigned seed;
  int unsigned cycles;
  int unsigned journal_bytes;
  int unsigned records;
  int unsigned ready_percent;
  int unsigned b_latency;
  int unsigned events[PRODUCERS];
  int unsigned rate[PRODUCERS];  // chance in 1,000 per cycle of a new event
  int unsigned flushes;
  int unsigned flush_rate;
  int unsigned writeback_delay;  // longest write-back pass in cycles
  int unsigned reserve;
  int unsigned min_flush_holds;
  int unsigned min_open_holds;
  int unsigned min_erase_holds;
  int unsigned sb_wait_limit;
  int unsigned min_wraps;
  int unsigned min_checkpoints;
  bit format_first;
  bit all_kinds;

  // STATE
  int unsigned errors = 0;
  longint unsigned now = 0;
  int unsigned tag = 0;
  journal_event_t to_send[PRODUCERS][$];
  sent_t sent[PRODUCERS][$];
  int unsigned acked[PRODUCERS];
  int unsigned generated[PRODUCERS];
  int unsigned open_by_alloc[$];
  int unsigned next_sb = 0;

  logic [MM_DRAM_DATA_W-1:0] memory[longint unsigned];
  dram_a_t aw_queue[$];
  dram_w_t w_queue[$];
  dram_w_t b_beat_queue[$];
  longint unsigned b_addr_queue[$];
  longint unsigned b_time_queue[$];

  // Format model
  bit clearing = 0;
  int unsigned cleared_beats = 0;
  longint unsigned expect_seq = 0;  // not wrapped
  int unsigned expect_slot = 0;
  longint unsigned model_tail = 0;
  longint unsigned takeup_base = 0;  // records the journal held before the head was taken up
  logic rebuild_head_set = 1'b0;
  bit model_recover = 0;  // from a head take-up to the next root
  int unsigned after_clear_left = 0;  // slots after a taken-up head still to be cleared
  int unsigned after_clear_slot = 0;
  int unsigned after_cleared = 0;
  int unsigned expect_number = 0;  // checkpoint number of the next start record
  int unsigned numbers_checked = 0;
  rebuild_head_t rebuild_head = '0;
  int unsigned kinds_seen[16];

  // Checkpoint model
  bit ckpt_open = 0;
  longint unsigned ckpt_start_seq;
  longint unsigned ckpt_start_time;
  int unsigned ckpt_cause;
  int unsigned ckpt_expect_sbs[int unsigned];
  int unsigned ckpt_root_sbs[int unsigned];
  int unsigned ckpt_next_part;
  int unsigned root_opens;
  bit root_listing;
  int unsigned open_set[int unsigned];
  int unsigned roots = 0;
  int unsigned closes_cause = 0;
  int closes_since_start = 0;
  int unsigned high_cause = 0;
  longint unsigned root_start_times[$];
  longint unsigned root_times[$];
  int unsigned flush_needs[$][PRODUCERS];  // records of each producer a flush waits for
  int unsigned flush_done_count = 0;
  int unsigned flush_holds = 0;
  int unsigned open_holds = 0;
  int unsigned erase_holds = 0;
  int unsigned root_erases;
  int unsigned most_opens = 0;
  int unsigned most_erases = 0;
  int unsigned reserve_flag_cycles = 0;
  int unsigned writebacks = 0;
  int unsigned writeback_dones = 0;
  longint unsigned writeback_due = 0;
  bit writeback_waiting = 0;
  int unsigned stat_records = 0;
  int unsigned stat_checkpoints = 0;
  int unsigned full_cycles = 0;
  int unsigned reserve_waits = 0;
  int unsigned min_reserve_waits;

  // Image model
  int unsigned image_fail_rate;  // chance in 1,000 that an image program fails
  int unsigned image_latency;  // longest program time of an image unit
  int unsigned entry_stall;  // longest time from the acknowledge to the answer of an entry write
  int unsigned report_delay;  // longest path of an erase acknowledge through mm_gc
  int unsigned min_late_fences;
  int unsigned no_spare_rate;  // chance in 1,000 that mm_fail finds no spare for a failed image unit
  longint unsigned answer_due[$];  // answers of mm_fail to failed image units
  bit answer_skip[$];
  bit attempt_no_spare = 0;
  int unsigned failed_attempt_sb;
  int unsigned no_spare_moves = 0;
  int unsigned min_no_spare_moves;
  longint unsigned gtd_fence_due = NEVER;  // cycle of the fence answer of mm_gtd
  int unsigned erase_reports[$];  // index of the erase record of mm_gc behind each report
  longint unsigned report_due[$];
  longint unsigned blk_step_end = 0;  // the erase step of mm_blk runs until this cycle
  int unsigned remaps_open = 0;  // remaps that hold the erase step until their write is answered
  int unsigned erases_in_gc = 0;  // erase records offered and not yet handed to mm_blk
  bit fence_checked = 0;
  longint unsigned writeback_done_time = 0;
  int unsigned late_fences = 0;  // images whose fence waited more than four cycles for an entry
  int unsigned image_sb = 0;  // open checkpoint superblock
  bit image_sb_valid = 0;
  bit image_sb_opened = 0;  // its open record is in the journal
  bit image_take_pending = 0;
  longint unsigned grant_due = 0;
  int unsigned next_ckpt_sb = FIRST_CKPT_SB;
  int unsigned image_next_unit = 0;  // next unit of the open superblock
  int unsigned attempt_first = 0;  // unit of image slot 0 in the running attempt
  int unsigned attempt_units = 0;
  int unsigned attempt_answers = 0;
  bit attempt_failed = 0;
  bit image_complete = 0;
  logic [30:0] image_expected;
  bit writeback_finished = 0;
  longint unsigned unit_due[$];
  int unsigned closed_ckpt_sbs[int unsigned];  // value 1 once a root followed the close
  int unsigned images_written = 0;
  int unsigned image_attempts_failed = 0;
  int unsigned ckpt_sbs_taken = 0;
  int unsigned ckpt_sbs_released = 0;
  int unsigned min_ckpt_sbs;
  int unsigned min_image_fails;

  // DUT
  mm_ckpt #(
      .CHANNELS(CHANNELS),
      .WAYS(WAYS),
      .PLANES(PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS(SUPERBLOCKS),
      .LOGICAL_PAGES(LOGICAL_PAGES),
      .REBUILD_ROOM (REBUILD_ROOM)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .csr_ckpt_format         (csr_ckpt_format),
      .csr_ckpt_format_busy    (csr_ckpt_format_busy),
      .csr_ckpt_reserve        (csr_ckpt_reserve),
      .xlt_ckpt_version        (xlt_ckpt_version),
      .rebuild_ckpt_head_set   (rebuild_head_set),
      .rebuild_ckpt_head       (rebuild_head),
      .rebuild_ckpt_busy       (1'b0),
      .cmd_ckpt_event_valid    (event_valid[P_CMD]),
      .cmd_ckpt_event_ready    (event_ready[P_CMD]),
      .cmd_ckpt_event          (event_data[P_CMD]),
      .ckpt_cmd_event_ack      (event_ack[P_CMD]),
      .mshr_ckpt_event_valid   (event_valid[P_MSHR]),
      .mshr_ckpt_event_ready   (event_ready[P_MSHR]),
      .mshr_ckpt_event         (event_data[P_MSHR]),
      .ckpt_mshr_event_ack     (event_ack[P_MSHR]),
      .gc_ckpt_event_valid     (event_valid[P_GC]),
      .gc_ckpt_event_ready     (event_ready[P_GC]),
      .gc_ckpt_event           (event_data[P_GC]),
      .ckpt_gc_event_ack       (event_ack[P_GC]),
      .alloc_ckpt_event_valid  (event_valid[P_ALLOC]),
      .alloc_ckpt_event_ready  (event_ready[P_ALLOC]),
      .alloc_ckpt_event        (event_data[P_ALLOC]),
      .ckpt_alloc_event_ack    (event_ack[P_ALLOC]),
      .gc_ckpt_mark_valid      (event_valid[P_BLK]),
      .gc_ckpt_mark_ready      (event_ready[P_BLK]),
      .gc_ckpt_mark            (event_data[P_BLK]),
      .ckpt_gc_mark_ack        (event_ack[P_BLK]),
      .gtd_ckpt_event_valid    (event_valid[P_GTD]),
      .gtd_ckpt_event_ready    (event_ready[P_GTD]),
      .gtd_ckpt_event          (event_data[P_GTD]),
      .ckpt_gtd_event_ack      (event_ack[P_GTD]),
      .fail_ckpt_event_valid   (event_valid[P_FAIL]),
      .fail_ckpt_event_ready   (event_ready[P_FAIL]),
      .fail_ckpt_event         (event_data[P_FAIL]),
      .ckpt_fail_event_ack     (event_ack[P_FAIL]),
      .cmd_ckpt_flush_valid    (cmd_ckpt_flush_valid),
      .cmd_ckpt_flush_ready    (cmd_ckpt_flush_ready),
      .ckpt_cmd_flush_done     (ckpt_cmd_flush_done),
      .ckpt_mshr_writeback     (ckpt_mshr_writeback),
      .mshr_ckpt_writeback_done(mshr_ckpt_writeback_done),
      .ckpt_mshr_reserve       (ckpt_mshr_reserve),
      .ckpt_alloc_open_hold    (ckpt_alloc_open_hold),
      .ckpt_enable_hold        (ckpt_enable_hold),
      .ckpt_gtd_fence          (ckpt_gtd_fence),
      .gtd_ckpt_fenced         (gtd_ckpt_fenced),
      .blk_ckpt_settled        (blk_ckpt_settled),
      .gc_ckpt_erased_valid    (gc_blk_erased_valid),
      .blk_ckpt_erased_ready   (gc_blk_erased_ready),
      .ckpt_blk_take_valid     (ckpt_blk_take_valid),
      .ckpt_blk_take_ready     (ckpt_blk_take_ready),
      .blk_ckpt_grant_valid    (blk_ckpt_grant_valid),
      .blk_ckpt_grant          (blk_ckpt_grant),
      .ckpt_blk_release_valid  (ckpt_blk_release_valid),
      .ckpt_blk_release_ready  (ckpt_blk_release_ready),
      .ckpt_blk_release        (ckpt_blk_release),
      .ckpt_alloc_image_valid  (ckpt_alloc_image_valid),
      .ckpt_alloc_image_ready  (ckpt_alloc_image_ready),
      .ckpt_alloc_image        (ckpt_alloc_image),
      .alloc_ckpt_image_done_valid(alloc_ckpt_image_done_valid),
      .alloc_ckpt_image_failed (alloc_ckpt_image_failed),
      .alloc_ckpt_image_fail_busy(alloc_ckpt_image_fail_busy),
      .alloc_ckpt_image_no_spare(alloc_ckpt_image_no_spare),
      .ckpt_dram_ar_valid      (ckpt_dram_ar_valid),
      .ckpt_dram_ar_ready      (ckpt_dram_ar_ready),
      .ckpt_dram_ar            (ckpt_dram_ar),
      .dram_ckpt_r_valid       (dram_ckpt_r_valid),
      .dram_ckpt_r             (dram_ckpt_r),
      .ckpt_dram_aw_valid      (ckpt_dram_aw_valid),
      .ckpt_dram_aw_ready      (ckpt_dram_aw_ready),
      .ckpt_dram_aw            (ckpt_dram_aw),
      .ckpt_dram_w_valid       (ckpt_dram_w_valid),
      .ckpt_dram_w_ready       (ckpt_dram_w_ready),
      .ckpt_dram_w             (ckpt_dram_w),
      .dram_ckpt_b_valid       (dram_ckpt_b_valid),
      .dram_ckpt_b             (dram_ckpt_b),
      .ckpt_csr_stat           (ckpt_csr_stat),
      .ckpt_csr_fill           (ckpt_csr_fill),
      .ckpt_csr_busy           (ckpt_csr_busy),
      .ckpt_csr_settled        (ckpt_csr_settled)
  );

  assign csr_ckpt_format_busy = csr_ckpt_format || u_dut.ckpt_csr_clearing;

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic void fail(string message);
    $error("%s", message);
    errors++;
  endfunction

  // CRC-8 WITH A BYTE TABLE
  // The design computes the check bit by bit, and the bench takes it byte by byte from a table.
  byte unsigned crc_table[256];

  function automatic void build_crc_table();
    for (int value = 0; value < 256; value++) begin
      byte unsigned crc = byte'(value);
      for (int step = 0; step < 8; step++) begin
        crc = crc[7] ? byte'((crc << 1) ^ 8'h07) : byte'(crc << 1);
      end
      crc_table[value] = crc;
    end
  endfunction

  function automatic byte unsigned record_crc(logic [127:0] record);
    byte unsigned crc = 8'hFF;
    for (int index = 15; index >= 1; index--) begin
      crc = crc_table[crc^record[index*8+:8]];
    end
    return crc;
  endfunction

  function automatic bit record_valid(logic [127:0] record);
    int unsigned kind = record[127:124];
    return kind >= 1 && kind <= 13 && record_crc(record) == record[7:0];
  endfunction

  function automatic int unsigned serial_newer(int unsigned a, int unsigned b);
    int unsigned difference = (a - b) % SEQ_RANGE;
    return difference != 0 && difference < SEQ_RANGE / 2;
  endfunction

  function automatic bit stream_open(journal_event_t value);
    journal_sb_t sb_record = journal_sb_t'(value.payload[$bits(journal_sb_t)-1:0]);
    return value.kind == JR_SB_OPEN && sb_record.stream != STREAM_MAP;
  endfunction

  function automatic version_t start_version(logic [MM_JOURNAL_PAYLOAD_W-1:0] payload);
    return payload[82:35];
  endfunction

  // EVENT GENERATION
  function automatic journal_event_t make_event(int unsigned producer, int unsigned choice);
    journal_event_t value;
    journal_trim_t trim;
    journal_unc_t unc;
    journal_sb_t sb_record;
    journal_remap_t remap;
    journal_dir_t dir;
    value = '0;
    tag++;
    case (producer)
      P_CMD: begin
        trim  = '{lpn: lpn_t'(tag), version: version_t'({$urandom, $urandom})};
        value = '{kind: JR_TRIM, payload: MM_JOURNAL_PAYLOAD_W'(trim)};
      end
      P_MSHR: begin
        unc   = '{map: 1'b1, id: 31'(tag), version: version_t'($urandom)};
        value = '{kind: JR_UNC, payload: MM_JOURNAL_PAYLOAD_W'(unc)};
      end
      P_GC: begin
        if (choice % 3 == 0) begin
          unc   = '{map: 1'b0, id: 31'(tag), version: version_t'($urandom)};
          value = '{kind: JR_UNC, payload: MM_JOURNAL_PAYLOAD_W'(unc)};
        end else if (choice % 3 == 1) begin
          sb_record = '{
              erase: 16'($urandom),
              ckpt: 1'b0,
              fail: 1'($urandom),
              stream: STREAM_GC,
              sb: sb_t'(1000 + tag % 1000)
          };
          value = '{kind: JR_SB_ERASE, payload: MM_JOURNAL_PAYLOAD_W'(sb_record)};
          if ((choice / 3) % 2 == 1) begin
            sb_record.erase = '0;
            sb_record.fail = 1'b0;
            sb_record.stream = ((choice / 6) % 2 == 1) ? STREAM_MAP : STREAM_HOT;
            value = '{kind: JR_SB_ERASE_START, payload: MM_JOURNAL_PAYLOAD_W'(sb_record)};
          end
        end else begin
          dir   = '{mpn: mpn_t'(tag), ppa: ppa_t'($urandom)};
          value = '{kind: JR_MAP_LOST, payload: MM_JOURNAL_PAYLOAD_W'(dir)};
        end
      end
      P_ALLOC: begin
        if (open_by_alloc.size() > 0 && (choice % 2 == 1 || open_by_alloc.size() >= 6)) begin
          int unsigned pick = $urandom_range(0, open_by_alloc.size() - 1);
          sb_record = '{
              erase: '0,
              ckpt: 1'b0,
              fail: 1'b0,
              stream: stream_e'(pick % 4),
              sb: sb_t'(open_by_alloc[pick])
          };
          open_by_alloc.delete(pick);
          value = '{kind: JR_SB_CLOSE, payload: MM_JOURNAL_PAYLOAD_W'(sb_record)};
        end else begin
          sb_record = '{
              erase: '0,
              ckpt: 1'b0,
              fail: 1'b0,
              stream: stream_e'(choice % 4),
              sb: sb_t'(next_sb)
          };
          open_by_alloc.push_back(next_sb);
          next_sb = (next_sb + 1) % 900;
          value   = '{kind: JR_SB_OPEN, payload: MM_JOURNAL_PAYLOAD_W'(sb_record)};
        end
      end
      P_BLK: begin
        if (choice % 2 == 0) begin
          remap = '{
              sb: sb_t'(2000 + tag % 1000),
              die: die_t'($urandom),
              plane: 2'($urandom),
              map: '{
                  state: 3'd1,
                  switch_page: page_t'(tag),
                  spare: pblock_t'($urandom),
                  pblock: pblock_t'($urandom)
              }
          };
          value = '{kind: JR_REMAP, payload: MM_JOURNAL_PAYLOAD_W'(remap)};
        end else begin
          sb_record = '{
              erase: '0,
              ckpt: 1'b0,
              fail: 1'b0,
              stream: STREAM_HOT,
              sb: sb_t'(2000 + tag % 1000)
          };
          value = '{kind: JR_SB_RETIRE, payload: MM_JOURNAL_PAYLOAD_W'(sb_record)};
        end
      end
      P_GTD: begin
        dir   = '{mpn: mpn_t'(tag), ppa: ppa_t'($urandom)};
        value = '{kind: JR_DIR_DELTA, payload: MM_JOURNAL_PAYLOAD_W'(dir)};
      end
      default: begin
        if (choice % 2 == 0) begin
          remap = '{
              sb: sb_t'(3000 + tag % 1000),
              die: die_t'($urandom),
              plane: 2'($urandom),
              map: '{
                  state: 3'd1,
                  switch_page: page_t'(tag),
                  spare: pblock_t'($urandom),
                  pblock: pblock_t'($urandom)
              }
          };
          value = '{kind: JR_REMAP, payload: MM_JOURNAL_PAYLOAD_W'(remap)};
        end else begin
          sb_record = '{
              erase: '0,
              ckpt: 1'b0,
              fail: 1'b0,
              stream: STREAM_HOT,
              sb: sb_t'(3000 + tag % 1000)
          };
          value = '{kind: JR_SB_RETIRE, payload: MM_JOURNAL_PAYLOAD_W'(sb_record)};
        end
      end
    endcase
    return value;
  endfunction

  // JOURNAL MODEL
  function automatic bit same_set(int unsigned a[int unsigned], int unsigned b[int unsigned]);
    if (a.size() != b.size()) return 0;
    foreach (a[key]) if (!b.exists(key)) return 0;
    return 1;
  endfunction

  function automatic void match_record(logic [127:0] record, longint unsigned seq);
    journal_kind_e kind = journal_kind_e'(record[127:124]);
    logic [MM_JOURNAL_PAYLOAD_W-1:0] payload = record[103:8];
    bit found = 0;
    for (int producer = 0; producer < PRODUCERS && !found; producer++) begin
      foreach (sent[producer][index]) begin
        if (!sent[producer][index].committed) begin
          if (sent[producer][index].event_data.kind == kind &&
              sent[producer][index].event_data.payload == payload) begin
            sent[producer][index].committed = 1;
            sent[producer][index].seq = seq;
            found = 1;
          end
          break;
        end
      end
    end
    if (!found) begin
      fail($sformatf(
           "record %0d of kind %0d matches no event at the head of its producer", seq, kind));
    end
  endfunction

  function automatic void checkpoint_record(logic [127:0] record, longint unsigned seq);
    journal_kind_e kind = journal_kind_e'(record[127:124]);
    logic [MM_JOURNAL_PAYLOAD_W-1:0] payload = record[103:8];
    journal_start_t start;
    journal_root_t root;
    if (kind == JR_CKPT_START) begin
      start = journal_start_t'(payload[$bits(journal_start_t)-1:0]);
      if (ckpt_open) fail("a checkpoint started before the previous one wrote its root");
      // The record carries the next version, one above the last one stamped
      if (start_version(
              payload
          ) <= version_at_trigger || start_version(
              payload
          ) > xlt_ckpt_version + 1) begin
        fail($sformatf(
             "start record carries version %0d, the counter ran from %0d to %0d",
             start_version(
                 payload
             ),
             version_at_trigger,
             xlt_ckpt_version
             ));
      end
      if (payload[MM_JOURNAL_PAYLOAD_W-1:83] != '0) begin
        fail("start record has bits set above its payload");
      end
      if (start.cause == '0) fail("start record without a cause");
      if (start.number != expect_number) begin
        fail($sformatf("start record number %0d, expected %0d", start.number, expect_number));
      end
      expect_number++;
      numbers_checked++;
      if (start.cause[1]) high_cause++;
      if (start.cause[2]) closes_cause++;
      // Closes name the cause only once CKPT_CLOSES of them lie between two start records
      if (start.cause[2] && closes_since_start < int'(cfg.ckpt_closes)) begin
        fail(
            $sformatf(
            "start record names closes after %0d of %0d closes", closes_since_start, cfg.ckpt_closes
            ));
      end
      closes_since_start = 0;
      ckpt_open = 1;
      root_listing = 1;
      ckpt_start_seq = seq;
      ckpt_start_time = now;
      ckpt_expect_sbs = open_set;
      ckpt_root_sbs.delete();
      ckpt_next_part = 0;
      root_opens = 0;
      root_erases = 0;
    end else begin
      root = journal_root_t'(payload[$bits(journal_root_t)-1:0]);
      if (!ckpt_open) fail("root record outside a checkpoint");
      if (payload[MM_JOURNAL_PAYLOAD_W-1:$bits(journal_root_t)] != '0) begin
        fail("root record has bits set above its payload");
      end
      if (int'(root.start) != int'(ckpt_start_seq % SEQ_RANGE)) begin
        fail(
            $sformatf(
            "root names start %0d, the start record was %0d", root.start, ckpt_start_seq % SEQ_RANGE
            ));
      end
      if (root.part != 3'(ckpt_next_part)) fail("root parts out of order");
      if (root.part == 0) begin
        // Part 0 names the image, and no image is built
        if (!image_complete) fail("root written before every unit of its image was programmed");
        if (root.count != 0 || root.sbs != 60'({table_blocks_expected(), image_expected})) begin
          fail($sformatf("root part 0 holds %015h, the image starts at %08h with table blocks %07h",
                         root.sbs, image_expected, table_blocks_expected()));
        end
        if (table_reads != TABLE_SLOTS) begin
          fail($sformatf("root part 0 after %0d reads of the image's own entries", table_reads));
        end
        images_written++;
      end else begin
        if (root.count == 0 || root.count > MM_JOURNAL_ROOT_SBS) begin
          fail("root part lists no superblock or too many");
        end
        if (!root.last && root.count != MM_JOURNAL_ROOT_SBS) begin
          fail("a root part before the last is not full");
        end
        for (int entry = 0; entry < MM_JOURNAL_ROOT_SBS; entry++) begin
          if (entry < int'(root.count)) ckpt_root_sbs[int'(root.sbs[entry])] = 1;
          else if (root.sbs[entry] != '0) fail("unused root entry is not zero");
        end
      end
      ckpt_next_part++;
      if (root.last) begin
        if (writeback_dones < writebacks || writebacks == 0) begin
          fail("root written before the write-back pass finished");
        end
        if (!same_set(ckpt_root_sbs, ckpt_expect_sbs)) begin
          fail($sformatf(
               "root lists %0d superblocks, %0d were open at the start or opened since",
               ckpt_root_sbs.size(),
               ckpt_expect_sbs.size()
               ));
        end
        if (root_opens > EXTRA_SBS) begin
          fail($sformatf("%0d opens between a start record and its root", root_opens));
        end
        if (root_erases > ERASES) begin
          fail($sformatf("%0d erases between a start record and its root", root_erases));
        end
        if (root_opens > most_opens) most_opens = root_opens;
        if (root_erases > most_erases) most_erases = root_erases;
        ckpt_open = 0;
        root_listing = 0;
        model_tail = ckpt_start_seq;
        model_recover = 0;
        roots++;
        root_start_times.push_back(ckpt_start_time);
        root_times.push_back(now);
      end
    end
  endfunction

  // IMAGE MODEL
  // Opens and closes with the checkpoint flag come from the image step and follow the superblocks
  // that the bench grants.
  function automatic bit image_record(journal_kind_e kind, journal_sb_t sb_record);
    return (kind == JR_SB_OPEN || kind == JR_SB_CLOSE) && sb_record.ckpt;
  endfunction

  function automatic void image_sb_record(journal_kind_e kind, journal_sb_t sb_record);
    if (!writeback_finished) fail("checkpoint superblock record outside the image step");
    if (sb_record.stream != STREAM_HOT || sb_record.erase != '0 || sb_record.fail) begin
      fail("checkpoint superblock record with stream, erase count or fail bit set");
    end
    if (kind == JR_SB_CLOSE) begin
      if (!image_sb_valid || int'(sb_record.sb) != image_sb || !image_sb_opened) begin
        fail($sformatf("close of checkpoint superblock %0d, the open one is %0d", sb_record.sb,
                       image_sb));
      end
      closed_ckpt_sbs[int'(sb_record.sb)] = 0;
      image_sb_valid = 0;
      image_sb_opened = 0;
    end else begin
      if (!image_sb_valid || int'(sb_record.sb) != image_sb || image_sb_opened) begin
        fail($sformatf("open of checkpoint superblock %0d, which was not granted", sb_record.sb));
      end
      image_sb_opened = 1;
      image_next_unit = 0;
    end
  endfunction

  // OWN TABLE ENTRIES
  // The block-table entries of a checkpoint superblock, made up from their position. About one in
  // three serves from a spare from some page on.
  function automatic blk_map_t table_entry(longint unsigned index);
    blk_map_t entry;
    int unsigned mix = int'(index) * 32'h9E37_79B1 ^ 32'h5BD1_E995;
    entry = '{state: '0, switch_page: '0, spare: MM_NO_SPARE,
              pblock: pblock_t'(index / SB_ENTRIES)};
    if (mix % 3 == 0) begin
      entry.state = 3'b001;
      entry.spare = pblock_t'(SUPERBLOCKS + (mix >> 8) % 64);
      entry.switch_page = page_t'((mix >> 16) % PAGES_PER_BLOCK);
      if ((mix >> 20) % 4 == 0) entry.pblock = pblock_t'(SUPERBLOCKS + 64 + (mix >> 24) % 64);
    end
    return entry;
  endfunction

  // Physical block of each image slot that holds the entries of the image's own superblock
  function automatic logic [25:0] table_blocks_expected();
    logic [25:0] blocks = '0;
    longint unsigned first_slot;
    first_slot = IMAGE_DIR_SLOTS +
        longint'(image_expected) / (SB_UNITS * UNIT_SLOTS) * SB_ENTRIES * 8 / 4096;
    for (int unsigned k = 0; k < TABLE_SLOTS; k++) begin
      longint unsigned ppa = longint'(image_expected) + first_slot + k;
      int unsigned sb = ppa / (SB_UNITS * UNIT_SLOTS);
      int unsigned plane = (ppa / 4) % PLANES;
      int unsigned die = (ppa / UNIT_SLOTS) % DIES;
      int unsigned page = (ppa / (UNIT_SLOTS * DIES)) % PAGES_PER_BLOCK;
      blk_map_t entry = table_entry(longint'(sb) * SB_ENTRIES + die * PLANES + plane);
      blocks[k*13+:13] = (entry.spare != MM_NO_SPARE && page >= entry.switch_page) ?
          entry.spare : entry.pblock;
    end
    return blocks;
  endfunction

  // Single-beat reads of the table, answered in order after a random latency. The reads come
  // only once every unit of the image has answered, and before its root.
  longint unsigned table_read_addr[$];
  longint unsigned table_read_due[$];
  logic [MM_DRAM_LID_W-1:0] table_read_id[$];
  int unsigned table_reads;

  function automatic void sample_table_reads();
    if (ckpt_dram_ar_valid && ckpt_dram_ar_ready) begin
      longint unsigned first_line;
      first_line = BLK_BASE + longint'(image_sb) * SB_ENTRIES * 8;
      if (ckpt_dram_ar.len != 0 || ckpt_dram_ar.addr[4:0] != 0) fail("table read not one aligned beat");
      if (!image_complete || ckpt_next_part != 0) fail("table read outside the image step");
      if (longint'(ckpt_dram_ar.addr) < first_line ||
          longint'(ckpt_dram_ar.addr) >= first_line + SB_ENTRIES * 8) begin
        fail($sformatf("table read at %010h, outside the entries of superblock %0d",
                       ckpt_dram_ar.addr, image_sb));
      end
      table_read_addr.push_back(longint'(ckpt_dram_ar.addr));
      table_read_id.push_back(ckpt_dram_ar.id);
      table_read_due.push_back(now + $urandom_range(2, b_latency + 2));
      table_reads++;
    end
  endfunction

  task automatic drive_table_reads();
    dram_ckpt_r_valid = 1'b0;
    dram_ckpt_r = '0;
    ckpt_dram_ar_ready = $urandom_range(0, 99) < ready_percent;
    if (table_read_due.size() > 0 && table_read_due[0] <= now) begin
      longint unsigned index = (table_read_addr.pop_front() - BLK_BASE) / 8;
      void'(table_read_due.pop_front());
      dram_ckpt_r_valid = 1'b1;
      dram_ckpt_r.id = table_read_id.pop_front();
      dram_ckpt_r.last = 1'b1;
      for (int word = 0; word < 4; word++) begin
        dram_ckpt_r.data[word*64+:37] = table_entry(index + word);
        dram_ckpt_r.data[word*64+37+:27] = 27'($urandom);
      end
    end
  endtask

  // Expected position of image slot 0 from the units the bench accepted
  function automatic logic [30:0] image_ppa(int unsigned sb, int unsigned unit);
    return 31'((longint'(sb) * SB_UNITS + unit) * UNIT_SLOTS);
  endfunction

  // ENTRY WRITES
  // mm_gtd writes a directory entry behind each of its records. mm_blk rewrites the block-table
  // lines of an erase once mm_gc hands over the erased report, and a remap holds the erase step
  // until its line write is answered. Each write is answered up to entry_stall cycles after it may
  // start. The remap holds the step only from the acceptance of its record, because in the design
  // it holds it from before its offer, and a record then kept out of the last slots of the
  // journal stops the checkpoint, which the reserve rules out and these tests do not respect.
  longint unsigned remap_landing[$];

  function automatic bit needs_entry(int unsigned producer, journal_event_t value);
    return producer == P_GTD || (producer == P_GC && value.kind == JR_SB_ERASE) ||
        (producer == P_FAIL && value.kind == JR_REMAP);
  endfunction

  function automatic int first_due_report();
    foreach (report_due[index]) if (report_due[index] <= now) return index;
    return -1;
  endfunction

  task automatic drive_entries();
    gtd_ckpt_fenced = gtd_fence_due != NEVER && now >= gtd_fence_due;
    if (gtd_ckpt_fenced) gtd_fence_due = NEVER;
    for (int index = remap_landing.size() - 1; index >= 0; index--) begin
      if (remap_landing[index] <= now) begin
        remap_landing.delete(index);
        remaps_open--;
      end
    end
    blk_ckpt_settled = now >= blk_step_end && remaps_open == 0;
    gc_blk_erased_valid = first_due_report() >= 0;
    gc_blk_erased_ready = blk_ckpt_settled && $urandom_range(0, 99) < ready_percent;
  endtask

  // The fence of mm_gtd covers the records acknowledged before it, so it is taken ahead of the
  // acknowledges of the same cycle
  task automatic sample_fence();
    if (ckpt_gtd_fence) begin
      gtd_fence_due = now + 1;
      for (int index = 0; index < int'(acked[P_GTD]); index++) begin
        if (sent[P_GTD][index].landed > gtd_fence_due) gtd_fence_due = sent[P_GTD][index].landed;
      end
    end
  endtask

  task automatic sample_entries(int unsigned producer, int unsigned index);
    longint unsigned landing = now + $urandom_range(1, entry_stall);
    if (index >= sent[producer].size() || !sent[producer][index].entry) return;
    if (producer == P_GC) begin
      erase_reports.push_back(index);
      report_due.push_back(now + $urandom_range(1, report_delay));
      return;
    end
    sent[producer][index].landed = landing;
    if (producer == P_FAIL) remap_landing.push_back(landing);
  endtask

  task automatic sample_report();
    int pick;
    if (gc_blk_erased_valid && gc_blk_erased_ready) begin
      pick = first_due_report();
      // The step is busy from the next cycle, and its lines are answered when it ends
      blk_step_end = now + $urandom_range(2, entry_stall + 1);
      sent[P_GC][erase_reports[pick]].landed = blk_step_end;
      erase_reports.delete(pick);
      report_due.delete(pick);
      erases_in_gc--;
    end
  endtask

  // Every entry write of a record ahead of the start record must be answered before the image
  // step takes a superblock or a unit
  function automatic void check_fence(string what);
    longint unsigned latest = 0;
    longint unsigned start = ckpt_open ? ckpt_start_seq : NEVER;
    int unsigned writers[3] = '{P_GTD, P_GC, P_FAIL};
    if (!ckpt_open) fail($sformatf("%s before the start record was written", what));
    foreach (writers[writer]) begin
      int unsigned producer = writers[writer];
      foreach (sent[producer][index]) begin
        if (!sent[producer][index].committed || sent[producer][index].seq >= start) break;
        if (sent[producer][index].entry) begin
          if (sent[producer][index].landed > now) begin
            fail($sformatf("%s before the entry write of record %0d of producer %0d", what,
                           sent[producer][index].seq, producer));
            return;
          end
          if (sent[producer][index].landed > latest) latest = sent[producer][index].landed;
        end
      end
    end
    if (!fence_checked) begin
      fence_checked = 1;
      if (latest > writeback_done_time + 4) late_fences++;
    end
  endfunction

  task automatic drive_image();
    // Superblock take and grant
    blk_ckpt_grant_valid = 1'b0;
    if (image_take_pending && now >= grant_due) begin
      blk_ckpt_grant_valid = 1'b1;
      blk_ckpt_grant = sb_t'(next_ckpt_sb);
      image_sb = next_ckpt_sb;
      image_sb_valid = 1;
      image_sb_opened = 0;
      next_ckpt_sb++;
      ckpt_sbs_taken++;
      image_take_pending = 0;
    end
    ckpt_blk_take_ready = !image_take_pending && $urandom_range(0, 99) < ready_percent;
    drive_entries();
    drive_table_reads();
    ckpt_alloc_image_ready = $urandom_range(0, 99) < ready_percent;
    ckpt_blk_release_ready = $urandom_range(0, 99) < ready_percent;

    // mm_fail answers the failed units in order, and the image may not go on before
    alloc_ckpt_image_no_spare = 1'b0;
    if (answer_due.size() > 0 && answer_due[0] <= now) begin
      void'(answer_due.pop_front());
      alloc_ckpt_image_no_spare = answer_skip.pop_front();
      if (alloc_ckpt_image_no_spare) attempt_no_spare = 1;
    end
    alloc_ckpt_image_fail_busy = answer_due.size() > 0;

    // Program answers in order of their program time
    alloc_ckpt_image_done_valid = 1'b0;
    alloc_ckpt_image_failed = 1'b0;
    if (unit_due.size() > 0 && unit_due[0] <= now) begin
      void'(unit_due.pop_front());
      alloc_ckpt_image_done_valid = 1'b1;
      alloc_ckpt_image_failed = $urandom_range(0, 999) < image_fail_rate;
      attempt_answers++;
      if (alloc_ckpt_image_failed) begin
        attempt_failed = 1;
        failed_attempt_sb = image_sb;
        answer_due.push_back(now + $urandom_range(0, 60));
        answer_skip.push_back($urandom_range(0, 999) < no_spare_rate);
        alloc_ckpt_image_fail_busy = 1'b1;
      end
      if (attempt_answers == IMAGE_UNITS) begin
        if (attempt_failed) begin
          image_attempts_failed++;
        end else begin
          image_complete = 1;
          image_expected = image_ppa(image_sb, attempt_first);
        end
      end
    end
  endtask

  task automatic sample_image();
    if (ckpt_blk_take_valid && ckpt_blk_take_ready) begin
      if (!writeback_finished || image_complete) fail("checkpoint superblock taken outside the image step");
      if (image_sb_valid) fail("checkpoint superblock taken while one is open");
      check_fence("checkpoint superblock taken");
      image_take_pending = 1;
      grant_due = now + $urandom_range(1, 40);
    end
    if (ckpt_alloc_image_valid && ckpt_alloc_image_ready) begin
      image_unit_t unit = ckpt_alloc_image;
      int unsigned number = int'(unit.page) * DIES + int'(unit.die);
      if (!writeback_finished || image_complete) fail("image unit outside the image step");
      if (!image_sb_opened) fail("image unit before the open record of its superblock was written");
      check_fence("image unit");
      if (attempt_units == IMAGE_UNITS) begin
        // A new attempt starts once every unit of the last one has answered
        if (attempt_answers != attempt_units) fail("image restarted before every unit answered");
        attempt_units = 0;
        attempt_answers = 0;
        attempt_failed = 0;
      end
      if (attempt_units == 0) begin
        attempt_first = image_next_unit;
        if (answer_due.size() > 0) fail("image written again before mm_fail answered its fails");
        if (attempt_no_spare) begin
          if (int'(unit.sb) == failed_attempt_sb) begin
            fail("image written again in a superblock whose failed plane has no spare");
          end
          no_spare_moves++;
        end
        attempt_no_spare = 0;
      end
      if (int'(unit.sb) != image_sb || number != image_next_unit ||
          int'(unit.die) >= DIES || int'(unit.page) >= PAGES_PER_BLOCK) begin
        fail($sformatf("image unit sb %0d page %0d die %0d, expected sb %0d unit %0d", unit.sb,
                       unit.page, unit.die, image_sb, image_next_unit));
      end
      if (int'(unit.number) != int'(expect_number - 1)) begin
        fail($sformatf("image unit of checkpoint %0d, the running one is %0d", unit.number,
                       expect_number - 1));
      end
      if (int'(unit.index) != attempt_units * UNIT_SLOTS) begin
        fail($sformatf("image unit %0d of its attempt starts at slot %0d", attempt_units,
                       unit.index));
      end
      if (attempt_units == 0 && image_next_unit + IMAGE_UNITS > SB_UNITS) begin
        fail("image started in a superblock without room for it");
      end
      image_next_unit++;
      attempt_units++;
      unit_due.push_back(now + $urandom_range(1, image_latency));
    end
    // The statistics pulse follows the root acknowledge by one cycle, as the release does at the
    // earliest
    if (ckpt_csr_stat.checkpoint) begin
      foreach (closed_ckpt_sbs[sb]) closed_ckpt_sbs[sb] = 1;
    end
    if (ckpt_blk_release_valid && ckpt_blk_release_ready) begin
      int unsigned sb = int'(ckpt_blk_release);
      if (!closed_ckpt_sbs.exists(sb) || closed_ckpt_sbs[sb] == 0) begin
        fail($sformatf("checkpoint superblock %0d released before a root followed its close", sb));
      end
      closed_ckpt_sbs.delete(sb);
      ckpt_sbs_released++;
    end
  endtask

  function automatic void commit_record(logic [127:0] record, int unsigned slot);
    journal_kind_e kind = journal_kind_e'(record[127:124]);
    journal_sb_t   sb_record = journal_sb_t'(record[8+:$bits(journal_sb_t)]);
    if (record_crc(record) != record[7:0]) fail($sformatf("slot %0d: check mismatch", slot));
    if (record[127:124] == 0 || record[127:124] > 13) fail($sformatf("slot %0d: bad kind", slot));
    if (int'(record[123:104]) != int'(expect_seq % SEQ_RANGE)) begin
      fail($sformatf(
           "slot %0d: sequence %0d, expected %0d", slot, record[123:104], expect_seq % SEQ_RANGE));
    end
    if (slot != expect_slot) fail($sformatf("record in slot %0d, expected %0d", slot, expect_slot));
    if (expect_seq - model_tail >= records) fail("record written over the live journal");
    if ((kind == JR_TRIM || kind == JR_UNC) && expect_seq - model_tail >= records - reserve) begin
      fail("trim or mark written into the reserve");
    end
    if (kind != JR_CKPT_START && kind != JR_CKPT_ROOT && !image_record(kind, sb_record) &&
        expect_seq - model_tail >= records - EVENT_ROOM - (model_recover ? 0 : REBUILD_ROOM)) begin
      fail($sformatf("record of kind %0d written into the last %0d slots", kind,
                     EVENT_ROOM + (model_recover ? 0 : REBUILD_ROOM)));
    end
    if (!model_recover && expect_seq - model_tail >= records - REBUILD_ROOM) begin
      fail($sformatf("record of kind %0d written into the rebuild room", kind));
    end
    if ((kind == JR_SB_ERASE || kind == JR_SB_ERASE_START) && root_listing) root_erases++;
    if (kind == JR_SB_CLOSE) closes_since_start++;
    kinds_seen[int'(kind)]++;
    if (kind == JR_CKPT_START || kind == JR_CKPT_ROOT) begin
      checkpoint_record(record, expect_seq);
    end else if (image_record(kind, sb_record)) begin
      image_sb_record(kind, sb_record);
    end else begin
      match_record(record, expect_seq);
    end
    if (kind == JR_SB_OPEN && !sb_record.ckpt) begin
      open_set[int'(sb_record.sb)] = 1;
      if (root_listing) begin
        ckpt_expect_sbs[int'(sb_record.sb)] = 1;
        root_opens++;
      end
    end
    if ((kind == JR_SB_CLOSE && !sb_record.ckpt) || kind == JR_SB_RETIRE) begin
      open_set.delete(int'(sb_record.sb));
    end
    expect_seq++;
    expect_slot = (expect_slot + 1) % records;
  endfunction

  // Applies a beat when its write response is sent, and checks what it holds.
  function automatic void commit_beat(longint unsigned address, dram_w_t beat);
    longint unsigned offset = address - JOURNAL_BASE;
    logic [MM_DRAM_DATA_W-1:0] old_data;
    if (address < JOURNAL_BASE || offset >= journal_bytes || offset % 32 != 0) begin
      fail($sformatf("write to 0x%0h outside the journal", address));
      return;
    end
    old_data = memory.exists(address) ? memory[address] : '0;
    for (int lane = 0; lane < MM_DRAM_STRB_W; lane++) begin
      if (beat.strb[lane]) old_data[lane*8+:8] = beat.data[lane*8+:8];
    end
    memory[address] = old_data;
    if (!beat.last) fail("beat without last");
    // Slots after a taken-up head are zeroed one at a time, in order, before any record
    if (after_clear_left > 0) begin
      int unsigned half;
      half = (beat.strb == {{16{1'b0}}, {16{1'b1}}}) ? 0 : 1;
      if ((beat.strb != {{16{1'b0}}, {16{1'b1}}} && beat.strb != {{16{1'b1}}, {16{1'b0}}}) ||
          beat.data[half*128+:128] != '0) begin
        fail($sformatf("write to slot %0d before the slots after the head were cleared",
                       offset / 16));
      end else if (int'(offset / 16) + half != after_clear_slot) begin
        fail($sformatf("slot %0d cleared, expected slot %0d", offset / 16 + half,
                       after_clear_slot));
      end
      after_clear_slot = (after_clear_slot + 1) % records;
      after_clear_left--;
      after_cleared++;
      return;
    end
    if (clearing) begin
      if (beat.strb != '1 || beat.data != '0) fail("a format clear beat is not all zero");
      if (offset / 32 != cleared_beats) fail("format clear out of order");
      cleared_beats++;
      if (cleared_beats == records / 2) clearing = 0;
      return;
    end
    for (int half = 0; half < 2; half++) begin
      logic [15:0] lanes = beat.strb[half*16+:16];
      if (lanes == '1) begin
        commit_record(beat.data[half*128+:128], int'(offset / 16) + half);
      end else if (lanes != '0) begin
        fail("a record is written with part of its strobes");
      end
    end
    if (beat.strb == '0) fail("beat without strobes");
  endfunction

  // HEAD FROM A REBUILD
  // The journal holds the records from the tail up to takeup_base - 1 in the slots a writer
  // running since the format would have used, and the writer takes up the head after them. The
  // tail lies a quarter of the journal back, and takeup_base may sit near the wrap of the sequence
  // numbers.
  task automatic take_up_head();
    longint unsigned tail;
    logic [127:0] record;
    longint unsigned address;
    tail = takeup_base - records / 4;
    for (longint unsigned n = tail; n < takeup_base; n++) begin
      record = '0;
      record[127:124] = JR_TRIM;
      record[123:104] = 20'(n % SEQ_RANGE);
      record[103:8] = {$urandom, $urandom, $urandom};
      record[7:0] = record_crc(record);
      address = JOURNAL_BASE + (n % records) / 2 * 32;
      if (!memory.exists(address)) memory[address] = '0;
      memory[address][(n%2)*128+:128] = record;
    end
    // Records that were in flight at the cut, past a hole at the head, carry the sequence numbers
    // the writer gives those slots next
    if ($test$plusargs("stale")) begin
      for (longint unsigned n = takeup_base + 1; n <= takeup_base + MM_REBUILD_WALK; n++) begin
        record = '0;
        record[127:124] = JR_TRIM;
        record[123:104] = 20'(n % SEQ_RANGE);
        record[103:8] = {$urandom, $urandom, $urandom};
        record[7:0] = record_crc(record);
        address = JOURNAL_BASE + (n % records) / 2 * 32;
        if (!memory.exists(address)) memory[address] = '0;
        memory[address][(n%2)*128+:128] = record;
      end
    end
    @(negedge clk);
    rebuild_head_set = 1'b1;
    rebuild_head.slot = journal_seq_t'(takeup_base % records);
    rebuild_head.seq = journal_seq_t'(takeup_base % SEQ_RANGE);
    rebuild_head.tail = journal_seq_t'(tail % SEQ_RANGE);
    rebuild_head.number = $urandom;
    rebuild_head.image_valid = 1'b1;
    rebuild_head.image_sb = sb_t'(FIRST_CKPT_SB - 1);
    @(negedge clk);
    rebuild_head_set = 1'b0;
    expect_seq = takeup_base;
    expect_slot = int'(takeup_base % records);
    model_tail = tail;
    model_recover = 1;
    expect_number = rebuild_head.number;
    after_clear_slot = int'((takeup_base + 1) % records);
    after_clear_left = (records - (takeup_base - tail) > MM_REBUILD_WALK) ? MM_REBUILD_WALK :
        int'(records - (takeup_base - tail)) - 1;
    // The superblock of the root's image waits for the next root like a closed one
    closed_ckpt_sbs[FIRST_CKPT_SB-1] = 0;
    $display("head taken up at sequence %0d, slot %0d, tail %0d", rebuild_head.seq,
             rebuild_head.slot, rebuild_head.tail);
  endtask

  // HEAD AND TAIL AS A REBUILD FINDS THEM
  task automatic check_rebuild_view();
    int unsigned newest = 0;
    int unsigned newest_seq = 0;
    bit any = 0;
    int unsigned head;
    int unsigned slot;
    int unsigned root_start = 0;
    bit root_found = 0;
    bit seen_last = 0;
    int unsigned expect_part;
    logic [127:0] slots[];
    slots = new[records];
    for (int index = 0; index < int'(records); index++) begin
      longint unsigned address = JOURNAL_BASE + longint'(index / 2) * 32;
      logic [MM_DRAM_DATA_W-1:0] beat = memory.exists(address) ? memory[address] : '0;
      slots[index] = beat[(index%2)*128+:128];
      if (record_valid(slots[index])) begin
        if (!any || serial_newer(slots[index][123:104], newest_seq)) begin
          newest = index;
          newest_seq = slots[index][123:104];
        end
        any = 1;
      end
    end
    if (!any) begin
      if (expect_seq != 0) fail("rebuild view: no valid record in the journal");
      return;
    end
    // A quiet journal has no hole among the records that were in flight
    head = newest;
    slot = newest;
    for (
        int step = 0; step < int'(IN_FLIGHT_RECORDS) && longint'(step) + 1 < expect_seq; step++
    ) begin
      int unsigned previous = (slot + records - 1) % records;
      if (!record_valid(
              slots[previous]
          ) || int'(slots[previous][123:104]) !=
              int'((slots[slot][123:104] + SEQ_RANGE - 1) % SEQ_RANGE)) begin
        fail($sformatf("rebuild view: break before slot %0d in a quiet journal", slot));
        break;
      end
      slot = previous;
    end
    if (newest_seq != (expect_seq - 1) % SEQ_RANGE) begin
      fail($sformatf(
           "rebuild view: head sequence %0d, the model wrote up to %0d",
           newest_seq,
           (expect_seq - 1) % SEQ_RANGE
           ));
    end
    // Latest complete root, walking back from the head
    slot = head;
    expect_part = 0;
    for (int step = 0; step < int'(records); step++) begin
      logic [127:0] record = slots[slot];
      journal_root_t root = journal_root_t'(record[8+:$bits(journal_root_t)]);
      if (!record_valid(record)) break;
      if (record[127:124] == JR_CKPT_ROOT) begin
        if (root.last) begin
          seen_last   = 1;
          expect_part = root.part;
        end else if (seen_last) begin
          expect_part = expect_part - 1;
        end
        if (seen_last && root.part == 0) begin
          root_found = 1;
          root_start = root.start;
          break;
        end
      end
      if (step > 0 && int'(record[123:104]) !=
          int'((slots[(slot + 1) % records][123:104] + SEQ_RANGE - 1) % SEQ_RANGE)) begin
        break;
      end
      slot = (slot + records - 1) % records;
    end
    if (roots > 0 && !root_found) fail("rebuild view: no complete root before the head");
    if (root_found && root_start != model_tail % SEQ_RANGE) begin
      fail($sformatf(
           "rebuild view: latest root starts at %0d, the model tail is %0d",
           root_start,
           model_tail % SEQ_RANGE
           ));
    end
    $display("rebuild view: head sequence %0d in slot %0d, latest root start %0d", newest_seq,
             head, root_start);
  endtask

  // ONE CYCLE OF THE BENCH
  // Inputs change after the falling edge, and handshakes are sampled one step later, once the
  // design has settled for the rising edge that follows.
  bit [PRODUCERS-1:0] fire;
  bit aw_fire;
  bit w_fire;
  bit flush_fire;
  longint unsigned waiting_since[PRODUCERS];
  bit stop_producers = 0;
  int unsigned flush_sent = 0;
  int unsigned quiet_cycles = 0;

  task automatic drive();
    // Producers
    for (int producer = 0; producer < PRODUCERS; producer++) begin
      if (fire[producer]) begin
        sent_t entry;
        entry.event_data = event_data[producer];
        entry.presented  = waiting_since[producer];
        entry.accepted   = now;
        entry.committed  = 0;
        entry.seq        = 0;
        entry.entry      = needs_entry(producer, event_data[producer]);
        entry.landed     = NEVER;
        if (producer == P_FAIL && entry.event_data.kind == JR_REMAP) remaps_open++;
        sent[producer].push_back(entry);
        event_valid[producer] = 1'b0;
        event_data[producer]  = '0;
      end
      if (!stop_producers && generated[producer] < events[producer] && $urandom_range(
              0, 999
          ) < rate[producer]) begin
        to_send[producer].push_back(make_event(producer, $urandom_range(0, 999)));
        generated[producer]++;
      end
      // mm_alloc offers no new open of a stream other than map while the hold is up, and each of
      // the two lanes of mm_gc holds one erase from its record to its erased report
      if (!event_valid[producer] && to_send[producer].size() > 0 &&
          !(producer == P_ALLOC && ckpt_alloc_open_hold && stream_open(
              to_send[producer][0]
          )) && !(producer == P_GC && to_send[producer][0].kind == JR_SB_ERASE &&
                  erases_in_gc >= 2)) begin
        event_valid[producer] = 1'b1;
        event_data[producer] = to_send[producer].pop_front();
        waiting_since[producer] = now;
        if (producer == P_GC && event_data[producer].kind == JR_SB_ERASE) erases_in_gc++;
      end
      if (event_valid[producer]) begin
        journal_kind_e kind = event_data[producer].kind;
        if (kind != JR_TRIM && kind != JR_UNC && now - waiting_since[producer] > sb_wait_limit) begin
          fail($sformatf(
               "producer %0d waited %0d cycles with a kind %0d record",
               producer,
               now - waiting_since[producer],
               kind
               ));
          waiting_since[producer] = now;
        end
      end
    end

    // Write-back pass
    mshr_ckpt_writeback_done = 1'b0;
    if (writeback_waiting && now >= writeback_due) begin
      mshr_ckpt_writeback_done = 1'b1;
      writeback_waiting = 0;
      writeback_dones++;
      writeback_finished = 1;
      writeback_done_time = now;
    end

    drive_image();

    // Flushes
    if (flush_fire) begin
      cmd_ckpt_flush_valid = 1'b0;
    end
    if (!stop_producers && !cmd_ckpt_flush_valid && flush_sent < flushes && $urandom_range(
            0, 9999
        ) < flush_rate) begin
      cmd_ckpt_flush_valid = 1'b1;
      flush_sent++;
    end

    // DRAM
    ckpt_dram_aw_ready = $urandom_range(0, 99) < ready_percent;
    ckpt_dram_w_ready = $urandom_range(0, 99) < ready_percent;
    dram_ckpt_b_valid = 1'b0;
    dram_ckpt_b = '0;
    if (b_time_queue.size() > 0 && b_time_queue[0] <= now) begin
      void'(b_time_queue.pop_front());
      dram_ckpt_b_valid = 1'b1;
      commit_beat(b_addr_queue.pop_front(), b_beat_queue.pop_front());
    end
  endtask

  task automatic sample ();
    sample_fence();
    sample_report();
    for (int producer = 0; producer < PRODUCERS; producer++) begin
      fire[producer] = event_valid[producer] && event_ready[producer];
      if (event_ack[producer]) begin
        int unsigned index = acked[producer];
        sample_entries(producer, index);
        acked[producer]++;
        if (index >= sent[producer].size() && !fire[producer]) begin
          fail($sformatf("producer %0d acknowledged a record it never sent", producer));
        end else if (index < sent[producer].size() && !sent[producer][index].committed) begin
          fail($sformatf(
               "producer %0d record %0d acknowledged before its write response", producer, index));
        end else if (index >= sent[producer].size()) begin
          fail($sformatf("producer %0d acknowledged in the cycle it was accepted", producer));
        end
      end
    end
    aw_fire = ckpt_dram_aw_valid && ckpt_dram_aw_ready;
    w_fire  = ckpt_dram_w_valid && ckpt_dram_w_ready;
    if (aw_fire) begin
      if (ckpt_dram_aw.len != 0) fail("journal burst longer than one beat");
      aw_queue.push_back(ckpt_dram_aw);
    end
    if (w_fire) w_queue.push_back(ckpt_dram_w);
    while (aw_queue.size() > 0 && w_queue.size() > 0) begin
      dram_a_t address = aw_queue.pop_front();
      b_addr_queue.push_back(longint'(address.addr));
      b_beat_queue.push_back(w_queue.pop_front());
      b_time_queue.push_back(now + longint'(b_latency) + $urandom_range(0, b_latency / 2 + 1));
    end
    // A flush waits for every record accepted up to its own acceptance, and for the record that
    // each producer other than mm_cmd was offering at that moment.
    flush_fire = cmd_ckpt_flush_valid && cmd_ckpt_flush_ready;
    if (ckpt_cmd_flush_done) begin
      if (flush_done_count >= flush_needs.size()) begin
        fail("flush completed that was never requested");
      end else begin
        for (int producer = 0; producer < PRODUCERS; producer++) begin
          if (acked[producer] < flush_needs[flush_done_count][producer]) begin
            fail($sformatf(
                 "flush %0d completed with %0d of the %0d records of producer %0d acknowledged",
                 flush_done_count,
                 acked[producer],
                 flush_needs[flush_done_count][producer],
                 producer
                 ));
          end
        end
      end
      flush_done_count++;
    end
    if (flush_fire) begin
      int unsigned needs[PRODUCERS];
      bit held = 0;
      for (int producer = 0; producer < PRODUCERS; producer++) begin
        needs[producer] = sent[producer].size() + int'(fire[producer]);
        if (producer != P_CMD && event_valid[producer] && !fire[producer]) begin
          needs[producer]++;
          held = 1;
        end
      end
      flush_needs.push_back(needs);
      flush_holds += held;
    end
    sample_image();
    sample_table_reads();
    if (ckpt_mshr_reserve) reserve_flag_cycles++;
    if (ckpt_mshr_writeback) begin
      attempt_units = 0;
      attempt_answers = 0;
      attempt_failed = 0;
      image_complete = 0;
      table_reads = 0;
      writeback_finished = 0;
      fence_checked = 0;
      if (writeback_waiting) fail("second write-back request before the first finished");
      writebacks++;
      writeback_waiting = 1;
      writeback_due = now + $urandom_range(1, writeback_delay);
    end
  endtask

  // The version counter of mm_xlt rises now and then, and its value when a checkpoint is
  // triggered bounds the version of the start record from below
  always @(posedge clk) begin
    if (!rst_n) begin
      xlt_ckpt_version   <= version_t'(1);
      version_at_trigger <= version_t'(1);
    end else begin
      if ($urandom_range(0, 3) == 0) xlt_ckpt_version <= xlt_ckpt_version + version_t'(1);
      if (!ckpt_csr_busy) version_at_trigger <= xlt_ckpt_version;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      // An open waits either in the writer or, for streams other than map, at its source
      if ((event_valid[P_ALLOC] && event_data[P_ALLOC].kind == JR_SB_OPEN &&
           !event_ready[P_ALLOC] && u_dut.open_hold && ckpt_csr_busy) ||
          (!event_valid[P_ALLOC] && to_send[P_ALLOC].size() > 0 && ckpt_alloc_open_hold &&
           stream_open(
              to_send[P_ALLOC][0]
          ))) begin
        open_holds++;
      end
      if (event_valid[P_GC] &&
          (event_data[P_GC].kind == JR_SB_ERASE || event_data[P_GC].kind == JR_SB_ERASE_START) &&
          !event_ready[P_GC] && u_dut.erase_hold) begin
        erase_holds++;
      end
      stat_records += ckpt_csr_stat.record;
      stat_checkpoints += ckpt_csr_stat.checkpoint;
      full_cycles += ckpt_csr_stat.full;
      // Coverage only: a trim held at the reserve while a superblock record goes in
      if (event_valid[P_CMD] && !event_ready[P_CMD] && !u_dut.room_open &&
          (event_ready[P_ALLOC] || event_ready[P_GC])) begin
        reserve_waits++;
      end
    end
  end

  function automatic bit quiet();
    for (int producer = 0; producer < PRODUCERS; producer++) begin
      if (event_valid[producer] || to_send[producer].size() > 0) return 0;
      if (acked[producer] != sent[producer].size()) return 0;
    end
    foreach (closed_ckpt_sbs[sb]) if (closed_ckpt_sbs[sb] != 0) return 0;
    return !cmd_ckpt_flush_valid && flush_done_count == flush_needs.size() && !ckpt_csr_busy &&
        b_time_queue.size() == 0 && !clearing && unit_due.size() == 0 && answer_due.size() == 0 &&
        report_due.size() == 0 && remap_landing.size() == 0;
  endfunction

  // SETTINGS
  initial begin
    if (!$value$plusargs("test=%s", test)) test = "unnamed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    if (!$value$plusargs("size=%d", journal_bytes)) journal_bytes = 65536;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 100;
    if (!$value$plusargs("b_latency=%d", b_latency)) b_latency = 20;
    if (!$value$plusargs("flushes=%d", flushes)) flushes = 0;
    if (!$value$plusargs("flush_rate=%d", flush_rate)) flush_rate = 10;
    if (!$value$plusargs("writeback_delay=%d", writeback_delay)) writeback_delay = 200;
    if (!$value$plusargs("reserve=%d", reserve)) reserve = MM_JOURNAL_RESERVE;
    if (!$value$plusargs("min_flush_holds=%d", min_flush_holds)) min_flush_holds = 0;
    if (!$value$plusargs("min_open_holds=%d", min_open_holds)) min_open_holds = 0;
    if (!$value$plusargs("min_erase_holds=%d", min_erase_holds)) min_erase_holds = 0;
    if (!$value$plusargs("sb_wait=%d", sb_wait_limit)) sb_wait_limit = 100000;
    if (!$value$plusargs("min_wraps=%d", min_wraps)) min_wraps = 0;
    if (!$value$plusargs("min_checkpoints=%d", min_checkpoints)) min_checkpoints = 0;
    if (!$value$plusargs("min_reserve_waits=%d", min_reserve_waits)) min_reserve_waits = 0;
    if (!$value$plusargs("image_fail=%d", image_fail_rate)) image_fail_rate = 0;
    if (!$value$plusargs("image_latency=%d", image_latency)) image_latency = 30;
    if (!$value$plusargs("entry_stall=%d", entry_stall)) entry_stall = 4;
    if (!$value$plusargs("report_delay=%d", report_delay)) report_delay = 2;
    if (!$value$plusargs("min_late_fences=%d", min_late_fences)) min_late_fences = 0;
    if (!$value$plusargs("no_spare=%d", no_spare_rate)) no_spare_rate = 0;
    if (!$value$plusargs("min_no_spare_moves=%d", min_no_spare_moves)) min_no_spare_moves = 0;
    if (!$value$plusargs("min_ckpt_sbs=%d", min_ckpt_sbs)) min_ckpt_sbs = 0;
    if (!$value$plusargs("min_image_fails=%d", min_image_fails)) min_image_fails = 0;
    format_first = $test$plusargs("format");
    all_kinds = $test$plusargs("all_kinds");
    begin
      string names[PRODUCERS] = '{"cmd", "mshr", "gc", "alloc", "blk", "gtd", "fail"};
      for (int producer = 0; producer < PRODUCERS; producer++) begin
        if (!$value$plusargs({names[producer], "=%d"}, events[producer])) events[producer] = 0;
        if (!$value$plusargs({names[producer], "_rate=%d"}, rate[producer])) rate[producer] = 50;
      end
    end
    records = journal_bytes / 16;
    void'($urandom(seed));
    build_crc_table();
    $display("test %s, journal of %0d records", test, records);
  end

  // RUN
  initial begin
    int unsigned high;
    int unsigned closes;
    rst_n = 1'b0;
    cfg = '0;
    csr_ckpt_format = 1'b0;
    event_valid = '0;
    for (int producer = 0; producer < PRODUCERS; producer++) event_data[producer] = '0;
    cmd_ckpt_flush_valid = 1'b0;
    mshr_ckpt_writeback_done = 1'b0;
    ckpt_blk_take_ready = 1'b0;
    gtd_ckpt_fenced = 1'b0;
    blk_ckpt_settled = 1'b1;
    gc_blk_erased_valid = 1'b0;
    gc_blk_erased_ready = 1'b0;
    blk_ckpt_grant_valid = 1'b0;
    blk_ckpt_grant = '0;
    ckpt_blk_release_ready = 1'b0;
    ckpt_alloc_image_ready = 1'b0;
    alloc_ckpt_image_done_valid = 1'b0;
    alloc_ckpt_image_failed = 1'b0;
    alloc_ckpt_image_fail_busy = 1'b0;
    alloc_ckpt_image_no_spare = 1'b0;
    ckpt_dram_ar_ready = 1'b0;
    dram_ckpt_r_valid = 1'b0;
    dram_ckpt_r = '0;
    ckpt_dram_aw_ready = 1'b0;
    ckpt_dram_w_ready = 1'b0;
    dram_ckpt_b_valid = 1'b0;
    dram_ckpt_b = '0;
    fire = '0;
    aw_fire = 0;
    w_fire = 0;
    flush_fire = 0;
    #1;
    if (!$value$plusargs("high=%d", high)) high = records * 3 / 4;
    if (!$value$plusargs("closes=%d", closes)) closes = 16'hFFFF;
    cfg.enable = 1'b1;
    cfg.journal_base = MM_DRAM_ADDR_W'(JOURNAL_BASE);
    cfg.blk_base = MM_DRAM_ADDR_W'(BLK_BASE);
    cfg.journal_size = MM_JOURNAL_SIZE_W'(journal_bytes);
    cfg.journal_high = journal_seq_t'(high);
    cfg.ckpt_closes  = 16'(closes);
    csr_ckpt_reserve = journal_seq_t'(reserve);
    if (format_first) begin
      // Old contents that a format must clear
      for (int beat = 0; beat < int'(records / 2); beat++) begin
        memory[JOURNAL_BASE+longint'(beat)*32] = {8{$urandom}};
      end
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    if ($value$plusargs("takeup=%d", takeup_base)) take_up_head();
    if (format_first) begin
      @(negedge clk);
      csr_ckpt_format = 1'b1;
      clearing = 1;
      @(negedge clk);
      csr_ckpt_format = 1'b0;
    end
    fork
      begin
        forever begin
          @(negedge clk);
          now++;
          drive();
          #1;
          sample ();
          if (!stop_producers) begin
            bit done;
            done = 1;
            for (int producer = 0; producer < PRODUCERS; producer++) begin
              if (generated[producer] < events[producer]) done = 0;
            end
            if (flush_sent < flushes) done = 0;
            if (done) stop_producers = 1;
          end
          // A trigger left by the last checkpoint starts the next one a few cycles after its root
          quiet_cycles = (stop_producers && quiet()) ? quiet_cycles + 1 : 0;
          if (quiet_cycles > 20) break;
        end
      end
      begin
        repeat (cycles) @(posedge clk);
        fail($sformatf("watchdog: test still running after %0d cycles", cycles));
        $display("image state %0d done %0d failed %0d busy %0d answers %0d", u_dut.u_image.state_q, u_dut.u_image.done_q, u_dut.u_image.failed_q, alloc_ckpt_image_fail_busy, answer_due.size());
        $display("stopped %0d, flush %0d of %0d done, busy %0d, responses due %0d", stop_producers,
                 flush_done_count, flush_needs.size(), ckpt_csr_busy, b_time_queue.size());
      end
    join_any
    disable fork;
    repeat (5) @(posedge clk);
    finish_test();
  end

  task automatic finish_test();
    int unsigned total_acked = 0;
    int unsigned wraps = int'((expect_seq - takeup_base) / records);
    for (int producer = 0; producer < PRODUCERS; producer++) begin
      total_acked += acked[producer];
      if (acked[producer] != sent[producer].size()) begin
        fail($sformatf(
             "producer %0d: %0d of %0d records acknowledged",
             producer,
             acked[producer],
             sent[producer].size()
             ));
      end
      foreach (sent[producer][index]) begin
        if (!sent[producer][index].committed) begin
          fail($sformatf("producer %0d record %0d never reached the journal", producer, index));
          break;
        end
      end
    end
    if (format_first && clearing) fail("the format clear did not finish");
    if (stat_records != expect_seq - takeup_base) begin
      fail($sformatf("record counter %0d, journal holds %0d", stat_records,
                     expect_seq - takeup_base));
    end
    if (stat_checkpoints != roots) begin
      fail($sformatf("checkpoint counter %0d, roots written %0d", stat_checkpoints, roots));
    end
    if (int'(ckpt_csr_fill) != int'(expect_seq - model_tail)) begin
      fail($sformatf("fill %0d, model %0d", ckpt_csr_fill, expect_seq - model_tail));
    end
    if (flush_done_count != flushes) begin
      fail($sformatf("%0d of %0d flushes completed", flush_done_count, flushes));
    end
    if (wraps < min_wraps)
      fail($sformatf("journal wrapped %0d times, %0d wanted", wraps, min_wraps));
    if (roots < min_checkpoints) begin
      fail($sformatf("%0d checkpoints, %0d wanted", roots, min_checkpoints));
    end
    if (reserve_waits < min_reserve_waits) begin
      fail($sformatf(
           "%0d superblock records passed a held trim, %0d wanted", reserve_waits, min_reserve_waits
           ));
    end
    if (flush_holds < min_flush_holds) begin
      fail($sformatf(
           "%0d flushes waited for an offered record, %0d wanted", flush_holds, min_flush_holds));
    end
    if (open_holds < min_open_holds) begin
      fail($sformatf(
           "%0d cycles with an open held for the root, %0d wanted", open_holds, min_open_holds));
    end
    if (erase_holds < min_erase_holds) begin
      fail($sformatf(
           "%0d cycles with an erase held for the root, %0d wanted", erase_holds, min_erase_holds));
    end
    if (all_kinds) begin
      for (int kind = 1; kind <= 13; kind++) begin
        if (kind != JR_BLK_DELTA && kinds_seen[kind] == 0) begin
          fail($sformatf("no record of kind %0d", kind));
        end
      end
    end
    if (images_written != roots) fail($sformatf("%0d images for %0d roots", images_written, roots));
    if (ckpt_sbs_taken < min_ckpt_sbs) begin
      fail($sformatf("%0d checkpoint superblocks taken, %0d wanted", ckpt_sbs_taken, min_ckpt_sbs));
    end
    if (no_spare_moves < min_no_spare_moves) begin
      fail($sformatf("%0d images moved for want of a spare, %0d wanted", no_spare_moves,
                     min_no_spare_moves));
    end
    if (late_fences < min_late_fences) begin
      fail($sformatf("%0d images waited for a late entry write, %0d wanted", late_fences,
                     min_late_fences));
    end
    if (image_attempts_failed < min_image_fails) begin
      fail($sformatf("%0d image attempts failed, %0d wanted", image_attempts_failed,
                     min_image_fails));
    end
    foreach (closed_ckpt_sbs[sb]) begin
      if (closed_ckpt_sbs[sb] != 0) fail($sformatf("checkpoint superblock %0d never released", sb));
    end
    if (after_clear_left != 0) fail($sformatf("%0d slots after the head not cleared", after_clear_left));
    if (takeup_base != 0 && roots > 0 && numbers_checked == 0) fail("no start record after the head");
    check_rebuild_view();
    $display("slots cleared after the head %0d, start record numbers checked %0d", after_cleared,
             numbers_checked);
    $display("records %0d (%0d acknowledged to producers), wraps %0d, checkpoints %0d", expect_seq,
             total_acked, wraps, roots);
    $display("causes: high watermark %0d, closes %0d, flushes %0d, cycles with a full journal %0d",
             high_cause, closes_cause, flush_done_count, full_cycles);
    $display("superblock records that passed a trim held at the reserve: %0d", reserve_waits);
    $display("images %0d of %0d units, failed attempts %0d (%0d moved for want of a spare), checkpoint superblocks taken %0d, released %0d",
             images_written, IMAGE_UNITS, image_attempts_failed, no_spare_moves, ckpt_sbs_taken,
             ckpt_sbs_released);
    $display("images that waited more than four cycles for an entry write %0d", late_fences);
    $display("flushes that waited for an offered record %0d, cycles with only the reserve left %0d",
             flush_holds, reserve_flag_cycles);
    $display(
        "most opens %0d and erases %0d within one checkpoint, cycles held for a root: opens %0d erases %0d",
        most_opens, most_erases, open_holds, erase_holds);
    if (errors == 0 && u_dut.u_chk.failures == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors + u_dut.u_chk.failures);
    end
  endtask

endmodule
