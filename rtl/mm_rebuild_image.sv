// Loads the checkpoint image named by the root into the directory and the block table.
module mm_rebuild_image
  import mm_pkg::*;
#(
    parameter int unsigned DIR_SLOTS = 448,
    parameter int unsigned BLK_SLOTS = 4096,
    parameter int unsigned BLOCKS_PER_SB = 512,  // block-table entries of one superblock
    parameter int unsigned READS = 64,  // image reads in flight
    parameter int unsigned WRITE_ID = 5,
    localparam int unsigned SLOTS = DIR_SLOTS + BLK_SLOTS,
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

    input  logic start,
    input  ppa_t image,  // first slot of the image
    output logic busy,
    output logic error,  // held until the next start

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
  localparam logic [INDEX_W-1:0] ALL_SLOTS = INDEX_W'(SLOTS);
  localparam logic [MM_LPN_W-1:0] IMAGE_ID = '1;
  localparam int unsigned BEATS = 128;  // lines of one 4 KiB slot
  localparam int unsigned BEAT_W = $clog2(BEATS + 1);
  localparam int unsigned PENDING = 32;  // fill writes without a response
  localparam int unsigned PENDING_W = $clog2(PENDING + 1);
  localparam int unsigned ENTRY_W = INDEX_W + 9;  // block-table entry within the table
  localparam int unsigned SB_SHIFT = $clog2(BLOCKS_PER_SB);

  logic running_q;
  logic [INDEX_W-1:0] issue_index_q;
  ppa_t issue_ppa_q;
  frame_t issue_frame_q;
  logic [READS_W-1:0] in_flight_q;
  logic [INDEX_W-1:0] answered_q;
  logic send;

  logic answer_valid_q;
  flash_read_done_t answer_q;
  token_t expected;
  logic answer_bad;
  logic error_q;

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
  logic w_send;
  logic b_take;
  logic fill_finished;
  logic [MM_DRAM_DATA_W-1:0] fill_data;

  // ISSUE
  // A slot that reads bad waits in the lost queue for its fill, so a read is sent only while the
  // queue has room for every answer still to come.
  assign read_valid = running_q && issue_index_q != ALL_SLOTS &&
      in_flight_q + lost_count < READS_W'(READS);
  assign send = read_valid && read_ready;
  assign read = '{
          ctx: MM_CTX_W'(issue_index_q),
          ppa: issue_ppa_q,
          dest: issue_frame_q,
          epoch: '0,
          whole_page: 1'b0
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_index_q <= '0;
      issue_ppa_q   <= '0;
      issue_frame_q <= '0;
    end else if (start) begin
      issue_index_q <= '0;
      issue_ppa_q   <= image;
      issue_frame_q <= dir_base[MM_DRAM_ADDR_W-1:12];
    end else if (send) begin
      issue_index_q <= issue_index_q + INDEX_W'(1);
      issue_ppa_q <= issue_ppa_q + ppa_t'(1);
      issue_frame_q <= (issue_index_q == LAST_DIR_SLOT) ? blk_base[MM_DRAM_ADDR_W-1:12] :
          issue_frame_q + frame_t'(1);
    end
  end

  // A read leaves the count when its answer has been checked, in the cycle it can enter the queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else if (start) begin
      in_flight_q <= '0;
    end else if (send != answer_valid_q) begin
      in_flight_q <= send ? in_flight_q + READS_W'(1) : in_flight_q - READS_W'(1);
    end
  end

  // ANSWERS
  // Every slot must read cleanly and carry the image token with its own index as version.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid_q <= 1'b0;
    end else begin
      answer_valid_q <= done_valid && running_q;
    end
  end

  always_ff @(posedge clk) begin
    if (done_valid) begin
      answer_q <= done;
    end
  end

  assign expected   = '{kind: TOKEN_PAD, id: IMAGE_ID, version: version_t'(answer_q.ctx)};
  assign answer_bad = answer_q.status != FS_OK || answer_q.token != expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q  <= 1'b0;
      answered_q <= '0;
      error_q    <= 1'b0;
    end else if (start) begin
      running_q  <= 1'b1;
      answered_q <= '0;
      error_q    <= 1'b0;
    end else if (answer_valid_q) begin
      answered_q <= answered_q + INDEX_W'(1);
      if (answered_q + INDEX_W'(1) == ALL_SLOTS) begin
        running_q <= 1'b0;
      end
      if (answer_bad) begin
        error_q <= 1'b1;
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

  // FILL
  // A lost directory slot takes the lost-page marker in every entry, so its map pages read
  // uncorrectable like pages lost to a relocation. A lost block-table slot takes the entries of a
  // format without the bad-block table, and the recount sets its valid counts.
  assign lost_take = lost_valid && !filling_q;
  assign fill_finished = filling_q && fill_addresses_q == BEAT_W'(BEATS) &&
      fill_beats_q == BEAT_W'(BEATS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filling_q <= 1'b0;
      fill_directory_q <= 1'b0;
      fill_slot_q <= '0;
      fill_frame_q <= '0;
    end else if (lost_take) begin
      filling_q <= 1'b1;
      fill_directory_q <= lost_slot <= LAST_DIR_SLOT;
      if (lost_slot <= LAST_DIR_SLOT) begin
        fill_slot_q  <= lost_slot;
        fill_frame_q <= dir_base[MM_DRAM_ADDR_W-1:12] + frame_t'(lost_slot);
      end else begin
        fill_slot_q  <= lost_slot - INDEX_W'(DIR_SLOTS);
        fill_frame_q <= blk_base[MM_DRAM_ADDR_W-1:12] + frame_t'(lost_slot) - frame_t'(DIR_SLOTS);
      end
    end else if (fill_finished) begin
      filling_q <= 1'b0;
    end
  end

  // Single-beat writes like those of the applier, each beat after its address
  assign rebuild_dram_aw_valid = filling_q && fill_addresses_q != BEAT_W'(BEATS) &&
      pending_q != PENDING_W'(PENDING);
  assign rebuild_dram_aw = '{
          id: MM_DRAM_LID_W'(WRITE_ID),
          addr: {fill_frame_q, fill_addresses_q[6:0], 5'd0},
          len: 8'd0
      };
  assign aw_send = rebuild_dram_aw_valid && rebuild_dram_aw_ready;

  assign rebuild_dram_w_valid = filling_q && fill_beats_q < fill_addresses_q;
  assign rebuild_dram_w = '{data: fill_data, strb: '1, last: 1'b1};
  assign w_send = rebuild_dram_w_valid && rebuild_dram_w_ready;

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
    end else if (lost_take) begin
      fill_addresses_q <= '0;
      fill_beats_q <= '0;
    end else begin
      if (aw_send) begin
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

  assign busy  = running_q || lost_valid || filling_q || pending_q != '0;
  assign error = error_q;

endmodule
