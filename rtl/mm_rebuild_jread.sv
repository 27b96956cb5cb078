// Reads a run of journal slots from DRAM and checks the two records of each beat.
module mm_rebuild_jread
  import mm_pkg::*;
#(
    parameter int unsigned BEATS = 128,  // beats requested and not yet read out of the buffer
    localparam int unsigned FREE_W = $clog2(BEATS + 1),
    localparam int unsigned BUFFER_W = (BEATS > 1) ? $clog2(BEATS) : 1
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

    output logic            pair_valid,   // the slot after it, offered in the same cycle
    input  logic            pair_ready,   // taken only together with the first slot
    output journal_record_t pair_record,
    output journal_seq_t    pair_index,
    output logic            pair_ok,
    output logic            pair_last,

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
  localparam int unsigned BURST_BEATS = (BEATS < 16) ? BEATS : 16;  // at most 512 bytes
  localparam int unsigned LEN_W = 5;
  localparam int unsigned BEAT_ADDR_SHIFT = 5;
  localparam int unsigned CHECKED = 4;  // covers the four cycles from a buffer read to its credit
  localparam int unsigned CHECKED_W = $clog2(CHECKED + 1);
  localparam logic [BUFFER_W-1:0] LAST_ENTRY = BUFFER_W'(BEATS - 1);
  localparam journal_kind_e LAST_KIND = JR_SB_ERASE_START;

  typedef struct packed {
    logic [1:0]   keep;  // lanes that belong to the run
    logic [1:0]   last;
    journal_seq_t beat;
  } lanes_t;

  typedef struct packed {
    journal_record_t second;
    journal_record_t first;
    logic [1:0] ok;
    lanes_t lanes;
  } checked_t;

  function automatic logic record_ok(journal_record_t record);
    return record.kind != JR_NONE && record.kind <= LAST_KIND &&
        mm_journal_check(record[MM_JOURNAL_RECORD_W-1:MM_JOURNAL_CHECK_W]) == record.check;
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

  logic [BUFFER_W-1:0] write_pointer_q;
  logic [BUFFER_W-1:0] read_pointer_q;
  logic [FREE_W-1:0] stored_q;
  logic [CHECKED_W-1:0] checked_free_q;
  logic buffer_read;
  logic [MM_DRAM_DATA_W-1:0] buffer_data;

  logic skip_q;
  journal_seq_t slots_left_q;
  journal_seq_t read_beat_q;
  lanes_t read_lanes;
  logic read_valid_q;
  lanes_t read_lanes_q;
  logic beat_valid_q;
  logic [MM_DRAM_DATA_W-1:0] beat_data_q;
  lanes_t beat_lanes_q;
  journal_record_t beat_first;
  journal_record_t beat_second;
  checked_t beat_checked;

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic checked_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  // The credits already bound the queue
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CHECKED_W-1:0] checked_count;
  logic checked_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic head_valid;
  checked_t head;
  logic head_pop;
  logic half_q;
  logic first_lane;
  logic slot_take;

  assign journal_beats = journal_slots >> 1;

  // BURST SIZE
  // A burst stops at a 512-byte boundary, at the end of the journal and at the end of the run.
  assign len_left = clamp_burst(beats_left_q);
  assign len_end = clamp_burst(beats_to_end_q);
  assign len_boundary = LEN_W'(16) - LEN_W'(beat_next_q[3:0]);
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
    end else if (issue || buffer_read) begin
      free_q <= free_q + FREE_W'(buffer_read) - (issue ? FREE_W'(burst_len) : '0);
    end
  end

  // BEAT BUFFER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
    end else if (dram_rebuild_r_valid) begin
      write_pointer_q <= (write_pointer_q == LAST_ENTRY) ? '0 : write_pointer_q + BUFFER_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pointer_q <= '0;
    end else if (buffer_read) begin
      read_pointer_q <= (read_pointer_q == LAST_ENTRY) ? '0 : read_pointer_q + BUFFER_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q <= '0;
    end else if (dram_rebuild_r_valid != buffer_read) begin
      stored_q <= buffer_read ? stored_q - FREE_W'(1) : stored_q + FREE_W'(1);
    end
  end

  mm_ram_1r1w #(
      .DEPTH(BEATS),
      .WIDTH(MM_DRAM_DATA_W)
  ) u_beats (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (buffer_read),
      .rd_addr(read_pointer_q),
      .rd_data(buffer_data),
      .wr_en  (dram_rebuild_r_valid),
      .wr_addr(write_pointer_q),
      .wr_data(dram_rebuild_r.data)
  );

  // CHECK CREDITS
  // A beat leaves the buffer only with room for it in the checked queue, so the two stages after
  // the buffer never stall.
  assign buffer_read = stored_q != '0 && checked_free_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checked_free_q <= CHECKED_W'(CHECKED);
    end else if (buffer_read != head_pop) begin
      checked_free_q <= head_pop ? checked_free_q + CHECKED_W'(1) : checked_free_q - CHECKED_W'(1);
    end
  end

  // SLOT SPLIT
  // An odd first slot skips the even half of the first beat, and the half after the last slot
  // of the run is dropped.
  always_comb begin
    read_lanes.beat = read_beat_q;
    read_lanes.keep[0] = !skip_q && slots_left_q != '0;
    read_lanes.keep[1] = skip_q ? slots_left_q != '0 : slots_left_q > journal_seq_t'(1);
    read_lanes.last[0] = read_lanes.keep[0] && slots_left_q == journal_seq_t'(1);
    read_lanes.last[1] = read_lanes.keep[1] &&
        slots_left_q == (skip_q ? journal_seq_t'(1) : journal_seq_t'(2));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_q <= 1'b0;
      slots_left_q <= '0;
      read_beat_q <= '0;
    end else if (run_start) begin
      skip_q <= run_first[0];
      slots_left_q <= run_count;
      read_beat_q <= run_first >> 1;
    end else if (buffer_read) begin
      skip_q <= 1'b0;
      slots_left_q <= slots_left_q - journal_seq_t'(read_lanes.keep[0]) -
          journal_seq_t'(read_lanes.keep[1]);
      read_beat_q <= (read_beat_q == journal_beats - journal_seq_t'(1)) ? '0 :
          read_beat_q + journal_seq_t'(1);
    end
  end

  // RECORD CHECK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      beat_valid_q <= 1'b0;
    end else begin
      read_valid_q <= buffer_read;
      beat_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_read) begin
      read_lanes_q <= read_lanes;
    end
    if (read_valid_q) begin
      beat_data_q  <= buffer_data;
      beat_lanes_q <= read_lanes_q;
    end
  end

  assign beat_first = beat_data_q[HALF_W-1:0];
  assign beat_second = beat_data_q[MM_DRAM_DATA_W-1:HALF_W];
  assign beat_checked = '{
          second: beat_second,
          first: beat_first,
          ok: {record_ok(beat_second), record_ok(beat_first)},
          lanes: beat_lanes_q
      };

  mm_fifo #(
      .WIDTH($bits(checked_t)),
      .DEPTH(CHECKED)
  ) u_checked (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (beat_valid_q),
      .in_ready   (checked_in_ready),
      .in_data    (beat_checked),
      .out_valid  (head_valid),
      .out_ready  (head_pop),
      .out_data   (head),
      .count      (checked_count),
      .almost_full(checked_almost_full)
  );

  // SLOT OUTPUT
  // The first slot is the even half until it is taken alone, and the odd half after that.
  assign first_lane = head.lanes.keep[0] && !half_q;
  assign slot_take  = slot_valid && slot_ready;
  assign head_pop   = slot_take && (!pair_valid || pair_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q <= 1'b0;
    end else if (slot_take) begin
      half_q <= !head_pop;
    end
  end

  assign slot_valid = head_valid;
  assign slot_record = first_lane ? head.first : head.second;
  assign slot_index = {head.lanes.beat[MM_JOURNAL_SEQ_W-2:0], !first_lane};
  assign slot_ok = first_lane ? head.ok[0] : head.ok[1];
  assign slot_last = first_lane ? head.lanes.last[0] : head.lanes.last[1];

  assign pair_valid = head_valid && first_lane && head.lanes.keep[1];
  assign pair_record = head.second;
  assign pair_index = {head.lanes.beat[MM_JOURNAL_SEQ_W-2:0], 1'b1};
  assign pair_ok = head.ok[1];
  assign pair_last = head.lanes.last[1];

  assign run_idle = beats_left_q == '0 && slots_left_q == '0 && free_q == FREE_W'(BEATS) &&
      !ar_valid_q && checked_free_q == CHECKED_W'(CHECKED);

endmodule
