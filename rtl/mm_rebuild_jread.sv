// Reads a run of journal slots from DRAM and checks each record, one slot per cycle.
module mm_rebuild_jread
  import mm_pkg::*;
#(
    parameter int unsigned BEATS = 16,  // beats requested and not yet taken apart
    localparam int unsigned FREE_W = $clog2(BEATS + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [MM_DRAM_ADDR_W-1:0] journal_base,
    input journal_seq_t journal_slots,

    input  logic         run_start,
    input  journal_seq_t run_first,
    input  journal_seq_t run_count,
    output logic         run_idle,

    output logic            slot_valid,
    input  logic            slot_ready,
    output journal_record_t slot_record,
    output journal_seq_t    slot_index,
    output logic            slot_ok,
    output logic            slot_last,

    output logic    rebuild_dram_ar_valid,
    input  logic    rebuild_dram_ar_ready,
    output dram_a_t rebuild_dram_ar,
    input  logic    dram_rebuild_r_valid,
    // All reads use one id and return in order, and the DRAM answers OKAY
    /* verilator lint_off UNUSEDSIGNAL */
    input  dram_r_t dram_rebuild_r
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned HALF_W = MM_DRAM_DATA_W / 2;
  localparam int unsigned BURST_BEATS = 16;  // a 512-byte burst
  localparam int unsigned LEN_W = $clog2(BURST_BEATS + 1);
  localparam int unsigned BEAT_ADDR_SHIFT = 5;
  localparam logic [7:0] CRC_POLY = 8'h07;
  localparam journal_kind_e LAST_KIND = JR_SB_ERASE_START;

  typedef struct packed {
    journal_record_t record;
    journal_seq_t index;
    logic last;
  } slot_t;

  function automatic logic [MM_JOURNAL_CHECK_W-1:0] record_check(
      logic [MM_JOURNAL_RECORD_W-MM_JOURNAL_CHECK_W-1:0] bits);
    logic [7:0] crc;
    crc = 8'hFF;
    for (int bit_index = $bits(bits) - 1; bit_index >= 0; bit_index--) begin
      crc = (crc[7] ^ bits[bit_index]) ? {crc[6:0], 1'b0} ^ CRC_POLY : {crc[6:0], 1'b0};
    end
    return crc;
  endfunction

  function automatic logic [LEN_W-1:0] clamp_burst(journal_seq_t beats);
    return (beats >= journal_seq_t'(BURST_BEATS)) ? LEN_W'(BURST_BEATS) : LEN_W'(beats);
  endfunction

  journal_seq_t journal_beats;
  journal_seq_t beat_next_q;
  journal_seq_t beats_left_q;
  journal_seq_t beats_to_end_q;
  logic [FREE_W-1:0] free_q;
  logic ar_valid_q;
  dram_a_t ar_q;

  logic [LEN_W-1:0] len_left;
  logic [LEN_W-1:0] len_end;
  logic [LEN_W-1:0] len_boundary;
  logic [LEN_W-1:0] len_pick;
  logic [LEN_W-1:0] burst_len;
  logic issue;

  logic buffer_valid;
  logic [MM_DRAM_DATA_W-1:0] buffer_data;
  logic buffer_pop;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic buffer_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  // The beat credits already bound the buffer
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FREE_W-1:0] buffer_count;
  logic buffer_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */

  logic half_q;
  logic skip_q;
  journal_seq_t slots_left_q;
  journal_seq_t split_index_q;
  logic split_take;
  logic split_keep;
  journal_record_t split_record;

  logic first_valid_q;
  slot_t first_q;
  logic second_valid_q;
  slot_t second_q;
  logic second_ok_q;
  logic first_move;
  logic second_move;

  assign journal_beats = journal_slots >> 1;

  // BURST SIZE
  // A burst stops at a 512-byte boundary, at the end of the journal and at the end of the run.
  assign len_left = clamp_burst(beats_left_q);
  assign len_end = clamp_burst(beats_to_end_q);
  assign len_boundary = LEN_W'(BURST_BEATS) - LEN_W'(beat_next_q[3:0]);
  assign len_pick = (len_left < len_end) ? len_left : len_end;
  assign burst_len = (len_pick < len_boundary) ? len_pick : len_boundary;

  assign issue = !ar_valid_q && beats_left_q != '0 && FREE_W'(burst_len) <= free_q;

  // READ REQUESTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_next_q <= '0;
      beats_left_q <= '0;
      beats_to_end_q <= '0;
    end else if (run_start) begin
      beat_next_q <= run_first >> 1;
      beats_left_q <= (journal_seq_t'(run_first[0]) + run_count + journal_seq_t'(1)) >> 1;
      beats_to_end_q <= journal_beats - (run_first >> 1);
    end else if (issue) begin
      beats_left_q <= beats_left_q - journal_seq_t'(burst_len);
      if (beats_to_end_q == journal_seq_t'(burst_len)) begin
        beat_next_q <= '0;
        beats_to_end_q <= journal_beats;
      end else begin
        beat_next_q <= beat_next_q + journal_seq_t'(burst_len);
        beats_to_end_q <= beats_to_end_q - journal_seq_t'(burst_len);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (issue) begin
      ar_valid_q <= 1'b1;
    end else if (rebuild_dram_ar_ready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      ar_q.id   <= '0;
      ar_q.addr <= journal_base + (MM_DRAM_ADDR_W'(beat_next_q) << BEAT_ADDR_SHIFT);
      ar_q.len  <= 8'(burst_len - LEN_W'(1));
    end
  end

  assign rebuild_dram_ar_valid = ar_valid_q;
  assign rebuild_dram_ar = ar_q;

  // BEAT CREDITS
  // Room is taken for a whole burst before it is asked for, so read data is always accepted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= FREE_W'(BEATS);
    end else if (issue || buffer_pop) begin
      free_q <= free_q + FREE_W'(buffer_pop) - (issue ? FREE_W'(burst_len) : '0);
    end
  end

  mm_fifo #(
      .WIDTH(MM_DRAM_DATA_W),
      .DEPTH(BEATS)
  ) u_beats (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (dram_rebuild_r_valid),
      .in_ready   (buffer_in_ready),
      .in_data    (dram_rebuild_r.data),
      .out_valid  (buffer_valid),
      .out_ready  (buffer_pop),
      .out_data   (buffer_data),
      .count      (buffer_count),
      .almost_full(buffer_almost_full)
  );

  // SLOT SPLIT
  // An odd first slot skips the even half of the first beat, and the half after the last slot
  // of the run is dropped.
  assign first_move   = !second_valid_q || slot_ready;
  assign second_move  = first_valid_q && first_move;
  assign split_take   = buffer_valid && (!first_valid_q || first_move);
  assign split_keep   = split_take && !skip_q && slots_left_q != '0;
  assign split_record = half_q ? buffer_data[MM_DRAM_DATA_W-1:HALF_W] : buffer_data[HALF_W-1:0];
  assign buffer_pop   = split_take && half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q <= 1'b0;
      skip_q <= 1'b0;
      slots_left_q <= '0;
      split_index_q <= '0;
    end else if (run_start) begin
      half_q <= 1'b0;
      skip_q <= run_first[0];
      slots_left_q <= run_count;
      split_index_q <= {run_first[MM_JOURNAL_SEQ_W-1:1], 1'b0};
    end else if (split_take) begin
      half_q <= !half_q;
      skip_q <= 1'b0;
      if (split_keep) begin
        slots_left_q <= slots_left_q - journal_seq_t'(1);
      end
      split_index_q <= (split_index_q == journal_slots - journal_seq_t'(1)) ? '0 :
          split_index_q + journal_seq_t'(1);
    end
  end

  // RECORD CHECK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q <= 1'b0;
    end else if (split_take || first_move) begin
      first_valid_q <= split_keep;
    end
  end

  always_ff @(posedge clk) begin
    if (split_keep) begin
      first_q.record <= split_record;
      first_q.index  <= split_index_q;
      first_q.last   <= slots_left_q == journal_seq_t'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_valid_q <= 1'b0;
    end else if (first_move) begin
      second_valid_q <= first_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (second_move) begin
      second_q <= first_q;
      second_ok_q <= first_q.record.kind != JR_NONE && first_q.record.kind <= LAST_KIND &&
          record_check(
          first_q.record[MM_JOURNAL_RECORD_W-1:MM_JOURNAL_CHECK_W]
      ) == first_q.record.check;
    end
  end

  assign slot_valid = second_valid_q;
  assign slot_record = second_q.record;
  assign slot_index = second_q.index;
  assign slot_ok = second_ok_q;
  assign slot_last = second_q.last;

  assign run_idle = beats_left_q == '0 && slots_left_q == '0 && free_q == FREE_W'(BEATS) &&
      !ar_valid_q && !first_valid_q && !second_valid_q;

endmodule
