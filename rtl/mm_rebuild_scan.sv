// Reads the token of every slot of the scanned superblocks into the rebuild region.
module mm_rebuild_scan
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned TAGS = 256,  // token reads in flight
    localparam int unsigned SLOT_BITS = $clog2(PAGES_PER_BLOCK * CHANNELS * WAYS * PLANES * 4),
    localparam int unsigned SB_ADDR_W = (SUPERBLOCKS > 1) ? $clog2(SUPERBLOCKS) : 1,
    localparam int unsigned COUNT_W = $clog2(SUPERBLOCKS + 1),
    localparam int unsigned MAP_COUNT_W = SB_ADDR_W + SLOT_BITS
) (
    input logic clk,
    input logic rst_n,

    input logic [MM_DRAM_ADDR_W-1:0] token_base,  // 4 KiB aligned
    input frame_t scratch,  // frame that the token reads write

    input  logic                          start,
    output logic                          busy,
    output logic     [       COUNT_W-1:0] scanned,     // superblocks in the scan
    output logic     [MM_DRAM_ADDR_W-1:0] map_base,    // first entry of the map-token list
    output logic     [   MAP_COUNT_W-1:0] maps,        // entries of the map-token list
    output version_t                      version_max, // highest data version or map stamp

    output logic        state_read_valid,
    output sb_t         state_read,
    // Only the scan mark is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  rebuild_sb_t state,
    /* verilator lint_on UNUSEDSIGNAL */

    // Scan index of a superblock, one cycle after the read, while the scan is not busy
    input  logic                 index_read_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  sb_t                  index_read,        // as wide as at the largest geometry
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 index_scanned,
    output logic [SB_ADDR_W-1:0] index,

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
    input  logic    dram_rebuild_b_valid
);

  localparam int unsigned TAG_W = $clog2(TAGS);
  localparam int unsigned TAG_COUNT_W = $clog2(TAGS + 1);
  localparam int unsigned REQUEST_W = 2 * SB_ADDR_W + SLOT_BITS;
  localparam int unsigned RESULT_W = $bits(fs_status_e) + $bits(token_t);
  localparam int unsigned INDEX_W = 1 + SB_ADDR_W;
  localparam int unsigned WRITES_W = 10;
  localparam logic [SB_ADDR_W-1:0] LAST_SB = SB_ADDR_W'(SUPERBLOCKS - 1);
  localparam logic [SLOT_BITS-1:0] LAST_SLOT = '1;
  localparam logic [MM_DRAM_LID_W-1:0] WRITE_ID = MM_DRAM_LID_W'(1);

  typedef enum logic [2:0] {
    SCAN_IDLE  = 3'd0,
    SCAN_COUNT = 3'd1,  // scan marks into scan indexes
    SCAN_BASE  = 3'd2,
    SCAN_WALK  = 3'd3,
    SCAN_LOOK  = 3'd4,
    SCAN_ISSUE = 3'd5,
    SCAN_DRAIN = 3'd6
  } scan_state_e;

  typedef struct packed {
    logic [SB_ADDR_W-1:0] sb;
    logic [SB_ADDR_W-1:0] index;
    logic [SLOT_BITS-1:0] slot;
  } request_t;

  typedef struct packed {
    fs_status_e status;
    token_t token;
  } result_t;

  typedef struct packed {
    logic scanned;
    logic [SB_ADDR_W-1:0] index;
  } index_entry_t;

  scan_state_e state_q;
  logic [SB_ADDR_W-1:0] count_sb_q;
  logic count_reading;
  logic look_valid_q;
  logic [SB_ADDR_W-1:0] look_sb_q;
  logic look_last_q;
  logic [COUNT_W-1:0] scanned_q;
  logic [MM_DRAM_ADDR_W-1:0] map_base_q;
  logic [SB_ADDR_W-1:0] walk_sb_q;
  logic [SB_ADDR_W-1:0] issue_index_q;
  logic [SLOT_BITS-1:0] slot_q;
  logic walk_last;
  logic send;
  logic drained;

  // Index RAM
  logic index_write;
  logic [SB_ADDR_W-1:0] index_write_sb;
  index_entry_t index_write_data;
  logic index_read_en;
  logic [SB_ADDR_W-1:0] index_read_sb;
  index_entry_t index_read_data;

  // Tags
  logic [TAG_COUNT_W-1:0] fresh_q;
  logic recycle_valid;
  logic [TAG_W-1:0] recycle_tag;
  logic recycle_push;
  logic [TAG_W-1:0] recycle_in;
  logic tag_available;
  logic [TAG_W-1:0] send_tag;
  logic [TAG_COUNT_W-1:0] reads_q;

  // Answers and writes
  logic answer_valid_q;
  flash_read_done_t answer_q;
  result_t answer_result;
  logic pending_valid;
  logic [TAG_W-1:0] pending_tag;
  logic pending_pop;
  logic fetch_valid_q;
  logic [TAG_W-1:0] fetch_tag_q;
  request_t fetch_request;
  result_t fetch_result;
  logic held_valid_q;
  logic [TAG_W-1:0] held_tag_q;
  request_t held_request_q;
  result_t held_result_q;
  logic held_map;
  logic write_valid_q;
  logic map_valid_q;
  logic [TAG_W-1:0] write_tag_q;
  logic [MM_DRAM_ADDR_W-1:0] write_address_q;
  logic [127:0] write_entry_q;
  logic [MM_DRAM_ADDR_W-1:0] map_address_q;
  logic [127:0] map_entry_q;
  logic [MAP_COUNT_W-1:0] maps_q;
  logic writer_idle;
  logic beat_push;
  // Entries are 16-byte aligned
  // verilator lint_off UNUSEDSIGNAL
  logic [MM_DRAM_ADDR_W-1:0] beat_address;
  // verilator lint_on UNUSEDSIGNAL
  logic [127:0] beat_entry;
  logic aw_in_ready;
  logic w_in_ready;
  logic [WRITES_W-1:0] writes_q;

  // Version
  logic candidate_valid_q;
  version_t candidate_q;
  version_t version_max_q;

  // Open outputs of the FIFOs
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(TAGS+1)-1:0] recycle_count;
  logic recycle_almost_full;
  logic recycle_in_ready;
  logic [$clog2(TAGS+1)-1:0] pending_count;
  logic pending_almost_full;
  logic pending_in_ready;
  // verilator lint_on UNUSEDSIGNAL

  // SEQUENCE
  assign walk_last = walk_sb_q == LAST_SB;
  assign count_reading = state_q == SCAN_COUNT && !(look_valid_q && look_last_q);
  assign drained = reads_q == '0 && !answer_valid_q && !pending_valid && writer_idle &&
      writes_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SCAN_IDLE;
    end else begin
      unique case (state_q)
        SCAN_IDLE: begin
          if (start) begin
            state_q <= SCAN_COUNT;
          end
        end
        SCAN_COUNT: begin
          if (look_valid_q && look_last_q) begin
            state_q <= SCAN_BASE;
          end
        end
        SCAN_BASE: begin
          state_q <= SCAN_WALK;
        end
        SCAN_WALK: begin
          state_q <= SCAN_LOOK;
        end
        SCAN_LOOK: begin
          if (index_read_data.scanned) begin
            state_q <= SCAN_ISSUE;
          end else begin
            state_q <= walk_last ? SCAN_DRAIN : SCAN_WALK;
          end
        end
        SCAN_ISSUE: begin
          if (send && slot_q == LAST_SLOT) begin
            state_q <= walk_last ? SCAN_DRAIN : SCAN_WALK;
          end
        end
        SCAN_DRAIN: begin
          if (drained) begin
            state_q <= SCAN_IDLE;
          end
        end
        default: begin
          state_q <= SCAN_IDLE;
        end
      endcase
    end
  end

  // COUNT WALK
  // Each superblock with a scan mark takes the next scan index, in ascending superblock number.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_sb_q   <= '0;
      look_valid_q <= 1'b0;
      look_sb_q    <= '0;
      look_last_q  <= 1'b0;
      scanned_q    <= '0;
    end else if (state_q == SCAN_IDLE && start) begin
      count_sb_q   <= '0;
      look_valid_q <= 1'b0;
      look_last_q  <= 1'b0;
      scanned_q    <= '0;
    end else if (state_q == SCAN_COUNT) begin
      look_valid_q <= count_reading && !look_last_q;
      look_sb_q    <= count_sb_q;
      look_last_q  <= count_sb_q == LAST_SB;
      if (count_reading) begin
        count_sb_q <= count_sb_q + SB_ADDR_W'(1);
      end
      if (look_valid_q && state.scan) begin
        scanned_q <= scanned_q + COUNT_W'(1);
      end
    end
  end

  assign state_read_valid = count_reading && !look_last_q;
  assign state_read = sb_t'(count_sb_q);
  assign scanned = scanned_q;

  // The list follows the last token table entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_base_q <= '0;
    end else if (state_q == SCAN_BASE) begin
      map_base_q <= token_base + (MM_DRAM_ADDR_W'(scanned_q) << (SLOT_BITS + 4));
    end
  end

  assign map_base = map_base_q;

  // INDEX RAM
  assign index_write = state_q == SCAN_COUNT && look_valid_q;
  assign index_write_sb = look_sb_q;
  assign index_write_data = '{scanned: state.scan, index: SB_ADDR_W'(scanned_q)};
  assign index_read_en = state_q == SCAN_WALK || (state_q == SCAN_IDLE && index_read_valid);
  assign index_read_sb = (state_q == SCAN_IDLE) ? SB_ADDR_W'(index_read) : walk_sb_q;

  mm_ram_1r1w #(
      .DEPTH(SUPERBLOCKS),
      .WIDTH(INDEX_W)
  ) u_index (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (index_read_en),
      .rd_addr(index_read_sb),
      .rd_data(index_read_data),
      .wr_en  (index_write),
      .wr_addr(index_write_sb),
      .wr_data(index_write_data)
  );

  assign index_scanned = index_read_data.scanned;
  assign index = index_read_data.index;

  // ISSUE WALK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_sb_q     <= '0;
      issue_index_q <= '0;
      slot_q        <= '0;
    end else begin
      if (state_q == SCAN_BASE) begin
        walk_sb_q <= '0;
      end else if ((state_q == SCAN_LOOK && !index_read_data.scanned && !walk_last) ||
                   (send && slot_q == LAST_SLOT && !walk_last)) begin
        walk_sb_q <= walk_sb_q + SB_ADDR_W'(1);
      end
      if (state_q == SCAN_LOOK) begin
        issue_index_q <= index_read_data.index;
        slot_q <= '0;
      end else if (send) begin
        slot_q <= slot_q + SLOT_BITS'(1);
      end
    end
  end

  // TAGS
  // Tags never used come from a counter, and returned ones from the recycle queue. Tags are not
  // renumbered at a start, so none is handed out twice.
  assign tag_available = fresh_q != TAG_COUNT_W'(TAGS) || recycle_valid;
  assign send_tag = (fresh_q != TAG_COUNT_W'(TAGS)) ? TAG_W'(fresh_q) : recycle_tag;
  assign read_valid = state_q == SCAN_ISSUE && tag_available;
  assign send = read_valid && read_ready;
  assign read = '{
          ctx: MM_CTX_W'(send_tag),
          ppa: ppa_t'({walk_sb_q, slot_q}),
          dest: scratch,
          epoch: '0,
          whole_page: 1'b0
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else if (send && fresh_q != TAG_COUNT_W'(TAGS)) begin
      fresh_q <= fresh_q + TAG_COUNT_W'(1);
    end
  end

  mm_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAGS)
  ) u_recycle (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (recycle_push),
      .in_ready   (recycle_in_ready),
      .in_data    (recycle_in),
      .out_valid  (recycle_valid),
      .out_ready  (send && fresh_q == TAG_COUNT_W'(TAGS)),
      .out_data   (recycle_tag),
      .count      (recycle_count),
      .almost_full(recycle_almost_full)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
    end else if (send != answer_valid_q) begin
      reads_q <= send ? reads_q + TAG_COUNT_W'(1) : reads_q - TAG_COUNT_W'(1);
    end
  end

  mm_ram_1r1w #(
      .DEPTH(TAGS),
      .WIDTH(REQUEST_W)
  ) u_requests (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (pending_pop),
      .rd_addr(pending_tag),
      .rd_data(fetch_request),
      .wr_en  (send),
      .wr_addr(send_tag),
      .wr_data(request_t'{sb: walk_sb_q, index: issue_index_q, slot: slot_q})
  );

  // ANSWERS
  // An answer is stored by its tag and queued for its writes, so the flash status never waits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_valid_q <= 1'b0;
    end else begin
      answer_valid_q <= done_valid && state_q != SCAN_IDLE;
    end
  end

  always_ff @(posedge clk) begin
    if (done_valid) begin
      answer_q <= done;
    end
  end

  assign answer_result = '{
          status: answer_q.status,
          token: (answer_q.status == FS_OK) ? answer_q.token : '0
      };

  mm_ram_1r1w #(
      .DEPTH(TAGS),
      .WIDTH(RESULT_W)
  ) u_results (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (pending_pop),
      .rd_addr(pending_tag),
      .rd_data(fetch_result),
      .wr_en  (answer_valid_q),
      .wr_addr(TAG_W'(answer_q.ctx)),
      .wr_data(answer_result)
  );

  mm_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAGS)
  ) u_pending (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (answer_valid_q),
      .in_ready   (pending_in_ready),
      .in_data    (TAG_W'(answer_q.ctx)),
      .out_valid  (pending_valid),
      .out_ready  (pending_pop),
      .out_data   (pending_tag),
      .count      (pending_count),
      .almost_full(pending_almost_full)
  );

  // HIGHEST VERSION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_valid_q <= 1'b0;
      candidate_q <= '0;
      version_max_q <= '0;
    end else if (state_q == SCAN_IDLE && start) begin
      candidate_valid_q <= 1'b0;
      version_max_q <= '0;
    end else begin
      candidate_valid_q <= answer_valid_q && answer_result.status == FS_OK &&
          (answer_result.token.kind == TOKEN_DATA || answer_result.token.kind == TOKEN_MAP);
      candidate_q <= answer_result.token.version;
      if (candidate_valid_q && candidate_q > version_max_q) begin
        version_max_q <= candidate_q;
      end
    end
  end

  assign version_max = version_max_q;

  // WRITES
  // One answer at a time is fetched and written, its token entry first and then, for slot 0 of a
  // map-page copy, its map-token list entry. The tag returns once both writes are taken. The RAM
  // words are registered before the address adds.
  assign writer_idle = !fetch_valid_q && !held_valid_q && !write_valid_q && !map_valid_q;
  assign pending_pop = pending_valid && writer_idle;
  assign held_map = held_request_q.slot[1:0] == 2'd0 && held_result_q.status == FS_OK &&
      held_result_q.token.kind == TOKEN_MAP;

  always_ff @(posedge clk) begin
    if (fetch_valid_q) begin
      held_tag_q     <= fetch_tag_q;
      held_request_q <= fetch_request;
      held_result_q  <= fetch_result;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
      fetch_tag_q   <= '0;
      held_valid_q  <= 1'b0;
      write_valid_q <= 1'b0;
      map_valid_q   <= 1'b0;
      maps_q        <= '0;
    end else begin
      fetch_valid_q <= pending_pop;
      held_valid_q  <= fetch_valid_q;
      if (pending_pop) begin
        fetch_tag_q <= pending_tag;
      end
      if (state_q == SCAN_IDLE && start) begin
        maps_q <= '0;
      end else if (held_valid_q && held_map) begin
        maps_q <= maps_q + MAP_COUNT_W'(1);
      end
      if (held_valid_q) begin
        write_valid_q <= 1'b1;
        map_valid_q   <= held_map;
      end else if (beat_push) begin
        if (write_valid_q) begin
          write_valid_q <= 1'b0;
        end else begin
          map_valid_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (held_valid_q) begin
      write_tag_q <= held_tag_q;
      write_address_q <= token_base +
          (MM_DRAM_ADDR_W'({held_request_q.index, held_request_q.slot}) << 4);
      write_entry_q <= 128'(held_result_q);
      map_address_q <= map_base_q + (MM_DRAM_ADDR_W'(maps_q) << 4);
      map_entry_q <= 128'({ppa_t'({held_request_q.sb, held_request_q.slot}), held_result_q.token});
    end
  end

  assign beat_push = (write_valid_q || map_valid_q) && aw_in_ready && w_in_ready;
  assign beat_address = write_valid_q ? write_address_q : map_address_q;
  assign beat_entry = write_valid_q ? write_entry_q : map_entry_q;
  assign recycle_push = beat_push && (write_valid_q ? !map_valid_q : 1'b1);
  assign recycle_in = write_tag_q;

  dram_a_t aw_in;
  dram_w_t w_in;

  assign aw_in = '{id: WRITE_ID, addr: {beat_address[MM_DRAM_ADDR_W-1:5], 5'b00000}, len: 8'd0};
  assign w_in = '{
          data: {2{beat_entry}},
          strb: beat_address[4] ? {16'hFFFF, 16'h0000} : {16'h0000, 16'hFFFF},
          last: 1'b1
      };

  mm_skid #(
      .WIDTH($bits(dram_a_t))
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_push),
      .in_ready (aw_in_ready),
      .in_data  (aw_in),
      .out_valid(rebuild_dram_aw_valid),
      .out_ready(rebuild_dram_aw_ready),
      .out_data (rebuild_dram_aw)
  );

  mm_skid #(
      .WIDTH($bits(dram_w_t))
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_push),
      .in_ready (w_in_ready),
      .in_data  (w_in),
      .out_valid(rebuild_dram_w_valid),
      .out_ready(rebuild_dram_w_ready),
      .out_data (rebuild_dram_w)
  );

  // Write responses are only counted, because the DRAM answers OKAY.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_q <= '0;
    end else if (beat_push != dram_rebuild_b_valid) begin
      writes_q <= beat_push ? writes_q + WRITES_W'(1) : writes_q - WRITES_W'(1);
    end
  end

  assign busy = state_q != SCAN_IDLE;
  assign maps = maps_q;

endmodule
