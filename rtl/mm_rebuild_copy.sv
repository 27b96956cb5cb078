// Copies the directory into the rebuild region before the swaps.
module mm_rebuild_copy
  import mm_pkg::*;
#(
    parameter int unsigned MAP_PAGES = 64,
    parameter int unsigned READ_ID   = MM_REBUILD_READ_ID + 5,
    parameter int unsigned WRITE_ID  = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [MM_DRAM_ADDR_W-1:0] source_base,  // 4 KiB aligned
    input logic [MM_DRAM_ADDR_W-1:0] copy_base,    // 4 KiB aligned

    input  logic start,
    output logic busy,

    output logic    rebuild_dram_ar_valid,
    input  logic    rebuild_dram_ar_ready,
    output dram_a_t rebuild_dram_ar,
    input  logic    dram_rebuild_r_valid,
    // Response codes are not checked, and the last flag follows from the burst length
    /* verilator lint_off UNUSEDSIGNAL */
    input  dram_r_t dram_rebuild_r,

    output logic    rebuild_dram_aw_valid,
    input  logic    rebuild_dram_aw_ready,
    output dram_a_t rebuild_dram_aw,
    output logic    rebuild_dram_w_valid,
    input  logic    rebuild_dram_w_ready,
    output dram_w_t rebuild_dram_w,
    input  logic    dram_rebuild_b_valid,
    input  dram_b_t dram_rebuild_b
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned BEATS = (MAP_PAGES * 4 + 31) / 32;
  localparam int unsigned BEAT_W = $clog2(BEATS + 1);
  localparam int unsigned BURST = 16;  // beats, never across 4 KiB
  localparam int unsigned BURST_W = $clog2(BURST + 1);
  localparam int unsigned LINE_BYTES_W = 5;

  typedef enum logic [2:0] {
    COPY_IDLE,
    COPY_READ,
    COPY_FILL,
    COPY_WRITE,
    COPY_ANSWER
  } copy_state_e;

  copy_state_e state_q;
  logic [BEAT_W-1:0] beat_q;  // first beat of the burst
  logic [BURST_W-1:0] burst_q;  // beats in the burst
  logic [BURST_W-1:0] filled_q;
  logic [BURST_W-1:0] sent_q;
  logic [BURST_W-1:0] answered_q;
  logic address_sent_q;  // of the beat being written
  logic data_sent_q;
  logic [BEAT_W-1:0] beats_left;
  logic [MM_DRAM_ADDR_W-1:0] offset;
  logic beat_in;
  logic address_out;
  logic data_out;
  logic beat_done;
  logic answer_in;
  logic buffer_valid;
  logic [MM_DRAM_DATA_W-1:0] buffer_head;
  // verilator lint_off UNUSEDSIGNAL
  logic buffer_ready;
  logic [BURST_W-1:0] buffer_count;
  logic buffer_almost_full;
  // verilator lint_on UNUSEDSIGNAL

  assign beats_left = BEAT_W'(BEATS) - beat_q;
  assign offset = MM_DRAM_ADDR_W'(beat_q) << LINE_BYTES_W;
  assign beat_in = dram_rebuild_r_valid && dram_rebuild_r.id == MM_DRAM_LID_W'(READ_ID);
  assign address_out = rebuild_dram_aw_valid && rebuild_dram_aw_ready;
  assign data_out = rebuild_dram_w_valid && rebuild_dram_w_ready;
  assign beat_done = (address_sent_q || address_out) && (data_sent_q || data_out);
  assign answer_in = dram_rebuild_b_valid && dram_rebuild_b.id == MM_DRAM_LID_W'(WRITE_ID);

  // SEQUENCE
  // One burst at a time is read into the buffer and written out again as single-beat writes, like
  // every other write of the rebuild. At the default geometry the directory takes 3,577 bursts of
  // two DRAM round trips, about 2 ms.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= COPY_IDLE;
      beat_q <= '0;
      burst_q <= '0;
      filled_q <= '0;
      sent_q <= '0;
      answered_q <= '0;
      address_sent_q <= 1'b0;
      data_sent_q <= 1'b0;
    end else begin
      unique case (state_q)
        COPY_IDLE: begin
          if (start) begin
            state_q <= COPY_READ;
            beat_q  <= '0;
          end
        end
        COPY_READ: begin
          if (beats_left == '0) begin
            state_q <= COPY_IDLE;
          end else begin
            burst_q  <= (32'(beats_left) >= BURST) ? BURST_W'(BURST) : BURST_W'(beats_left);
            filled_q <= '0;
            sent_q   <= '0;
            if (rebuild_dram_ar_valid && rebuild_dram_ar_ready) begin
              state_q <= COPY_FILL;
            end
          end
        end
        COPY_FILL: begin
          if (beat_in) begin
            filled_q <= filled_q + 1'b1;
          end
          if (beat_in && filled_q + 1'b1 == burst_q) begin
            state_q <= COPY_WRITE;
          end
        end
        COPY_WRITE: begin
          address_sent_q <= (address_sent_q || address_out) && !beat_done;
          data_sent_q <= (data_sent_q || data_out) && !beat_done;
          if (beat_done) begin
            sent_q <= sent_q + 1'b1;
          end
          if (beat_done && sent_q + 1'b1 == burst_q) begin
            state_q <= COPY_ANSWER;
          end
        end
        COPY_ANSWER: begin
          if (answered_q + BURST_W'(answer_in) == burst_q) begin
            state_q <= COPY_READ;
            beat_q  <= beat_q + BEAT_W'(burst_q);
          end
        end
        default: state_q <= COPY_IDLE;
      endcase

      // Answers can arrive while later beats of the burst are still going out
      if (state_q == COPY_READ) begin
        answered_q <= '0;
      end else if (answer_in) begin
        answered_q <= answered_q + 1'b1;
      end
    end
  end

  // READS
  assign rebuild_dram_ar_valid = state_q == COPY_READ && beats_left != '0;
  assign rebuild_dram_ar.id = MM_DRAM_LID_W'(READ_ID);
  assign rebuild_dram_ar.addr = source_base + offset;
  assign rebuild_dram_ar.len = (32'(beats_left) >= BURST) ? 8'(BURST - 1) : 8'(beats_left - 1'b1);

  mm_fifo #(
      .WIDTH(MM_DRAM_DATA_W),
      .DEPTH(BURST)
  ) u_buffer (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (beat_in),
      .in_ready   (buffer_ready),
      .in_data    (dram_rebuild_r.data),
      .out_valid  (buffer_valid),
      .out_ready  (data_out),
      .out_data   (buffer_head),
      .count      (buffer_count),
      .almost_full(buffer_almost_full)
  );

  // WRITES
  // The address and the data of a beat go out independently, and the next beat waits for both
  assign rebuild_dram_aw_valid = state_q == COPY_WRITE && !address_sent_q;
  assign rebuild_dram_aw.id = MM_DRAM_LID_W'(WRITE_ID);
  assign rebuild_dram_aw.addr = copy_base + offset + (MM_DRAM_ADDR_W'(sent_q) << LINE_BYTES_W);
  assign rebuild_dram_aw.len = '0;

  assign rebuild_dram_w_valid = state_q == COPY_WRITE && !data_sent_q && buffer_valid;
  assign rebuild_dram_w.data = buffer_head;
  assign rebuild_dram_w.strb = '1;
  assign rebuild_dram_w.last = 1'b1;

  assign busy = state_q != COPY_IDLE;

endmodule
