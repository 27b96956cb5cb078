// Finds the superblocks left erased among those that neither the replay nor the scan names.
module mm_rebuild_probe
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned READ_ID = 70,
    localparam int unsigned SB_ADDR_W = (SUPERBLOCKS > 1) ? $clog2(SUPERBLOCKS) : 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input frame_t                      scratch,  // frame that the probe reads write
    input logic   [MM_DRAM_ADDR_W-1:0] blk_base,

    input  logic start,
    output logic busy,

    output logic        state_read_valid,
    output sb_t         state_read,
    // Only the state, the scan mark and the image mark are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  rebuild_sb_t state,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic        read_valid,
    input  logic        read_ready,
    output flash_read_t read,

    input logic             done_valid,
    // Only the context and the status are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input flash_read_done_t done,
    /* verilator lint_on UNUSEDSIGNAL */

    // Erased mark of a superblock, one cycle after the read
    input  logic erased_read_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  sb_t  erased_read,        // as wide as at the largest geometry
    /* verilator lint_on UNUSEDSIGNAL */
    output logic erased,

    // Block-table lines of a candidate
    output logic    rebuild_dram_ar_valid,
    input  logic    rebuild_dram_ar_ready,
    output dram_a_t rebuild_dram_ar,
    input  logic    dram_rebuild_r_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dram_r_t dram_rebuild_r
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned BLOCKS = DIES * PLANES;  // blocks of one superblock
  localparam int unsigned BLOCK_W = (BLOCKS > 1) ? $clog2(BLOCKS) : 1;
  localparam int unsigned PLANE_BITS = mm_log2(PLANES);
  localparam int unsigned DIE_BITS = mm_log2(DIES);
  localparam int unsigned PAGE_BITS = mm_log2(PAGES_PER_BLOCK);
  localparam int unsigned INDEX_W = MM_SLOT_W + PLANE_BITS + DIE_BITS + PAGE_BITS;
  localparam int unsigned OUTSTANDING_W = 16;
  localparam logic [SB_ADDR_W-1:0] LAST_SB = SB_ADDR_W'(SUPERBLOCKS - 1);
  localparam logic [BLOCK_W-1:0] LAST_BLOCK = BLOCK_W'(BLOCKS - 1);
  localparam int unsigned LINE_ENTRIES = MM_DRAM_DATA_W / 64;
  localparam int unsigned LINES = (BLOCKS + LINE_ENTRIES - 1) / LINE_ENTRIES;  // per superblock
  localparam int unsigned LINE_W = $clog2(LINES + 1);
  localparam int unsigned LINE_BYTES_W = $clog2(MM_DRAM_DATA_W / 8);
  localparam int unsigned LINES_OUT = 4;  // line reads in flight
  localparam int unsigned RETIRED_BIT = 36;

  typedef enum logic [2:0] {
    PROBE_IDLE  = 3'd0,
    PROBE_LOOK  = 3'd1,
    PROBE_JUDGE = 3'd2,
    PROBE_TABLE = 3'd3,
    PROBE_ISSUE = 3'd4,
    PROBE_DRAIN = 3'd5
  } probe_state_e;

  probe_state_e state_q;
  logic [SB_ADDR_W-1:0] sb_q;
  logic [BLOCK_W-1:0] block_q;
  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic candidate;
  logic answer_write;
  logic judge_write;
  logic send;
  logic table_done;
  logic retired_q;  // some entry of the candidate holds the retired bit

  // A superblock is probed when the replay does not name it and the scan did not read it. The
  // image superblock of the root is named by root part 0.
  assign candidate = state.state == RB_SB_NONE && !state.scan && !state.image;
  assign answer_write = done_valid && done.status != FS_ERASED;
  assign judge_write = state_q == PROBE_JUDGE && !answer_write;
  assign send = read_valid && read_ready;

  // WALK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PROBE_IDLE;
      sb_q <= '0;
      block_q <= '0;
    end else begin
      unique case (state_q)
        PROBE_IDLE: begin
          if (start) begin
            state_q <= PROBE_LOOK;
            sb_q <= '0;
          end
        end
        PROBE_LOOK: begin
          state_q <= PROBE_JUDGE;
        end
        // The state is read again when an answer takes the write port
        PROBE_JUDGE: begin
          block_q <= '0;
          if (!judge_write) begin
            state_q <= PROBE_LOOK;
          end else if (candidate) begin
            state_q <= PROBE_TABLE;
          end else if (sb_q == LAST_SB) begin
            state_q <= PROBE_DRAIN;
          end else begin
            state_q <= PROBE_LOOK;
            sb_q <= sb_q + 1'b1;
          end
        end
        // A superblock with the retired bit in any entry is loaded as retired or closed whatever
        // the probe finds, and its failed blocks must not be read
        PROBE_TABLE: begin
          if (table_done) begin
            if (!retired_q) begin
              state_q <= PROBE_ISSUE;
            end else if (sb_q == LAST_SB) begin
              state_q <= PROBE_DRAIN;
            end else begin
              state_q <= PROBE_LOOK;
              sb_q <= sb_q + 1'b1;
            end
          end
        end
        PROBE_ISSUE: begin
          if (send) begin
            block_q <= block_q + 1'b1;
            if (block_q == LAST_BLOCK) begin
              if (sb_q == LAST_SB) begin
                state_q <= PROBE_DRAIN;
              end else begin
                state_q <= PROBE_LOOK;
                sb_q <= sb_q + 1'b1;
              end
            end
          end
        end
        PROBE_DRAIN: begin
          if (outstanding_q == '0) begin
            state_q <= PROBE_IDLE;
          end
        end
        default: state_q <= PROBE_IDLE;
      endcase
    end
  end

  assign busy = state_q != PROBE_IDLE;

  // BLOCK-TABLE LINES
  logic [LINE_W-1:0] lines_asked_q;
  logic [LINE_W-1:0] lines_back_q;
  logic [$clog2(LINES_OUT+1)-1:0] lines_out_q;
  logic line_ask;
  logic line_back;
  logic line_retired;
  logic [MM_DRAM_ADDR_W-1:0] line_index;

  assign rebuild_dram_ar_valid = state_q == PROBE_TABLE && 32'(lines_asked_q) < LINES &&
      32'(lines_out_q) < LINES_OUT;
  assign line_index = MM_DRAM_ADDR_W'(sb_q) * MM_DRAM_ADDR_W'(LINES) +
      MM_DRAM_ADDR_W'(lines_asked_q);
  assign rebuild_dram_ar = '{
          id: MM_DRAM_LID_W'(READ_ID),
          addr: blk_base + (line_index << LINE_BYTES_W),
          len: 8'd0
      };
  assign line_ask = rebuild_dram_ar_valid && rebuild_dram_ar_ready;
  assign line_back = dram_rebuild_r_valid && dram_rebuild_r.id == MM_DRAM_LID_W'(READ_ID);
  assign table_done = 32'(lines_back_q) == LINES;

  always_comb begin
    line_retired = 1'b0;
    for (int entry = 0; entry < LINE_ENTRIES; entry++) begin
      line_retired = line_retired || dram_rebuild_r.data[entry*64+RETIRED_BIT];
    end
    line_retired = line_back && line_retired;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lines_asked_q <= '0;
      lines_back_q <= '0;
      lines_out_q <= '0;
      retired_q <= 1'b0;
    end else if (state_q != PROBE_TABLE || table_done) begin
      lines_asked_q <= '0;
      lines_back_q <= '0;
      lines_out_q <= '0;
      retired_q <= 1'b0;
    end else begin
      lines_asked_q <= lines_asked_q + LINE_W'(line_ask);
      lines_back_q <= lines_back_q + LINE_W'(line_back);
      lines_out_q <= lines_out_q + ($bits(
          lines_out_q
      ))'(line_ask) - ($bits(
          lines_out_q
      ))'(line_back);
      retired_q <= retired_q || line_retired;
    end
  end
  assign state_read_valid = state_q == PROBE_LOOK;
  assign state_read = sb_t'(sb_q);

  // READS
  // Slot 0 of page 0 of every block. The context carries the superblock.
  assign read_valid = state_q == PROBE_ISSUE;
  assign read = '{
          ctx: ctx_t'(sb_q),
          ppa: ppa_t'((32'(sb_q) << INDEX_W) | (32'(block_q) << MM_SLOT_W)),
          dest: scratch,
          epoch: '0,
          whole_page: 1'b0
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (send != done_valid) begin
      outstanding_q <= send ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // MARKS
  // The judge writes the mark of every superblock once, so no clear is needed. A block that reads
  // anything but erased clears the mark of its superblock. Both use the one write port, and the
  // answer goes first.
  mm_ram_1r1w #(
      .DEPTH(SUPERBLOCKS),
      .WIDTH(1)
  ) u_marks (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (erased_read_valid),
      .rd_addr(SB_ADDR_W'(erased_read)),
      .rd_data(erased),
      .wr_en  (answer_write || judge_write),
      .wr_addr(answer_write ? SB_ADDR_W'(done.ctx) : sb_q),
      .wr_data(!answer_write && candidate)
  );

endmodule
