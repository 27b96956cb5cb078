// Context, credit and line accounting inside the scan stage of mm_gc.
module mm_gc_scan_chk
  import mm_pkg::*;
#(
    parameter int unsigned CONTEXTS   = MM_XLT_CREDITS_GC,
    parameter int unsigned LINE_DEPTH = MM_READS_GC
) (
    input logic                clk,
    input logic                rst_n,
    input logic [CONTEXTS-1:0] context_used_q,
    input logic [CONTEXTS-1:0] context_take,
    input logic [CONTEXTS-1:0] context_release,
    input logic [         7:0] credit_count,
    input logic [         7:0] in_flight_q,
    input logic [         7:0] line_fifo_count,
    input logic                attached_q,
    input logic                line_valid_q,
    input logic                issue
);

  int unsigned failures = 0;

  function automatic void report(string message);
    $error("mm_gc_scan: %s", message);
    failures++;
  endfunction

  // CONTEXTS
  take_free_contexts :
  assert property (@(posedge clk) disable iff (!rst_n) (context_take & context_used_q) == '0)
  else report("lookup context taken while in use");

  release_used_contexts :
  assert property (@(posedge clk) disable iff (!rst_n) (context_release & ~context_used_q) == '0)
  else report("free lookup context released");

  // A lookup holds a translation credit and a context until it is answered
  credits_cover_lookups :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(credit_count) <= MM_XLT_CREDITS_GC)
  else report("translation credits above their start");

  // LINES
  lines_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(in_flight_q) <= LINE_DEPTH)
  else report("more summary lines in flight than the read budget");

  fifo_within_flight :
  assert property (@(posedge clk) disable iff (!rst_n) line_fifo_count <= in_flight_q)
  else report("line FIFO holds a line that was never read");

  issue_only_attached :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> attached_q && line_valid_q)
  else report("lookup issued from a line of a detached lane");

endmodule
