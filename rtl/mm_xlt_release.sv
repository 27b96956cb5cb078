// Write-buffer lookup records and the fenced release queue.
module mm_xlt_release
  import mm_pkg::*;
#(
    localparam int unsigned RECORDS = 256,
    localparam int unsigned RECORD_W = $clog2(RECORDS),
    localparam int unsigned COUNT_W = $clog2(MM_XLT_CREDITS_CMD + 1) + 1,
    localparam int unsigned QUEUE_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // RECORDS
    input logic     ring_record_valid,
    input wb_slot_t ring_record_slot,
    input logic     bypass_record_valid,
    input wb_slot_t bypass_record_slot,
    input logic     cmd_xlt_wbdone_valid,
    input wb_slot_t cmd_xlt_wbdone_slot,

    // RING POSITION
    input fence_t ring_head,
    input fence_t ring_tail,

    // RELEASES
    input  logic        alloc_xlt_release_valid,
    output logic        alloc_xlt_release_ready,
    input  wb_release_t alloc_xlt_release,
    output logic        xlt_cmd_release_valid,
    input  logic        xlt_cmd_release_ready,
    output wb_slot_t    xlt_cmd_release_slot
);

  logic        [              COUNT_W-1:0] record_q       [RECORDS];
  logic        [             RECORD_W-1:0] ring_index;
  logic        [             RECORD_W-1:0] bypass_index;
  logic        [             RECORD_W-1:0] done_index;
  logic        [             RECORD_W-1:0] front_index;
  logic                                    front_valid;
  wb_release_t                             front;
  logic                                    front_pop;
  logic                                    fence_passed;
  fence_t                                  fence_distance;
  fence_t                                  ring_distance;
  logic                                    out_valid_q;
  wb_slot_t                                out_slot_q;
  logic                                    out_free;
  logic        [$clog2(QUEUE_DEPTH+1)-1:0] unused_count;
  logic                                    unused_full;

  function automatic logic [RECORD_W-1:0] record_hash(wb_slot_t slot);
    logic [RECORD_W-1:0] hash = '0;
    for (int base = 0; base < MM_WB_SLOT_W; base += RECORD_W) begin
      hash = hash ^ RECORD_W'(slot >> base);
    end
    return hash;
  endfunction

  assign ring_index   = record_hash(ring_record_slot);
  assign bypass_index = record_hash(bypass_record_slot);
  assign done_index   = record_hash(cmd_xlt_wbdone_slot);

  // RECORD COUNTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < RECORDS; index++) begin
        record_q[index] <= '0;
      end
    end else begin
      for (int index = 0; index < RECORDS; index++) begin
        logic ring_hit;
        logic bypass_hit;
        logic done_hit;
        ring_hit   = ring_record_valid && ring_index == RECORD_W'(index);
        bypass_hit = bypass_record_valid && bypass_index == RECORD_W'(index);
        done_hit   = cmd_xlt_wbdone_valid && done_index == RECORD_W'(index);
        if (ring_hit || bypass_hit || done_hit) begin
          record_q[index] <= record_q[index] + COUNT_W'(ring_hit) + COUNT_W'(bypass_hit) -
              COUNT_W'(done_hit);
        end
      end
    end
  end

  // RELEASE QUEUE
  mm_fifo #(
      .WIDTH($bits(wb_release_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (alloc_xlt_release_valid),
      .in_ready   (alloc_xlt_release_ready),
      .in_data    (alloc_xlt_release),
      .out_valid  (front_valid),
      .out_ready  (front_pop),
      .out_data   (front),
      .count      (unused_count),
      .almost_full(unused_full)
  );

  // A fence is still ahead of the head only while it lies inside the outstanding window, so an
  // old fence that has wrapped can only delay a release, never pass it early.
  assign fence_distance = front.fence - ring_head;
  assign ring_distance  = ring_tail - ring_head;
  assign fence_passed   = fence_distance == '0 || fence_distance > ring_distance;
  assign front_index    = record_hash(front.slot);
  assign out_free       = !out_valid_q || xlt_cmd_release_ready;
  assign front_pop      = front_valid && fence_passed && record_q[front_index] == '0 && out_free;

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= front_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (front_pop) begin
      out_slot_q <= front.slot;
    end
  end

  assign xlt_cmd_release_valid = out_valid_q;
  assign xlt_cmd_release_slot  = out_slot_q;

endmodule
