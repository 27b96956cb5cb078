// Writes the replayed journal events into the directory, the block table and the superblock states.
module mm_rebuild_apply
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned QUEUE = 16,  // line operations between entry and write
    parameter int unsigned TRACK = 128,  // writes not yet answered
    localparam int unsigned SB_ADDR_W = (SUPERBLOCKS > 1) ? $clog2(SUPERBLOCKS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [MM_DRAM_ADDR_W-1:0] dir_base,
    input logic [MM_DRAM_ADDR_W-1:0] blk_base,
    input logic [MM_DRAM_ADDR_W-1:0] rebuild_base,

    input  logic         clear,
    output logic         cleared,
    output logic         idle,
    output journal_seq_t trim_count,

    input  logic           event_valid,
    output logic           event_ready,
    input  rebuild_event_t event_in,

    // Superblock numbers are as wide as at the largest geometry
    /* verilator lint_off UNUSEDSIGNAL */
    input logic image_valid,  // held from before the first event to the next clear
    input sb_t  image_sb,

    input  logic scan_valid,
    output logic scan_ready,
    input  sb_t  scan_sb,

    input  logic        sb_read_valid,
    input  sb_t         sb_read,
    output rebuild_sb_t sb_state,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        sb_erased,      // a JR_SB_ERASE was replayed, whatever followed it

    output logic    rebuild_dram_ar_valid,
    input  logic    rebuild_dram_ar_ready,
    output dram_a_t rebuild_dram_ar,
    input  logic    dram_rebuild_r_valid,
    // Reads return in order and the DRAM answers OKAY
    /* verilator lint_off UNUSEDSIGNAL */
    input  dram_r_t dram_rebuild_r,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic    rebuild_dram_aw_valid,
    input  logic    rebuild_dram_aw_ready,
    output dram_a_t rebuild_dram_aw,
    output logic    rebuild_dram_w_valid,
    input  logic    rebuild_dram_w_ready,
    output dram_w_t rebuild_dram_w,
    input  logic    dram_rebuild_b_valid,
    // Write responses of one id return in order and carry OKAY
    /* verilator lint_off UNUSEDSIGNAL */
    input  dram_b_t dram_rebuild_b
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned DIE_BITS = $clog2(DIES);
  localparam int unsigned PLANE_BITS = $clog2(PLANES);
  localparam int unsigned LINE_SHIFT = DIE_BITS + PLANE_BITS - 2;  // lines of a superblock, log2
  localparam int unsigned ERASE_LINES = 1 << LINE_SHIFT;
  localparam int unsigned LINE_W = MM_DRAM_ADDR_W - 5;
  localparam int unsigned ENTRIES_PER_LINE = 4;
  localparam int unsigned ERASE_LEFT_W = LINE_SHIFT + 1;
  localparam int unsigned TRACK_W = $clog2(TRACK);
  localparam int unsigned TRACK_COUNT_W = $clog2(TRACK + 1);
  localparam int unsigned BLOCK_W = MM_SB_W + MM_DIE_W + MM_PLANE_W;
  localparam int unsigned HASH_W = 6;
  localparam int unsigned BUCKETS = 1 << HASH_W;

  // Block-table entry fields
  localparam int unsigned SPARE_LSB = MM_PBLOCK_W;
  localparam int unsigned SWITCH_LSB = 2 * MM_PBLOCK_W;
  localparam int unsigned STATE_LSB = SWITCH_LSB + MM_PAGE_W;
  localparam int unsigned ERASE_LSB = STATE_LSB + 3;
  localparam int unsigned VALID_LSB = ERASE_LSB + MM_ERASE_W;
  localparam int unsigned VALID_W = 64 - VALID_LSB;
  localparam int unsigned MAP_W = $bits(blk_map_t);
  localparam pblock_t NO_SPARE = '1;

  typedef enum logic [1:0] {
    LINE_WRITE = 2'd0,
    LINE_REMAP = 2'd1,
    LINE_ERASE = 2'd2
  } op_kind_e;

  typedef enum logic [1:0] {
    SIZE_WORD   = 2'd0,  // 4 bytes
    SIZE_ENTRY  = 2'd1,  // 8 bytes
    SIZE_RECORD = 2'd2   // 16 bytes
  } op_size_e;

  typedef struct packed {
    op_kind_e kind;
    logic [LINE_W-1:0] line;
    logic [4:0] offset;  // first byte written
    op_size_e size;
    logic [127:0] value;  // write: the bytes, remap: the entry fields, erase: the erase count
  } op_t;

  // Open outputs of the primitives, and the region bases below a line
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(QUEUE+1)-1:0] queue_count;
  logic queue_almost_full;
  logic [$clog2(QUEUE+1)-1:0] lines_count;
  logic lines_almost_full;
  logic line_ready;  // watched by the checker
  logic [4:0] base_low_bits;
  logic erase_fail_flag;  // the spares of a failed erase come as remaps
  // verilator lint_on UNUSEDSIGNAL

  // CLEAR OF THE STATE RAMS
  logic clearing_q;
  logic cleared_q;
  logic [SB_ADDR_W-1:0] clear_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing_q <= 1'b0;
      cleared_q <= 1'b0;
      clear_index_q <= '0;
    end else if (clear) begin
      clearing_q <= 1'b1;
      cleared_q <= 1'b0;
      clear_index_q <= '0;
    end else if (clearing_q) begin
      clear_index_q <= clear_index_q + SB_ADDR_W'(1);
      if (clear_index_q == SB_ADDR_W'(SUPERBLOCKS - 1)) begin
        clearing_q <= 1'b0;
        cleared_q  <= 1'b1;
      end
    end
  end

  assign cleared = cleared_q;

  // EVENT INPUT
  logic event_out_valid;
  logic event_out_ready;
  rebuild_event_t event_out;

  mm_skid #(
      .WIDTH($bits(rebuild_event_t))
  ) u_event_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (event_valid),
      .in_ready (event_ready),
      .in_data  (event_in),
      .out_valid(event_out_valid),
      .out_ready(event_out_ready),
      .out_data (event_out)
  );

  // DECODE
  journal_sb_t event_sb;
  journal_remap_t event_remap;
  journal_dir_t event_dir;
  // The version of a lost page goes into the trim list with the whole payload
  // verilator lint_off UNUSEDSIGNAL
  journal_unc_t event_lost;
  // verilator lint_on UNUSEDSIGNAL
  mpn_t event_mpn;
  logic [LINE_W-1:0] dir_line_base;
  logic [LINE_W-1:0] blk_line_base;
  logic [LINE_W-1:0] rebuild_line_base;
  logic [BLOCK_W-1:0] remap_block;
  logic [BLOCK_W-1:0] erase_first_block;
  logic decode_has_op;
  op_t decode_op;
  logic decode_has_mark;  // a lost page also goes into the trim list
  op_t decode_mark;
  logic decode_state_write;
  rebuild_sb_state_e decode_state;
  journal_seq_t trim_count_q;

  assign event_sb = journal_sb_t'(event_out.payload[$bits(journal_sb_t)-1:0]);
  assign event_remap = journal_remap_t'(event_out.payload[$bits(journal_remap_t)-1:0]);
  assign event_dir = journal_dir_t'(event_out.payload[$bits(journal_dir_t)-1:0]);
  assign event_lost = journal_unc_t'(event_out.payload[$bits(journal_unc_t)-1:0]);
  assign event_mpn = (event_out.kind == JR_MAP_LOST) ? event_lost.id[MM_MPN_W-1:0] : event_dir.mpn;
  assign dir_line_base = dir_base[MM_DRAM_ADDR_W-1:5];
  assign blk_line_base = blk_base[MM_DRAM_ADDR_W-1:5];
  assign rebuild_line_base = rebuild_base[MM_DRAM_ADDR_W-1:5];
  assign base_low_bits = dir_base[4:0] | blk_base[4:0] | rebuild_base[4:0];
  assign erase_fail_flag = event_sb.fail;

  // The block index is ((sb x DIES + die) x PLANES + plane), with DIES and PLANES powers of two.
  assign remap_block = (BLOCK_W'(event_remap.sb) << (DIE_BITS + PLANE_BITS)) |
      (BLOCK_W'(event_remap.die & MM_DIE_W'(DIES - 1)) << PLANE_BITS) |
      BLOCK_W'(event_remap.plane & MM_PLANE_W'(PLANES - 1));
  assign erase_first_block = BLOCK_W'(event_sb.sb) << (DIE_BITS + PLANE_BITS);

  // TRIM LIST
  // Trims, marks and lost map pages go into the trim list in journal order
  always_comb begin
    decode_mark = '0;
    decode_mark.kind = LINE_WRITE;
    decode_mark.line = rebuild_line_base + LINE_W'(trim_count_q >> 1);
    decode_mark.offset = {trim_count_q[0], 4'b0000};
    decode_mark.size = SIZE_RECORD;
    decode_mark.value = 128'({event_out.kind, event_out.seq, event_out.payload});
  end

  always_comb begin
    decode_has_op = 1'b0;
    decode_op = '0;
    decode_has_mark = 1'b0;
    decode_state_write = 1'b0;
    decode_state = RB_SB_NONE;
    unique case (event_out.kind)
      JR_DIR_DELTA, JR_MAP_LOST: begin
        decode_has_op = 1'b1;
        decode_has_mark = event_out.kind == JR_MAP_LOST;
        decode_op.kind = LINE_WRITE;
        decode_op.line = dir_line_base + LINE_W'(event_mpn >> 3);
        decode_op.offset = {event_mpn[2:0], 2'b00};
        decode_op.size = SIZE_WORD;
        decode_op.value = (event_out.kind == JR_MAP_LOST) ? 128'(MM_PPA_UNC) : 128'(event_dir.ppa);
      end
      JR_REMAP: begin
        decode_has_op = 1'b1;
        decode_op.kind = LINE_REMAP;
        decode_op.line = blk_line_base + LINE_W'(remap_block >> 2);
        decode_op.offset = {remap_block[1:0], 3'b000};
        decode_op.size = SIZE_ENTRY;
        decode_op.value = 128'(event_remap.map);
      end
      JR_SB_ERASE: begin
        decode_has_op = 1'b1;
        decode_op.kind = LINE_ERASE;
        decode_op.line = blk_line_base + LINE_W'(erase_first_block >> 2);
        decode_op.value = 128'(event_sb.erase);
        decode_state_write = 1'b1;
        decode_state = RB_SB_FREE;
      end
      JR_TRIM, JR_UNC: begin
        decode_has_op = 1'b1;
        decode_op = decode_mark;
      end
      JR_SB_OPEN: begin
        decode_state_write = 1'b1;
        decode_state = RB_SB_OPEN;
      end
      JR_SB_CLOSE: begin
        decode_state_write = 1'b1;
        decode_state = RB_SB_CLOSED;
      end
      JR_SB_RETIRE: begin
        decode_state_write = 1'b1;
        decode_state = RB_SB_RETIRED;
      end
      JR_SB_ERASE_START: begin
        decode_state_write = 1'b1;
        decode_state = RB_SB_ERASING;
      end
      default: begin
      end
    endcase
  end

  // OPERATION STAGE
  // One event at a time; an erase stays here for one operation per line of its superblock, and a
  // lost map page for its directory write and then its trim-list entry.
  logic stage_valid_q;
  logic stage_has_op_q;
  op_t stage_op_q;
  logic stage_has_mark_q;
  op_t stage_mark_q;
  logic [ERASE_LEFT_W-1:0] erase_left_q;
  logic stage_load;
  logic stage_free;
  logic stage_last;
  logic op_take;
  logic hazard;
  logic queue_in_ready;
  logic track_room;
  logic ar_in_ready;

  assign stage_last = (stage_op_q.kind != LINE_ERASE || erase_left_q == '0) && !stage_has_mark_q;
  assign stage_free = !stage_valid_q || !stage_has_op_q || (op_take && stage_last);
  assign stage_load = event_out_valid && cleared_q && stage_free;
  assign event_out_ready = cleared_q && stage_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q  <= 1'b0;
      stage_has_op_q <= 1'b0;
    end else if (stage_load) begin
      stage_valid_q  <= 1'b1;
      stage_has_op_q <= decode_has_op;
    end else if (stage_free) begin
      stage_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_has_mark_q <= 1'b0;
    end else if (stage_load) begin
      stage_has_mark_q <= decode_has_mark;
    end else if (op_take) begin
      stage_has_mark_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_load) begin
      stage_op_q   <= decode_op;
      stage_mark_q <= decode_mark;
      erase_left_q <= ERASE_LEFT_W'(ERASE_LINES - 1);
    end else if (op_take && stage_has_mark_q) begin
      stage_op_q <= stage_mark_q;
    end else if (op_take) begin
      stage_op_q.line <= stage_op_q.line + LINE_W'(1);
      erase_left_q <= erase_left_q - ERASE_LEFT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trim_count_q <= '0;
    end else if (clear) begin
      trim_count_q <= '0;
    end else if (stage_load &&
                 (event_out.kind == JR_TRIM || event_out.kind == JR_UNC ||
                  event_out.kind == JR_MAP_LOST)) begin
      trim_count_q <= trim_count_q + journal_seq_t'(1);
    end
  end

  assign trim_count = trim_count_q;

  // LINE HAZARDS
  // Every operation counts in the bucket of its line from its entry until its write response,
  // and a read waits while its bucket is not empty, so it never sees a line older than earlier
  // events left it. Lines that share a bucket only cost a stall. The FIFO keeps the bucket of each
  // write for the response, which returns in order.
  logic [HASH_W-1:0] track_hash_q[TRACK];
  logic [TRACK_W-1:0] track_push_q;
  logic [TRACK_W-1:0] track_pop_q;
  logic [TRACK_COUNT_W-1:0] track_count_q;
  logic [TRACK_COUNT_W-1:0] bucket_q[BUCKETS];
  logic [HASH_W-1:0] stage_hash;
  logic [HASH_W-1:0] pop_hash;
  logic track_pop;

  // The high bits of a line seldom differ between the lines of one replay
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [HASH_W-1:0] line_hash(logic [LINE_W-1:0] line);
    return line[HASH_W-1:0] ^ line[2*HASH_W-1:HASH_W] ^ line[3*HASH_W-1:2*HASH_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign track_pop = dram_rebuild_b_valid;
  assign track_room = track_count_q != TRACK_COUNT_W'(TRACK);
  assign stage_hash = line_hash(stage_op_q.line);
  assign pop_hash = track_hash_q[track_pop_q];
  assign hazard = bucket_q[stage_hash] != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_push_q  <= '0;
      track_pop_q   <= '0;
      track_count_q <= '0;
      for (int bucket = 0; bucket < BUCKETS; bucket++) begin
        bucket_q[bucket] <= '0;
      end
    end else begin
      if (op_take) begin
        track_push_q <= track_push_q + TRACK_W'(1);
      end
      if (track_pop) begin
        track_pop_q <= track_pop_q + TRACK_W'(1);
      end
      track_count_q <= track_count_q + TRACK_COUNT_W'(op_take) - TRACK_COUNT_W'(track_pop);
      for (int bucket = 0; bucket < BUCKETS; bucket++) begin
        bucket_q[bucket] <= bucket_q[bucket] +
            TRACK_COUNT_W'(op_take && stage_hash == HASH_W'(bucket)) -
            TRACK_COUNT_W'(track_pop && pop_hash == HASH_W'(bucket));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_take) begin
      track_hash_q[track_push_q] <= stage_hash;
    end
  end

  // ENTRY INTO THE QUEUE
  assign op_take = stage_valid_q && stage_has_op_q && queue_in_ready && track_room &&
      (stage_op_q.kind == LINE_WRITE || (!hazard && ar_in_ready));

  dram_a_t ar_in;

  assign ar_in = '{
          id: MM_DRAM_LID_W'(MM_REBUILD_READ_ID),
          addr: {stage_op_q.line, 5'b00000},
          len: 8'd0
      };

  mm_skid #(
      .WIDTH($bits(dram_a_t))
  ) u_ar_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (op_take && stage_op_q.kind != LINE_WRITE),
      .in_ready (ar_in_ready),
      .in_data  (ar_in),
      .out_valid(rebuild_dram_ar_valid),
      .out_ready(rebuild_dram_ar_ready),
      .out_data (rebuild_dram_ar)
  );

  logic head_valid;
  logic head_pop;
  op_t  head;

  mm_fifo #(
      .WIDTH($bits(op_t)),
      .DEPTH(QUEUE)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (op_take),
      .in_ready   (queue_in_ready),
      .in_data    (stage_op_q),
      .out_valid  (head_valid),
      .out_ready  (head_pop),
      .out_data   (head),
      .count      (queue_count),
      .almost_full(queue_almost_full)
  );

  // READ DATA
  // Every read holds a queue entry until its data is used, so this FIFO is never full.
  logic line_valid;
  logic [MM_DRAM_DATA_W-1:0] line_data;

  mm_fifo #(
      .WIDTH(MM_DRAM_DATA_W),
      .DEPTH(QUEUE)
  ) u_lines (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (dram_rebuild_r_valid),
      .in_ready   (line_ready),
      .in_data    (dram_rebuild_r.data),
      .out_valid  (line_valid),
      .out_ready  (head_pop && head.kind != LINE_WRITE),
      .out_data   (line_data),
      .count      (lines_count),
      .almost_full(lines_almost_full)
  );

  // WRITE FORMING
  // Replay writes the values of the record and keeps only the fields it does not carry, so a record
  // replayed over an entry that already holds it leaves the entry as it is.
  logic [1:0] head_lane;
  logic [63:0] remap_old;
  logic [63:0] remap_new;
  logic [MM_DRAM_DATA_W-1:0] erase_data;
  logic [MM_DRAM_DATA_W-1:0] write_data;
  logic [MM_DRAM_STRB_W-1:0] write_strb;
  logic aw_in_ready;
  logic w_in_ready;

  assign head_lane = head.offset[4:3];
  assign remap_old = line_data[64*head_lane+:64];
  assign remap_new = {remap_old[63:MAP_W], head.value[MAP_W-1:0]};

  // The record carries the whole entry, so the old low bits are never read
  logic unused_fields;
  assign unused_fields = ^remap_old[MAP_W-1:0];

  always_comb begin
    erase_data = line_data;
    for (int lane = 0; lane < ENTRIES_PER_LINE; lane++) begin
      erase_data[lane*64+ERASE_LSB+:MM_ERASE_W] = head.value[MM_ERASE_W-1:0];
      erase_data[lane*64+VALID_LSB+:VALID_W] = '0;
      if (line_data[lane*64+SPARE_LSB+:MM_PBLOCK_W] != NO_SPARE) begin
        erase_data[lane*64+SWITCH_LSB+:MM_PAGE_W] = '0;
      end
    end
  end

  always_comb begin
    unique case (head.kind)
      LINE_REMAP: begin
        write_data = {ENTRIES_PER_LINE{remap_new}};
        write_strb = MM_DRAM_STRB_W'(32'hFF) << head.offset;
      end
      LINE_ERASE: begin
        write_data = erase_data;
        write_strb = '1;
      end
      default: begin
        unique case (head.size)
          SIZE_WORD: begin
            write_data = {8{head.value[31:0]}};
            write_strb = MM_DRAM_STRB_W'(32'hF) << head.offset;
          end
          SIZE_ENTRY: begin
            write_data = {4{head.value[63:0]}};
            write_strb = MM_DRAM_STRB_W'(32'hFF) << head.offset;
          end
          default: begin
            write_data = {2{head.value}};
            write_strb = MM_DRAM_STRB_W'(32'hFFFF) << head.offset;
          end
        endcase
      end
    endcase
  end

  assign head_pop = head_valid && (head.kind == LINE_WRITE || line_valid) && aw_in_ready &&
      w_in_ready;

  dram_a_t aw_in;
  dram_w_t w_in;

  assign aw_in = '{id: '0, addr: {head.line, 5'b00000}, len: 8'd0};
  assign w_in  = '{data: write_data, strb: write_strb, last: 1'b1};

  mm_skid #(
      .WIDTH($bits(dram_a_t))
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (head_pop),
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
      .in_valid (head_pop),
      .in_ready (w_in_ready),
      .in_data  (w_in),
      .out_valid(rebuild_dram_w_valid),
      .out_ready(rebuild_dram_w_ready),
      .out_data (rebuild_dram_w)
  );

  // SUPERBLOCK STATES
  // The RAM keeps the state, the stream and the checkpoint flag. The scan mark and the erase mark
  // have RAMs of their own, and the image mark is a compare at the read.
  typedef struct packed {
    rebuild_sb_state_e state;
    stream_e stream;
    logic ckpt;
  } state_entry_t;

  logic state_write;
  logic [SB_ADDR_W-1:0] state_address;
  state_entry_t state_data;
  logic scan_write;
  logic [SB_ADDR_W-1:0] scan_address;
  logic erase_write;
  logic erase_read_data;
  logic [SB_ADDR_W-1:0] read_address;
  state_entry_t state_read_data;
  logic scan_read_data;
  logic image_read_q;

  // An erase or retire record carries no checkpoint flag, so it clears the flag
  assign state_write = clearing_q || (stage_load && decode_state_write);
  assign state_address = clearing_q ? clear_index_q : SB_ADDR_W'(event_sb.sb);
  assign state_data = clearing_q ? '0 : '{
          state: decode_state,
          stream: event_sb.stream,
          ckpt: event_sb.ckpt && (event_out.kind == JR_SB_OPEN || event_out.kind == JR_SB_CLOSE)
      };
  assign scan_ready = cleared_q;
  assign scan_write = clearing_q || (scan_valid && cleared_q);
  assign scan_address = clearing_q ? clear_index_q : SB_ADDR_W'(scan_sb);
  assign read_address = SB_ADDR_W'(sb_read);

  // An open after the erase leaves the mark set, because the swaps must still know that the
  // slots of the earlier fill are gone
  assign erase_write = clearing_q || (stage_load && event_out.kind == JR_SB_ERASE);

  mm_ram_1r1w #(
      .DEPTH(SUPERBLOCKS),
      .WIDTH($bits(state_entry_t))
  ) u_states (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (sb_read_valid),
      .rd_addr(read_address),
      .rd_data(state_read_data),
      .wr_en  (state_write),
      .wr_addr(state_address),
      .wr_data(state_data)
  );

  mm_ram_1r1w #(
      .DEPTH(SUPERBLOCKS),
      .WIDTH(1)
  ) u_scans (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (sb_read_valid),
      .rd_addr(read_address),
      .rd_data(scan_read_data),
      .wr_en  (scan_write),
      .wr_addr(scan_address),
      .wr_data(!clearing_q)
  );

  mm_ram_1r1w #(
      .DEPTH(SUPERBLOCKS),
      .WIDTH(1)
  ) u_erases (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (sb_read_valid),
      .rd_addr(read_address),
      .rd_data(erase_read_data),
      .wr_en  (erase_write),
      .wr_addr(state_address),
      .wr_data(!clearing_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      image_read_q <= 1'b0;
    end else if (sb_read_valid) begin
      image_read_q <= image_valid && read_address == SB_ADDR_W'(image_sb);
    end
  end

  assign sb_state = '{
          scan: scan_read_data,
          state: state_read_data.state,
          stream: state_read_data.stream,
          ckpt: state_read_data.ckpt,
          image: image_read_q
      };
  assign sb_erased = erase_read_data;

  // STATUS
  assign idle = !stage_valid_q && !event_out_valid && track_count_q == '0;

endmodule
