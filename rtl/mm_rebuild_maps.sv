// Points each directory entry at the newest map-page copy that the token scan found.
module mm_rebuild_maps
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned LOGICAL_PAGES = MM_LOGICAL_PAGES,
    localparam int unsigned SLOT_BITS = $clog2(PAGES_PER_BLOCK * CHANNELS * WAYS * PLANES * 4),
    localparam int unsigned SB_ADDR_W = (SUPERBLOCKS > 1) ? $clog2(SUPERBLOCKS) : 1,
    localparam int unsigned MAP_COUNT_W = SB_ADDR_W + SLOT_BITS
) (
    input logic clk,
    input logic rst_n,

    input logic   [MM_DRAM_ADDR_W-1:0] dir_base,
    input logic   [MM_DRAM_ADDR_W-1:0] chosen_base,
    input logic   [MM_DRAM_ADDR_W-1:0] token_base,
    input logic   [MM_DRAM_ADDR_W-1:0] map_base,
    input logic   [   MAP_COUNT_W-1:0] maps,
    input frame_t                      scratch,

    input  logic start,
    output logic busy,
    output logic dropped, // a map-page token named a page past the directory

    output logic                 index_read_valid,
    output sb_t                  index_read,
    input  logic                 index_scanned,
    input  logic [SB_ADDR_W-1:0] index,

    output logic        read_valid,
    input  logic        read_ready,
    output flash_read_t read,

    input logic             done_valid,
    // The single read in flight needs no context
    /* verilator lint_off UNUSEDSIGNAL */
    input flash_read_done_t done,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic    rebuild_dram_ar_valid,
    input  logic    rebuild_dram_ar_ready,
    output dram_a_t rebuild_dram_ar,
    input  logic    dram_rebuild_r_valid,
    // Single-beat reads that answer OKAY
    /* verilator lint_off UNUSEDSIGNAL */
    input  dram_r_t dram_rebuild_r,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic    rebuild_dram_aw_valid,
    input  logic    rebuild_dram_aw_ready,
    output dram_a_t rebuild_dram_aw,
    output logic    rebuild_dram_w_valid,
    input  logic    rebuild_dram_w_ready,
    output dram_w_t rebuild_dram_w,
    input  logic    dram_rebuild_b_valid
);

  localparam logic [MM_DRAM_LID_W-1:0] READ_ID = MM_DRAM_LID_W'(MM_REBUILD_READ_ID + 1);
  localparam logic [MM_DRAM_LID_W-1:0] WRITE_ID = MM_DRAM_LID_W'(2);
  localparam int unsigned MAP_PAGES = (LOGICAL_PAGES + MM_ENTRIES_PER_MAP_PAGE - 1) /
      MM_ENTRIES_PER_MAP_PAGE;
  localparam int unsigned CLEAR_BEATS = (MAP_PAGES + 1) / 2;  // two chosen copies per beat
  localparam int unsigned CLEAR_W = $clog2(CLEAR_BEATS + 1);
  localparam int unsigned CLEAR_OPEN = 16;  // zero writes without a response

  typedef enum logic [4:0] {
    MAPS_IDLE       = 5'd0,
    MAPS_LIST       = 5'd1,   // list entry of the next copy
    MAPS_LIST_WAIT  = 5'd2,
    MAPS_DIR        = 5'd3,   // directory entry of its map page
    MAPS_DIR_WAIT   = 5'd4,
    MAPS_JUDGE      = 5'd5,
    MAPS_INDEX      = 5'd6,   // is the named copy in the scan
    MAPS_TOKEN      = 5'd7,   // token of the named copy from the token table
    MAPS_TOKEN_WAIT = 5'd8,
    MAPS_FLASH      = 5'd9,   // token of the named copy from flash
    MAPS_FLASH_WAIT = 5'd10,
    MAPS_COMPARE    = 5'd11,
    MAPS_WRITE      = 5'd12,  // until the write is answered
    MAPS_NEXT       = 5'd13,
    MAPS_LOCATE     = 5'd14,  // token-table address of the named copy
    MAPS_CLEAR      = 5'd15,  // zeros over the chosen copies
    MAPS_CHOSEN     = 5'd16   // token of the new copy into its chosen entry
  } maps_state_e;

  typedef struct packed {
    ppa_t   ppa;
    token_t token;
  } list_entry_t;

  maps_state_e state_q;
  logic [MAP_COUNT_W-1:0] left_q;
  logic [MM_DRAM_ADDR_W-1:0] list_address_q;
  // Directory entries are word aligned
  // verilator lint_off UNUSEDSIGNAL
  logic [MM_DRAM_ADDR_W-1:0] read_address_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [MM_DRAM_ADDR_W-1:0] dir_address_q;
  // Chosen entries are 16-byte aligned
  // verilator lint_off UNUSEDSIGNAL
  logic [MM_DRAM_ADDR_W-1:0] chosen_address_q;
  // verilator lint_on UNUSEDSIGNAL
  list_entry_t copy_q;
  entry_t named_q;
  logic named_scanned_q;
  logic named_past_flash;
  logic [SB_ADDR_W-1:0] named_index_q;
  entry_t copy_entry;
  fs_status_e named_status_q;
  token_t named_token_q;
  logic named_newer;
  logic [255:0] line;
  // The high bits of a list entry are zero
  // verilator lint_off UNUSEDSIGNAL
  logic [127:0] line_half;
  // verilator lint_on UNUSEDSIGNAL
  logic [31:0] line_word;
  logic read_sent;
  logic aw_pending_q;
  logic w_pending_q;
  logic answered_q;
  lpn_t list_id;
  logic list_past_map;
  logic single_done;
  logic clear_issue;
  logic clear_aw_taken;
  logic clear_w_taken;
  logic clear_beat_done;
  logic [CLEAR_W-1:0] clear_left_q;
  logic [MM_DRAM_ADDR_W-1:0] clear_address_q;
  logic [4:0] clear_open_q;
  logic clear_aw_done_q;
  logic clear_w_done_q;

  assign copy_entry = '{wb: 1'b0, value: copy_q.ppa};

  // SEQUENCE
  // Copies are taken one at a time, so a later copy of the same map page always sees the
  // directory entry that an earlier one wrote.
  assign read_sent = rebuild_dram_ar_valid && rebuild_dram_ar_ready;

  // A copy whose page number lies past the directory is dropped before its directory read,
  // because its write would land past the directory. Only a damaged token can carry such an id.
  assign list_id = line_half[$bits(version_t)+:MM_LPN_W];
  assign list_past_map = list_id >= MM_LPN_W'(MAP_PAGES);
  assign dropped = state_q == MAPS_LIST_WAIT && dram_rebuild_r_valid && list_past_map;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= MAPS_IDLE;
    end else begin
      unique case (state_q)
        MAPS_IDLE: begin
          if (start) begin
            state_q <= CLEAR_BEATS == 0 ? MAPS_NEXT : MAPS_CLEAR;
          end
        end
        MAPS_CLEAR: begin
          if (clear_left_q == '0 && clear_open_q == '0) begin
            state_q <= MAPS_NEXT;
          end
        end
        MAPS_NEXT: begin
          state_q <= (left_q == '0) ? MAPS_IDLE : MAPS_LIST;
        end
        MAPS_LIST: begin
          if (read_sent) begin
            state_q <= MAPS_LIST_WAIT;
          end
        end
        MAPS_LIST_WAIT: begin
          if (dram_rebuild_r_valid) begin
            state_q <= list_past_map ? MAPS_NEXT : MAPS_DIR;
          end
        end
        MAPS_DIR: begin
          if (read_sent) begin
            state_q <= MAPS_DIR_WAIT;
          end
        end
        MAPS_DIR_WAIT: begin
          if (dram_rebuild_r_valid) begin
            state_q <= MAPS_JUDGE;
          end
        end
        MAPS_JUDGE: begin
          if (named_q == copy_entry || named_q == MM_ENTRY_UNC) begin
            state_q <= MAPS_NEXT;
          end else if (!mm_entry_is_ppa(named_q) || named_past_flash) begin
            state_q <= MAPS_WRITE;
          end else begin
            state_q <= MAPS_INDEX;
          end
        end
        MAPS_INDEX: begin
          state_q <= MAPS_LOCATE;
        end
        MAPS_LOCATE: begin
          state_q <= named_scanned_q ? MAPS_TOKEN : MAPS_FLASH;
        end
        MAPS_TOKEN: begin
          if (read_sent) begin
            state_q <= MAPS_TOKEN_WAIT;
          end
        end
        MAPS_TOKEN_WAIT: begin
          if (dram_rebuild_r_valid) begin
            state_q <= MAPS_COMPARE;
          end
        end
        MAPS_FLASH: begin
          if (read_valid && read_ready) begin
            state_q <= MAPS_FLASH_WAIT;
          end
        end
        MAPS_FLASH_WAIT: begin
          if (done_valid) begin
            state_q <= MAPS_COMPARE;
          end
        end
        MAPS_COMPARE: begin
          state_q <= named_newer ? MAPS_NEXT : MAPS_WRITE;
        end
        MAPS_WRITE: begin
          if (single_done) begin
            state_q <= MAPS_CHOSEN;
          end
        end
        MAPS_CHOSEN: begin
          if (single_done) begin
            state_q <= MAPS_NEXT;
          end
        end
        default: begin
          state_q <= MAPS_IDLE;
        end
      endcase
    end
  end

  assign busy = state_q != MAPS_IDLE;

  // LIST POSITION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_q <= '0;
      list_address_q <= '0;
    end else if (state_q == MAPS_IDLE && start) begin
      left_q <= maps;
      list_address_q <= map_base;
    end else if (state_q == MAPS_LIST && read_sent) begin
      left_q <= left_q - MAP_COUNT_W'(1);
      list_address_q <= list_address_q + MM_DRAM_ADDR_W'(16);
    end
  end

  // DRAM READS
  assign line = dram_rebuild_r.data;
  assign line_half = read_address_q[4] ? line[255:128] : line[127:0];
  assign line_word = line[32*read_address_q[4:2]+:32];

  assign rebuild_dram_ar_valid = state_q == MAPS_LIST || state_q == MAPS_DIR ||
      state_q == MAPS_TOKEN;
  assign rebuild_dram_ar = '{
          id: READ_ID,
          addr: {read_address_q[MM_DRAM_ADDR_W-1:5], 5'b00000},
          len: 8'd0
      };

  always_ff @(posedge clk) begin
    unique case (state_q)
      MAPS_NEXT: begin
        read_address_q <= list_address_q;
      end
      MAPS_LIST_WAIT: begin
        if (dram_rebuild_r_valid) begin
          copy_q <= list_entry_t'(line_half[$bits(list_entry_t)-1:0]);
          dir_address_q <= dir_base + (MM_DRAM_ADDR_W'(line_half[MM_MPN_W+47:48]) << 2);
          chosen_address_q <= chosen_base + (MM_DRAM_ADDR_W'(line_half[MM_MPN_W+47:48]) << 4);
          read_address_q <= dir_base + (MM_DRAM_ADDR_W'(line_half[MM_MPN_W+47:48]) << 2);
        end
      end
      MAPS_DIR_WAIT: begin
        if (dram_rebuild_r_valid) begin
          named_q <= entry_t'(line_word);
        end
      end
      MAPS_INDEX: begin
        named_scanned_q <= index_scanned;
        named_index_q   <= index;
      end
      MAPS_LOCATE: begin
        read_address_q <= token_base +
            (MM_DRAM_ADDR_W'({named_index_q, named_q.value[SLOT_BITS-1:0]}) << 4);
      end
      MAPS_TOKEN_WAIT: begin
        if (dram_rebuild_r_valid) begin
          named_status_q <= fs_status_e'(line_half[83:81]);
          named_token_q  <= token_t'(line_half[80:0]);
        end
      end
      MAPS_FLASH_WAIT: begin
        if (done_valid) begin
          named_status_q <= done.status;
          named_token_q  <= done.token;
        end
      end
      default: begin
      end
    endcase
  end

  // INDEX LOOKUP
  // A damaged entry can name a superblock past the drive, which the index would alias onto a
  // scanned one, so such a copy loses at once.
  assign named_past_flash = (32'(named_q.value) >> SLOT_BITS) >= SUPERBLOCKS;
  assign index_read_valid = state_q == MAPS_JUDGE;
  assign index_read = sb_t'(named_q.value >> SLOT_BITS);

  // FLASH READ
  assign read_valid = state_q == MAPS_FLASH;
  assign read = '{ctx: '0, ppa: named_q.value, dest: scratch, epoch: '0, whole_page: 1'b0};

  // VERDICT
  // The named copy keeps the entry with a stamp at least as high, because two write-backs of a
  // page carry the same stamp when only swaps changed it in between. A named copy that reads
  // badly, erased or as anything but this map page loses.
  assign named_newer = named_status_q == FS_OK && named_token_q.kind == TOKEN_MAP &&
      named_token_q.id == copy_q.token.id && named_token_q.version >= copy_q.token.version;

  // CHOSEN COPIES
  // The swaps look up the stamp of the copy that this step chose for a page, so every entry is
  // cleared first and a page keeps zero where the step leaves the copy that the replay names.
  // Single-beat writes, up to CLEAR_OPEN without a response
  assign clear_issue = state_q == MAPS_CLEAR && clear_left_q != '0 && 32'(clear_open_q) < CLEAR_OPEN;
  assign clear_aw_taken = clear_aw_done_q || (rebuild_dram_aw_valid && rebuild_dram_aw_ready);
  assign clear_w_taken = clear_w_done_q || (rebuild_dram_w_valid && rebuild_dram_w_ready);
  assign clear_beat_done = clear_issue && clear_aw_taken && clear_w_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_left_q <= '0;
      clear_address_q <= '0;
      clear_open_q <= '0;
      clear_aw_done_q <= 1'b0;
      clear_w_done_q <= 1'b0;
    end else if (state_q == MAPS_IDLE) begin
      clear_left_q <= CLEAR_W'(CLEAR_BEATS);
      clear_address_q <= chosen_base;
      clear_open_q <= '0;
      clear_aw_done_q <= 1'b0;
      clear_w_done_q <= 1'b0;
    end else if (state_q == MAPS_CLEAR) begin
      clear_open_q <= clear_open_q + 5'(clear_beat_done) - 5'(dram_rebuild_b_valid);
      if (clear_beat_done) begin
        clear_left_q <= clear_left_q - 1'b1;
        clear_address_q <= clear_address_q + MM_DRAM_ADDR_W'(32);
        clear_aw_done_q <= 1'b0;
        clear_w_done_q <= 1'b0;
      end else begin
        clear_aw_done_q <= clear_aw_taken;
        clear_w_done_q  <= clear_w_taken;
      end
    end
  end

  // DIRECTORY WRITE
  // The directory entry is written first and then the chosen copy, each as one beat. The response
  // can come in the cycle after both halves were taken.
  assign single_done = !aw_pending_q && !w_pending_q && (answered_q || dram_rebuild_b_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered_q <= 1'b0;
    end else if (state_q == MAPS_NEXT || state_q == MAPS_IDLE ||
                 (state_q == MAPS_WRITE && single_done)) begin
      answered_q <= 1'b0;
    end else if (dram_rebuild_b_valid) begin
      answered_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_pending_q <= 1'b0;
      w_pending_q  <= 1'b0;
    end else if (state_q == MAPS_JUDGE && (!mm_entry_is_ppa(
            named_q
        ) || named_past_flash) && named_q != MM_ENTRY_UNC && named_q != copy_entry) begin
      aw_pending_q <= 1'b1;
      w_pending_q  <= 1'b1;
    end else if ((state_q == MAPS_COMPARE && !named_newer) || (state_q == MAPS_WRITE && single_done))
        begin
      aw_pending_q <= 1'b1;
      w_pending_q  <= 1'b1;
    end else begin
      if (rebuild_dram_aw_ready) begin
        aw_pending_q <= 1'b0;
      end
      if (rebuild_dram_w_ready) begin
        w_pending_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (state_q == MAPS_CLEAR) begin
      rebuild_dram_aw_valid = clear_issue && !clear_aw_done_q;
      rebuild_dram_aw = '{id: WRITE_ID, addr: clear_address_q, len: 8'd0};
      rebuild_dram_w_valid = clear_issue && !clear_w_done_q;
      rebuild_dram_w = '{data: '0, strb: '1, last: 1'b1};
    end else if (state_q == MAPS_CHOSEN) begin
      rebuild_dram_aw_valid = aw_pending_q;
      rebuild_dram_aw = '{
          id: WRITE_ID,
          addr: {chosen_address_q[MM_DRAM_ADDR_W-1:5], 5'b00000},
          len: 8'd0
      };
      rebuild_dram_w_valid = w_pending_q;
      rebuild_dram_w = '{
          data: {2{128'(copy_q.token)}},
          strb: chosen_address_q[4] ? {16'hFFFF, 16'h0000} : {16'h0000, 16'hFFFF},
          last: 1'b1
      };
    end else begin
      rebuild_dram_aw_valid = aw_pending_q;
      rebuild_dram_aw = '{
          id: WRITE_ID,
          addr: {dir_address_q[MM_DRAM_ADDR_W-1:5], 5'b00000},
          len: 8'd0
      };
      rebuild_dram_w_valid = w_pending_q;
      rebuild_dram_w = '{
          data: {8{1'b0, copy_q.ppa}},
          strb: MM_DRAM_STRB_W'(32'hF) << dir_address_q[4:0],
          last: 1'b1
      };
    end
  end

endmodule
