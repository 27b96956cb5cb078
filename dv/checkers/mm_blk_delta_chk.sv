// Valid-count invariants of the delta path in mm_blk.
module mm_blk_delta_chk #(
    parameter int unsigned LINES  = 8,
    parameter int unsigned LINE_W = 19
) (
    input logic              clk,
    input logic              rst_n,
    input logic              xlt_blk_delta_valid,
    input logic              xlt_fifo_ready,
    input logic              gtd_blk_delta_valid,
    input logic              gtd_fifo_ready,
    input logic              block_count_bad,
    input logic              line_valid         [LINES],
    input logic [LINE_W-1:0] line               [LINES],
    input logic [       1:0] line_state         [LINES],
    input logic              r_line,
    input logic [       6:0] r_id,
    input logic              b_line,
    input logic [       6:0] b_id,
    input logic              guard_violation
);

  localparam int unsigned LINES_W = $clog2(LINES);
  localparam logic [1:0] LINE_READ = 2'd0;
  localparam logic [1:0] LINE_WRITING = 2'd2;

  // A sender that respects almost-full never finds its queue full
  assert property (@(posedge clk) disable iff (!rst_n) xlt_blk_delta_valid |-> xlt_fifo_ready)
  else $error("translation delta arrived with its queue full");

  assert property (@(posedge clk) disable iff (!rst_n) gtd_blk_delta_valid |-> gtd_fifo_ready)
  else $error("directory delta arrived with its queue full");

  // COUNT RANGES
  assert property (@(posedge clk) disable iff (!rst_n) !guard_violation)
  else $error("block-table change of a superblock whose erase rewrites its lines");

  assert property (@(posedge clk) disable iff (!rst_n) !block_count_bad)
  else $error("block valid count outside zero to its slot count");

  // LINES IN FLIGHT
  for (genvar a = 0; a < LINES; a++) begin : g_unique
    for (genvar b = a + 1; b < LINES; b++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          !(line_valid[a] && line_valid[b] && line[a] == line[b]))
      else $error("two read-modify-writes of block-table line %0d in flight", line[a]);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      r_line |-> line_valid[r_id[LINES_W-1:0]] && line_state[r_id[LINES_W-1:0]] == LINE_READ)
  else $error("block-table read data for line entry %0d, which is not reading", r_id);

  assert property (@(posedge clk) disable iff (!rst_n)
      b_line |-> line_valid[b_id[LINES_W-1:0]] && line_state[b_id[LINES_W-1:0]] == LINE_WRITING)
  else $error("block-table write response for line entry %0d, which is not writing", b_id);

endmodule
