// Loads the checkpoint image named by the root into the directory and the block table.
module mm_rebuild_image
  import mm_pkg::*;
#(
    parameter int unsigned DIR_SLOTS = 448,
    parameter int unsigned BLK_SLOTS = 4096,
    parameter int unsigned READS = 64,  // image reads in flight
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
    input flash_read_done_t done
);

  localparam logic [INDEX_W-1:0] LAST_DIR_SLOT = INDEX_W'(DIR_SLOTS - 1);
  localparam logic [INDEX_W-1:0] ALL_SLOTS = INDEX_W'(SLOTS);
  localparam logic [MM_LPN_W-1:0] IMAGE_ID = '1;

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
  logic error_q;

  // ISSUE
  assign read_valid = running_q && issue_index_q != ALL_SLOTS && in_flight_q != READS_W'(READS);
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else if (start) begin
      in_flight_q <= '0;
    end else if (send != done_valid) begin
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

  assign expected = '{kind: TOKEN_PAD, id: IMAGE_ID, version: version_t'(answer_q.ctx)};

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
      if (answer_q.status != FS_OK || answer_q.token != expected) begin
        error_q <= 1'b1;
      end
    end
  end

  assign busy  = running_q;
  assign error = error_q;

endmodule
