// Block-table format: every entry of the table written fresh in sixteen-beat bursts.
module mm_blk_format
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned SUPERBLOCKS = MM_SUPERBLOCKS,
    parameter int unsigned FORMAT_ID = 16
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic    [MM_DRAM_ADDR_W-1:0] blk_base,
    input  logic                         csr_blk_format,
    input  logic                         init_done,
    input  logic                         all_quiet,
    input  logic                         all_swept,
    output logic                         busy,
    output logic                         sweep_start,
    output logic                         owns_write,
    output logic                         blk_csr_format_done,
    output logic                         aw_valid,
    input  logic                         aw_ready,
    output dram_a_t                      aw,
    output logic                         w_valid,
    input  logic                         w_ready,
    output dram_w_t                      w,
    input  logic                         b_valid,
    input  logic    [ MM_DRAM_LID_W-1:0] b_id
);

  // GEOMETRY
  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned PLANE_W = mm_log2(PLANES);
  localparam int unsigned DIE_W = mm_log2(DIES);
  localparam int unsigned ENTRIES = SUPERBLOCKS * DIES * PLANES;
  localparam int unsigned ENTRIES_PER_BEAT = MM_DRAM_DATA_W / 64;
  localparam int unsigned BEATS = ENTRIES / ENTRIES_PER_BEAT;
  localparam int unsigned BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned BURST_W = $clog2(BURST_BEATS);
  localparam int unsigned LINE_BYTES_W = 5;

  typedef enum logic [2:0] {
    FORMAT_IDLE,
    FORMAT_DRAIN,
    FORMAT_ADDRESS,
    FORMAT_DATA,
    FORMAT_WAIT
  } format_state_e;

  format_state_e format_state_q;

  // The table is written in bursts of sixteen beats, four entries a beat, after the subunits have
  // gone quiet. Their sweeps run at the same time.
  logic [BEAT_W-1:0] format_beat_q;
  logic [BURST_W-1:0] format_burst_beat_q;
  logic [BURST_W-1:0] format_burst_last_q;
  logic [BEAT_W:0] format_beats_left;
  logic [23:0] format_bursts_q;
  logic [MM_DRAM_ADDR_W-1:0] format_address_q;
  logic format_aw_fire;
  logic format_w_fire;
  logic format_b;
  logic format_last_beat;
  logic format_last_burst_beat;
  dram_a_t format_address;
  dram_w_t format_write;

  assign sweep_start = format_state_q == FORMAT_DRAIN && all_quiet;
  assign format_aw_fire = format_state_q == FORMAT_ADDRESS && aw_ready;
  assign format_w_fire = format_state_q == FORMAT_DATA && w_ready;
  assign format_b = b_valid && b_id == MM_DRAM_LID_W'(FORMAT_ID);
  assign format_last_beat = format_beat_q == BEAT_W'(BEATS - 1);
  assign format_last_burst_beat = format_burst_beat_q == format_burst_last_q;
  assign format_beats_left = (BEAT_W + 1)'(BEATS - 1) - (BEAT_W + 1)'(format_beat_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_state_q <= FORMAT_IDLE;
      format_beat_q <= '0;
      format_burst_beat_q <= '0;
      format_burst_last_q <= '0;
      format_address_q <= '0;
    end else begin
      unique case (format_state_q)
        FORMAT_IDLE: begin
          if (csr_blk_format && init_done) begin
            format_state_q <= FORMAT_DRAIN;
          end
        end
        FORMAT_DRAIN: begin
          if (all_quiet) begin
            format_state_q <= FORMAT_ADDRESS;
            format_address_q <= blk_base;
            format_beat_q <= '0;
            format_burst_beat_q <= '0;
            format_burst_last_q <= (BEATS >= BURST_BEATS) ? '1 : BURST_W'(BEATS - 1);
          end
        end
        FORMAT_ADDRESS: begin
          if (format_aw_fire) begin
            format_state_q <= FORMAT_DATA;
          end
        end
        FORMAT_DATA: begin
          if (format_w_fire) begin
            format_address_q <= format_address_q + (MM_DRAM_ADDR_W'(1) << LINE_BYTES_W);
            format_burst_beat_q <= format_burst_beat_q + 1'b1;
            if (!format_last_beat) begin
              format_beat_q <= format_beat_q + 1'b1;
            end
            if (format_last_burst_beat) begin
              format_burst_beat_q <= '0;
              if (format_last_beat) begin
                format_state_q <= FORMAT_WAIT;
              end else begin
                format_state_q <= FORMAT_ADDRESS;
                format_burst_last_q <= (format_beats_left > (BEAT_W + 1)'(BURST_BEATS)) ? '1 :
                    BURST_W'(format_beats_left - 1'b1);
              end
            end
          end
        end
        FORMAT_WAIT: begin
          if (format_bursts_q == '0 && all_swept) begin
            format_state_q <= FORMAT_IDLE;
          end
        end
        default: format_state_q <= FORMAT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_bursts_q <= '0;
    end else if (format_aw_fire != format_b) begin
      format_bursts_q <= format_aw_fire ? format_bursts_q + 1'b1 : format_bursts_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_csr_format_done <= 1'b0;
    end else begin
      blk_csr_format_done <= format_state_q == FORMAT_WAIT && format_bursts_q == '0 && all_swept;
    end
  end

  // Fresh entry: physical block = superblock, no spare, switch page 0, good, erase 0, valid 0
  assign format_address.id   = MM_DRAM_LID_W'(FORMAT_ID);
  assign format_address.addr = format_address_q;
  assign format_address.len  = 8'(format_burst_last_q);

  always_comb begin
    logic [MM_PBLOCK_W-1:0] physical;
    physical = MM_PBLOCK_W'((32'(format_beat_q) * ENTRIES_PER_BEAT) >> (DIE_W + PLANE_W));
    for (int e = 0; e < ENTRIES_PER_BEAT; e++) begin
      format_write.data[e*64+:64] = {11'd0, 16'd0, 3'd0, 8'd0, 13'h1FFF, physical};
    end
    format_write.strb = '1;
    format_write.last = format_last_burst_beat;
  end

  assign busy = format_state_q != FORMAT_IDLE;
  assign owns_write = format_state_q == FORMAT_ADDRESS || format_state_q == FORMAT_DATA;
  assign aw_valid = format_state_q == FORMAT_ADDRESS;
  assign aw = format_address;
  assign w_valid = format_state_q == FORMAT_DATA;
  assign w = format_write;

endmodule
