// Cover points of the miss handler.
module mm_mshr_cover
  import mm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             mshr_xlt_op_valid,
    input logic             mshr_xlt_op_ready,
    input mshr_op_t         mshr_xlt_op,
    input logic             gtd_mshr_loc_valid,
    input gtd_loc_t         gtd_mshr_loc,
    input logic             mshr_sched_read_valid,
    input logic             mshr_sched_read_ready,
    input flash_read_t      mshr_sched_read,
    input logic             sched_mshr_read_done_valid,
    input flash_read_done_t sched_mshr_read_done,
    input logic             mshr_alloc_wb_valid,
    input logic             mshr_alloc_wb_ready,
    input logic             gtd_mshr_wb_done_valid,
    input logic             ckpt_mshr_flush_valid,
    input logic             ckpt_mshr_flush_ready,
    input logic             mshr_ckpt_flush_done_valid,
    input logic             ckpt_mshr_reserve
);

  // One block of immediate covers makes one assertion-control call into the Verilator
  // runtime per cycle, where every concurrent cover property made two of its own.
  always @(posedge clk) begin
    if (rst_n) begin
      // DIRECTORY ANSWERS
      c_page_never_written: cover (gtd_mshr_loc_valid && gtd_mshr_loc.ppa == MM_PPA_UNMAPPED);
      c_page_lost: cover (gtd_mshr_loc_valid && gtd_mshr_loc.ppa == MM_PPA_MAP_LOST);
      c_page_in_flash: cover (
        gtd_mshr_loc_valid && gtd_mshr_loc.ppa != MM_PPA_UNMAPPED &&
        gtd_mshr_loc.ppa != MM_PPA_MAP_LOST
      );

      // MAP LOADS
      c_map_load: cover (
        mshr_sched_read_valid && mshr_sched_read_ready && mshr_sched_read.whole_page
      );
      c_map_load_failed: cover (
        sched_mshr_read_done_valid && mm_read_failed(sched_mshr_read_done.status)
      );
      c_fill_uncorrectable: cover (
        mshr_xlt_op_valid && mshr_xlt_op_ready && mshr_xlt_op.kind == MSHR_OP_FILL_DONE &&
        mshr_xlt_op.unc
      );
      c_replay: cover (
        mshr_xlt_op_valid && mshr_xlt_op_ready && mshr_xlt_op.kind == MSHR_OP_REPLAY
      );

      // WRITE-BACK
      c_writeback_sent: cover (mshr_alloc_wb_valid && mshr_alloc_wb_ready);
      c_writeback_done: cover (gtd_mshr_wb_done_valid);
      c_writeback_at_reserve: cover (mshr_alloc_wb_valid && ckpt_mshr_reserve);

      // CHECKPOINT FLUSH
      c_flush_start: cover (ckpt_mshr_flush_valid && ckpt_mshr_flush_ready);
      c_flush_done: cover (mshr_ckpt_flush_done_valid);
    end
  end

endmodule
