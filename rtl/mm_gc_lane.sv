// Progress of one victim from its summary reads to the erased report.
module mm_gc_lane
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    parameter int unsigned LANE = 0,
    parameter int unsigned SUMMARY_READS = 1  // plane pages of one summary
) (
    input logic   clk,
    input logic   rst_n,
    input frame_t area_frame, // first frame of this lane's summary area

    // VICTIM
    input logic start,
    input sb_t start_sb,
    input logic start_empty,  // valid count was zero at the pick
    input logic start_lost,  // the block table marks the summary as lost
    input logic [MM_ERASE_W-1:0] start_erase,  // erase count at the pick
    output logic active,
    output logic parked,  // victim left unerased with its count above zero
    input logic park_ready,
    output logic scanning,
    output logic ahead_of_drain,
    output sb_t sb,

    // SUMMARY READS
    output logic                       summary_read_valid,
    input  logic                       summary_read_ready,
    output flash_read_t                summary_read,
    input  logic                       summary_done,
    input  logic                       summary_done_ok,
    input  logic        [MM_CTX_W-4:0] summary_done_index,

    // SUMMARY FROM TOKENS
    output logic                     token_request,
    output logic [SUMMARY_READS-1:0] token_lost,
    input  logic                     token_done,
    input  logic                     token_unreadable,

    // PROGRESS OF THE SLOTS
    input logic zero,
    input logic scan_done,
    input logic lookups_busy,
    input logic frames_busy,

    // FINISH
    output logic           clear_valid,
    input  logic           clear_ready,
    output logic           fence_valid,
    input  logic           fence_ready,
    input  logic           fence_done,
    output logic           erase_valid,
    input  logic           erase_ready,
    output erase_req_t     erase,
    input  logic           erase_done,
    input  logic           erase_failed,
    output logic           record_valid,
    input  logic           record_ready,
    output journal_event_t record,
    input  logic           record_ack,
    output logic           erased_valid,
    input  logic           erased_ready,
    output gc_erased_t     erased
);

  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned MAP_LANE = 1;  // LANE_MAP of mm_gc
  localparam int unsigned PLANE_W = mm_log2(PLANES);
  localparam int unsigned DIE_W = mm_log2(DIES);
  localparam int unsigned PAGE_W = mm_log2(PAGES_PER_BLOCK);
  localparam int unsigned UNIT_SLOTS = PLANES * MM_SLOTS_PER_PAGE;
  localparam int unsigned UNITS = DIES * PAGES_PER_BLOCK;
  localparam int unsigned SUMMARY_BYTES = UNITS * UNIT_SLOTS * 4;
  localparam int unsigned UNIT_FLASH_BYTES = UNIT_SLOTS * 4096;
  localparam int unsigned SUMMARY_UNITS_CEIL = (SUMMARY_BYTES + UNIT_FLASH_BYTES - 1) / UNIT_FLASH_BYTES;
  localparam int unsigned SUMMARY_UNITS = (SUMMARY_UNITS_CEIL > 0) ? SUMMARY_UNITS_CEIL : 1;
  localparam int unsigned FIRST_SUMMARY_DIE = DIES - SUMMARY_UNITS;

  localparam int unsigned READ_COUNT_W = $clog2(SUMMARY_READS + 1);
  localparam int unsigned ERASE_COUNT_W = $clog2(DIES + 1);
  localparam logic [3:0] PLANE_MASK = 4'((1 << PLANES) - 1);
  localparam page_t LAST_PAGE = page_t'(PAGES_PER_BLOCK - 1);

  // The zero report of the last relocation can trail its done by the valid-count queue of mm_blk,
  // so a drained victim waits this long for it before it asks for a clear.
  localparam int unsigned GRACE_CYCLES = 64;
  localparam int unsigned GRACE_W = $clog2(GRACE_CYCLES + 1);

  typedef enum logic [4:0] {
    LANE_IDLE       = 5'd0,
    LANE_SUMMARY    = 5'd1,
    LANE_SCAN       = 5'd2,
    LANE_DRAIN      = 5'd3,
    LANE_CLEAR      = 5'd4,
    LANE_CLEAR_WAIT = 5'd5,
    LANE_FENCE      = 5'd6,
    LANE_FENCE_WAIT = 5'd7,
    LANE_ERASE      = 5'd8,
    LANE_ERASE_WAIT = 5'd9,
    LANE_ERASED     = 5'd10,
    LANE_RECORD     = 5'd11,
    LANE_RECORD_ACK = 5'd12,
    LANE_TOKEN      = 5'd13,
    LANE_START      = 5'd14,
    LANE_START_ACK  = 5'd15,
    LANE_PARK       = 5'd16
  } lane_state_e;

  lane_state_e                     state_q;
  lane_state_e                     state_next;
  sb_t                             sb_q;
  logic        [   MM_ERASE_W-1:0] erase_count_q;
  logic                            zero_seen_q;
  logic        [ READ_COUNT_W-1:0] issued_q;
  logic        [ READ_COUNT_W-1:0] outstanding_q;
  logic        [        DIE_W-1:0] erase_die_q;
  logic        [ERASE_COUNT_W-1:0] erase_returned_q;
  logic                            erase_fail_q;
  logic                            summary_sent;
  logic                            summary_all_issued;
  logic                            erase_sent;
  logic                            erase_last;
  logic        [      GRACE_W-1:0] grace_q;
  logic        [SUMMARY_READS-1:0] lost_q;
  logic                            unreadable_q;

  assign summary_sent = summary_read_valid && summary_read_ready;
  assign summary_all_issued = issued_q == READ_COUNT_W'(SUMMARY_READS);
  assign erase_sent = erase_valid && erase_ready;
  assign erase_last = erase_die_q == DIE_W'(DIES - 1);

  // STATE
  always_comb begin
    state_next = state_q;
    unique case (state_q)
      LANE_IDLE: begin
        if (start) begin
          state_next = start_empty ? LANE_FENCE : (start_lost ? LANE_TOKEN : LANE_SUMMARY);
        end
      end
      LANE_SUMMARY: begin
        if (outstanding_q == '0 && (zero_seen_q || summary_all_issued)) begin
          if (zero_seen_q) begin
            state_next = LANE_DRAIN;
          end else begin
            state_next = (lost_q != '0) ? LANE_TOKEN : LANE_SCAN;
          end
        end
      end
      LANE_TOKEN: begin
        if (token_done) begin
          state_next = zero_seen_q ? LANE_DRAIN : LANE_SCAN;
        end
      end
      LANE_SCAN: begin
        if (scan_done || zero_seen_q) begin
          state_next = LANE_DRAIN;
        end
      end
      LANE_DRAIN: begin
        if (zero_seen_q && !lookups_busy && !frames_busy) begin
          state_next = LANE_FENCE;
        end else if (grace_q == GRACE_W'(GRACE_CYCLES)) begin
          state_next = unreadable_q ? LANE_PARK : LANE_CLEAR;
        end
      end
      // A zero report that came with the end of the grace still lets the victim be erased
      LANE_PARK: begin
        if (zero_seen_q) begin
          state_next = LANE_FENCE;
        end else if (park_ready) begin
          state_next = LANE_IDLE;
        end
      end
      LANE_CLEAR: begin
        if (clear_ready) begin
          state_next = LANE_CLEAR_WAIT;
        end
      end
      LANE_CLEAR_WAIT: begin
        if (zero_seen_q) begin
          state_next = LANE_FENCE;
        end
      end
      LANE_FENCE: begin
        if (fence_ready) begin
          state_next = LANE_FENCE_WAIT;
        end
      end
      LANE_FENCE_WAIT: begin
        if (fence_done) begin
          state_next = LANE_START;
        end
      end
      LANE_START: begin
        if (record_ready) begin
          state_next = LANE_START_ACK;
        end
      end
      LANE_START_ACK: begin
        if (record_ack) begin
          state_next = LANE_ERASE;
        end
      end
      LANE_ERASE: begin
        if (erase_sent && erase_last) begin
          state_next = LANE_ERASE_WAIT;
        end
      end
      LANE_ERASE_WAIT: begin
        if (erase_returned_q == ERASE_COUNT_W'(DIES)) begin
          state_next = LANE_RECORD;
        end
      end
      LANE_RECORD: begin
        if (record_ready) begin
          state_next = LANE_RECORD_ACK;
        end
      end
      LANE_RECORD_ACK: begin
        if (record_ack) begin
          state_next = LANE_ERASED;
        end
      end
      LANE_ERASED: begin
        if (erased_ready) begin
          state_next = LANE_IDLE;
        end
      end
      default: state_next = LANE_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LANE_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_q <= '0;
      erase_count_q <= '0;
    end else if (start && state_q == LANE_IDLE) begin
      sb_q <= start_sb;
      erase_count_q <= start_erase + MM_ERASE_W'(1);
    end
  end

  // A victim that was empty at the pick gets no zero report, so it counts as seen
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_seen_q <= 1'b0;
    end else if (start && state_q == LANE_IDLE) begin
      zero_seen_q <= start_empty;
    end else if (zero && state_q != LANE_IDLE) begin
      zero_seen_q <= 1'b1;
    end
  end

  // Grace counts only while nothing of the victim is in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grace_q <= '0;
    end else if (state_q != LANE_DRAIN || lookups_busy || frames_busy) begin
      grace_q <= '0;
    end else if (grace_q != GRACE_W'(GRACE_CYCLES)) begin
      grace_q <= grace_q + GRACE_W'(1);
    end
  end

  // LOST SUMMARY PAGES
  // A page whose read failed is rebuilt from tokens like the pages of a marked victim
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= '0;
    end else if (start && state_q == LANE_IDLE) begin
      lost_q <= start_lost ? '1 : '0;
    end else if (summary_done && !summary_done_ok) begin
      for (int page = 0; page < SUMMARY_READS; page++) begin
        if (32'(summary_done_index) == page) begin
          lost_q[page] <= 1'b1;
        end
      end
    end
  end

  // UNREADABLE TOKENS
  // A slot whose token read failed may still be named by the map under an LPN nobody knows. A
  // victim whose count stays above zero after such a read is parked instead of cleared. It keeps
  // its VICTIM state and is never erased, so the map cannot name an erased or reused slot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unreadable_q <= 1'b0;
    end else if (start && state_q == LANE_IDLE) begin
      unreadable_q <= 1'b0;
    end else if (token_unreadable) begin
      unreadable_q <= 1'b1;
    end
  end

  assign token_request = state_q == LANE_TOKEN;
  assign token_lost = lost_q;

  // SUMMARY READS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else if (start && state_q == LANE_IDLE) begin
      issued_q <= '0;
    end else if (summary_sent) begin
      issued_q <= issued_q + READ_COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (summary_sent != summary_done) begin
      outstanding_q <= summary_sent ? outstanding_q + READ_COUNT_W'(1) :
          outstanding_q - READ_COUNT_W'(1);
    end
  end

  logic [READ_COUNT_W-1:0] read_index;
  logic [   MM_SLOT_W-1:0] read_slot;
  logic [  MM_PLANE_W-1:0] read_plane;
  die_t                    read_die;
  logic [  MM_FRAME_W-1:0] read_offset;

  assign read_index = issued_q;

  assign read_slot = '0;
  assign read_plane = MM_PLANE_W'(32'(read_index) & (PLANES - 1));
  assign read_die = die_t'(FIRST_SUMMARY_DIE + (32'(read_index) >> PLANE_W));
  assign read_offset = MM_FRAME_W'(32'(read_index) * MM_SLOTS_PER_PAGE);

  assign summary_read_valid = (state_q == LANE_SUMMARY) && !zero_seen_q && !summary_all_issued;
  assign summary_read = '{
          ctx: {2'b00, 1'(LANE), (MM_CTX_W - 3)'(read_index)},
          ppa:
          mm_ppa_make
          (
              sb_q, LAST_PAGE, read_die, read_plane, read_slot, PLANE_W, DIE_W, PAGE_W
          ),
          dest: area_frame + read_offset,
          epoch: '0,
          whole_page: 1'b1
      };

  // ERASES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erase_die_q <= '0;
    end else if (state_q == LANE_FENCE_WAIT) begin
      erase_die_q <= '0;
    end else if (erase_sent) begin
      erase_die_q <= erase_die_q + DIE_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erase_returned_q <= '0;
      erase_fail_q     <= 1'b0;
    end else if (state_q == LANE_FENCE_WAIT) begin
      erase_returned_q <= '0;
      erase_fail_q     <= 1'b0;
    end else if (erase_done) begin
      erase_returned_q <= erase_returned_q + ERASE_COUNT_W'(1);
      erase_fail_q     <= erase_fail_q || erase_failed;
    end
  end

  assign erase_valid = state_q == LANE_ERASE;
  assign erase = '{
          ctx: {2'b10, 1'(LANE), (MM_CTX_W - 3)'(erase_die_q)},
          sb: sb_q,
          die: die_t'(erase_die_q),
          plane_mask: PLANE_MASK
      };

  // ERASE RECORDS
  // The start record is acknowledged before the first erase descriptor, so a rebuild after a cut
  // in the erase knows that the slots of the victim may be gone. The erased report waits for the
  // acknowledge of the erase record, so that record lies before any open record of the superblock
  // in the journal. It carries the count mm_blk will write, one above the count at the pick, since
  // a closed superblock is not erased in between.
  journal_sb_t start_payload;
  journal_sb_t record_payload;

  assign start_payload = '{
          erase: '0,
          ckpt: 1'b0,
          fail: 1'b0,
          stream: (LANE == MAP_LANE) ? STREAM_MAP : STREAM_HOT,
          sb: sb_q
      };
  assign record_payload = '{
          erase: erase_count_q,
          ckpt: 1'b0,
          fail: erase_fail_q,
          stream: stream_e'(0),
          sb: sb_q
      };
  assign record_valid = (state_q == LANE_START) || (state_q == LANE_RECORD);
  assign record = (state_q == LANE_START) ?
      '{kind: JR_SB_ERASE_START, payload: MM_JOURNAL_PAYLOAD_W'(start_payload)} :
      '{kind: JR_SB_ERASE, payload: MM_JOURNAL_PAYLOAD_W'(record_payload)};

  // OUTPUTS
  assign clear_valid = state_q == LANE_CLEAR;
  assign fence_valid = state_q == LANE_FENCE;
  assign erased_valid = state_q == LANE_ERASED;
  assign erased = '{sb: sb_q, fail: erase_fail_q};
  assign active = state_q != LANE_IDLE;
  assign parked = (state_q == LANE_PARK) && !zero_seen_q;
  assign scanning = state_q == LANE_SCAN;
  assign ahead_of_drain = (state_q == LANE_SUMMARY) || (state_q == LANE_TOKEN) ||
      (state_q == LANE_SCAN);
  assign sb = sb_q;

endmodule
