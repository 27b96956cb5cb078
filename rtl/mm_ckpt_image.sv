// Appends the directory and block-table image of a checkpoint into its checkpoint superblock.
module mm_ckpt_image
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned LOGICAL_PAGES = MM_LOGICAL_PAGES,
    parameter int unsigned RELEASES = 4  // closed checkpoint superblocks waiting for a root
) (
    input logic clk,
    input logic rst_n,
    input logic format,  // held from the format until its journal clear ends
    input logic enable,
    output logic settled,  // no take or program of the image is outstanding
    input logic handover,  // a rebuild hands over the image that its root names
    input logic handover_image_valid,
    input sb_t handover_image_sb,
    input logic [MM_DRAM_ADDR_W-1:0] blk_base,

    // Sequence
    input  logic                  image_start,
    input  logic           [31:0] image_number,
    output logic                  image_done,
    output journal_image_t        image_part,
    input  logic                  root_acked,

    // Write fence
    input logic fence,  // the start record is acknowledged
    input logic gtd_ckpt_fenced,
    input logic blk_ckpt_settled,
    input logic erase_acked,
    input logic erase_taken,  // mm_blk takes an erased report

    // Open and close records
    output logic           event_valid,
    input  logic           event_ready,
    output journal_event_t event_data,
    input  logic           event_ack,

    // Superblock take
    output logic ckpt_blk_take_valid,
    input  logic ckpt_blk_take_ready,
    input  logic blk_ckpt_grant_valid,
    input  sb_t  blk_ckpt_grant,

    // Program units
    output logic        ckpt_alloc_image_valid,
    input  logic        ckpt_alloc_image_ready,
    output image_unit_t ckpt_alloc_image,
    input  logic        alloc_ckpt_image_done_valid,
    input  logic        alloc_ckpt_image_failed,
    input  logic        alloc_ckpt_image_fail_busy,
    input  logic        alloc_ckpt_image_no_spare,

    // Superblocks that hold no live image
    output logic ckpt_release_valid,
    input  logic ckpt_release_ready,
    output sb_t  ckpt_release,

    // Block-table reads of the image's own entries
    output logic    ckpt_dram_ar_valid,
    input  logic    ckpt_dram_ar_ready,
    output dram_a_t ckpt_dram_ar,
    input  logic    dram_ckpt_r_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dram_r_t dram_ckpt_r  // single beats, response codes not checked
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned DIE_W = mm_log2(DIES);
  localparam int unsigned PAGE_W = mm_log2(PAGES_PER_BLOCK);
  localparam int unsigned UNIT_W = PAGE_W + DIE_W;
  localparam int unsigned UNIT_SLOTS = PLANES * MM_SLOTS_PER_PAGE;
  localparam int unsigned UNIT_SLOT_W = mm_log2(UNIT_SLOTS);
  localparam int unsigned UNITS = DIES * PAGES_PER_BLOCK;
  localparam int unsigned MAP_PAGES = (LOGICAL_PAGES + MM_ENTRIES_PER_MAP_PAGE - 1) /
      MM_ENTRIES_PER_MAP_PAGE;
  localparam int unsigned DIR_SLOTS = (MAP_PAGES * 4 + 4095) / 4096;
  localparam int unsigned BLK_SLOTS = (SUPERBLOCKS * DIES * PLANES * 8 + 4095) / 4096;
  localparam int unsigned COPY_OFFSET = mm_image_copy_offset(BLK_SLOTS, DIES, PLANES);
  localparam int unsigned IMAGE_SLOTS = DIR_SLOTS + COPY_OFFSET + BLK_SLOTS;
  localparam int unsigned IMAGE_UNITS = (IMAGE_SLOTS + UNIT_SLOTS - 1) / UNIT_SLOTS;
  localparam int unsigned RELEASE_W = $clog2(RELEASES + 1);
  localparam int unsigned ERASES_OUT = 4;  // two lanes of mm_gc and its report register, and a spare
  localparam int unsigned ERASES_OUT_W = $clog2(ERASES_OUT + 1);
  localparam int unsigned ENTRIES = DIES * PLANES;  // block-table entries of one superblock
  localparam int unsigned ENTRY_W = mm_log2(ENTRIES);
  localparam int unsigned TABLE_SLOTS = (ENTRIES * 8 + 4095) / 4096;
  localparam int unsigned READ_ID = 1;

  if (TABLE_SLOTS > MM_IMAGE_TABLE_SLOTS) begin : g_table_slots
    $error("the entries of one superblock take %0d image slots", TABLE_SLOTS);
  end

  if (IMAGE_UNITS > UNITS) begin : g_image_units
    $error("an image of %0d units does not fit in a superblock of %0d", IMAGE_UNITS, UNITS);
  end

  typedef enum logic [3:0] {
    IMAGE_IDLE       = 4'd0,
    IMAGE_CLOSE      = 4'd1,
    IMAGE_CLOSE_WAIT = 4'd2,
    IMAGE_TAKE       = 4'd3,
    IMAGE_GRANT_WAIT = 4'd4,
    IMAGE_OPEN       = 4'd5,
    IMAGE_OPEN_WAIT  = 4'd6,
    IMAGE_ISSUE      = 4'd7,
    IMAGE_WAIT       = 4'd8,
    IMAGE_FENCE      = 4'd9,
    IMAGE_TABLE      = 4'd10,  // block of each slot with the entries of the image's superblock
    IMAGE_TABLE_READ = 4'd11,
    IMAGE_TABLE_WAIT = 4'd12,
    IMAGE_TABLE_PICK = 4'd13,
    IMAGE_TABLE_DONE = 4'd14
  } image_state_e;

  image_state_e state_q;
  logic current_valid_q;
  sb_t current_sb_q;
  logic [UNIT_W:0] next_unit_q;  // first unit of the open superblock not yet programmed
  logic [UNIT_W-1:0] first_unit_q;  // unit of image slot 0
  logic [UNIT_W:0] issued_q;
  logic [UNIT_W:0] done_q;
  logic failed_q;
  logic no_spare_q;  // a failed image program left its plane without a block
  logic no_spare;
  logic restart;
  logic fits;
  logic issue_take;
  logic [UNIT_W:0] issue_unit;
  logic all_done;
  logic close_taken;
  logic release_room;
  ppa_t image_ppa;
  logic table_answer;
  logic table_last;

  // WRITE FENCE
  // Every change journaled before the start record must be in DRAM before the image reads it, and
  // every such record is acknowledged before the start record. The start acknowledge sends a fence
  // to mm_gtd, which answers once the entry writes of the records acknowledged to it so far are
  // answered. An erase record is counted from its acknowledge until mm_blk takes its erased report.
  // With none left, the erase step of mm_blk seen idle afterwards has written the lines of every
  // earlier erase, and of every earlier remap, which holds the step from before its record.
  logic start_acked_q;
  logic gtd_fenced_q;
  logic erases_fenced_q;
  logic [ERASES_OUT_W-1:0] erases_out_q;  // acknowledged and not yet taken by mm_blk
  logic fence_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erases_out_q <= '0;
    end else if (erase_acked != erase_taken) begin
      erases_out_q <= erase_acked ? erases_out_q + 1'b1 : erases_out_q - 1'b1;
    end
  end

  // The next checkpoint waits for its own start acknowledge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_acked_q   <= 1'b0;
      gtd_fenced_q    <= 1'b0;
      erases_fenced_q <= 1'b0;
    end else if (format) begin
      start_acked_q   <= 1'b0;
      gtd_fenced_q    <= 1'b0;
      erases_fenced_q <= 1'b0;
    end else if (fence) begin
      start_acked_q   <= 1'b1;
      gtd_fenced_q    <= 1'b0;
      erases_fenced_q <= 1'b0;
    end else if (image_done) begin
      start_acked_q   <= 1'b0;
      gtd_fenced_q    <= 1'b0;
      erases_fenced_q <= 1'b0;
    end else if (start_acked_q) begin
      if (gtd_ckpt_fenced) begin
        gtd_fenced_q <= 1'b1;
      end
      if (erases_out_q == '0 && blk_ckpt_settled) begin
        erases_fenced_q <= 1'b1;
      end
    end
  end

  assign fence_done = start_acked_q && gtd_fenced_q && erases_fenced_q;

  // ROOM CHECK
  assign fits = 32'(next_unit_q) + IMAGE_UNITS <= UNITS;

  // SEQUENCE
  assign issue_take = ckpt_alloc_image_valid && ckpt_alloc_image_ready;
  assign all_done = state_q == IMAGE_WAIT && 32'(done_q) == IMAGE_UNITS;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= IMAGE_IDLE;
      current_valid_q <= 1'b0;
      current_sb_q <= '0;
      next_unit_q <= '0;
      first_unit_q <= '0;
      issued_q <= '0;
    end else if (format) begin
      state_q <= IMAGE_IDLE;
      current_valid_q <= 1'b0;
      next_unit_q <= '0;
      issued_q <= '0;
    end else if (handover) begin
      // After a rebuild the next image takes a new superblock
      state_q <= state_q == IMAGE_IDLE ? IMAGE_IDLE : IMAGE_FENCE;
      current_valid_q <= 1'b0;
      next_unit_q <= '0;
      issued_q <= '0;
    end else begin
      case (state_q)
        IMAGE_IDLE: begin
          if (image_start) begin
            state_q  <= IMAGE_FENCE;
            issued_q <= '0;
          end
        end
        IMAGE_FENCE: begin
          if (fence_done && enable) begin
            state_q <= !current_valid_q ? IMAGE_TAKE : (fits ? IMAGE_ISSUE : IMAGE_CLOSE);
            first_unit_q <= UNIT_W'(next_unit_q);
          end
        end
        IMAGE_CLOSE: begin
          if (close_taken) begin
            state_q <= IMAGE_CLOSE_WAIT;
          end
        end
        IMAGE_CLOSE_WAIT: begin
          if (event_ack) begin
            state_q <= IMAGE_TAKE;
            current_valid_q <= 1'b0;
          end
        end
        IMAGE_TAKE: begin
          if (ckpt_blk_take_ready) begin
            state_q <= IMAGE_GRANT_WAIT;
          end
        end
        IMAGE_GRANT_WAIT: begin
          if (blk_ckpt_grant_valid) begin
            state_q <= IMAGE_OPEN;
            current_sb_q <= blk_ckpt_grant;
          end
        end
        IMAGE_OPEN: begin
          if (event_ready) begin
            state_q <= IMAGE_OPEN_WAIT;
          end
        end
        IMAGE_OPEN_WAIT: begin
          if (event_ack) begin
            state_q <= IMAGE_ISSUE;
            current_valid_q <= 1'b1;
            next_unit_q <= '0;
            first_unit_q <= '0;
          end
        end
        IMAGE_ISSUE: begin
          if (issue_take) begin
            issued_q <= issued_q + 1'b1;
            next_unit_q <= next_unit_q + 1'b1;
            if (32'(issued_q) + 1 == IMAGE_UNITS) begin
              state_q <= IMAGE_WAIT;
            end
          end
        end
        IMAGE_WAIT: begin
          // A failed unit restarts the image from its first slot once every unit has answered and
          // mm_fail has answered every failed one
          if (restart) begin
            state_q <= fits && !no_spare ? IMAGE_ISSUE : IMAGE_CLOSE;
            first_unit_q <= UNIT_W'(next_unit_q);
            issued_q <= '0;
          end else if (all_done && !failed_q) begin
            state_q <= IMAGE_TABLE;
          end
        end
        IMAGE_TABLE: begin
          state_q <= IMAGE_TABLE_READ;
        end
        IMAGE_TABLE_READ: begin
          if (ckpt_dram_ar_ready) begin
            state_q <= IMAGE_TABLE_WAIT;
          end
        end
        IMAGE_TABLE_WAIT: begin
          if (table_answer) begin
            state_q <= IMAGE_TABLE_PICK;
          end
        end
        IMAGE_TABLE_PICK: begin
          state_q <= table_last ? IMAGE_TABLE_DONE : IMAGE_TABLE;
        end
        IMAGE_TABLE_DONE: begin
          state_q <= IMAGE_IDLE;
        end
        default: state_q <= IMAGE_IDLE;
      endcase
    end
  end

  // Answers may arrive while later units are still issued, so a fail is noted in any state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_q <= 1'b0;
    end else if (format || handover || (state_q == IMAGE_IDLE && image_start) || restart) begin
      failed_q <= 1'b0;
    end else if (alloc_ckpt_image_done_valid && alloc_ckpt_image_failed) begin
      failed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else if (format || (state_q == IMAGE_IDLE && image_start) || restart) begin
      done_q <= '0;
    end else if (alloc_ckpt_image_done_valid) begin
      done_q <= done_q + 1'b1;
    end
  end

  assign image_done = state_q == IMAGE_TABLE_DONE;
  assign restart = all_done && failed_q && !alloc_ckpt_image_fail_busy;
  assign no_spare = no_spare_q || alloc_ckpt_image_no_spare;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      no_spare_q <= 1'b0;
    end else if (format || restart) begin
      no_spare_q <= 1'b0;
    end else if (alloc_ckpt_image_no_spare) begin
      no_spare_q <= 1'b1;
    end
  end

  assign image_ppa = ppa_t'({current_sb_q, first_unit_q}) << UNIT_SLOT_W;

  // OWN TABLE SLOTS
  // A rebuild reads the image before any block table exists, so it first loads the slots that hold
  // the entries of this superblock, and every later image read looks its block up there. Those
  // slots are read from the physical blocks that the root names. The entries are read back once
  // the image has answered, since the only remaps of the superblock come from failed image
  // programs, and a failed image is written again only after mm_fail has written its remap.
  logic [$clog2(TABLE_SLOTS+1)-1:0] table_index_q;
  ppa_t table_ppa_q;
  logic [MM_DRAM_ADDR_W-1:0] table_addr_q;
  logic [1:0] table_word_q;
  page_t table_page_q;
  pblock_t table_pblock_q;
  pblock_t table_spare_q;
  page_t table_switch_q;
  // verilator lint_off UNUSEDSIGNAL
  blk_map_t table_entry;  // the state bits play no part in a lookup
  // verilator lint_on UNUSEDSIGNAL
  pblock_t [MM_IMAGE_TABLE_SLOTS-1:0] table_block_q;
  logic [ENTRY_W+MM_SB_W-1:0] table_entry_index;
  ppa_t table_first;

  assign table_answer = dram_ckpt_r_valid && dram_ckpt_r.id == MM_DRAM_LID_W'(READ_ID);
  assign table_last = 32'(table_index_q) == TABLE_SLOTS - 1;
  assign table_first = image_ppa + ppa_t'(DIR_SLOTS) +
      ppa_t'((32'(current_sb_q) * ENTRIES * 8) >> 12);
  assign table_entry_index = {current_sb_q, ENTRY_W'(32'(table_ppa_q) >> 2)};
  assign table_entry = blk_map_t'(dram_ckpt_r.data[32'(table_word_q)*64+:$bits(blk_map_t)]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_index_q <= '0;
    end else if (state_q == IMAGE_WAIT) begin
      table_index_q <= '0;
    end else if (state_q == IMAGE_TABLE_PICK && !table_last) begin
      table_index_q <= table_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == IMAGE_WAIT) begin
      table_ppa_q <= table_first;
    end else if (state_q == IMAGE_TABLE_PICK) begin
      table_ppa_q <= table_ppa_q + ppa_t'(1);
    end
    if (state_q == IMAGE_TABLE) begin
      table_addr_q <= blk_base + (MM_DRAM_ADDR_W'(table_entry_index) << 3 & ~MM_DRAM_ADDR_W'(31));
      table_word_q <= table_entry_index[1:0];
      table_page_q <= page_t'((32'(table_ppa_q) >> (UNIT_SLOT_W + DIE_W)) & (PAGES_PER_BLOCK - 1));
    end
    if (state_q == IMAGE_TABLE_WAIT && table_answer) begin
      table_pblock_q <= table_entry.pblock;
      table_spare_q  <= table_entry.spare;
      table_switch_q <= table_entry.switch_page;
    end
    if (state_q == IMAGE_TABLE_PICK) begin
      table_block_q[table_index_q[0]] <= (table_spare_q != MM_NO_SPARE &&
          table_page_q >= table_switch_q) ? table_spare_q : table_pblock_q;
    end
  end

  assign ckpt_dram_ar_valid = state_q == IMAGE_TABLE_READ;
  assign ckpt_dram_ar = '{id: MM_DRAM_LID_W'(READ_ID), addr: table_addr_q, len: 8'd0};

  always_comb begin
    image_part = '0;
    image_part.ppa = image_ppa;
    image_part.table_block[0] = table_block_q[0];
    if (TABLE_SLOTS > 1) begin
      image_part.table_block[1] = table_block_q[1];
    end
  end

  // PROGRAM UNITS
  // Superblock takes and units wait while CTRL.enable is clear. A format then finds at most the
  // units already sent, waits for their answers and drops the image, so no image program reaches
  // flash that software has erased for the format.
  assign issue_unit = next_unit_q;
  assign ckpt_alloc_image_valid = state_q == IMAGE_ISSUE && enable;
  assign ckpt_alloc_image = '{
          sb: current_sb_q,
          page: page_t'(32'(issue_unit) >> DIE_W),
          die: die_t'(32'(issue_unit) & (DIES - 1)),
          index: MM_IMAGE_INDEX_W'(32'(issued_q) << UNIT_SLOT_W),
          number: image_number
      };

  // SUPERBLOCK TAKE
  assign ckpt_blk_take_valid = state_q == IMAGE_TAKE && enable;

  // FORMAT WAIT
  assign settled = state_q != IMAGE_GRANT_WAIT &&
      !((state_q == IMAGE_ISSUE || state_q == IMAGE_WAIT) && done_q != issued_q) &&
      !(state_q inside {IMAGE_TABLE, IMAGE_TABLE_READ, IMAGE_TABLE_WAIT, IMAGE_TABLE_PICK});

  // OWN RECORDS
  journal_sb_t record_sb;

  assign record_sb   = '{erase: '0, ckpt: 1'b1, fail: 1'b0, stream: STREAM_HOT, sb: current_sb_q};
  assign event_valid = (state_q == IMAGE_CLOSE && release_room) || state_q == IMAGE_OPEN;
  assign close_taken = state_q == IMAGE_CLOSE && release_room && event_ready;

  always_comb begin
    event_data = '0;
    event_data.kind = state_q == IMAGE_CLOSE ? JR_SB_CLOSE : JR_SB_OPEN;
    event_data.payload = MM_JOURNAL_PAYLOAD_W'(record_sb);
  end

  // RELEASES
  // A closed checkpoint superblock may still hold the image that the last root names. It is
  // released for its erase only at the next root, whose image always lies in the open one. A format
  // returns every superblock to the pool, so it drops the queue. A rebuild leaves the superblock of
  // the root's image as the only entry, since mm_blk keeps it out of the pool until its release.
  sb_t release_sb_q[RELEASES];
  logic [RELEASE_W-1:0] release_count_q;
  logic [RELEASE_W-1:0] ready_count_q;
  logic release_pop;
  logic [$clog2(RELEASES)-1:0] push_index;

  assign release_room = 32'(release_count_q) < RELEASES;
  assign release_pop  = ckpt_release_valid && ckpt_release_ready;
  assign push_index   = $clog2(RELEASES)'(release_count_q - RELEASE_W'(release_pop));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_count_q <= '0;
      ready_count_q   <= '0;
    end else if (format) begin
      release_count_q <= '0;
      ready_count_q   <= '0;
    end else if (handover) begin
      release_count_q <= RELEASE_W'(handover_image_valid);
      ready_count_q   <= '0;
    end else begin
      release_count_q <= release_count_q + RELEASE_W'(close_taken) - RELEASE_W'(release_pop);
      if (root_acked) begin
        ready_count_q <= release_count_q - RELEASE_W'(release_pop);
      end else if (release_pop) begin
        ready_count_q <= ready_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (release_pop) begin
      for (int entry = 0; entry < RELEASES - 1; entry++) begin
        release_sb_q[entry] <= release_sb_q[entry+1];
      end
    end
    if (close_taken) begin
      release_sb_q[push_index] <= current_sb_q;
    end
    if (handover) begin
      release_sb_q[0] <= handover_image_sb;
    end
  end

  assign ckpt_release_valid = ready_count_q != '0;
  assign ckpt_release = release_sb_q[0];

endmodule
