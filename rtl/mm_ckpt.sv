// Journal writer and checkpoint control of the translation layer.
module mm_ckpt
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned LOGICAL_PAGES = MM_LOGICAL_PAGES,
    parameter int unsigned INFLIGHT = 16,  // journal beats written and not yet answered
    parameter int unsigned ACKS = 64,  // records accepted and not yet acknowledged
    parameter int unsigned REBUILD_ROOM = MM_JOURNAL_REBUILD_ROOM  // last slots kept for a rebuild
) (
    input logic clk,
    input logic rst_n,

    input cfg_t cfg,
    input logic csr_ckpt_format,
    input logic csr_ckpt_format_busy,
    input journal_seq_t csr_ckpt_reserve,
    input version_t xlt_ckpt_version,
    input logic rebuild_ckpt_head_set,
    input rebuild_head_t rebuild_ckpt_head,
    input logic rebuild_ckpt_busy,

    input  logic           cmd_ckpt_event_valid,
    output logic           cmd_ckpt_event_ready,
    input  journal_event_t cmd_ckpt_event,
    output logic           ckpt_cmd_event_ack,

    input  logic           mshr_ckpt_event_valid,
    output logic           mshr_ckpt_event_ready,
    input  journal_event_t mshr_ckpt_event,
    output logic           ckpt_mshr_event_ack,

    input  logic           gc_ckpt_event_valid,
    output logic           gc_ckpt_event_ready,
    input  journal_event_t gc_ckpt_event,
    output logic           ckpt_gc_event_ack,

    input  logic           alloc_ckpt_event_valid,
    output logic           alloc_ckpt_event_ready,
    input  journal_event_t alloc_ckpt_event,
    output logic           ckpt_alloc_event_ack,

    input  logic           gc_ckpt_mark_valid,
    output logic           gc_ckpt_mark_ready,
    input  journal_event_t gc_ckpt_mark,
    output logic           ckpt_gc_mark_ack,

    input  logic           gtd_ckpt_event_valid,
    output logic           gtd_ckpt_event_ready,
    input  journal_event_t gtd_ckpt_event,
    output logic           ckpt_gtd_event_ack,

    input  logic           fail_ckpt_event_valid,
    output logic           fail_ckpt_event_ready,
    input  journal_event_t fail_ckpt_event,
    output logic           ckpt_fail_event_ack,

    input  logic cmd_ckpt_flush_valid,
    output logic cmd_ckpt_flush_ready,
    output logic ckpt_cmd_flush_done,

    output logic ckpt_mshr_writeback,
    input logic mshr_ckpt_writeback_done,
    output logic ckpt_mshr_reserve,
    output logic ckpt_alloc_open_hold,
    output logic ckpt_enable_hold,  // commands and GC victims held after a rebuild

    output logic ckpt_gtd_fence,
    input  logic gtd_ckpt_fenced,
    input  logic blk_ckpt_settled,
    input  logic gc_ckpt_erased_valid,
    input  logic blk_ckpt_erased_ready,
    output logic ckpt_blk_take_valid,
    input  logic ckpt_blk_take_ready,
    input  logic blk_ckpt_grant_valid,
    input  sb_t  blk_ckpt_grant,
    output logic ckpt_blk_release_valid,
    input  logic ckpt_blk_release_ready,
    output sb_t  ckpt_blk_release,

    output logic        ckpt_alloc_image_valid,
    input  logic        ckpt_alloc_image_ready,
    output image_unit_t ckpt_alloc_image,
    input  logic        alloc_ckpt_image_done_valid,
    input  logic        alloc_ckpt_image_failed,
    input  logic        alloc_ckpt_image_fail_busy,
    input  logic        alloc_ckpt_image_no_spare,

    output logic    ckpt_dram_ar_valid,
    input  logic    ckpt_dram_ar_ready,
    output dram_a_t ckpt_dram_ar,
    input  logic    dram_ckpt_r_valid,
    input  dram_r_t dram_ckpt_r,
    output logic    ckpt_dram_aw_valid,
    input  logic    ckpt_dram_aw_ready,
    output dram_a_t ckpt_dram_aw,
    output logic    ckpt_dram_w_valid,
    input  logic    ckpt_dram_w_ready,
    output dram_w_t ckpt_dram_w,
    input  logic    dram_ckpt_b_valid,
    input  dram_b_t dram_ckpt_b,

    output ckpt_stat_t   ckpt_csr_stat,
    output journal_seq_t ckpt_csr_fill,
    output logic         ckpt_csr_busy,
    output logic         ckpt_csr_settled,  // nothing a format has to wait for
    output logic         ckpt_csr_clearing  // journal clear of a format
);

  // Arbiter inputs, the checkpoint's own records first
  localparam int unsigned SOURCES = 8;
  localparam int unsigned SOURCE_W = $clog2(SOURCES);
  localparam int unsigned SRC_CKPT = 0;
  localparam int unsigned SRC_FAIL = 1;
  localparam int unsigned SRC_GC = 2;
  localparam int unsigned SRC_GC_MARK = 3;
  localparam int unsigned SRC_ALLOC = 4;
  localparam int unsigned SRC_GTD = 5;
  localparam int unsigned SRC_MSHR = 6;
  localparam int unsigned SRC_CMD = 7;
  localparam int unsigned ROOT_ROOM = 16;  // a start record and up to eight root parts
  // Trims of mm_cmd are finished only at their acknowledge, so a flush waits for none of them
  localparam logic [SOURCES-1:0] FLUSH_HELD = ~(SOURCES'(1) << SRC_CKPT | SOURCES'(1) << SRC_CMD);
  localparam int unsigned BEATS = 4;
  localparam int unsigned BEAT_COUNT_W = $clog2(BEATS + 1);
  localparam int unsigned ACK_COUNT_W = $clog2(ACKS + 1);
  localparam int unsigned CLEAR_LEFT_W = $clog2(MM_REBUILD_WALK + 1);

  // REBUILD ROOM BOUND
  // The swaps of a rebuild write each map page back at most twice, every unit padded in the worst
  // case, and the rebuild room keeps 64 records for the opens and closes of their superblocks.
  localparam int unsigned UNIT_SLOTS = PLANES * MM_SLOTS_PER_PAGE;
  localparam int unsigned UNITS = CHANNELS * WAYS * PAGES_PER_BLOCK;
  localparam int unsigned SUMMARY_UNITS = (UNITS * UNIT_SLOTS * 4 + UNIT_SLOTS * 4096 - 1) /
      (UNIT_SLOTS * 4096);
  localparam int unsigned DATA_SLOTS = (UNITS - SUMMARY_UNITS) * UNIT_SLOTS;
  localparam int unsigned MAP_PAGES = (LOGICAL_PAGES + MM_ENTRIES_PER_MAP_PAGE - 1) /
      MM_ENTRIES_PER_MAP_PAGE;
  localparam int unsigned SWAP_SBS = (2 * MAP_PAGES * MM_SLOTS_PER_PAGE * PLANES + DATA_SLOTS - 1) /
      DATA_SLOTS;

  if (REBUILD_ROOM == MM_JOURNAL_REBUILD_ROOM && 2 * SWAP_SBS > 64) begin : g_rebuild_room
    $error(
        "the swaps of a rebuild can take %0d map superblocks, more than the 32 of the room",
        SWAP_SBS
    );
  end

  typedef struct packed {
    logic [SOURCE_W-1:0] source;
    logic root_last;
    logic image;  // open or close of a checkpoint superblock
    logic start;
    logic erase;  // erase record of mm_gc
    logic exempt;  // taken during a rebuild and never written
  } ack_entry_t;

  typedef enum logic [2:0] {
    CLEAR_OFF        = 3'd0,
    CLEAR_DRAIN      = 3'd1,
    CLEAR_WRITE      = 3'd2,
    CLEAR_WAIT       = 3'd3,
    CLEAR_AFTER_SIZE = 3'd4,  // slots after a rebuilt head
    CLEAR_AFTER      = 3'd5,
    CLEAR_AFTER_WAIT = 3'd6
  } clear_state_e;

  logic [SOURCES-1:0] event_valid;
  journal_event_t [SOURCES-1:0] event_data;
  logic [SOURCES-1:0] event_ready;
  logic [SOURCES-1:0] event_ack;
  logic [SOURCES-1:0] eligible;
  logic [SOURCES-1:0] waits_on_reserve;
  logic [SOURCES-1:0] room_for;
  logic [SOURCES-1:0] held;
  logic [SOURCES-1:0] dropped;
  logic [SOURCES-1:0] exempt;
  logic format_waiting;
  logic format_released_q;
  logic dropping_q;

  logic seq_event_valid;
  journal_event_t seq_event;
  logic image_event_valid;
  journal_event_t image_event;
  logic image_start;
  logic [31:0] image_number;
  logic image_done;
  journal_image_t image_part;
  logic image_settled;
  logic format_hold;
  journal_seq_t start_seq;
  logic root_acked;
  logic open_hold;
  logic erase_hold;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic open_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  logic grant_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SOURCES-1:0] grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SOURCE_W-1:0] grant_index;
  logic accept;
  logic written;
  journal_event_t accepted;
  journal_root_t accepted_root;

  journal_seq_t records_q;
  journal_seq_t open_limit_q;
  journal_seq_t head_seq_q;
  journal_seq_t head_slot_q;
  journal_seq_t tail_seq_q;
  journal_seq_t fill_q;
  journal_seq_t head_seq_next;
  journal_seq_t tail_seq_next;
  logic room_any;
  logic room_open;
  logic room_reserved;
  journal_seq_t reserved_limit_q;
  journal_seq_t own_limit_q;
  journal_seq_t reserved_floor;
  journal_seq_t own_floor;
  logic recover_q;  // from a rebuilt head to the first root after it
  logic enable_hold_q;
  logic seq_trigger;
  logic space;

  logic a1_valid_q;
  journal_record_t a1_record_q;
  journal_seq_t a1_slot_q;

  clear_state_e clear_state_q;
  journal_seq_t clear_beat_q;
  journal_seq_t clear_slot_q;
  logic [CLEAR_LEFT_W-1:0] clear_left_q;
  journal_seq_t clear_free;
  logic clear_push;
  logic clear_after;
  logic [1:0] clear_halves;
  journal_seq_t clear_beat;
  logic running;

  logic [BEAT_COUNT_W-1:0] beat_count;
  logic hold_valid;
  logic beat_idle;
  logic done_valid;
  logic [1:0] done_records;

  ack_entry_t ack_in;
  logic ack_in_ready;
  logic ack_out_valid;
  ack_entry_t ack_head;
  logic ack_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ACK_COUNT_W-1:0] ack_count;
  logic ack_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ACK_COUNT_W-1:0] answered_q;

  // SOURCES
  // The image records its superblocks only between the start record and the root
  assign event_valid[SRC_CKPT] = seq_event_valid || image_event_valid;
  assign event_data[SRC_CKPT] = image_event_valid ? image_event : seq_event;
  assign event_valid[SRC_FAIL] = fail_ckpt_event_valid;
  assign event_data[SRC_FAIL] = fail_ckpt_event;
  assign event_valid[SRC_GC] = gc_ckpt_event_valid;
  assign event_data[SRC_GC] = gc_ckpt_event;
  assign event_valid[SRC_GC_MARK] = gc_ckpt_mark_valid;
  assign event_data[SRC_GC_MARK] = gc_ckpt_mark;
  assign event_valid[SRC_ALLOC] = alloc_ckpt_event_valid;
  assign event_data[SRC_ALLOC] = alloc_ckpt_event;
  assign event_valid[SRC_GTD] = gtd_ckpt_event_valid;
  assign event_data[SRC_GTD] = gtd_ckpt_event;
  assign event_valid[SRC_MSHR] = mshr_ckpt_event_valid;
  assign event_data[SRC_MSHR] = mshr_ckpt_event;
  assign event_valid[SRC_CMD] = cmd_ckpt_event_valid;
  assign event_data[SRC_CMD] = cmd_ckpt_event;

  assign fail_ckpt_event_ready = event_ready[SRC_FAIL];
  assign gc_ckpt_event_ready = event_ready[SRC_GC];
  assign gc_ckpt_mark_ready = event_ready[SRC_GC_MARK];
  assign alloc_ckpt_event_ready = event_ready[SRC_ALLOC];
  assign gtd_ckpt_event_ready = event_ready[SRC_GTD];
  assign mshr_ckpt_event_ready = event_ready[SRC_MSHR];
  assign cmd_ckpt_event_ready = event_ready[SRC_CMD];

  assign ckpt_fail_event_ack = event_ack[SRC_FAIL];
  assign ckpt_gc_event_ack = event_ack[SRC_GC];
  assign ckpt_gc_mark_ack = event_ack[SRC_GC_MARK];
  assign ckpt_alloc_event_ack = event_ack[SRC_ALLOC];
  assign ckpt_gtd_event_ack = event_ack[SRC_GTD];
  assign ckpt_mshr_event_ack = event_ack[SRC_MSHR];
  assign ckpt_cmd_event_ack = event_ack[SRC_CMD];

  // ROOM
  // Trims and uncorrectable marks stop short of the reserve, which every other record may take.
  // The last slots are kept for the start and root records, so a checkpoint can always finish and
  // free the journal. Below those, REBUILD_ROOM slots are left to a rebuild and the first
  // checkpoint after it, so that a cut anywhere leaves them the room they need.
  assign room_any = fill_q < own_limit_q;
  assign room_open = fill_q < open_limit_q;
  assign room_reserved = fill_q < reserved_limit_q;
  assign space = ack_in_ready && (32'(beat_count) + 32'(a1_valid_q) + 32'(hold_valid) + 1 <= BEATS);

  // Write-backs and lost map pages of a rebuild are acknowledged without a slot, since the next
  // rebuild finds the copies they wrote through the map superblocks opened after the head. The
  // mark of an uncorrectable map fill takes a slot above the last 16 instead of waiting at the
  // reserve, because no checkpoint can free the journal before CTRL.enable and the next rebuild
  // must apply the mark even when the copy reads again.
  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      waits_on_reserve[source] = event_data[source].kind == JR_TRIM ||
          (event_data[source].kind == JR_UNC && !(rebuild_ckpt_busy && source == SRC_MSHR));
      held[source] = (event_data[source].kind == JR_SB_OPEN && open_hold && source != SRC_CKPT) ||
          ((event_data[source].kind == JR_SB_ERASE_START ||
            event_data[source].kind == JR_SB_ERASE) && erase_hold);
      dropped[source] = format_waiting && source != SRC_CKPT &&
          (dropping_q || held[source] || !(waits_on_reserve[source] ? room_open : room_reserved));
      exempt[source] = dropped[source] || (rebuild_ckpt_busy && source == SRC_GTD &&
          (event_data[source].kind == JR_DIR_DELTA || event_data[source].kind == JR_MAP_LOST));
      room_for[source] = exempt[source] ? 1'b1 : waits_on_reserve[source] ? room_open :
          (source == SRC_CKPT ? room_any : room_reserved);
      eligible[source] = event_valid[source] && running && space && room_for[source] &&
          (exempt[source] || !held[source]);
    end
  end

  // RECORDS DROPPED BEFORE A FORMAT
  // Between the format write and its release no checkpoint starts and none programs its image, so
  // a record that finds no room or is held would wait for good, and the format with it. Such a
  // record is acknowledged without a slot, and so is every later one up to the release, which keeps
  // the journal a run that ends where the first record was dropped.
  assign format_waiting = csr_ckpt_format_busy && !csr_ckpt_format && !format_released_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_released_q <= 1'b0;
      dropping_q <= 1'b0;
    end else begin
      if (csr_ckpt_format) begin
        format_released_q <= 1'b1;
      end else if (!csr_ckpt_format_busy) begin
        format_released_q <= 1'b0;
      end
      if (csr_ckpt_format || !csr_ckpt_format_busy) begin
        dropping_q <= 1'b0;
      end else if (accept && dropped[grant_index]) begin
        dropping_q <= 1'b1;
      end
    end
  end

  // ARBITER
  mm_rr_arb #(
      .REQUESTERS(SOURCES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (eligible),
      .accept     (1'b1),
      .grant_valid(grant_valid),
      .grant      (grant),
      .grant_index(grant_index)
  );

  assign accept = grant_valid;
  assign written = accept && !exempt[grant_index];
  assign accepted = event_data[grant_index];
  assign accepted_root = journal_root_t'(accepted.payload[$bits(journal_root_t)-1:0]);

  always_comb begin
    event_ready = '0;
    event_ready[grant_index] = accept;
  end

  // RECOVERY AFTER A REBUILD
  // From the hand-over until the next root the rebuild room is open to every record. Commands and
  // GC victims are then held until the first checkpoint after CTRL.enable has finished its
  // write-back, or at once when none starts. The rebuild leaves every map page clean, so that
  // checkpoint owes no write-back and its records fit in what the rebuild left.
  assign own_floor = recover_q ? '0 : journal_seq_t'(REBUILD_ROOM);
  assign reserved_floor = journal_seq_t'(ROOT_ROOM) + own_floor;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recover_q <= 1'b0;
      enable_hold_q <= 1'b0;
    end else if (csr_ckpt_format) begin
      recover_q <= 1'b0;
      enable_hold_q <= 1'b0;
    end else if (rebuild_ckpt_head_set) begin
      recover_q <= 1'b1;
      enable_hold_q <= 1'b1;
    end else begin
      if (root_acked) begin
        recover_q <= 1'b0;
      end
      if ((ckpt_csr_busy && mshr_ckpt_writeback_done) ||
          (cfg.enable && running && !ckpt_csr_busy && !seq_trigger)) begin
        enable_hold_q <= 1'b0;
      end
    end
  end

  assign ckpt_enable_hold = enable_hold_q;

  // SEQUENCE NUMBERS AND FILL
  assign head_seq_next = head_seq_q + journal_seq_t'(written);
  assign tail_seq_next = root_acked ? start_seq : tail_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_q <= '0;
      open_limit_q <= '0;
      reserved_limit_q <= '0;
      own_limit_q <= '0;
      head_seq_q <= '0;
      head_slot_q <= '0;
      tail_seq_q <= '0;
      fill_q <= '0;
    end else begin
      records_q <= journal_seq_t'(cfg.journal_size >> 4);
      open_limit_q <= journal_seq_t'(cfg.journal_size >> 4) > csr_ckpt_reserve ?
          journal_seq_t'(cfg.journal_size >> 4) - csr_ckpt_reserve : '0;
      reserved_limit_q <= journal_seq_t'(cfg.journal_size >> 4) > reserved_floor ?
          journal_seq_t'(cfg.journal_size >> 4) - reserved_floor : '0;
      own_limit_q <= journal_seq_t'(cfg.journal_size >> 4) > own_floor ?
          journal_seq_t'(cfg.journal_size >> 4) - own_floor : '0;
      if (clear_state_q == CLEAR_WAIT && beat_idle) begin
        head_seq_q <= '0;
        head_slot_q <= '0;
        tail_seq_q <= '0;
        fill_q <= '0;
      end else if (rebuild_ckpt_head_set) begin
        // The writer goes on after the head that the rebuild found
        head_seq_q <= rebuild_ckpt_head.seq;
        head_slot_q <= rebuild_ckpt_head.slot;
        tail_seq_q <= rebuild_ckpt_head.tail;
        fill_q <= rebuild_ckpt_head.seq - rebuild_ckpt_head.tail;
      end else begin
        head_seq_q <= head_seq_next;
        tail_seq_q <= tail_seq_next;
        fill_q <= head_seq_next - tail_seq_next;
        if (written) begin
          head_slot_q <= (head_slot_q == records_q - journal_seq_t'(1)) ? '0 :
              head_slot_q + journal_seq_t'(1);
        end
      end
    end
  end

  // ACCEPTED STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_valid_q <= 1'b0;
    end else begin
      a1_valid_q <= written;
    end
  end

  always_ff @(posedge clk) begin
    if (written) begin
      a1_record_q <= '{kind: accepted.kind, seq: head_seq_q, payload: accepted.payload, check: '0};
      a1_slot_q   <= head_slot_q;
    end
  end

  // FORMAT CLEAR
  // A format writes zeros over the whole journal once earlier records have drained, and no record
  // is taken until the last zero beat is answered.
  assign running = clear_state_q == CLEAR_OFF;
  assign ckpt_csr_clearing = clear_state_q == CLEAR_DRAIN || clear_state_q == CLEAR_WRITE ||
      clear_state_q == CLEAR_WAIT;
  assign format_hold = csr_ckpt_format || ckpt_csr_clearing;
  assign clear_after = clear_state_q == CLEAR_AFTER && clear_left_q != '0;
  assign clear_push = (clear_state_q == CLEAR_WRITE || clear_after) &&
      beat_count < BEAT_COUNT_W'(BEATS - 1);
  assign clear_beat = clear_after ? clear_slot_q >> 1 : clear_beat_q;
  assign clear_halves = clear_after ? {clear_slot_q[0], !clear_slot_q[0]} : 2'b11;

  // CLEAR AFTER A REBUILT HEAD
  // Records in flight at the cut can lie up to MM_REBUILD_WALK slots past the head with the
  // sequence numbers that the writer is about to give those slots. They are zeroed, one slot at a
  // time, and answered before the first new record, so a later rebuild never takes them into the
  // run. Slots of live records are left alone, so at most the free slots but one are cleared.
  assign clear_free = records_q - fill_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_slot_q <= '0;
      clear_left_q <= '0;
    end else if (rebuild_ckpt_head_set) begin
      clear_slot_q <= (rebuild_ckpt_head.slot == records_q - journal_seq_t'(1)) ? '0 :
          rebuild_ckpt_head.slot + journal_seq_t'(1);
    end else if (clear_state_q == CLEAR_AFTER_SIZE) begin
      clear_left_q <= (clear_free > journal_seq_t'(MM_REBUILD_WALK)) ?
          CLEAR_LEFT_W'(MM_REBUILD_WALK) :
          (clear_free == '0 ? '0 : CLEAR_LEFT_W'(clear_free - journal_seq_t'(1)));
    end else if (clear_after && clear_push) begin
      clear_slot_q <= (clear_slot_q == records_q - journal_seq_t'(1)) ? '0 :
          clear_slot_q + journal_seq_t'(1);
      clear_left_q <= clear_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_state_q <= CLEAR_OFF;
      clear_beat_q  <= '0;
    end else if (rebuild_ckpt_head_set) begin
      clear_state_q <= CLEAR_AFTER_SIZE;
    end else begin
      case (clear_state_q)
        CLEAR_OFF: begin
          if (csr_ckpt_format) begin
            clear_state_q <= CLEAR_DRAIN;
          end
        end
        CLEAR_AFTER_SIZE: begin
          clear_state_q <= CLEAR_AFTER;
        end
        CLEAR_AFTER: begin
          if (!clear_after) begin
            clear_state_q <= CLEAR_AFTER_WAIT;
          end
        end
        CLEAR_AFTER_WAIT: begin
          if (beat_idle) begin
            clear_state_q <= CLEAR_OFF;
          end
        end
        // Every record taken before the format is acknowledged while the checkpoint is held, so
        // no late root moves the tail of the new journal
        CLEAR_DRAIN: begin
          if (beat_idle && !a1_valid_q && !ack_out_valid) begin
            clear_state_q <= CLEAR_WRITE;
            clear_beat_q  <= '0;
          end
        end
        CLEAR_WRITE: begin
          if (clear_push) begin
            clear_beat_q <= clear_beat_q + journal_seq_t'(1);
            if (clear_beat_q == (records_q >> 1) - journal_seq_t'(1)) begin
              clear_state_q <= CLEAR_WAIT;
            end
          end
        end
        CLEAR_WAIT: begin
          if (beat_idle) begin
            clear_state_q <= CLEAR_OFF;
          end
        end
        default: clear_state_q <= CLEAR_OFF;
      endcase
    end
  end

  // BEATS
  mm_ckpt_beat #(
      .INFLIGHT(INFLIGHT)
  ) u_beat (
      .clk               (clk),
      .rst_n             (rst_n),
      .journal_base      (cfg.journal_base),
      .record_valid      (a1_valid_q),
      .record            (a1_record_q),
      .record_slot       (a1_slot_q),
      .clear_valid       (clear_push),
      .clear_beat        (clear_beat),
      .clear_halves      (clear_halves),
      .beat_count        (beat_count),
      .hold_valid        (hold_valid),
      .idle              (beat_idle),
      .done_valid        (done_valid),
      .done_records      (done_records),
      .ckpt_dram_aw_valid(ckpt_dram_aw_valid),
      .ckpt_dram_aw_ready(ckpt_dram_aw_ready),
      .ckpt_dram_aw      (ckpt_dram_aw),
      .ckpt_dram_w_valid (ckpt_dram_w_valid),
      .ckpt_dram_w_ready (ckpt_dram_w_ready),
      .ckpt_dram_w       (ckpt_dram_w),
      .dram_ckpt_b_valid (dram_ckpt_b_valid),
      .dram_ckpt_b       (dram_ckpt_b)
  );

  // ACKNOWLEDGES
  assign ack_in.source = grant_index;
  assign ack_in.root_last = grant_index == SOURCE_W'(SRC_CKPT) && accepted.kind == JR_CKPT_ROOT &&
      accepted_root.last;
  assign ack_in.image = grant_index == SOURCE_W'(SRC_CKPT) &&
      (accepted.kind == JR_SB_OPEN || accepted.kind == JR_SB_CLOSE);
  assign ack_in.start = grant_index == SOURCE_W'(SRC_CKPT) && accepted.kind == JR_CKPT_START;
  assign ack_in.erase = grant_index == SOURCE_W'(SRC_GC) && accepted.kind == JR_SB_ERASE;
  assign ack_in.exempt = !written;

  // Records are acknowledged in journal order, one per cycle, once the write of their beat is
  // answered.
  mm_fifo #(
      .WIDTH($bits(ack_entry_t)),
      .DEPTH(ACKS)
  ) u_acks (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(accept),
      .in_ready(ack_in_ready),
      .in_data(ack_in),
      .out_valid(ack_out_valid),
      .out_ready(ack_pop),
      .out_data(ack_head),
      .count(ack_count),
      .almost_full(ack_almost_full)
  );

  assign ack_pop = ack_out_valid && (ack_head.exempt || answered_q != '0);
  assign root_acked = ack_pop && ack_head.root_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered_q <= '0;
    end else begin
      answered_q <= answered_q + (done_valid ? ACK_COUNT_W'(done_records) : '0) -
          ACK_COUNT_W'(ack_pop && !ack_head.exempt);
    end
  end

  always_comb begin
    event_ack = '0;
    event_ack[ack_head.source] = ack_pop;
  end

  // WRITE FENCE
  logic fence_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_q <= 1'b0;
    end else begin
      fence_q <= ack_pop && ack_head.start;
    end
  end

  assign ckpt_gtd_fence = fence_q;

  // CHECKPOINTS
  mm_ckpt_seq u_seq (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .running                 (running),
      .enable                  (cfg.enable),
      .format                  (format_hold),
      .format_pending          (csr_ckpt_format_busy),
      .restart                 (rebuild_ckpt_head_set),
      .restart_number          (rebuild_ckpt_head.number),
      .fill                    (fill_q),
      .reserve_reached         (!room_open && |(event_valid & waits_on_reserve)),
      .journal_high            (cfg.journal_high),
      .ckpt_closes             (cfg.ckpt_closes),
      .version                 (xlt_ckpt_version),
      .accepted_valid          (a1_valid_q),
      .accepted_kind           (a1_record_q.kind),
      .accepted_sb             (journal_sb_t'(a1_record_q.payload[$bits(journal_sb_t)-1:0])),
      .event_valid             (seq_event_valid),
      .event_ready             (event_ready[SRC_CKPT]),
      .event_data              (seq_event),
      .event_seq               (head_seq_q),
      .start_seq               (start_seq),
      .root_acked              (root_acked),
      .ckpt_mshr_writeback     (ckpt_mshr_writeback),
      .mshr_ckpt_writeback_done(mshr_ckpt_writeback_done),
      .image_start             (image_start),
      .image_number            (image_number),
      .image_done              (image_done),
      .image_part              (image_part),
      .open_hold               (open_hold),
      .erase_hold              (erase_hold),
      .stream_open_hold        (ckpt_alloc_open_hold),
      .busy                    (ckpt_csr_busy),
      .trigger                 (seq_trigger),
      .open_overflow           (open_overflow)
  );

  // IMAGE
  mm_ckpt_image #(
      .CHANNELS(CHANNELS),
      .WAYS(WAYS),
      .PLANES(PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS(SUPERBLOCKS),
      .LOGICAL_PAGES(LOGICAL_PAGES)
  ) u_image (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .format                     (format_hold),
      .enable                     (cfg.enable),
      .settled                    (image_settled),
      .handover                   (rebuild_ckpt_head_set),
      .handover_image_valid       (rebuild_ckpt_head.image_valid),
      .handover_image_sb          (rebuild_ckpt_head.image_sb),
      .blk_base                   (cfg.blk_base),
      .image_start                (image_start),
      .image_number               (image_number),
      .image_done                 (image_done),
      .image_part                 (image_part),
      .root_acked                 (root_acked),
      .fence                      (fence_q),
      .gtd_ckpt_fenced            (gtd_ckpt_fenced),
      .blk_ckpt_settled           (blk_ckpt_settled),
      .erase_acked                (ack_pop && ack_head.erase),
      .erase_taken                (gc_ckpt_erased_valid && blk_ckpt_erased_ready),
      .event_valid                (image_event_valid),
      .event_ready                (event_ready[SRC_CKPT]),
      .event_data                 (image_event),
      .event_ack                  (ack_pop && ack_head.image),
      .ckpt_blk_take_valid        (ckpt_blk_take_valid),
      .ckpt_blk_take_ready        (ckpt_blk_take_ready),
      .blk_ckpt_grant_valid       (blk_ckpt_grant_valid),
      .blk_ckpt_grant             (blk_ckpt_grant),
      .ckpt_alloc_image_valid     (ckpt_alloc_image_valid),
      .ckpt_alloc_image_ready     (ckpt_alloc_image_ready),
      .ckpt_alloc_image           (ckpt_alloc_image),
      .alloc_ckpt_image_done_valid(alloc_ckpt_image_done_valid),
      .alloc_ckpt_image_failed    (alloc_ckpt_image_failed),
      .alloc_ckpt_image_fail_busy (alloc_ckpt_image_fail_busy),
      .alloc_ckpt_image_no_spare  (alloc_ckpt_image_no_spare),
      .ckpt_release_valid         (ckpt_blk_release_valid),
      .ckpt_release_ready         (ckpt_blk_release_ready),
      .ckpt_release               (ckpt_blk_release),
      .ckpt_dram_ar_valid         (ckpt_dram_ar_valid),
      .ckpt_dram_ar_ready         (ckpt_dram_ar_ready),
      .ckpt_dram_ar               (ckpt_dram_ar),
      .dram_ckpt_r_valid          (dram_ckpt_r_valid),
      .dram_ckpt_r                (dram_ckpt_r)
  );

  // FORMAT WAIT
  // A format is released only once the write-back asked of mm_mshr and the superblock take and
  // units of the image have ended, and it then drops the checkpoint.
  logic writeback_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writeback_q <= 1'b0;
      ckpt_csr_settled <= 1'b0;
    end else begin
      if (ckpt_mshr_writeback) begin
        writeback_q <= 1'b1;
      end else if (mshr_ckpt_writeback_done) begin
        writeback_q <= 1'b0;
      end
      ckpt_csr_settled <= !writeback_q && !ckpt_mshr_writeback && image_settled;
    end
  end

  // FLUSHES
  mm_ckpt_flush #(
      .SOURCES     (SOURCES),
      .HELD_SOURCES(FLUSH_HELD)
  ) u_flush (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cleared             (clear_state_q == CLEAR_WAIT && beat_idle),
      .restart             (rebuild_ckpt_head_set),
      .restart_seq         (rebuild_ckpt_head.seq),
      .event_valid         (event_valid),
      .accept              (accept),
      .grant_index         (grant_index),
      .head_seq            (head_seq_q),
      .ack_pop             (ack_pop),
      .cmd_ckpt_flush_valid(cmd_ckpt_flush_valid),
      .cmd_ckpt_flush_ready(cmd_ckpt_flush_ready),
      .ckpt_cmd_flush_done (ckpt_cmd_flush_done)
  );

  // RESERVE ONLY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ckpt_mshr_reserve <= 1'b0;
    end else begin
      ckpt_mshr_reserve <= !room_open && !rebuild_ckpt_busy;
    end
  end

  // STATISTICS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ckpt_csr_stat <= '0;
    end else begin
      ckpt_csr_stat.checkpoint <= root_acked;
      ckpt_csr_stat.record <= ack_pop;
      ckpt_csr_stat.full <= running && (|(event_valid & ~waits_on_reserve & ~SOURCES'(1)) &&
          !room_reserved || event_valid[SRC_CKPT] && !room_any);
    end
  end

  assign ckpt_csr_fill = fill_q;

  // UNUSED
  logic unused_inputs;
  assign unused_inputs = ^{cfg, accepted_root.start, accepted_root.part, accepted_root.count,
      accepted_root.sbs};

endmodule
