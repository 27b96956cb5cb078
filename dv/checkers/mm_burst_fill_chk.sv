// Burst shape, handshake and completion checks for mm_burst_fill.
module mm_burst_fill_chk
  import mm_pkg::*;
#(
    parameter int unsigned MAX_BEATS = 512,
    parameter int unsigned COUNT_W = 10
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      start_valid,
    input logic                      start_ready,
    input logic [MM_DRAM_ADDR_W-1:0] start_base,
    input logic [       COUNT_W-1:0] start_beats,
    input logic                      done_valid,
    input logic                      done_ready,
    input logic                      aw_valid,
    input logic                      aw_ready,
    input dram_a_t                   aw,
    input logic                      w_valid,
    input logic                      w_ready,
    input logic                      w_last,
    input logic                      b_valid,
    input logic [ MM_DRAM_LID_W-1:0] b_id
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // JOB MODEL
  // Bursts cover sixteen beats each from the start of the job, and only the last can be shorter
  bit                       busy;
  int unsigned              beats;
  int unsigned              aw_beats;
  int unsigned              w_beats;
  int unsigned              responses;
  int unsigned              bursts;
  logic [MM_DRAM_LID_W-1:0] id;
  int unsigned              expected_length;
  bit                       expected_last;

  assign expected_length = (beats - aw_beats > 16) ? 16 : beats - aw_beats;
  assign expected_last = w_beats % 16 == 15 || w_beats + 1 == beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else begin
      if (start_valid && start_ready) begin
        busy      <= 1'b1;
        beats     <= int'(start_beats);
        aw_beats  <= 0;
        w_beats   <= 0;
        responses <= 0;
        bursts    <= 0;
      end
      if (aw_valid && aw_ready) begin
        id       <= aw.id;
        aw_beats <= aw_beats + int'(aw.len) + 1;
        bursts   <= bursts + 1;
      end
      if (w_valid && w_ready) w_beats <= w_beats + 1;
      if (busy && b_valid && b_id == id && bursts != 0) responses <= responses + 1;
      if (done_valid && done_ready) busy <= 1'b0;
    end
  end

  // JOB HANDSHAKES
  start_in_range :
  assert property (start_valid && start_ready |->
                   start_beats != '0 && 32'(start_beats) <= MAX_BEATS &&
                   start_base[8:0] == '0);
  no_start_while_busy :
  assert property (busy |-> !start_ready);
  done_held :
  assert property (done_valid && !done_ready |=> done_valid);

  // BURSTS
  aw_held :
  assert property (aw_valid && !aw_ready |=> aw_valid && $stable(aw));
  w_held :
  assert property (w_valid && !w_ready |=> w_valid && $stable(w_last));
  burst_within_512_bytes :
  assert property (aw_valid |-> aw.len <= 8'd15 && aw.addr[8:0] == '0);
  no_beats_past_the_job :
  assert property (w_valid |-> w_beats < beats);
  no_addresses_past_the_job :
  assert property (aw_valid |-> aw_beats < beats);
  burst_length :
  assert property (aw_valid |-> int'(aw.len) + 1 == expected_length);
  last_closes_each_burst :
  assert property (w_valid |-> w_last == expected_last);
  no_traffic_while_idle :
  assert property (!busy |-> !aw_valid && !w_valid && !done_valid);

  // Done only once every beat is written and every burst answered
  done_after_all_responses :
  assert property (done_valid |-> w_beats == beats && aw_beats == beats && responses == bursts);

endmodule
