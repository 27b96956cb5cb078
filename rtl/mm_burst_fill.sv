// Writes a run of consecutive DRAM lines in bursts of sixteen beats and waits for every response.
module mm_burst_fill
  import mm_pkg::*;
#(
    parameter  int unsigned MAX_BEATS = 512,
    localparam int unsigned COUNT_W   = $clog2(MAX_BEATS + 1),
    localparam int unsigned BEAT_W    = (MAX_BEATS > 1) ? $clog2(MAX_BEATS) : 1
) (
    input logic clk,
    input logic rst_n,

    // JOB
    input  logic                      start_valid,
    output logic                      start_ready,
    input  logic [MM_DRAM_ADDR_W-1:0] start_base,   // 512-byte aligned
    input  logic [       COUNT_W-1:0] start_beats,  // at least one
    input  logic [ MM_DRAM_LID_W-1:0] start_id,
    output logic                      busy,
    output logic                      sending,      // an address or a beat is still to go
    output logic [        BEAT_W-1:0] beat,         // line of the beat offered on W
    output logic                      done_valid,
    input  logic                      done_ready,

    // DRAM WRITE CHANNELS
    output logic                        aw_valid,
    input  logic                        aw_ready,
    output dram_a_t                     aw,
    output logic                        w_valid,
    input  logic                        w_ready,
    output logic                        w_last,
    input  logic                        b_valid,
    input  logic    [MM_DRAM_LID_W-1:0] b_id
);

  localparam int unsigned BURST_BEATS = 16;
  localparam int unsigned BURST_BEAT_W = $clog2(BURST_BEATS);
  localparam int unsigned LINE_BYTES_W = $clog2(MM_DRAM_DATA_W / 8);
  localparam int unsigned CW = (COUNT_W > BURST_BEAT_W + 1) ? COUNT_W : BURST_BEAT_W + 1;

  logic                      busy_q;
  logic                      finished_q;
  logic [MM_DRAM_ADDR_W-1:0] base_q;
  logic [            CW-1:0] beats_q;
  logic [ MM_DRAM_LID_W-1:0] id_q;
  logic [            CW-1:0] aw_beat_q;  // first beat of the next burst address
  logic [            CW-1:0] w_beat_q;
  logic [            CW-1:0] bursts_q;  // addresses sent, responses not yet back
  logic [            CW-1:0] aw_beats_left;
  logic                      aw_fire;
  logic                      w_fire;
  logic                      b_fire;
  logic                      aw_all_sent;
  logic                      w_all_sent;

  assign start_ready = !busy_q;
  assign aw_fire = aw_valid && aw_ready;
  assign w_fire = w_valid && w_ready;
  assign b_fire = busy_q && b_valid && b_id == id_q;
  assign aw_all_sent = aw_beat_q == beats_q;
  assign w_all_sent = w_beat_q == beats_q;
  assign aw_beats_left = beats_q - aw_beat_q;

  // JOB STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q     <= 1'b0;
      finished_q <= 1'b0;
      beats_q    <= '0;
      aw_beat_q  <= '0;
      w_beat_q   <= '0;
      bursts_q   <= '0;
    end else if (!busy_q) begin
      if (start_valid) begin
        busy_q    <= 1'b1;
        beats_q   <= CW'(start_beats);
        aw_beat_q <= '0;
        w_beat_q  <= '0;
        bursts_q  <= '0;
      end
    end else if (finished_q) begin
      if (done_ready) begin
        busy_q     <= 1'b0;
        finished_q <= 1'b0;
      end
    end else begin
      if (aw_fire) begin
        aw_beat_q <= (aw_beats_left > CW'(BURST_BEATS)) ? aw_beat_q + CW'(BURST_BEATS) : beats_q;
      end
      if (w_fire) begin
        w_beat_q <= w_beat_q + CW'(1);
      end
      if (aw_fire != b_fire) begin
        bursts_q <= aw_fire ? bursts_q + CW'(1) : bursts_q - CW'(1);
      end
      if (aw_all_sent && w_all_sent && bursts_q == '0) begin
        finished_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!busy_q && start_valid) begin
      base_q <= start_base;
      id_q   <= start_id;
    end
  end

  // BURSTS
  // Bursts start on sixteen-beat boundaries, so only the last one can be shorter
  assign aw_valid = busy_q && !finished_q && !aw_all_sent;
  assign aw.id = id_q;
  assign aw.addr = base_q + (MM_DRAM_ADDR_W'(aw_beat_q) << LINE_BYTES_W);
  assign aw.len = (aw_beats_left >= CW'(BURST_BEATS)) ? 8'(BURST_BEATS - 1) :
      8'(aw_beats_left - CW'(1));

  assign w_valid = busy_q && !finished_q && !w_all_sent;
  assign w_last = w_beat_q[BURST_BEAT_W-1:0] == BURST_BEAT_W'(BURST_BEATS - 1) ||
      w_beat_q == beats_q - CW'(1);
  assign beat = BEAT_W'(w_beat_q);

  assign busy = busy_q;
  assign sending = busy_q && !finished_q && !(aw_all_sent && w_all_sent);
  assign done_valid = busy_q && finished_q;

endmodule
