// Cover points of program and erase fail handling.
module mm_fail_cover
  import mm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          alloc_fail_prog_valid,
    input fail_prog_t    alloc_fail_prog,
    input logic          fail_alloc_answer_valid,
    input fail_answer_t  fail_alloc_answer,
    input logic          gc_fail_erase_valid,
    input logic          blk_fail_remap_done_valid,
    input remap_result_e blk_fail_remap_done,
    input logic          fail_blk_retire_valid,
    input logic          fail_blk_summary_valid,
    input logic          blk_fail_factory_valid,
    input logic          blk_fail_retired_valid,
    input fail_stat_t    fail_csr_stat
);

  // One block of immediate covers makes one assertion-control call into the Verilator
  // runtime per cycle, where every concurrent cover property made two of its own.
  always @(posedge clk) begin
    if (rst_n) begin
      // PROGRAM FAILS
      c_program_fail: cover (alloc_fail_prog_valid);
      c_program_fail_two_planes: cover (
        alloc_fail_prog_valid && $countones(alloc_fail_prog.fail_mask) > 1
      );
      c_program_fail_no_switch_page: cover (alloc_fail_prog_valid && !alloc_fail_prog.switch_ok);
      c_answer_spared: cover (fail_alloc_answer_valid && fail_alloc_answer.spared != '0);
      c_answer_skipped: cover (fail_alloc_answer_valid && fail_alloc_answer.skipped != '0);

      // ERASE FAILS AND REMAPS
      c_erase_fail: cover (gc_fail_erase_valid);
      c_remap_written: cover (blk_fail_remap_done_valid && blk_fail_remap_done == REMAP_WRITTEN);
      c_remap_covered: cover (blk_fail_remap_done_valid && blk_fail_remap_done == REMAP_COVERED);
      c_remap_refused: cover (blk_fail_remap_done_valid && blk_fail_remap_done == REMAP_REFUSED);
      c_retire: cover (fail_blk_retire_valid);
      c_summary_lost: cover (fail_blk_summary_valid);
      c_spares_used_up: cover (fail_csr_stat.remap && fail_csr_stat.spares_left == '0);

      // FORMAT OVER KNOWN BAD BLOCKS
      c_factory_spare: cover (blk_fail_factory_valid);
      c_retired_kept: cover (blk_fail_retired_valid);
    end
  end

endmodule
