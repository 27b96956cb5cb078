// Original and mutated mm_gc_lane side by side on shared inputs, from a reset in the first cycle.
module m31_miter
  import mm_pkg::*;
#(
    parameter int unsigned CHANNELS = MM_CHANNELS,
    parameter int unsigned WAYS = MM_WAYS,
    parameter int unsigned PLANES = MM_PLANES,
    parameter int unsigned PAGES_PER_BLOCK = MM_PAGES_PER_BLOCK,
    parameter int unsigned LANE = 0,
    parameter int unsigned SUMMARY_READS = 1
) (
    input logic clk,
    input logic rst_n,
    input frame_t area_frame,
    input logic start,
    input sb_t start_sb,
    input logic start_empty,
    input logic start_lost,
    input logic [MM_ERASE_W-1:0] start_erase,
    input logic summary_read_ready,
    input logic summary_done,
    input logic summary_done_ok,
    input logic [MM_CTX_W-4:0] summary_done_index,
    input logic token_done,
    input logic token_unreadable,
    input logic zero,
    input logic scan_done,
    input logic lookups_busy,
    input logic frames_busy,
    input logic clear_ready,
    input logic fence_ready,
    input logic fence_done,
    input logic erase_ready,
    input logic erase_done,
    input logic erase_failed,
    input logic record_ready,
    input logic record_ack,
    input logic erased_ready,
    input logic park_ready
);

  typedef struct packed {
    logic active;
    logic parked;
    logic scanning;
    logic ahead_of_drain;
    sb_t sb;
    logic summary_read_valid;
    flash_read_t summary_read;
    logic token_request;
    logic [SUMMARY_READS-1:0] token_lost;
    logic clear_valid;
    logic fence_valid;
    logic erase_valid;
    erase_req_t erase;
    logic record_valid;
    journal_event_t record;
    logic erased_valid;
    gc_erased_t erased;
  } lane_outputs_t;

  lane_outputs_t gold;
  lane_outputs_t gate;

  // VERSIONS
  mm_gc_lane_gold #(
      .CHANNELS(CHANNELS),
      .WAYS(WAYS),
      .PLANES(PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .LANE(LANE),
      .SUMMARY_READS(SUMMARY_READS)
  ) u_gold (
      .clk               (clk),
      .rst_n             (rst_n),
      .area_frame        (area_frame),
      .start             (start),
      .start_sb          (start_sb),
      .start_empty       (start_empty),
      .start_lost        (start_lost),
      .start_erase       (start_erase),
      .active            (gold.active),
      .parked            (gold.parked),
      .park_ready        (park_ready),
      .scanning          (gold.scanning),
      .ahead_of_drain    (gold.ahead_of_drain),
      .sb                (gold.sb),
      .summary_read_valid(gold.summary_read_valid),
      .summary_read_ready(summary_read_ready),
      .summary_read      (gold.summary_read),
      .summary_done      (summary_done),
      .summary_done_ok   (summary_done_ok),
      .summary_done_index(summary_done_index),
      .token_request     (gold.token_request),
      .token_lost        (gold.token_lost),
      .token_done        (token_done),
      .token_unreadable  (token_unreadable),
      .zero              (zero),
      .scan_done         (scan_done),
      .lookups_busy      (lookups_busy),
      .frames_busy       (frames_busy),
      .clear_valid       (gold.clear_valid),
      .clear_ready       (clear_ready),
      .fence_valid       (gold.fence_valid),
      .fence_ready       (fence_ready),
      .fence_done        (fence_done),
      .erase_valid       (gold.erase_valid),
      .erase_ready       (erase_ready),
      .erase             (gold.erase),
      .erase_done        (erase_done),
      .erase_failed      (erase_failed),
      .record_valid      (gold.record_valid),
      .record_ready      (record_ready),
      .record            (gold.record),
      .record_ack        (record_ack),
      .erased_valid      (gold.erased_valid),
      .erased_ready      (erased_ready),
      .erased            (gold.erased)
  );

  mm_gc_lane_gate #(
      .CHANNELS(CHANNELS),
      .WAYS(WAYS),
      .PLANES(PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .LANE(LANE),
      .SUMMARY_READS(SUMMARY_READS)
  ) u_gate (
      .clk               (clk),
      .rst_n             (rst_n),
      .area_frame        (area_frame),
      .start             (start),
      .start_sb          (start_sb),
      .start_empty       (start_empty),
      .start_lost        (start_lost),
      .start_erase       (start_erase),
      .active            (gate.active),
      .parked            (gate.parked),
      .park_ready        (park_ready),
      .scanning          (gate.scanning),
      .ahead_of_drain    (gate.ahead_of_drain),
      .sb                (gate.sb),
      .summary_read_valid(gate.summary_read_valid),
      .summary_read_ready(summary_read_ready),
      .summary_read      (gate.summary_read),
      .summary_done      (summary_done),
      .summary_done_ok   (summary_done_ok),
      .summary_done_index(summary_done_index),
      .token_request     (gate.token_request),
      .token_lost        (gate.token_lost),
      .token_done        (token_done),
      .token_unreadable  (token_unreadable),
      .zero              (zero),
      .scan_done         (scan_done),
      .lookups_busy      (lookups_busy),
      .frames_busy       (frames_busy),
      .clear_valid       (gate.clear_valid),
      .clear_ready       (clear_ready),
      .fence_valid       (gate.fence_valid),
      .fence_ready       (fence_ready),
      .fence_done        (fence_done),
      .erase_valid       (gate.erase_valid),
      .erase_ready       (erase_ready),
      .erase             (gate.erase),
      .erase_done        (erase_done),
      .erase_failed      (erase_failed),
      .record_valid      (gate.record_valid),
      .record_ready      (record_ready),
      .record            (gate.record),
      .record_ack        (record_ack),
      .erased_valid      (gate.erased_valid),
      .erased_ready      (erased_ready),
      .erased            (gate.erased)
  );

  // RESET IN THE FIRST CYCLE
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // SAME OUTPUTS
  always_comb begin
    assert (gold == gate);
  end

  // SAME STATE
  // Every register matches, and zero_seen_q matches outside LANE_IDLE. These assertions make the
  // miter inductive, and they are proved like the outputs.
  always_comb begin
    assert (u_gold.state_q == u_gate.state_q);
    assert (u_gold.sb_q == u_gate.sb_q);
    assert (u_gold.erase_count_q == u_gate.erase_count_q);
    assert (u_gold.issued_q == u_gate.issued_q);
    assert (u_gold.outstanding_q == u_gate.outstanding_q);
    assert (u_gold.erase_die_q == u_gate.erase_die_q);
    assert (u_gold.erase_returned_q == u_gate.erase_returned_q);
    assert (u_gold.erase_fail_q == u_gate.erase_fail_q);
    assert (u_gold.grace_q == u_gate.grace_q);
    assert (u_gold.lost_q == u_gate.lost_q);
    assert (u_gold.unreadable_q == u_gate.unreadable_q);
    assert (u_gold.state_q == 5'd0 || u_gold.zero_seen_q == u_gate.zero_seen_q);  // LANE_IDLE
  end

endmodule
