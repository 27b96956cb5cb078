// Checks the fence answers of the directory entry writer.
module mm_gtd_fence_chk
  import mm_pkg::*;
#(
    parameter int unsigned WRITE_IDS = 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     record_ack,
    input logic                     aw_fire,
    input logic [MM_DRAM_LID_W-1:0] aw_id,
    input logic                     aw_record,   // the write leaving is that of a record
    input logic                     b_valid,
    input logic [MM_DRAM_LID_W-1:0] b_id,
    input logic                     fence,
    input logic                     fenced
);

  // SHADOW OF THE RECORD WRITES
  // Records are acknowledged in queue order and their writes leave in the same order, so the n-th
  // acknowledge and the n-th record write belong together. A write of no record is kept as -1.
  int unsigned acked = 0;
  int unsigned issued = 0;
  int unsigned answered_prefix = 0;  // records 0 to this minus one have their writes answered
  int id_queue[WRITE_IDS][$];
  bit answered[int unsigned];
  bit waiting = 0;
  int unsigned target = 0;
  int index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acked = 0;
      issued = 0;
      answered_prefix = 0;
      answered.delete();
      for (int id = 0; id < WRITE_IDS; id++) id_queue[id].delete();
      waiting = 0;
    end else begin
      if (fenced) begin
        if (!waiting) $error("mm_gtd: fence answered that was not asked for");
        if (answered_prefix < target) begin
          $error("mm_gtd: fence answered with record write %0d of %0d unanswered", answered_prefix,
                 target);
        end
        waiting = 0;
      end
      if (fence) begin
        waiting = 1;
        target  = acked;
      end
      if (b_valid && 32'(b_id) < WRITE_IDS) begin
        if (id_queue[b_id].size() == 0) begin
          $error("mm_gtd: entry write answer on id %0d with nothing out", b_id);
        end else begin
          index = id_queue[b_id].pop_front();
          if (index >= 0) answered[index] = 1;
        end
        while (answered.exists(
            answered_prefix
        )) begin
          answered.delete(answered_prefix);
          answered_prefix++;
        end
      end
      if (aw_fire && 32'(aw_id) < WRITE_IDS) begin
        id_queue[aw_id].push_back(aw_record ? int'(issued) : -1);
        if (aw_record) issued++;
      end
      if (record_ack) acked++;
    end
  end

endmodule
