// Summary words of lost summary pages rebuilt from the spare-area tokens of the slots they cover.
module mm_gc_token
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    parameter int unsigned SUMMARY_READS = 1  // plane pages of one summary
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic   [MM_DRAM_ADDR_W-1:0] area_address[2],
    input frame_t                      token_frame,      // scratch frame, its content is never used

    // LANES (0 data, 1 map)
    input  logic [              1:0] request,
    input  sb_t                      lane_sb   [2],
    input  logic [SUMMARY_READS-1:0] lost      [2],  // summary pages to rebuild
    output logic [              1:0] done,
    output logic [              1:0] unreadable,     // a token read failed

    // TOKEN READS
    output logic             read_valid,
    input  logic             read_ready,
    output flash_read_t      read,
    input  logic             read_done_valid,
    input  flash_read_done_t read_done,

    // DRAM
    output logic    gc_dram_aw_valid,
    input  logic    gc_dram_aw_ready,
    output dram_a_t gc_dram_aw,
    output logic    gc_dram_w_valid,
    input  logic    gc_dram_w_ready,
    output dram_w_t gc_dram_w,
    input  logic    dram_gc_b_valid
);

  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned PLANE_W = mm_log2(PLANES);
  localparam int unsigned DIE_W = mm_log2(DIES);
  localparam int unsigned PAGE_W = mm_log2(PAGES_PER_BLOCK);
  localparam int unsigned INDEX_W = MM_SLOT_W + PLANE_W + DIE_W + PAGE_W;
  localparam int unsigned UNIT_SLOTS = PLANES * MM_SLOTS_PER_PAGE;
  localparam int unsigned UNITS = DIES * PAGES_PER_BLOCK;
  localparam int unsigned SUMMARY_BYTES = UNITS * UNIT_SLOTS * 4;
  localparam int unsigned UNIT_FLASH_BYTES = UNIT_SLOTS * 4096;
  localparam int unsigned SUMMARY_UNITS_CEIL = (SUMMARY_BYTES + UNIT_FLASH_BYTES - 1) / UNIT_FLASH_BYTES;
  localparam int unsigned SUMMARY_UNITS = (SUMMARY_UNITS_CEIL > 0) ? SUMMARY_UNITS_CEIL : 1;
  localparam int unsigned DATA_SLOTS = (UNITS - SUMMARY_UNITS) * UNIT_SLOTS;
  localparam int unsigned PAGE_WORDS = MM_SLOTS_PER_PAGE * 1024;  // summary words of one plane page
  localparam int unsigned POSITION_W = INDEX_W + 1;
  localparam int unsigned READ_W = $clog2(SUMMARY_READS + 1);
  localparam int unsigned TAGS = 16;
  localparam int unsigned TAG_W = $clog2(TAGS);
  localparam int unsigned WRITES = 64;
  localparam int unsigned WRITE_COUNT_W = $clog2(WRITES + 1);
  localparam int unsigned LINE_SHIFT = mm_log2(MM_DRAM_DATA_W / 8);
  localparam int unsigned WORD_W = LINE_SHIFT - 2;
  localparam logic [31:0] PAD_WORD = 32'hFFFF_FFFF;

  typedef enum logic [1:0] {
    TOKEN_IDLE  = 2'd0,
    TOKEN_PAGE  = 2'd1,
    TOKEN_READ  = 2'd2,
    TOKEN_DRAIN = 2'd3
  } token_state_e;

  token_state_e                     state_q;
  logic                             lane_q;
  logic         [       READ_W-1:0] page_q;
  logic         [   POSITION_W-1:0] position_q;
  logic         [   POSITION_W-1:0] page_end_q;
  logic         [   POSITION_W-1:0] position_next;
  logic         [SUMMARY_READS-1:0] lost_pick;
  logic                             page_lost;
  logic                             pass_quiet;
  logic                             read_sent;

  // A map page fills a plane page, so the map lane needs only the token of slot 0
  assign position_next = position_q + (lane_q ? POSITION_W'(MM_SLOTS_PER_PAGE) : POSITION_W'(1));
  assign lost_pick = lost[lane_q];
  assign page_lost = |(lost_pick & (SUMMARY_READS'(1) << page_q));
  assign read_sent = read_valid && read_ready;

  // PASS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= TOKEN_IDLE;
      lane_q  <= 1'b0;
    end else begin
      unique case (state_q)
        TOKEN_IDLE: begin
          if (|request) begin
            state_q <= TOKEN_PAGE;
            lane_q  <= request[1];
          end
        end
        TOKEN_PAGE: begin
          if (page_q == READ_W'(SUMMARY_READS)) begin
            state_q <= TOKEN_DRAIN;
          end else if (page_lost) begin
            state_q <= TOKEN_READ;
          end
        end
        TOKEN_READ: begin
          if (read_sent && position_next >= page_end_q) begin
            state_q <= TOKEN_PAGE;
          end
        end
        TOKEN_DRAIN: begin
          if (pass_quiet) begin
            state_q <= TOKEN_IDLE;
          end
        end
        default: state_q <= TOKEN_IDLE;
      endcase
    end
  end

  // The summary's own slots lie past DATA_SLOTS and need no token
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_q     <= '0;
      position_q <= '0;
      page_end_q <= '0;
    end else if (state_q == TOKEN_IDLE) begin
      page_q <= '0;
    end else if (state_q == TOKEN_PAGE && page_q != READ_W'(SUMMARY_READS)) begin
      position_q <= POSITION_W'(32'(page_q) * PAGE_WORDS);
      page_end_q <= POSITION_W'(((32'(page_q) + 1) * PAGE_WORDS < DATA_SLOTS) ?
                                (32'(page_q) + 1) * PAGE_WORDS : DATA_SLOTS);
      if (!page_lost) begin
        page_q <= page_q + READ_W'(1);
      end
    end else if (state_q == TOKEN_READ && read_sent) begin
      position_q <= position_next;
      if (position_next >= page_end_q) begin
        page_q <= page_q + READ_W'(1);
      end
    end
  end

  assign done[0] = state_q == TOKEN_DRAIN && pass_quiet && !lane_q;
  assign done[1] = state_q == TOKEN_DRAIN && pass_quiet && lane_q;

  // An erased slot holds nothing, but any other failed status may hide a live slot
  logic read_failed;

  assign read_failed = read_done_valid && read_done.status != FS_OK &&
      read_done.status != FS_ERASED;
  assign unreadable[0] = read_failed && !lane_q;
  assign unreadable[1] = read_failed && lane_q;

  // TAGS
  // Each read in flight holds a tag with its position, and the tag is freed when its word goes to
  // DRAM.
  logic [      TAGS-1:0] tag_used_q;
  logic [      TAGS-1:0] tag_back_q;
  logic [POSITION_W-1:0] tag_position_q  [TAGS];
  logic [          31:0] tag_word_q      [TAGS];
  logic                  tag_free_any;
  logic [     TAG_W-1:0] tag_free;
  logic [      TAGS-1:0] tag_free_onehot;
  logic                  tag_back_any;
  logic [     TAG_W-1:0] tag_back;
  logic [      TAGS-1:0] tag_back_onehot;
  logic [      TAGS-1:0] tag_take;
  logic [      TAGS-1:0] tag_return;
  logic [      TAGS-1:0] tag_release;
  logic [     TAG_W-1:0] done_tag;
  logic [          31:0] done_word;
  logic                  write_load;

  mm_prio_enc #(
      .WIDTH(TAGS)
  ) u_free_pick (
      .request(~tag_used_q),
      .valid  (tag_free_any),
      .index  (tag_free),
      .onehot (tag_free_onehot)
  );

  mm_prio_enc #(
      .WIDTH(TAGS)
  ) u_back_pick (
      .request(tag_back_q),
      .valid  (tag_back_any),
      .index  (tag_back),
      .onehot (tag_back_onehot)
  );

  // A failed read, a pad, a summary slot or an erased slot gives a pad word, so it is not looked up
  assign done_tag = TAG_W'(read_done.ctx);
  assign done_word = (read_done.status == FS_OK &&
      (read_done.token.kind == TOKEN_DATA || read_done.token.kind == TOKEN_MAP)) ?
      32'(read_done.token.id) : PAD_WORD;

  assign tag_take = read_sent ? tag_free_onehot : '0;
  assign tag_return = read_done_valid ? TAGS'(1) << done_tag : '0;
  assign tag_release = write_load ? tag_back_onehot : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_used_q <= '0;
      tag_back_q <= '0;
    end else begin
      tag_used_q <= (tag_used_q & ~tag_release) | tag_take;
      tag_back_q <= (tag_back_q & ~tag_release) | tag_return;
    end
  end

  always_ff @(posedge clk) begin
    if (read_sent) begin
      tag_position_q[tag_free] <= position_q;
    end
    if (read_done_valid) begin
      tag_word_q[done_tag] <= done_word;
    end
  end

  // READS
  assign read_valid = state_q == TOKEN_READ && tag_free_any;
  assign read = '{
          ctx: ctx_t'((3 << (MM_CTX_W - 2)) | 32'(tag_free)),
          ppa: ppa_t'((32'(lane_sb[lane_q]) << INDEX_W) | 32'(position_q[INDEX_W-1:0])),
          dest: token_frame,
          epoch: '0,
          whole_page: 1'b0
      };

  // WORD WRITES
  logic                      aw_valid_q;
  logic                      w_valid_q;
  logic [ WRITE_COUNT_W-1:0] writes_q;
  logic [    POSITION_W-1:0] write_position;
  logic [MM_DRAM_ADDR_W-1:0] write_address;
  logic [        WORD_W-1:0] write_word;

  assign write_position = tag_position_q[tag_back];
  assign write_address = (area_address[lane_q] + (MM_DRAM_ADDR_W'(write_position) << 2)) &
      ~MM_DRAM_ADDR_W'((1 << LINE_SHIFT) - 1);
  assign write_word = WORD_W'(write_position);
  assign write_load = tag_back_any && (!aw_valid_q || gc_dram_aw_ready) &&
      (!w_valid_q || gc_dram_w_ready) && (writes_q < WRITE_COUNT_W'(WRITES));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
    end else begin
      if (write_load) begin
        aw_valid_q <= 1'b1;
      end else if (gc_dram_aw_ready) begin
        aw_valid_q <= 1'b0;
      end
      if (write_load) begin
        w_valid_q <= 1'b1;
      end else if (gc_dram_w_ready) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_load) begin
      gc_dram_aw.id   <= '0;
      gc_dram_aw.addr <= write_address;
      gc_dram_aw.len  <= '0;
      gc_dram_w.data  <= MM_DRAM_DATA_W'(tag_word_q[tag_back]) << (32 * 32'(write_word));
      gc_dram_w.strb  <= MM_DRAM_STRB_W'(4'hF) << (4 * 32'(write_word));
      gc_dram_w.last  <= 1'b1;
    end
  end

  assign gc_dram_aw_valid = aw_valid_q;
  assign gc_dram_w_valid  = w_valid_q;

  // A word counts from its load until its write response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_q <= '0;
    end else if (write_load != dram_gc_b_valid) begin
      writes_q <= write_load ? writes_q + WRITE_COUNT_W'(1) : writes_q - WRITE_COUNT_W'(1);
    end
  end

  assign pass_quiet = tag_used_q == '0 && writes_q == '0;

endmodule
