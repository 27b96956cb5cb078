// Checks that a GC lane erases only a victim whose slots were all checked and moved.
module mm_gc_lane_chk
  import mm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic start_empty,
    input logic start_lost,
    input logic summary_done,
    input logic summary_done_ok,
    input logic token_request,
    input logic token_done,
    input logic token_failed,
    input logic zero_seen,
    input logic scan_done,
    input logic scanning,
    input logic lookups_busy,
    input logic frames_busy,
    input logic clear_valid,
    input logic fence_valid,
    input logic erase_valid
);

  int unsigned failures = 0;

  function automatic void report(string message);
    $error("mm_gc_lane: %s", message);
    failures++;
  endfunction

  // SUMMARY OF THE VICTIM
  // A summary that is marked lost or read with a bad status is usable only once it has been rebuilt
  // from tokens after the last bad read.
  logic summary_bad_q;
  logic scanned_q;
  logic token_failed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      summary_bad_q <= 1'b0;
      scanned_q <= 1'b0;
      token_failed_q <= 1'b0;
    end else if (start) begin
      summary_bad_q <= start_lost && !start_empty;
      scanned_q <= 1'b0;
      token_failed_q <= 1'b0;
    end else begin
      if (token_failed) begin
        token_failed_q <= 1'b1;
      end
      if (summary_done && !summary_done_ok) begin
        summary_bad_q <= 1'b1;
      end else if (token_done) begin
        summary_bad_q <= 1'b0;
      end
      if (scanning && scan_done) begin
        scanned_q <= 1'b1;
      end
    end
  end

  scan_after_tokens :
  assert property (@(posedge clk) disable iff (!rst_n) scanning |-> !summary_bad_q)
  else report("scan of a summary that was lost and not rebuilt");

  // A clear gives up on the slots still counted, so every word must have been looked up
  clear_after_full_scan :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_valid |-> scanned_q && !summary_bad_q && !lookups_busy && !frames_busy)
  else report("clear before every slot of the victim was checked and moved");

  // The slots a clear gives up on may include one whose token read failed, and the map may still
  // name it, so such a victim is erased only after its count reached zero
  no_clear_after_failed_token :
  assert property (@(posedge clk) disable iff (!rst_n) clear_valid |-> !token_failed_q)
  else report("clear of a victim with a failed token read");

  // A count that reached zero needs no summary
  fence_with_good_summary :
  assert property (@(posedge clk) disable iff (!rst_n) fence_valid |-> !summary_bad_q || zero_seen)
  else report("erase fence for a victim whose summary was lost and not rebuilt");

  erase_after_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      erase_valid |-> !lookups_busy && !frames_busy && !token_request)
  else report("erase while slots of the victim are still looked up or moved");

endmodule
