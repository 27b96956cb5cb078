// Loads the checkpoint image named by the root into the directory and the block table.
module mm_rebuild_image
  import mm_pkg::*;
#(
    parameter int unsigned DIR_SLOTS = 448,
    parameter int unsigned BLK_SLOTS = 4096,
    parameter int unsigned BLOCKS_PER_SB = 512,  // block-table entries of one superblock
    parameter int unsigned READS = 64,  // image reads in flight
    parameter int unsigned WRITE_ID = 5,
    localparam int unsigned COPY_OFFSET = mm_image_copy_offset(BLK_SLOTS, BLOCKS_PER_SB, 1),
    localparam int unsigned SLOTS = DIR_SLOTS + COPY_OFFSET + BLK_SLOTS,
    localparam int unsigned INDEX_W = $clog2(SLOTS + 1),
    localparam int unsigned READS_W = $clog2(READS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Regions are 4 KiB aligned
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [MM_DRAM_ADDR_W-1:0] dir_base,
    input logic [MM_DRAM_ADDR_W-1:0] blk_base,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                               start,
    input  ppa_t                               image,        // first slot of the image
    input  sb_t                                image_sb,
    input  logic    [                    31:0] number,       // checkpoint of the image
    input  pblock_t [MM_IMAGE_TABLE_SLOTS-1:0] table_block,  // blocks of the own-table slots
    output logic                               busy,
    output logic                               error,        // held until the next start
    output logic                               table_lost,   // held until the next start

    output logic        read_valid,
    input  logic        read_ready,
    output flash_read_t read,

    input logic             done_valid,
    input flash_read_done_t done,

    output logic    rebuild_dram_aw_valid,
    input  logic    rebuild_dram_aw_ready,
    output dram_a_t rebuild_dram_aw,
    output logic    rebuild_dram_w_valid,
    input  logic    rebuild_dram_w_ready,
    output dram_w_t rebuild_dram_w,
    input  logic    dram_rebuild_b_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dram_b_t dram_rebuild_b  // only the id is used
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [INDEX_W-1:0] LAST_DIR_SLOT = INDEX_W'(DIR_SLOTS - 1);
  localparam logic [INDEX_W-1:0] ALL_SLOTS = INDEX_W'(DIR_SLOTS + BLK_SLOTS);  // first copies
  localparam logic [INDEX_W-1:0] FIRST_COPY = INDEX_W'(DIR_SLOTS + COPY_OFFSET);
  localparam logic [MM_LPN_W-1:0] IMAGE_ID = '1;
  localparam int unsigned BEATS = 128;  // lines of one 4 KiB slot
  localparam int unsigned BEAT_W = $clog2(BEATS + 1);
  localparam int unsigned PENDING = 32;  // fill writes without a response
  localparam int unsigned PENDING_W = $clog2(PENDING + 1);
  localparam int unsigned ENTRY_W = INDEX_W + 9;  // block-table entry within the table
  localparam int unsigned SB_SHIFT = $clog2(BLOCKS_PER_SB);
  localparam int unsigned TABLE_SLOTS = (BLOCKS_PER_SB * 8 + 4095) / 4096;
  localparam logic [INDEX_W-1:0] TABLE_COUNT = INDEX_W'(TABLE_SLOTS);

  typedef enum logic [2:0] {
    LOAD_IDLE      = 3'd0,
    LOAD_HINT      = 3'd1,  // entries of the own-table slots from the root
    LOAD_HINT_DATA = 3'd2,
    LOAD_HINT_WAIT = 3'd3,
    LOAD_TABLE     = 3'd4,  // own-table slots
    LOAD_COPY      = 3'd5,  // second copies of lost own-table slots
    LOAD_BODY      = 3'd6   // every other slot
  } load_state_e;

  load_state_e load_state_q;
  logic [INDEX_W-1:0] table_first_q;  // image slot of the first own-table slot
  logic [INDEX_W-1:0] issued_q;  // reads sent
  logic [INDEX_W-1:0] next_index;
  ppa_t image_q;
  logic [31:0] number_q;
  sb_t sb_q;
  pblock_t [MM_IMAGE_TABLE_SLOTS-1:0] table_block_q;
  logic hint_index_q;
  logic rehint_q;  // hints again for the copies of lost own-table slots
  logic [MM_IMAGE_TABLE_SLOTS-1:0] own_lost_q;  // first copies of own-table slots that read bad
  ppa_t hint_ppa;
  logic [SB_SHIFT+MM_SB_W-1:0] hint_entry;
  logic hint_frame;  // own-table slot that holds the hint entry
  logic hint_aw_valid;
  logic hint_w_valid;
  logic table_answered;
  logic copies_settled;

  logic running_q;
  logic [INDEX_W-1:0] issue_index_q;
  ppa_t issue_ppa_q;
  frame_t issue_frame_q;
  logic [READS_W-1:0] in_flight_q;
  logic [INDEX_W-1:0] answered_q;
  logic order_valid;
  logic send;

  logic lost_open;
  logic lost_table;  // the queue head is the first copy of a block-table slot
  logic copy_valid;
  logic [INDEX_W-1:0] copy_index;
  logic copy_send;

  logic answer_valid_q;
  flash_read_done_t answer_q;
  token_t expected;
  logic answer_bad;
  logic answer_copy;
  logic error_q;
  logic table_lost_q;

  /* verilator lint_off UNUSEDSIGNAL */
  logic lost_ready;  // never low, because the issue keeps room for every answer
  /* verilator lint_on UNUSEDSIGNAL */
  logic lost_valid;
  logic lost_take;
  logic [INDEX_W-1:0] lost_slot;
  logic [READS_W-1:0] lost_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic lost_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */

  logic filling_q;
  logic fill_directory_q;
  logic [INDEX_W-1:0] fill_slot_q;  // slot index within its table
  frame_t fill_frame_q;
  logic [BEAT_W-1:0] fill_addresses_q;
  logic [BEAT_W-1:0] fill_beats_q;
  logic [PENDING_W-1:0] pending_q;
  logic aw_send;
  logic fill_aw_send;
  logic fill_aw_valid;
  logic fill_w_valid;
  logic w_send;
  logic b_take;
  logic fill_finished;
  logic [MM_DRAM_DATA_W-1:0] fill_data;

  // ORDER
  // The slots with the block-table entries of the image's own superblock are read first, from the
  // blocks that the root names, because every other image read looks its block up in them. The
  // rest follow in slot order once those slots are in DRAM, or filled if they were lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_state_q <= LOAD_IDLE;
      hint_index_q <= 1'b0;
      rehint_q <= 1'b0;
    end else if (start) begin
      load_state_q <= LOAD_HINT;
      hint_index_q <= 1'b0;
      rehint_q <= 1'b0;
    end else begin
      unique case (load_state_q)
        LOAD_HINT: begin
          if (rebuild_dram_aw_ready) begin
            load_state_q <= LOAD_HINT_DATA;
          end
        end
        LOAD_HINT_DATA: begin
          if (rebuild_dram_w_ready) begin
            hint_index_q <= 1'b1;
            load_state_q <= (TABLE_SLOTS > 1 && !hint_index_q) ? LOAD_HINT : LOAD_HINT_WAIT;
          end
        end
        LOAD_HINT_WAIT: begin
          if (pending_q == '0) begin
            load_state_q <= rehint_q ? LOAD_COPY : LOAD_TABLE;
          end
        end
        LOAD_TABLE: begin
          if (table_answered && own_lost_q == '0) begin
            load_state_q <= LOAD_BODY;
          end else if (table_answered) begin
            load_state_q <= LOAD_HINT;
            hint_index_q <= 1'b0;
            rehint_q <= 1'b1;
          end
        end
        LOAD_COPY: begin
          if (copies_settled) begin
            load_state_q <= LOAD_BODY;
          end
        end
        LOAD_BODY: begin
          if (!running_q) begin
            load_state_q <= LOAD_IDLE;
          end
        end
        default: begin
          load_state_q <= LOAD_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      image_q <= image;
      number_q <= number;
      sb_q <= image_sb;
      table_block_q <= table_block;
      table_first_q <= INDEX_W'(DIR_SLOTS) + INDEX_W'((32'(image_sb) * BLOCKS_PER_SB * 8) >> 12);
    end
  end

  // Every own-table slot is answered, and a lost one is read from its copy or filled, before any
  // other read is sent
  assign table_answered = answered_q == TABLE_COUNT && in_flight_q == '0;
  assign copies_settled = in_flight_q == '0 && lost_count == '0 && !lost_valid && !filling_q &&
      pending_q == '0;

  // HINTS
  // Each own-table slot is looked up at the entry of its own block, which holds the block the
  // root names until the slot itself overwrites it. The copy of a slot lies on the same die and
  // plane, so it is read from the same block. Before the copies are read, a hint is written again
  // only where its entry lies in a lost slot, because a slot that read well holds the true entry.
  assign hint_ppa = image_q + ppa_t'(table_first_q) + ppa_t'(hint_index_q);
  assign hint_entry = {sb_q, SB_SHIFT'(32'(hint_ppa) >> 2)};
  assign hint_frame = TABLE_SLOTS > 1 && 32'(hint_entry >> 9) != 32'(table_first_q) - DIR_SLOTS;
  assign hint_aw_valid = load_state_q == LOAD_HINT;
  assign hint_w_valid = load_state_q == LOAD_HINT_DATA;

  logic [  MM_DRAM_DATA_W-1:0] hint_data;
  logic [MM_DRAM_DATA_W/8-1:0] hint_strobe;

  always_comb begin
    hint_data = '0;
    hint_strobe = '0;
    hint_data[32'(hint_entry[1:0])*64+:37] = blk_map_t'{
        state: '0,
        switch_page: '0,
        spare: MM_NO_SPARE,
        pblock: table_block_q[hint_index_q]
    };
    if (!rehint_q || own_lost_q[hint_frame]) begin
      hint_strobe[32'(hint_entry[1:0])*8+:8] = '1;
    end
  end

  // ISSUE
  // A slot that reads bad waits in the lost queue for the read of its copy or its fill, so a read
  // is sent only while the queue has room for every answer still to come. A copy read takes its
  // slot out of the queue, and goes ahead of the slot order.
  assign order_valid = running_q && issued_q != ALL_SLOTS &&
      in_flight_q + lost_count < READS_W'(READS) &&
      ((load_state_q == LOAD_TABLE && issued_q < TABLE_COUNT) || load_state_q == LOAD_BODY);
  assign read_valid = copy_valid || order_valid;
  assign send = order_valid && !copy_valid && read_ready;
  assign copy_send = copy_valid && read_ready;
  assign copy_index = lost_slot + INDEX_W'(COPY_OFFSET);
  always_comb begin
    read = '{
        ctx: MM_CTX_W'(issue_index_q),
        ppa: issue_ppa_q,
        dest: issue_frame_q,
        epoch: '0,
        whole_page: 1'b0
    };
    if (copy_valid) begin
      read.ctx = MM_CTX_W'(copy_index);
      read.ppa = image_q + ppa_t'(copy_index);
      read.dest = blk_base[MM_DRAM_ADDR_W-1:12] + frame_t'(lost_slot) - frame_t'(DIR_SLOTS);
    end
  end

  // From the last own-table slot the order goes back to slot 0, and it skips those slots later
  always_comb begin
    next_index = issue_index_q + INDEX_W'(1);
    if (issued_q + INDEX_W'(1) == TABLE_COUNT) begin
      next_index = (table_first_q == '0) ? TABLE_COUNT : '0;
    end else if (issued_q >= TABLE_COUNT && next_index == table_first_q) begin
      next_index = table_first_q + TABLE_COUNT;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
      issue_index_q <= '0;
      issue_ppa_q <= '0;
      issue_frame_q <= '0;
    end else if (load_state_q == LOAD_HINT_WAIT && !rehint_q) begin
      issued_q <= '0;
      issue_index_q <= table_first_q;
      issue_ppa_q <= image_q + ppa_t'(table_first_q);
      issue_frame_q <= blk_base[MM_DRAM_ADDR_W-1:12] + frame_t'(table_first_q) -
          frame_t'(DIR_SLOTS);
    end else if (send) begin
      issued_q <= issued_q + INDEX_W'(1);
      issue_index_q <= next_index;
      issue_ppa_q <= image_q + ppa_t'(next_index);
      issue_frame_q <= (next_index <= LAST_DIR_SLOT) ?
          dir_base[MM_DRAM_ADDR_W-1:12] + frame_t'(next_index) :
          blk_base[MM_DRAM_ADDR_W-1:12] + frame_t'(next_index) - frame_t'(DIR_SLOTS);
    end
  end

  // A read leaves the count when its answer has been checked, in the cycle it can enter the queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else if (start) begin
      in_flight_q <= '0;
    end else if ((send || copy_send) != answer_valid_q) begin
      in_flight_q <= answer_valid_q ? in_flight_q - READS_W'(1) : in_flight_q + READS_W'(1);
    end
  end

  // ANSWERS
  // Every slot must read cleanly and carry the image token of its checkpoint and its own index.
  // A slot of an older image on the same block, left by a failed erase, fails the check.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid_q <= 1'b0;
    end else begin
      answer_valid_q <= done_valid && in_flight_q != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (done_valid) begin
      answer_q <= done;
    end
  end

  assign expected = '{
          kind: TOKEN_PAD,
          id: IMAGE_ID,
          version: {number_q, MM_IMAGE_INDEX_W'(answer_q.ctx)}
      };
  assign answer_bad = answer_q.status != FS_OK || answer_q.token != expected;
  assign answer_copy = INDEX_W'(answer_q.ctx) >= FIRST_COPY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q  <= 1'b0;
      answered_q <= '0;
      own_lost_q <= '0;
    end else if (start) begin
      running_q  <= 1'b1;
      answered_q <= '0;
      own_lost_q <= '0;
    end else if (answer_valid_q && !answer_copy) begin
      answered_q <= answered_q + INDEX_W'(1);
      if (answered_q + INDEX_W'(1) == ALL_SLOTS) begin
        running_q <= 1'b0;
      end
      if (answer_bad && answered_q < TABLE_COUNT) begin
        own_lost_q[1'(INDEX_W'(answer_q.ctx) - table_first_q)] <= 1'b1;
      end
    end
  end

  // A slot counts as lost once a fill replaces it, that is a directory slot, or a block-table
  // slot whose copy read bad as well
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= 1'b0;
      table_lost_q <= 1'b0;
    end else if (start) begin
      error_q <= 1'b0;
      table_lost_q <= 1'b0;
    end else if (lost_take && !lost_table) begin
      error_q <= 1'b1;
      if (lost_slot > LAST_DIR_SLOT) begin
        table_lost_q <= 1'b1;
      end
    end
  end

  // LOST SLOTS
  mm_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(READS)
  ) u_lost (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (answer_valid_q && answer_bad),
      .in_ready   (lost_ready),
      .in_data    (INDEX_W'(answer_q.ctx)),
      .out_valid  (lost_valid),
      .out_ready  (lost_take),
      .out_data   (lost_slot),
      .count      (lost_count),
      .almost_full(lost_almost_full)
  );

  // COPIES
  // The own-table copies wait until the hints are written again, and the other copies until the
  // own-table slots have settled
  assign lost_open = load_state_q == LOAD_COPY || load_state_q == LOAD_BODY ||
      load_state_q == LOAD_IDLE;
  assign lost_table = lost_slot > LAST_DIR_SLOT && lost_slot < FIRST_COPY;
  assign copy_valid = lost_valid && lost_open && lost_table && !filling_q;

  // FILL
  // A lost directory slot takes the lost-page marker in every entry, so its map pages read
  // uncorrectable like pages lost to a relocation. A block-table slot lost in both copies takes
  // the entries of a format without the bad-block table, and the recount sets its valid counts.
  assign lost_take = lost_valid && lost_open && !filling_q && (!lost_table || read_ready);
  assign fill_finished = filling_q && fill_addresses_q == BEAT_W'(BEATS) &&
      fill_beats_q == BEAT_W'(BEATS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filling_q <= 1'b0;
      fill_directory_q <= 1'b0;
      fill_slot_q <= '0;
      fill_frame_q <= '0;
    end else if (lost_take && !lost_table) begin
      filling_q <= 1'b1;
      fill_directory_q <= lost_slot <= LAST_DIR_SLOT;
      if (lost_slot <= LAST_DIR_SLOT) begin
        fill_slot_q  <= lost_slot;
        fill_frame_q <= dir_base[MM_DRAM_ADDR_W-1:12] + frame_t'(lost_slot);
      end else begin
        fill_slot_q  <= lost_slot - FIRST_COPY;
        fill_frame_q <= blk_base[MM_DRAM_ADDR_W-1:12] + frame_t'(lost_slot) -
            frame_t'(DIR_SLOTS + COPY_OFFSET);
      end
    end else if (fill_finished) begin
      filling_q <= 1'b0;
    end
  end

  // Single-beat writes like those of the applier, each beat after its address
  assign fill_aw_valid = filling_q && fill_addresses_q != BEAT_W'(BEATS) &&
      pending_q != PENDING_W'(PENDING);
  assign rebuild_dram_aw_valid = fill_aw_valid || hint_aw_valid;
  always_comb begin
    rebuild_dram_aw = '{
        id: MM_DRAM_LID_W'(WRITE_ID),
        addr: {fill_frame_q, fill_addresses_q[6:0], 5'd0},
        len: 8'd0
    };
    if (hint_aw_valid) begin
      rebuild_dram_aw.addr = blk_base + (MM_DRAM_ADDR_W'(hint_entry) << 3 & ~MM_DRAM_ADDR_W'(31));
    end
  end
  assign aw_send = rebuild_dram_aw_valid && rebuild_dram_aw_ready;
  assign fill_aw_send = fill_aw_valid && rebuild_dram_aw_ready;

  assign fill_w_valid = filling_q && fill_beats_q < fill_addresses_q;
  assign rebuild_dram_w_valid = fill_w_valid || hint_w_valid;
  assign rebuild_dram_w = hint_w_valid ?
      '{data: hint_data, strb: hint_strobe, last: 1'b1} :
      '{data: fill_data, strb: '1, last: 1'b1};
  assign w_send = fill_w_valid && rebuild_dram_w_ready;

  always_comb begin
    logic [ENTRY_W-1:0] entry;
    fill_data = '0;
    for (int unsigned word = 0; word < 4; word++) begin
      entry = {fill_slot_q, fill_beats_q[6:0], 2'(word)};
      fill_data[word*64+:37] = blk_map_t'{
          state: '0,
          switch_page: '0,
          spare: MM_NO_SPARE,
          pblock: pblock_t'($bits(pblock_t)'(entry >> SB_SHIFT))
      };
    end
    if (fill_directory_q) begin
      fill_data = {(MM_DRAM_DATA_W / 32) {{1'b0, MM_PPA_MAP_LOST}}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_addresses_q <= '0;
      fill_beats_q <= '0;
    end else if (lost_take && !lost_table) begin
      fill_addresses_q <= '0;
      fill_beats_q <= '0;
    end else begin
      if (fill_aw_send) begin
        fill_addresses_q <= fill_addresses_q + BEAT_W'(1);
      end
      if (w_send) begin
        fill_beats_q <= fill_beats_q + BEAT_W'(1);
      end
    end
  end

  assign b_take = dram_rebuild_b_valid && dram_rebuild_b.id == MM_DRAM_LID_W'(WRITE_ID);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (aw_send != b_take) begin
      pending_q <= aw_send ? pending_q + PENDING_W'(1) : pending_q - PENDING_W'(1);
    end
  end

  assign busy = running_q || in_flight_q != '0 || lost_valid || filling_q || pending_q != '0 ||
      load_state_q != LOAD_IDLE;
  assign error = error_q;
  assign table_lost = table_lost_q;

endmodule
