// Random DRAM reads and one-slot flash reads of the swap contexts.
module mm_rebuild_fetch
  import mm_pkg::*;
#(
    parameter  int unsigned CONTEXTS  = 32,
    parameter  int unsigned FETCH_ID  = 67,
    localparam int unsigned CONTEXT_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [MM_DRAM_ADDR_W-1:0] dir_base,
    input logic [MM_DRAM_ADDR_W-1:0] chosen_base,
    input logic [MM_DRAM_ADDR_W-1:0] table_base,
    input frame_t frame,  // read frame of the token reads

    input logic [CONTEXTS-1:0] wants_fetch,
    input logic fetch_directory[CONTEXTS],  // a directory word, else a token
    input logic fetch_chosen[CONTEXTS],  // a token of the chosen copies, else of the token table
    input logic [MM_DRAM_ADDR_W-1:0] fetch_offset[CONTEXTS],
    input logic [2:0] fetch_lane[CONTEXTS],
    output logic fetch_take,
    output logic [CONTEXTS-1:0] fetch_grant,
    output logic fetch_back,
    output logic [CONTEXT_W-1:0] fetch_ctx,
    output logic fetch_directory_back,
    output logic [31:0] fetch_word,
    output fs_status_e fetch_status,
    output token_t fetch_token,

    input logic [CONTEXTS-1:0] wants_flash,
    input ppa_t flash_ppa[CONTEXTS],
    output logic flash_take,
    output logic [CONTEXTS-1:0] flash_grant,

    output logic        rebuild_sched_read_valid,
    input  logic        rebuild_sched_read_ready,
    output flash_read_t rebuild_sched_read,

    input  logic    stream_ar_valid,
    output logic    stream_ar_ready,
    input  dram_a_t stream_ar,

    output logic    rebuild_dram_ar_valid,
    input  logic    rebuild_dram_ar_ready,
    output dram_a_t rebuild_dram_ar,
    input  logic    dram_rebuild_r_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dram_r_t dram_rebuild_r
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned FETCHES = 16;  // random reads in flight
  localparam int unsigned FETCH_COUNT_W = $clog2(FETCHES + 1);

  typedef struct packed {
    logic [CONTEXT_W-1:0] ctx;
    logic directory;  // a directory word, otherwise a token entry
    logic [2:0] lane;  // word of a directory beat, or half of a token-table beat
  } fetch_tag_t;

  // RANDOM READS
  // Directory words, chosen copies and token-table entries share one id, so answers return in order and a tag
  // queue names the context of each.
  logic fetch_grant_valid;
  logic [CONTEXT_W-1:0] fetch_grant_index;
  logic offset_valid_q;
  logic offset_directory_q;
  logic offset_chosen_q;
  logic [MM_DRAM_ADDR_W-1:0] offset_q;
  logic offset_free;
  logic offset_move;
  logic fetch_valid_q;
  dram_a_t fetch_ar_q;
  logic fetch_ar_ready;
  logic fetch_free;
  logic [FETCH_COUNT_W-1:0] fetch_open_q;
  // verilator lint_off UNUSEDSIGNAL
  logic tag_valid;  // watched by the checker
  // verilator lint_on UNUSEDSIGNAL
  fetch_tag_t tag_in;
  fetch_tag_t tag_out;
  // verilator lint_off UNUSEDSIGNAL
  logic tag_in_ready;  // watched by the checker
  logic [FETCH_COUNT_W-1:0] tag_count;
  logic tag_almost_full;
  // verilator lint_on UNUSEDSIGNAL

  assign fetch_free  = !fetch_valid_q || fetch_ar_ready;
  assign offset_move = offset_valid_q && fetch_free;
  assign offset_free = !offset_valid_q || offset_move;
  assign fetch_take  = fetch_grant_valid && offset_free && 32'(fetch_open_q) < FETCHES;
  assign fetch_back  = dram_rebuild_r_valid && dram_rebuild_r.id == MM_DRAM_LID_W'(FETCH_ID);

  mm_rr_arb #(
      .REQUESTERS(CONTEXTS)
  ) u_fetch_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (wants_fetch),
      .accept     (fetch_take),
      .grant_valid(fetch_grant_valid),
      .grant      (fetch_grant),
      .grant_index(fetch_grant_index)
  );

  always_comb begin
    tag_in = '0;
    tag_in.ctx = fetch_grant_index;
    tag_in.directory = fetch_directory[fetch_grant_index];
    tag_in.lane = fetch_lane[fetch_grant_index];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_valid_q <= 1'b0;
      fetch_valid_q  <= 1'b0;
      fetch_open_q   <= '0;
    end else begin
      if (offset_free) begin
        offset_valid_q <= fetch_take;
      end
      if (fetch_free) begin
        fetch_valid_q <= offset_valid_q;
      end
      fetch_open_q <= fetch_open_q + FETCH_COUNT_W'(fetch_take) - FETCH_COUNT_W'(fetch_back);
    end
  end

  // The offset is picked in the cycle of the grant and added to its base in the next one, to
  // keep the arbiter and the add in separate cycles.
  always_ff @(posedge clk) begin
    if (fetch_take) begin
      offset_directory_q <= fetch_directory[fetch_grant_index];
      offset_chosen_q <= fetch_chosen[fetch_grant_index];
      offset_q <= fetch_offset[fetch_grant_index];
    end
    if (offset_move) begin
      fetch_ar_q.id <= MM_DRAM_LID_W'(FETCH_ID);
      fetch_ar_q.len <= 8'd0;
      fetch_ar_q.addr <= (offset_directory_q ? dir_base : offset_chosen_q ? chosen_base :
                          table_base) + offset_q;
    end
  end

  mm_fifo #(
      .WIDTH($bits(fetch_tag_t)),
      .DEPTH(FETCHES)
  ) u_tags (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (fetch_take),
      .in_ready   (tag_in_ready),
      .in_data    (tag_in),
      .out_valid  (tag_valid),
      .out_ready  (fetch_back),
      .out_data   (tag_out),
      .count      (tag_count),
      .almost_full(tag_almost_full)
  );

  // Bits 127:84 of a token-table entry are zero
  // verilator lint_off UNUSEDSIGNAL
  logic [127:0] fetch_entry;
  // verilator lint_on UNUSEDSIGNAL

  assign fetch_ctx = tag_out.ctx;
  assign fetch_directory_back = tag_out.directory;
  assign fetch_word = dram_rebuild_r.data[tag_out.lane*32+:32];
  assign fetch_entry = tag_out.lane[0] ? dram_rebuild_r.data[255:128] : dram_rebuild_r.data[127:0];
  assign fetch_token = fetch_entry[$bits(token_t)-1:0];
  assign fetch_status = fs_status_e'(fetch_entry[$bits(token_t)+:3]);

  // READ PORT
  // The stream and the random reads alternate, and a read offered and not taken keeps the port.
  logic ar_fetch_q;  // the last read offered was a random read
  logic ar_locked_q;
  logic ar_pick_fetch;

  always_comb begin
    if (ar_locked_q) begin
      ar_pick_fetch = ar_fetch_q;
    end else if (fetch_valid_q && stream_ar_valid) begin
      ar_pick_fetch = !ar_fetch_q;
    end else begin
      ar_pick_fetch = fetch_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_fetch_q  <= 1'b0;
      ar_locked_q <= 1'b0;
    end else begin
      ar_locked_q <= rebuild_dram_ar_valid && !rebuild_dram_ar_ready;
      if (rebuild_dram_ar_valid) begin
        ar_fetch_q <= ar_pick_fetch;
      end
    end
  end

  assign rebuild_dram_ar_valid = ar_pick_fetch ? fetch_valid_q : stream_ar_valid;
  assign rebuild_dram_ar = ar_pick_fetch ? fetch_ar_q : stream_ar;
  assign fetch_ar_ready = ar_pick_fetch && rebuild_dram_ar_ready;
  assign stream_ar_ready = !ar_pick_fetch && rebuild_dram_ar_ready;

  // FLASH READS
  // One slot is read into the first read frame, whose data is never used. The token comes back
  // in the status.
  logic flash_grant_valid;
  logic [CONTEXT_W-1:0] flash_grant_index;
  logic flash_free;
  logic flash_valid_q;
  flash_read_t flash_read_q;

  assign flash_free = !flash_valid_q || rebuild_sched_read_ready;
  assign flash_take = flash_grant_valid && flash_free;

  mm_rr_arb #(
      .REQUESTERS(CONTEXTS)
  ) u_flash_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (wants_flash),
      .accept     (flash_take),
      .grant_valid(flash_grant_valid),
      .grant      (flash_grant),
      .grant_index(flash_grant_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flash_valid_q <= 1'b0;
    end else if (flash_free) begin
      flash_valid_q <= flash_take;
    end
  end

  always_ff @(posedge clk) begin
    if (flash_take) begin
      flash_read_q <= '0;
      flash_read_q.ctx <= ctx_t'(flash_grant_index);
      flash_read_q.ppa <= flash_ppa[flash_grant_index];
      flash_read_q.dest <= frame;
    end
  end

  assign rebuild_sched_read_valid = flash_valid_q;
  assign rebuild_sched_read = flash_read_q;


endmodule
